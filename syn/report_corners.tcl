# Worst slack per corner and clock

set corner_report [file join $::env(REPORTS_DIR) corner_slack.txt]
set summary [open $corner_report w]

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set paths_file [file join $::env(REPORTS_DIR) paths_${corner}_$delay.txt]
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 -format end > $paths_file

    # Take the first endpoint of each path group, which is its worst
    set group ""
    set file [open $paths_file]
    foreach line [split [read $file] "\n"] {
      if {[regexp {^\S+/(setup|hold) group (\S+)} $line match check name]} {
        set group $name
        continue
      }
      if {$group ne "" && [regexp {(-?[0-9.]+) \((MET|VIOLATED)\)$} $line match slack]} {
        puts $summary "$corner $delay $group $slack"
        set group ""
      }
    }
    close $file
  }
}
close $summary
puts "\[pnr\] slack per corner written to $corner_report"
