# Worst slack per corner and clock

source [file join [file dirname [info script]] corner_slack.tcl]

set corner_report [file join $::env(REPORTS_DIR) corner_slack.txt]
file delete -force $corner_report

# Report the five worst endpoints of each path group, corner and check
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 -format end \
      -no_line_splits > [file join $::env(REPORTS_DIR) paths_${corner}_$delay.txt]
  }
}

# Stop the flow on a report that gives no slack or cannot be read
write_corner_slack $::env(REPORTS_DIR) $::env(CORNERS) $corner_report
puts "\[pnr\] slack per corner written to $corner_report"
