# Pre-placement timing of the synthesized netlist at the slow corner.
foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}

# ABSTRACTS
# A part repeated hundreds of times is timed alone and enters here as its own
# timing model, because its flat netlist does not fit the timer's memory next to
# the rest. Its counts and its worst internal slack come from its own run.
set abstract_cells {}
if { [info exists ::env(TIMING_ABSTRACTS)] } {
  foreach { model counts } $::env(TIMING_ABSTRACTS) {
    read_liberty $model
    set file [open $counts r]
    lassign [split [string trim [read $file]]] name part_cells part_flops part_macros \
      part_area part_slack
    close $file
    set abstract($name) [list $part_cells $part_flops $part_macros $part_area $part_slack]
    lappend abstract_cells $name
  }
}

read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
read_sdc $::env(TIMING_SDC)

# Resets are unbuffered before placement, so only data pins are timed here
set reset_pins [concat \
  [get_pins -hierarchical -quiet */RESETN] \
  [get_pins -hierarchical -quiet */SETN]]
if { [llength $reset_pins] > 0 } {
  set_false_path -to $reset_pins
}

# GROUPS
# Cells and slack are summed per module of the instances just below the top, so
# the block gives one line per unit and a unit one line per submodule.
set top $::env(TIMING_TOP)
set groups [list $top]
foreach inst [get_cells *] {
  if { ![$inst is_leaf] } {
    set module [lindex [split [get_property $inst ref_name] {$}] 0]
    set group_of([get_full_name $inst]) $module
    if { [lsearch -exact $groups $module] < 0 } {
      lappend groups $module
      set copies($module) 0
    }
    incr copies($module)
  }
}
set copies($top) 1
set groups [concat [lsort [lrange $groups 1 end]] [list $top]]

proc group_of { name } {
  global group_of top
  set slash [string first / $name]
  if { $slash > 0 } {
    set head [string range $name 0 [expr { $slash - 1 }]]
    if { [info exists group_of($head)] } {
      return $group_of($head)
    }
  }
  return $top
}

foreach group $groups {
  set cells($group) 0
  set flops($group) 0
  set macros($group) 0
  set area($group) 0.0
  set slack($group) ""
  set worst_pin($group) ""
}

# A leaf without a library cell is a black box: its unit has no figures, so the
# run reports what it has and fails at the end.
set black_boxes {}
foreach inst [sta::network_leaf_instances] {
  set group [group_of [get_full_name $inst]]
  set lib_cell [get_property $inst liberty_cell]
  if { $lib_cell == "" || $lib_cell == "NULL" } {
    lappend black_boxes "[get_full_name $inst] ([get_property $inst ref_name])"
    continue
  }
  set cell_name [get_name $lib_cell]
  if { [lsearch -exact $abstract_cells $cell_name] >= 0 } {
    lassign $abstract($cell_name) part_cells part_flops part_macros part_area part_slack
    incr cells($group) $part_cells
    incr flops($group) $part_flops
    incr macros($group) $part_macros
    set area($group) [expr { $area($group) + $part_area }]
    if { $slack($group) == "" || $part_slack < $slack($group) } {
      set slack($group) $part_slack
      set worst_pin($group) ""
    }
    continue
  }
  incr cells($group)
  set area($group) [expr { $area($group) + [get_property $lib_cell area] }]
  if { [get_property $lib_cell is_memory] } {
    incr macros($group)
  }
}

foreach inst [all_registers -cells -edge_triggered] {
  set group [group_of [get_full_name $inst]]
  set lib_cell [get_property $inst liberty_cell]
  if { $lib_cell != "" && $lib_cell != "NULL" && ![get_property $lib_cell is_memory] \
    && [lsearch -exact $abstract_cells [get_name $lib_cell]] < 0 } {
    incr flops($group)
  }
}

# WORST SLACK PER GROUP
set ends [find_timing_paths -path_delay max -group_path_count 10000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]
if { [llength $ends] == 0 } {
  error "no constrained endpoint"
}
foreach end $ends {
  set pin [get_property $end endpoint]
  set group [group_of [get_full_name $pin]]
  set value [get_property $end slack]
  if { $slack($group) == "" || $value < $slack($group) } {
    set slack($group) $value
    set worst_pin($group) $pin
  }
}

# SUMMARY
set lines [list "make synth SYNTH_TOP=$top, slow corner, 2778 ps, before placement" \
  [format "%-24s %6s %8s %7s %6s %12s %10s" module copies cells flops macros area_um2 \
    slack_ps]]
