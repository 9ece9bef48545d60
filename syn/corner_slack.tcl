# Worst slack per corner, check and path group

# Read one end-format report of report_checks, and return its path groups with the slack of
# the first endpoint of each, which is the worst. Stop on any line that the report format
# does not explain, so that a changed report never passes as one with fewer groups.
proc read_path_report {paths_file check} {
  set file [open $paths_file]
  set lines [split [read $file] "\n"]
  close $file

  set number {-?[0-9]+(?:\.[0-9]+)?}
  set groups {}
  set group ""
  set in_group 0
  set line_number 0
  foreach line $lines {
    incr line_number
    set where "$paths_file:$line_number"

    # Group header
    if {[regexp {^(max_delay/setup|min_delay/hold) group (\S+)$} $line match kind name]} {
      if {$group ne ""} {
        error "$where: group $group ends with no endpoint"
      }
      if {$kind ne $check} {
        error "$where: $kind group in a report of $check checks"
      }
      if {[dict exists $groups $name]} {
        error "$where: group $name appears twice"
      }
      set group $name
      set in_group 1
      continue
    }

    # Endpoint with its required time, arrival and slack
    if {[regexp "^\\S+ \\(\[^)\]+\\) +($number) +($number) +($number) \\((MET|VIOLATED)\\)\$" \
        $line match required arrival slack state]} {
      if {!$in_group} {
        error "$where: endpoint before any group header"
      }
      if {($slack < 0) != ($state eq "VIOLATED")} {
        error "$where: slack $slack marked $state"
      }
      if {$group ne ""} {
        dict set groups $group $slack
        set group ""
      }
      continue
    }

    # Column headings, rules, blank lines and an empty report
    if {[regexp {^\s*$|^ +Required +Actual$|^Endpoint +Delay +Delay +Slack$|^-+$|^No paths found\.$} \
        $line]} {
      continue
    }

    # The timer writes its warnings into the report; pass them on to the log
    if {[regexp {^\[WARNING [A-Z]+-[0-9]+\] } $line]} {
      puts "$where: $line"
      continue
    }
    error "$where: cannot read '$line'"
  }
  if {$group ne ""} {
    error "$paths_file: group $group ends with no endpoint"
  }
  if {[dict size $groups] == 0} {
    error "$paths_file: no path group"
  }
  return $groups
}

# Read paths_<corner>_<max|min>.txt of every corner from a folder and write one line per corner,
# delay and group. Every corner must time the same groups for each delay.
proc write_corner_slack {reports_dir corners summary_file} {
  set lines {}
  foreach delay {max min} {
    set check [dict get {max max_delay/setup min min_delay/hold} $delay]
    set first_names ""
    foreach corner $corners {
      set paths_file [file join $reports_dir paths_${corner}_$delay.txt]
      set groups [read_path_report $paths_file $check]
      set names [lsort [dict keys $groups]]
      if {$first_names eq ""} {
        set first_names $names
        set first_corner $corner
      } elseif {$names ne $first_names} {
        error "$paths_file: groups {$names} at $corner, but {$first_names} at $first_corner"
      }
      dict for {group slack} $groups {
        lappend lines "$corner $delay $group $slack"
      }
    }
  }

  # Write the whole summary or none
  set partial $summary_file.partial
  set file [open $partial w]
  puts $file [join $lines "\n"]
  close $file
  file rename -force $partial $summary_file
}
