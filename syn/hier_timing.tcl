# Hierarchical timing of hr_top

# Read the settings of make hier-timing
set step $::env(HR_HIER_STEP)
set hier_dir $::env(HR_HIER_DIR)
set glue_netlist $::env(HR_GLUE_NETLIST)
set unit_modules $::env(HR_HIER_MODULES)

# Read the unit instances of the glue netlist
# Yosys writes every parameter of a black box, local ones included. Only the upper-case names are
# module parameters (the house naming rule), so only those are passed on to the unit's build.
proc read_glue { netlist modules } {
  set units {}
  set lines {}
  set module ""
  set file [open $netlist r]
  while { [gets $file line] >= 0 } {
    if { $module == "" } {
      if { [regexp {^\s*(\S+) #\($} $line -> name] && [lsearch -exact $modules $name] >= 0 } {
        set module $name
        set params {}
        continue
      }
      if { [regexp {^\s*(\S+) (\S+) \($} $line -> name instance]
           && [lsearch -exact $modules $name] >= 0 } {
        set cell [model_name $instance]
        lappend units [list $cell $name {} $instance]
        lappend lines "  $cell $instance ("
        continue
      }
      lappend lines $line
    } elseif { [regexp {^\s*\.(\w+)\((\d+)'b([01]+)\),?$} $line -> param width bits] } {
      if { [regexp {^[A-Z][A-Z0-9_]*$} $param] } {
        lappend params $param [expr "0b$bits"]
      }
    } elseif { [regexp {^\s*\) (\S+)\s+\($} $line -> instance] } {
      set cell [model_name $instance]
      lappend units [list $cell $module $params $instance]
      lappend lines "  $cell $instance ("
      set module ""
    } else {
      close $file
      error "hier_timing: unparsed parameter line of $module: $line"
    }
  }
  close $file
  return [list $units $lines]
}

# Name a model after its instance path
proc model_name { instance } {
  set name [string trim [regsub -all {[^A-Za-z0-9]+} [string trimleft $instance "\\"] "_"] "_"]
  return "hr_model_$name"
}

# List the source files of each module and of the modules it names
# Every package goes with every unit. A module counts as used when its name appears in a file that
# is used, which may take in a few files too many but never leaves one out.
proc read_sources { file_list } {
  set stream [open $file_list r]
  set files [regexp -all -inline {\S+} [read $stream]]
  close $stream
  set packages {}
  foreach file $files {
    set stream [open $file r]
    set text [regsub -all -line {//.*$} [read $stream] ""]
    close $stream
    set words($file) [lsort -unique [regexp -all -inline {\mhr_\w+} $text]]
    foreach {match name} [regexp -all -line -inline {^\s*module\s+(\w+)} $text] {
      set ::module_file($name) $file
    }
    if { [regexp -line {^\s*package\s} $text] } {
      lappend packages $file
    }
  }
  foreach name [array names ::module_file] {
    set used [list $::module_file($name)]
    for { set index 0 } { $index < [llength $used] } { incr index } {
      foreach word $words([lindex $used $index]) {
        if { [info exists ::module_file($word)] && [lsearch -exact $used $::module_file($word)] < 0 } {
          lappend used $::module_file($word)
        }
      }
    }
    set ::module_sources($name) [concat $packages $used]
  }
}

lassign [read_glue $glue_netlist $unit_modules] units lines

# Print each unit with its parameters, and its sources to a second list
# This step runs in tclsh before any unit is built. The rest of the script runs in sta.
if { $step == "list" } {
  read_sources $::env(HR_FILE_LIST)
  set stream [open $hier_dir/sources.txt w]
  foreach unit $units {
    lassign $unit cell module params
    puts "$cell $module $params"
    puts $stream "$cell $::module_sources($module)"
  }
  close $stream
  exit 0
}

# Write the glue netlist with the models in place of the units
set models_netlist $hier_dir/hr_top_models.v
set file [open $models_netlist w]
puts $file [join $lines "\n"]
close $file

# Read the slow-corner libraries and every unit model
foreach lib $::env(HR_LIB_FILES) {
  read_liberty $lib
}
# An instance named in HR_HIER_ABSENT may go without a model. It is then linked as a black box,
# its paths are not timed, and the run fails at the end however the rest fares.
set absent {}
foreach unit $units {
  set cell [lindex $unit 0]
  set model $hier_dir/$cell/$cell.lib
  if { [file exists $model] } {
    read_liberty $model
  } elseif { [lsearch -exact $::env(HR_HIER_ABSENT) [string range $cell 9 end]] >= 0 } {
    lappend absent $cell
  } else {
    error "hier_timing: missing model $model"
  }
}
read_verilog $models_netlist
if { [llength $absent] == 0 } {
  link_design -no_black_boxes hr_top
} else {
  link_design hr_top
}
read_sdc $::env(HR_SDC_FILE)

# Leave reset out of the checks
# Resets are unbuffered before placement, as in the unit runs, and the models hold no recovery
# checks, so the paths from the reset port and the synchronizer output are cut here.
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_ports rst_n]
set_false_path -through [get_pins u_reset_sync/rst_n_sync]

# Read a figure of a unit's own run
proc unit_figure { file pattern } {
  if { ![file exists $file] } {
    return "missing"
  }
  set stream [open $file r]
  set text [read $stream]
  close $stream
  set values [regexp -all -inline -line $pattern $text]
  if { [llength $values] == 0 } {
    return "missing"
  }
  return [lindex $values end]
}

# Report the worst slack, the 20 worst endpoints and their full paths
set report_dir $hier_dir/reports
file mkdir $report_dir
set table [open $report_dir/hier_endpoints.txt w]
puts $table [format "%9s  %-52s  %s" slack startpoint endpoint]
foreach path [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1] {
  puts $table [format "%9.1f  %-52s  %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $table
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $report_dir/hier_paths.txt
set worst [sta::time_sta_ui [sta::worst_slack_cmd max]]
set tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
set failing [sta::endpoint_violation_count max]
puts [format "hier-timing: worst slack %.1f ps, total negative slack %.1f ps, %d of %d endpoints failing" \
  $worst $tns $failing [sta::endpoint_count]]
puts "hier-timing: glue cells [llength [get_cells *]] with [llength $units] unit models,\
  glue from [unit_figure $hier_dir/top/commit.txt {^(\S+)$}]"

# List each unit's own slack, run time and memory, and the worst top-level path through it
foreach instance [get_cells *] {
  set unit_instance([get_property $instance ref_name]) $instance
}
set table [open $report_dir/hier_units.txt w]
puts $table [format "%-34s %11s %11s %9s %9s %-16s  %s" model alone through seconds "peak MB" commit \
  "worst path through the model"]
foreach unit $units {
  lassign $unit cell module params instance
  if { [lsearch -exact $absent $cell] >= 0 } {
    puts $table [format "%-34s %11s %11s %9s %9s %-16s  %s" $cell "not run" none - - - \
      "no model, paths not timed"]
    continue
  }
  set alone [unit_figure $hier_dir/$cell/reports/asap7/$module/base/hr_synth_summary.txt \
    {worst slack max (-?[\d.]+)$}]
  set seconds 0.0
  set peak 0
  foreach run {synth model} {
    set file $hier_dir/$cell/$run.time
    if { ![file exists $file] } {
      error "hier_timing: no run time of the $run step of $cell"
    }
    set stream [open $file r]
    set text [read $stream]
    close $stream
    if { ![regexp -line {^([\d.]+) s (\d+) kB$} $text -> run_seconds run_kb] } {
      error "hier_timing: unparsed run time in $file"
    }
    set seconds [expr { $seconds + $run_seconds }]
    set peak [expr { max($peak, $run_kb / 1024) }]
  }
  set paths [find_timing_paths -path_delay max -through [get_pins -of_objects $unit_instance($cell)]]
  if { [llength $paths] == 0 } {
    set through "none"
    set path_text "no constrained path"
  } else {
    set path [lindex $paths 0]
    set through [format "%.1f" [get_property $path slack]]
    set path_text "[get_full_name [get_property $path startpoint]] to\
      [get_full_name [get_property $path endpoint]]"
  }
  set commit [unit_figure $hier_dir/$cell/commit.txt {^(\S+)$}]
  puts $table [format "%-34s %11s %11s %9.0f %9d %-16s  %s" $cell $alone $through $seconds $peak \
    $commit $path_text]
}
close $table

# Time each traced pin to every endpoint that it reaches
set stream [open $report_dir/hier_trace.txt w]
puts $stream [format "%9s  %-36s  %-44s  %s" slack "through" startpoint endpoint]
set trace_file $report_dir/hier_trace_paths.txt
close [open $trace_file w]
foreach name $::env(HR_HIER_TRACE) {
  set pin [get_pins -quiet $name]
  if { [llength $pin] == 0 } {
    close $stream
    error "hier_timing: no traced pin $name"
  }
  set endpoints [get_fanout -from $pin -endpoints_only -flat]
  if { [llength $endpoints] == 0 } {
    close $stream
    error "hier_timing: traced pin $name reaches no endpoint"
  }
  foreach endpoint $endpoints {
    set paths [find_timing_paths -path_delay max -through $pin -to $endpoint]
    if { [llength $paths] == 0 } {
      puts $stream [format "%9s  %-36s  %-44s  %s" unconstrained $name - [get_full_name $endpoint]]
      continue
    }
    set path [lindex $paths 0]
    puts $stream [format "%9.1f  %-36s  %-44s  %s" [get_property $path slack] $name \
      [get_full_name [get_property $path startpoint]] [get_full_name $endpoint]]
    report_checks -path_delay max -through $pin -to $endpoint -fields {fanout capacitance slew} \
      -digits 1 >> $trace_file
  }
}
close $stream

# Read the port list of each model
# syn/timing.tcl marks a port as logic when the unit has logic between it and its first register.
foreach unit $units {
  lassign $unit cell module params instance
  if { [lsearch -exact $absent $cell] >= 0 } {
    continue
  }
  set file $hier_dir/$cell/$cell.ports
  if { ![file exists $file] } {
    error "hier_timing: missing port list $file"
  }
  set stream [open $file r]
  while { [gets $stream line] >= 0 } {
    if { ![regexp {^(input|output) (logic|wire|register|constant|through|open) (\S+)$} $line -> \
      direction kind port] } {
      close $stream
      error "hier_timing: unparsed line in $file: $line"
    }
    set port_kind($cell,$port) $kind
  }
  close $stream
}

# Time every path from one unit's logic into another's with no register between
# Each pair of a logic output and a logic input that it reaches is timed on its own, through
# glue logic and through other models' input-to-output arcs alike.
set crossings {}
foreach instance [get_cells *] {
  set cell [get_property $instance ref_name]
  set prefix "[get_full_name $instance]/"
  foreach pin [get_pins -of_objects $instance -filter "direction == output"] {
    set port [string range [get_full_name $pin] [string length $prefix] end]
    if { ![info exists port_kind($cell,$port)] || $port_kind($cell,$port) != "logic" } {
      continue
    }
    foreach endpoint [get_fanout -from $pin -endpoints_only -flat] {
      set name [get_full_name $endpoint]
      if { [catch { get_cells -of_objects $endpoint } target] || [llength $target] == 0 } {
        continue
      }
      set target_port [string range $name [expr { [string length [get_full_name $target]] + 1 }] end]
      set target_cell [get_property $target ref_name]
      if { $target == $instance || ![info exists port_kind($target_cell,$target_port)]
           || $port_kind($target_cell,$target_port) != "logic" } {
        continue
      }
      set paths [find_timing_paths -path_delay max -through $pin -to $endpoint]
      if { [llength $paths] == 0 } {
        lappend crossings [list unconstrained [get_full_name $pin] $name]
      } else {
        lappend crossings [list [get_property [lindex $paths 0] slack] [get_full_name $pin] $name]
      }
    }
  }
}

# Write each crossing, then the worst bit of each pair of buses
set stream [open $report_dir/hier_crossings.txt w]
puts $stream [format "%13s  %-52s  %s" slack "from (logic output)" "to (logic input)"]
foreach crossing [lsort -real -index 0 [lsearch -all -inline -not -index 0 $crossings unconstrained]] {
  puts $stream [format "%13.1f  %-52s  %s" {*}$crossing]
}
foreach crossing [lsearch -all -inline -index 0 $crossings unconstrained] {
  puts $stream [format "%13s  %-52s  %s" {*}$crossing]
}
close $stream
set buses [dict create]
foreach crossing $crossings {
  lassign $crossing slack from to
  set key [list [regsub {\[\d+\]$} $from ""] [regsub {\[\d+\]$} $to ""]]
  if { ![dict exists $buses $key] } {
    dict set buses $key [list $slack 0]
  }
  lassign [dict get $buses $key] worst_slack bits
  if { $slack != "unconstrained" && ($worst_slack == "unconstrained" || $slack < $worst_slack) } {
    set worst_slack $slack
  }
  dict set buses $key [list $worst_slack [expr { $bits + 1 }]]
}
set rows {}
dict for {key value} $buses {
  lappend rows [concat $value $key]
}
set stream [open $report_dir/hier_crossing_buses.txt w]
puts $stream [format "%13s %5s  %-44s  %s" "worst slack" bits "from (logic output)" "to (logic input)"]
foreach row [lsort -index 0 -command { apply {{a b} {
  if { $a == $b } { return 0 }
  if { $a == "unconstrained" } { return 1 }
  if { $b == "unconstrained" } { return -1 }
  return [expr { $a < $b ? -1 : 1 }]
}} } $rows] {
  lassign $row worst_slack bits from to
  if { $worst_slack != "unconstrained" } {
    set worst_slack [format "%.1f" $worst_slack]
  }
  puts $stream [format "%13s %5d  %-44s  %s" $worst_slack $bits $from $to]
}
close $stream

puts "hier-timing: units (slack in ps, alone after buffering and through the model at the top)"
puts [exec cat $report_dir/hier_units.txt]
puts "hier-timing: 20 worst endpoints"
puts [exec cat $report_dir/hier_endpoints.txt]
puts "hier-timing: paths through the traced pins"
puts [exec cat $report_dir/hier_trace.txt]
puts "hier-timing: [llength $crossings] paths from one unit's logic into another's with no register\
  between, by bus"
puts [exec cat $report_dir/hier_crossing_buses.txt]
puts "hier-timing: full paths in $report_dir/hier_paths.txt and $trace_file, each crossing in\
  $report_dir/hier_crossings.txt"
if { [llength $absent] > 0 } {
  puts "hier-timing: FAILED, no model for $absent, whose paths are not timed"
  exit 1
}
if { $worst < 0 } {
  puts "hier-timing: FAILED, hr_top misses the clock"
  exit 1
}
puts "hier-timing: pass"
