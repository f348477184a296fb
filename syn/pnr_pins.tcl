# Floorplan size and pin check

source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

# Place the pins as the placement step will, on the floorplan as it stands
place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V) \
  {*}[env_var_or_empty PLACE_PINS_ARGS]

# Count cells, macros and pins
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master getType] != "CORE_WELLTAP" } {
    incr cells
  }
}
set units [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]

# Write the summary only once every step above has passed
set summary [open $::env(REPORTS_DIR)/hr_pnr_floorplan.txt w]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "pins [llength [$block getBTerms]]"
puts $summary [format "die %.1f x %.1f um" [expr {double([$die dx]) / $units}] \
  [expr {double([$die dy]) / $units}]]
puts $summary [format "core %.1f x %.1f um" [expr {double([$core dx]) / $units}] \
  [expr {double([$core dy]) / $units}]]
close $summary
