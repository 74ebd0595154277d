set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# ROUTING AND PORT DELAYS
puts $report "routed [expr { [design_is_routed] ? {yes} : {no} }]"
set constrained [check_setup -no_input_delay -no_output_delay]
puts $report "ports_delayed [expr { $constrained ? {yes} : {no} }]"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # One path per group comes back, so the worst is the least of them.
    set worst ""
    foreach end [find_timing_paths -path_delay $delay -corner $corner] {
      if { $worst == "" || [get_property $end slack] < [get_property $worst slack] } {
        set worst $end
      }
    }
    if { $worst == "" } {
      close $report
      error "no constrained $check path at corner $corner"
    }
    puts $report [format "slack %s %s %.1f %s" $corner $check \
      [get_property $worst slack] [get_full_name [get_property $worst endpoint]]]
  }
}
close $report

foreach corner $::env(CORNERS) {
  puts "\n== WORST PATHS AT $corner"
  report_checks -path_delay min_max -corner $corner -fields {slew cap fanout} \
    -digits 1
}
