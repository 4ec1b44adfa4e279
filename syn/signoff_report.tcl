# Figures per corner for the layout summary

set signoff_path $::env(REPORTS_DIR)/6_signoff.rpt
set signoff_file [open $signoff_path w]

# Worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $signoff_file "$check $corner no path"
      continue
    }
    set worst [lindex $ends 0]
    set failing [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1]
    puts $signoff_file [format "%s %s slack %.1f failing %d from %s to %s" \
      $check $corner [get_property $worst slack] [llength $failing] \
      [get_full_name [get_property $worst startpoint]] \
      [get_full_name [get_property $worst endpoint]]]
  }
}

# Routing state
puts $signoff_file "routed [design_is_routed]"
puts $signoff_file "wiring faults [check_wiring]"
close $signoff_file

# Worst paths in full, for the reader
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -fields {slew cap fanout} \
    -format full_clock_expanded >> $::env(REPORTS_DIR)/6_signoff_paths.rpt
  report_checks -path_delay min -corner $corner -fields {slew cap fanout} \
    -format full_clock_expanded >> $::env(REPORTS_DIR)/6_signoff_paths.rpt
}
