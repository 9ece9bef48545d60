# Block synthesis with gatesyn

array set option {
  params {}
  macro_libs {}
  blackboxes {}
  stages {}
  threads 4
  port_buffers 1
}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: '$word' is not key=value"
  }
  set option([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach key {top out sdc list libs} {
  if {![info exists option($key)]} {
    error "synth.tcl: $key= is missing"
  }
}
set top $option(top)
set out $option(out)
file mkdir $out

proc say {text} {
  puts "\[synth\] $::top: $text"
  flush stdout
}

# Read the cells, macro models last
foreach library [concat $option(libs) $option(macro_libs)] {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $option(threads)

# Store each register as written, so that equivalence can pair them
set_design_rules -same_polarity

# Keep the three copies of a triplicated register in modules of their own
set_keep_hierarchy jr_tmr_copy*

# Read the design from its file list
set sources {}
set list_file [open $option(list)]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

set read_words [list -top $top -define JR_SYNTH_ASAP7]
foreach parameter $option(params) {
  lappend read_words -parameter $parameter
}
foreach module $option(blackboxes) {
  lappend read_words -blackbox $module
}
if {[llength $option(blackboxes)] > 0} {
  lappend read_words -boxes_by_parameters
}
read_rtl {*}$read_words {*}$sources
say "read [llength $sources] files, parameters {$option(params)}, black boxes {$option(blackboxes)}"

read_sdc $option(sdc)

# Time reset pins in layout only, once their nets are buffered
set_false_path -to [all_registers -async_pins]
set block_reset_pins [get_pins -quiet -hierarchical */rst*_ni]
if {[llength $block_reset_pins] > 0} {
  set_false_path -to $block_reset_pins
}

# Take reset nets as ideal until layout buffers them
set reset_nets [concat [get_ports -quiet rst*_ni] [get_nets -quiet {rst_bx_n rst_480_n}]]
if {[llength $reset_nets] > 0} {
  set_ideal_network $reset_nets
}

# Buffer nets to 16 or more register and block pins here, so that an abstract sees one buffer per pin
set estimate_words [list -figures {pin_trees 16}]
if {!$option(port_buffers)} {
  lappend estimate_words -no_port_buffers
}
set_layout_estimate {*}$estimate_words

# Build
set start [clock seconds]
if {$option(stages) ne ""} {
  synthesize -stages $option(stages)
} else {
  synthesize
}
say "built in [expr {[clock seconds] - $start}] s"

# Write the netlist and the reports
write_netlist $out/net.v
write_register_record -declared $out/registers.tsv
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate > $out/estimate.txt

proc worst_of {report} {
  set file [open $report]
  set text [read $file]
  close $file
  set worst ""
  foreach {match slack} [regexp -all -inline {slack (-?[0-9.]+)} $text] {
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return none
  }
  return [format %.0f $worst]
}

# Take the worst setup slack by capturing clock, then that of the ports
set summary [open $out/summary.txt w]
set results [open $out/results.txt]
foreach line [split [read $results] "\n"] {
  if {[regexp {^(cells|registers|area) +(\S+)} $line match key value]} {
    puts $summary "$key $value"
  }
}
close $results
foreach clock [all_clocks] {
  set name [get_name $clock]
  set pins [all_registers -clock $clock -data_pins]
  if {[llength $pins] == 0} {
    puts $summary "slack_$name none"
    continue
  }
  report_checks -to $pins -path_count 20 -format end > $out/paths_$name.txt
  report_checks -to $pins > $out/worst_$name.txt
  set worst [worst_of $out/paths_$name.txt]
  puts $summary "slack_$name $worst"
  say "worst setup slack to $name registers: $worst ps"
}
report_checks -to [all_outputs] -path_count 20 -format end > $out/paths_outputs.txt
report_checks -from [all_inputs] -path_count 20 -format end > $out/paths_inputs.txt
set ports_worst [worst_of $out/paths_outputs.txt]
set inputs_worst [worst_of $out/paths_inputs.txt]
if {$ports_worst eq "none" || ($inputs_worst ne "none" && $inputs_worst < $ports_worst)} {
  set ports_worst $inputs_worst
}
puts $summary "slack_ports $ports_worst"
say "worst setup slack on port paths: $ports_worst ps"

# List the triplicated register bits of the source and their fate
set record [open $out/registers.tsv]
set expected [open $out/tmr_expected.txt w]
set lost 0
set bits 0
foreach line [split [read $record] "\n"] {
  set fields [split $line "\t"]
  if {[llength $fields] < 2} {
    continue
  }
  set source [lindex $fields 0]
  if {![regexp {^(.*)u_copy_([abc])[./]value_q(?:\[([0-9]+)\])?$} $source match owner copy bit]} {
    continue
  }
  # A copy of one bit has no index
  if {$bit eq ""} {
    set bit 0
  }
  incr bits
  puts $expected "$owner $copy $bit"
  if {[lindex $fields 1] ne "kept"} {
    incr lost
    say "triplicated bit $source was [lindex $fields 1]: [lindex $fields end]"
  }
}
close $record
close $expected
puts $summary "tmr_bits $bits"
close $summary

if {$lost > 0} {
  say "FAIL: $lost of $bits triplicated register bits did not survive"
  exit 1
}
say "$bits triplicated register bits kept, netlist in $out/net.v"
