# Pre-placement timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Leave reset out of the checks
# Resets are not buffered before placement, so their recovery and removal checks and the paths
# from the reset port are excluded here and left to the placed design.
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_ports rst_n]

# Count cells, area and macros
set summary_file $::env(REPORTS_DIR)/hr_synth_summary.txt
set summary [open $summary_file w]
set cells 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  incr cells
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
  if { [$master isBlock] } {
    puts $summary "macro [$inst getName] [$master getName]"
  }
}
puts $summary "cells $cells"
puts $summary [format "area %.1f" $area]
close $summary

# Time the netlist as synthesized
set summary [open $summary_file a]
puts $summary "netlist synthesized"
close $summary
report_worst_slack -max -digits 1 >> $summary_file
report_tns -digits 1 >> $summary_file

# Buffer high-fanout nets, then report the worst setup paths at the slow corner
# Synthesis leaves nets of several hundred loads on one small driver, which alone cost
# nanoseconds. The fixes for slew and capacitance, as the flow makes them after placement, are
# applied first so that the paths show the logic depth.
repair_design
set summary [open $summary_file a]
puts $summary "netlist buffered"
close $summary
report_worst_slack -max -digits 1 >> $summary_file
report_tns -digits 1 >> $summary_file
report_checks -path_delay max -corner WC -group_path_count 20 -endpoint_path_count 1 \
  -format json > $::env(REPORTS_DIR)/hr_synth_paths.json
