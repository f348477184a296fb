`verilator_config

// Waive unused constants of the shared package, which every unit imports for the few it needs
lint_off -rule UNUSEDPARAM -file "*/hr_pkg.sv"