set total_cells 0
set total_flops 0
set total_macros 0
set total_area 0.0
set worst ""
foreach group $groups {
  if { $cells($group) == 0 } {
    continue
  }
  if { $slack($group) == "" } {
    set shown "-"
  } else {
    set shown [format %.0f $slack($group)]
    if { $worst == "" || $slack($group) < $worst } {
      set worst $slack($group)
    }
  }
  lappend lines [format "%-24s %6d %8d %7d %6d %12.1f %10s" $group $copies($group) \
    $cells($group) $flops($group) $macros($group) $area($group) $shown]
  incr total_cells $cells($group)
  incr total_flops $flops($group)
  incr total_macros $macros($group)
  set total_area [expr { $total_area + $area($group) }]
}
lappend lines [format "%-24s %6s %8d %7d %6d %12.1f %10.0f" total "" $total_cells \
  $total_flops $total_macros $total_area $worst]

# REPORTS
puts "\n== CHECKS"
check_setup -verbose

puts "\n== CELLS, AREA AND WORST SETUP SLACK"
puts [join $lines "\n"]

puts "\n== WORST ENDPOINTS"
report_checks -path_delay max -group_path_count 30 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end

foreach group $groups {
  if { $worst_pin($group) == "" } {
    continue
  }
  puts "\n== WORST PATH OF $group"
  report_checks -path_delay max -to $worst_pin($group) -fields {fanout cap slew} \
    -digits 1
}

puts "\n== TOTALS"
report_wns
report_tns

# TIMING MODEL
# Written for a part that enters the block's timing as an abstract, with its
# counts and its worst register-to-register slack. Port budgets do not enter the
# model, which holds the delays from and to the ports themselves.
if { [info exists ::env(TIMING_MODEL)] } {
  set internal [find_timing_paths -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -path_delay max -group_path_count 1]
  if { [llength $internal] == 0 } {
    error "no register-to-register path in $top"
  }
  set internal_slack [get_property [lindex $internal 0] slack]
  write_timing_model -library_name $top -cell_name $top $::env(TIMING_MODEL)
  set counts [open $::env(TIMING_MODEL_COUNTS) w]
  puts $counts [format "%s %d %d %d %.1f %.1f" $top $total_cells $total_flops $total_macros \
    $total_area $internal_slack]
  close $counts
  lappend lines [format "register-to-register slack for the model: %.0f" $internal_slack]
}

# INPUT TO OUTPUT PATHS
# Every input but the clock gets an arrival and loses its exceptions, so that the
# reset port is searched too. This comes after the reports above, which it would
# change.
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set io_inputs {}
foreach port [all_inputs] {
  if { [lsearch -exact $clock_sources [get_full_name $port]] < 0 } {
    lappend io_inputs $port
  }
}
# The slack of each such path under the SDC's port delays is taken before the
# search below changes them.
set io_slack [dict create]
foreach path [find_timing_paths -from $io_inputs -to [all_outputs] -path_delay max \
  -group_path_count 100000 -endpoint_path_count 1] {
  dict set io_slack [get_full_name [get_property $path endpoint]] [get_property $path slack]
}
foreach port $io_inputs {
  unset_path_exceptions -from $port
  set_input_delay -clock [lindex [all_clocks] 0] 0 $port
}
set through_paths [find_timing_paths -from $io_inputs -to [all_outputs] -unconstrained \
  -path_delay max -group_path_count 1000 -endpoint_path_count 1]
puts "\n== INPUT TO OUTPUT PATHS"
puts "[llength $through_paths] output ports reached from an input port without a register"
foreach path $through_paths {
  set end_name [get_full_name [get_property $path endpoint]]
  if { [dict exists $io_slack $end_name] } {
    set shown "slack [format %.0f [dict get $io_slack $end_name]] ps"
  } else {
    set shown "no constrained path"
  }
  puts "  [get_full_name [get_property $path startpoint]] -> $end_name, $shown"
}
lappend lines "input to output paths: [llength $through_paths] output ports"

# Written last, so a summary exists only if every report above ran.
if { [llength $black_boxes] > 0 } {
  lappend lines "black boxes, so not a result of the whole design: [join $black_boxes {, }]"
}
set summary [open $::env(TIMING_SUMMARY) w]
puts $summary [join $lines "\n"]
close $summary
if { [llength $black_boxes] > 0 } {
  error "black boxes: [join $black_boxes {, }]"
}
# Unit ports meet registers of the neighbouring unit, so only the block must be
# free of such paths.
if { $top == "ayb_top" && [llength $through_paths] > 0 } {
  error "input to output paths without a register"
}
