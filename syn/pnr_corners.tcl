set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# ROUTING AND PORT DELAYS
puts $report "routed [expr { [design_is_routed] ? {yes} : {no} }]"
set constrained [check_setup -no_input_delay -no_output_delay]
puts $report "ports_delayed [expr { $constrained ? {yes} : {no} }]"

# REFERENCE PIN
# The port delays must still name the reference pin in the SDC that the final
# stage read, or after the clock tree they would start at the ideal edge.
set sdc_file [open $::env(RESULTS_DIR)/6_1_fill.sdc]
set sdc_text [read $sdc_file]
close $sdc_file
set port_delays 0
set referenced 0
set reference_pins {}
foreach line [split $sdc_text "\n"] {
  if { ![regexp {^set_(input|output)_delay } $line] } {
    continue
  }
  incr port_delays
  if { [regexp {\-reference_pin \[get_pins (\{[^\}]+\}|[^\]\s]+)\]} $line match pin] } {
    set pin [string trim $pin "{}"]
    incr referenced
    if { [lsearch -exact $reference_pins $pin] < 0 } {
      lappend reference_pins $pin
    }
  }
}
if { [llength $reference_pins] == 1 && $referenced == $port_delays } {
  set reference_pin [lindex $reference_pins 0]
  puts $report "reference_pin $reference_pin $referenced"
} else {
  puts $report "reference_pin none $referenced/$port_delays"
  set reference_pin ""
}

proc worst_path { args } {
  set worst ""
  foreach end [find_timing_paths {*}$args] {
    if { $worst == "" || [get_property $end slack] < [get_property $worst slack] } {
      set worst $end
    }
  }
  return $worst
}

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # One path per group comes back, so the worst is the least of them.
    set worst [worst_path -path_delay $delay -corner $corner]
    if { $worst == "" } {
      close $report
      error "no constrained $check path at corner $corner"
    }
    puts $report [format "slack %s %s %.1f %s" $corner $check \
      [get_property $worst slack] [get_full_name [get_property $worst endpoint]]]
  }
}

# PORT PATHS PER CORNER
# An input port's arrival is the clock's arrival at the reference pin plus the
# port's delay, so the insertion delay seen there is read back from it.
set input_delay [dict create]
foreach line [split $sdc_text "\n"] {
  if { [regexp {^set_input_delay ([0-9.]+) .*-(min|max) } $line match value delay] } {
    dict lappend input_delay $delay $value
  }
}
foreach delay {min max} {
  if { ![dict exists $input_delay $delay] || [llength [lsort -unique -real \
    [dict get $input_delay $delay]]] != 1 } {
    close $report
    error "no single $delay input delay in the final SDC"
  }
  dict set input_delay $delay [lindex [dict get $input_delay $delay] 0]
}

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
foreach corner $::env(CORNERS) {
  set latency {}
  foreach {check delay} {setup max hold min} {
    foreach {side ends} [list \
      input [list -from $data_inputs -to [all_registers -data_pins]] \
      output [list -from [all_registers -clock_pins] -to [all_outputs]]] {
      set worst [worst_path {*}$ends -path_delay $delay -corner $corner]
      if { $worst == "" } {
        close $report
        error "no $check path at an $side port at corner $corner"
      }
      puts $report [format "port %s %s %s %.1f %s %s" $corner $check $side \
        [get_property $worst slack] [get_full_name [get_property $worst startpoint]] \
        [get_full_name [get_property $worst endpoint]]]
      if { $side == "input" } {
        set arrival [get_property [lindex [get_property $worst points] 0] arrival]
        dict set latency $delay [expr { $arrival - [dict get $input_delay $delay] }]
      }
    }
  }
  if { $reference_pin != "" } {
    puts $report [format "insertion %s %.1f %.1f" $corner [dict get $latency min] \
      [dict get $latency max]]
  }
}
close $report

foreach corner $::env(CORNERS) {
  puts "\n== WORST PATHS AT $corner"
  report_checks -path_delay min_max -corner $corner -fields {slew cap fanout} \
    -digits 1
  puts "\n== WORST PORT PATHS AT $corner"
  report_checks -from $data_inputs -to [all_registers -data_pins] -path_delay min_max \
    -corner $corner -format full_clock_expanded -digits 1
  report_checks -from [all_registers -clock_pins] -to [all_outputs] -path_delay min_max \
    -corner $corner -format full_clock_expanded -digits 1
}
