# Recovery of named clear pins on a written netlist

array set option {
  macro_libs {}
  ideal {}
  from {}
}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "reset_timing.tcl: '$word' is not key=value"
  }
  set option([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach key {netlist top sdc libs cells out} {
  if {![info exists option($key)]} {
    error "reset_timing.tcl: $key= is missing"
  }
}
set top $option(top)

proc say {text} {
  puts "\[reset\] $::top: $text"
  flush stdout
}

# Read the netlist as written, macro models last
foreach library [concat $option(libs) $option(macro_libs)] {
  read_liberty $library
}
read_verilog $option(netlist)
link_design -as_written $top

# Read the constraints alone, without the false path that synthesis puts on every clear pin
read_sdc $option(sdc)

# Take the nets that synthesis leaves unbuffered as ideal, as it does itself
set ideal_nets [get_nets -quiet $option(ideal)]
if {[llength $ideal_nets] > 0} {
  set_ideal_network $ideal_nets
}
say "ideal nets: [llength $ideal_nets] of {$option(ideal)}"

# Gather the clear pins of the named registers
foreach pin [all_registers -async_pins] {
  set clear_pin([get_full_name $pin]) 1
}
set pins {}
set cell_count 0
foreach pattern $option(cells) {
  set cells [get_cells -quiet -hierarchical $pattern]
  if {[llength $cells] == 0} {
    say "FAIL: no register matches $pattern"
    exit 1
  }
  incr cell_count [llength $cells]
  set found 0
  foreach pin [get_pins -of_objects $cells] {
    if {[info exists clear_pin([get_full_name $pin])]} {
      lappend pins $pin
      incr found
    }
  }
  say "[llength $cells] registers with $found set and clear pins match $pattern"
}

# Report every pin, the worst path first
report_checks -to $pins -path_count [llength $pins] -format end > $option(out)
report_checks -to $pins > $option(out).worst

# Fail on a register with no timed clear, or on a negative slack
set file [open $option(out)]
set text [read $file]
close $file
set worst ""
set strays 0
foreach {match cell slack start} [regexp -all -inline {Endpoint (\S+)/[^/ ]+, slack (-?[0-9.]+), from (\S+)} $text] {
  set timed($cell) 1
  set starts($start) 1
  if {$option(from) ne "" && ![string match $option(from) $start]} {
    incr strays
  }
  if {$worst eq "" || $slack < $worst} {
    set worst $slack
  }
}
set timed_count [array size timed]
if {$timed_count < $cell_count} {
  say "FAIL: [expr {$cell_count - $timed_count}] of $cell_count registers have no timed clear, see $option(out)"
  exit 1
}
say "clears start at [lsort [array names starts]]"
if {$strays > 0} {
  say "FAIL: $strays clears start elsewhere than $option(from)"
  exit 1
}
say "worst recovery slack [format %.0f $worst] ps over $cell_count registers, paths in $option(out)"
if {$worst < 0} {
  say "FAIL: recovery missed"
  exit 1
}
