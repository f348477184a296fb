# Post-route timing and size

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time the routed clock tree with extracted wires
set_propagated_clock [all_clocks]
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

# Sum the worst path to every failing endpoint
proc corner_slack { corner delay } {
  set worst ""
  set total 0.0
  set count 0
  foreach path_end [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set slack [sta::format_time [$path_end slack] 3]
    if { $worst == "" } {
      set worst $slack
    }
    if { $slack < 0 } {
      set total [expr { $total + $slack }]
      incr count
    }
  }
  if { $worst == "" } {
    error "no $delay paths timed at corner $corner"
  }
  return [format "%s %.3f %d" $worst $total $count]
}

# Write setup at the slow corner and hold at the fast one
# Both checks are also written at the other corner, so that a hold miss at the slow corner or a
# setup miss at the fast one is seen as well.
set summary [open $::env(REPORTS_DIR)/hr_pnr_summary.txt w]
foreach corner $::env(CORNERS) {
  foreach delay { max min } {
    puts $summary "$corner $delay [corner_slack $corner $delay]"
  }
}

# Count cells and macros without taps and fillers
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical [$master getName]] >= 0
    || [lsearch -exact { CORE_WELLTAP CORE_SPACER } [$master getType]] >= 0
    || [string match "ENDCAP*" [$master getType]] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
}
set core [[ord::get_db_block] getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "core_area %.1f" $core_area]
puts $summary [format "utilization %.4f" [expr { $area / $core_area }]]
close $summary

# Keep the worst paths for reading
report_checks -path_delay max -scenes WC -group_path_count 5 -fields {slew cap fanout} \
  -format full_clock_expanded > $::env(REPORTS_DIR)/hr_pnr_setup_wc.rpt
report_checks -path_delay min -scenes BC -group_path_count 5 -fields {slew cap fanout} \
  -format full_clock_expanded > $::env(REPORTS_DIR)/hr_pnr_hold_bc.rpt
