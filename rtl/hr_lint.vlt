`verilator_config

// Waive unused constants of the shared package, which every unit imports for the few it needs
lint_off -rule UNUSEDPARAM -file "*/hr_pkg.sv"

// Waive unused constants of the unit packages for the same reason: each top that imports one uses a subset
lint_off -rule UNUSEDPARAM -file "*/hr_*_pkg.sv"
