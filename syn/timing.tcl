# Pre-placement timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Leave reset out of the checks
# Resets are not buffered before placement, so their recovery and removal checks and the paths
# from the reset port are excluded here and left to the placed design.
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_ports rst_n]

# Count cells, flops, area and macros, in all and per unit
# A unit is the first instance below the top, or the top itself for its own glue logic. Flops
# and latches are told by their ASAP7 cell names, which keeps the timing graph unbuilt here.
set summary_file $::env(REPORTS_DIR)/hr_synth_summary.txt
set summary [open $summary_file w]
set cells 0
set flops 0
set area 0.0
set units [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set name [$inst getName]
  set cell_area [expr { [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
  set unit $::env(DESIGN_NAME)
  if { [string first "/" $name] >= 0 } {
    set unit [lindex [split $name "/"] 0]
  } elseif { [regexp {^(\S*?u_[A-Za-z0-9_]+)\.} [string map {\\ ""} $name] -> prefix] } {
    set unit $prefix
  }
  if { ![dict exists $units $unit] } {
    dict set units $unit [list 0 0 0.0]
  }
  lassign [dict get $units $unit] unit_cells unit_flops unit_area
  incr unit_cells
  if { [regexp {^(DFF|SDF|ASYNC_DFF|DHL|DLL)} [$master getName]] } {
    incr unit_flops
    incr flops
  }
  dict set units $unit [list $unit_cells $unit_flops [expr { $unit_area + $cell_area }]]
  incr cells
  set area [expr { $area + $cell_area }]
  if { [$master isBlock] } {
    puts $summary "macro $name [$master getName]"
  }
}
dict for {unit counts} $units {
  lassign $counts unit_cells unit_flops unit_area
  puts $summary [format "unit %s cells %d flops %d area %.1f" $unit $unit_cells $unit_flops $unit_area]
}
puts $summary "cells $cells"
puts $summary "flops $flops"
puts $summary [format "area %.1f" $area]
close $summary

# Report the worst paths of one stage
# The summary takes the worst and total slack, the JSON file the start and end point of the worst
# path to each of the 50 worst endpoints, and the text files the 10 worst full paths and the 5
# worst from a register, with the fanout, load and slew of every net. Paths from the ports carry
# a third of the period as input delay and often hide the register paths behind them.
proc report_stage { stage } {
  set summary_file $::env(REPORTS_DIR)/hr_synth_summary.txt
  set summary [open $summary_file a]
  puts $summary "netlist $stage"
  close $summary
  report_worst_slack -max -digits 1 >> $summary_file
  report_tns -digits 1 >> $summary_file
  report_checks -path_delay max -group_path_count 50 -endpoint_path_count 1 -format json \
    > $::env(REPORTS_DIR)/hr_synth_paths_$stage.json
  report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout capacitance slew} -digits 1 > $::env(REPORTS_DIR)/hr_synth_paths_$stage.txt
  # Write the register report of a top without registers as a plain statement, because STA
  # refuses an empty -from list
  set clock_pins [all_registers -clock_pins]
  if { [llength $clock_pins] == 0 } {
    set registers [open $::env(REPORTS_DIR)/hr_synth_paths_${stage}_registers.txt w]
    puts $registers "No registers in this netlist, so no path starts at a register."
    close $registers
  } else {
    report_checks -path_delay max -from $clock_pins -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 \
      > $::env(REPORTS_DIR)/hr_synth_paths_${stage}_registers.txt
  }
  report_check_types -max_slew -max_capacitance -max_fanout \
    > $::env(REPORTS_DIR)/hr_synth_drv_$stage.txt
}

# Time the netlist as synthesized
report_stage synthesized

# Buffer high-fanout nets, then time again
# Synthesis leaves nets of several hundred loads on one small driver, which alone cost
# nanoseconds. The slew and capacitance fixes are applied first so that the paths show the logic
# depth. HR_BUFFERING picks the repair: pre_placement (the default) runs the resizer's sizing and
# buffering round for unplaced designs, design runs plain repair_design, which sizes gates but
# inserts no buffer before placement, and none skips the step.
set buffering pre_placement
if { [info exists ::env(HR_BUFFERING)] } {
  set buffering $::env(HR_BUFFERING)
}

# Sort a cell as logic, wire, register or constant by its ASAP7 name
# Inverters count as wire, because every ASAP7 flop has an inverted output only.
proc port_cell_kind { inst } {
  set name [[$inst getMaster] getName]
  if { [regexp {^(BUF|HB|INV)} $name] } {
    return wire
  }
  if { [regexp {^(DFF|SDF|ASYNC_DFF|DHL|DLL|ICG|fake)} $name] } {
    return register
  }
  if { [regexp {^TIE} $name] } {
    return constant
  }
  return logic
}

# Follow an input port through buffers to the first logic or register
proc input_port_kind { bterm } {
  set kind open
  set nets [list [$bterm getNet]]
  set seen [dict create]
  while { [llength $nets] > 0 } {
    set next {}
    foreach net $nets {
      if { $net == "NULL" || [dict exists $seen [$net getName]] } {
        continue
      }
      dict set seen [$net getName] 1
      foreach other [$net getBTerms] {
        if { [$other getIoType] == "OUTPUT" && $kind == "open" } {
          set kind through
        }
      }
      foreach iterm [$net getITerms] {
        if { ![$iterm isInputSignal] } {
          continue
        }
        set inst [$iterm getInst]
        switch [port_cell_kind $inst] {
          logic { return logic }
          register { set kind register }
          wire {
            foreach output [$inst getITerms] {
              if { [$output isOutputSignal] } {
                lappend next [$output getNet]
              }
            }
          }
        }
      }
    }
    set nets $next
  }
  return $kind
}

# Follow an output port back through buffers to its driver
proc output_port_kind { bterm } {
  set net [$bterm getNet]
  for { set depth 0 } { $depth < 64 } { incr depth } {
    if { $net == "NULL" } {
      return open
    }
    set driver NULL
    foreach iterm [$net getITerms] {
      if { [$iterm isOutputSignal] } {
        set driver [$iterm getInst]
      }
    }
    if { $driver == "NULL" } {
      foreach other [$net getBTerms] {
        if { [$other getIoType] == "INPUT" } {
          return through
        }
      }
      return open
    }
    set kind [port_cell_kind $driver]
    if { $kind != "wire" } {
      return $kind
    }
    set net NULL
    foreach iterm [$driver getITerms] {
      if { [$iterm isInputSignal] } {
        set net [$iterm getNet]
      }
    }
  }
  error "timing: no driver found behind output [$bterm getName]"
}

# List what each port of a model meets on its own side
# make hier-timing reads this list to find the paths that run from one unit's logic into
# another's with no register between. Logic means any cell other than a buffer, an inverter, a
# register, a RAM macro or a tie cell.
if { [info exists ::env(HR_TIMING_MODEL)] } {
  set start [clock seconds]
  set ports_file [file dirname $::env(HR_TIMING_MODEL)]/$::env(HR_MODEL_CELL).ports
  set stream [open $ports_file.tmp w]
  foreach bterm [[ord::get_db_block] getBTerms] {
    set sig [[$bterm getNet] getSigType]
    if { $sig == "POWER" || $sig == "GROUND" } {
      continue
    }
    if { [$bterm getIoType] == "INPUT" } {
      puts $stream "input [input_port_kind $bterm] [$bterm getName]"
    } else {
      puts $stream "output [output_port_kind $bterm] [$bterm getName]"
    }
  }
  close $stream
  file rename -force $ports_file.tmp $ports_file
  puts "timing: port kinds written in [expr { [clock seconds] - $start }] s"
}

# Buffer every port of a unit that is written out as a model
# The top level connects the units port to port, so an input that fans out inside the unit would
# load the driving unit with all its gates, and an output would drive the next unit from a gate
# sized for no load. Layout buffers the ports as well.
set start [clock seconds]
if { [info exists ::env(HR_TIMING_MODEL)] } {
  buffer_ports -inputs -outputs -buffer_cell BUFx2_ASAP7_75t_R
}
switch $buffering {
  pre_placement { repair_design -pre_placement -verbose }
  design { repair_design -verbose }
  none { }
  default { error "timing: unknown HR_BUFFERING $buffering" }
}
puts "timing: buffering $buffering took [expr { [clock seconds] - $start }] s"
if { $buffering != "none" } {
  report_stage buffered
}

# Write the unit as a timing model for make hier-timing
# The model is written at the slow corner after buffering, because its arcs are the port-to-register
# and port-to-port delays that the top level sees.
if { [info exists ::env(HR_TIMING_MODEL)] } {
  write_timing_model -scene $::env(CORNER) -cell_name $::env(HR_MODEL_CELL) \
    -library_name $::env(HR_MODEL_CELL) $::env(HR_TIMING_MODEL)
  puts "timing: model $::env(HR_MODEL_CELL) written"
}
