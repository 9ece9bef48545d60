# Timing of the assembled slice

source [file join [file dirname [info script]] corner_slack.tcl]

# Instances of the slice top that are laid out as blocks
set slice_blocks {
  u_bx_timer            jr_bx_timer
  u_cmd                 jr_cmd
  u_cfg                 jr_cfg
  u_cal                 jr_cal
  u_trig                jr_trig
  gen_col[0].u_core_col jr_core_col
  gen_col[1].u_core_col jr_core_col
  u_evb                 jr_evb
  u_out                 jr_out
  u_mon                 jr_mon
}

# Paths between blocks that are reported by name, each by the block pins that it passes
set named_paths {
  service_ready {u_out/out_cfg_svc_ready_o}
  matrix_reset  {gen_col*/rst_bx_ni}
  cfg_bx_clear  {u_cfg/rst_periph_bx_ni}
}

set reports $::env(REPORTS_DIR)
set corners $::env(CORNERS)
file mkdir $reports [file join $reports cross] [file join $reports named]

proc say {text} {
  puts "\[slice\] $text"
  flush stdout
}

# Read the cells, block views and macros of each corner
define_corners {*}$corners
foreach corner $corners {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}

# Link the routed netlist of every block under the slice top
array set layout $::env(SLICE_LAYOUTS)
read_verilog $::env(SLICE_TOP_NETLIST)
foreach block [lsort -unique [dict values $slice_blocks]] {
  if {![info exists layout($block)]} {
    error "time_slice: no layout given for $block"
  }
  read_verilog [file join $layout($block) 6_final.v]
}
if {![link_design -no_black_boxes jr_top]} {
  error "time_slice: the slice top does not link with the routed blocks"
}
dict for {instance block} $slice_blocks {
  set cell [get_cells -quiet $instance]
  if {[llength $cell] != 1 || [get_property $cell ref_name] ne $block} {
    error "time_slice: $instance is not an instance of $block"
  }
}
set leaf_cells [llength [get_cells -hierarchical -filter {is_hierarchical == 0} *]]
say "linked [dict size $slice_blocks] blocks, $leaf_cells cells and macros in all"

# Take the block clock trees as routed
read_sdc $::env(SLICE_SDC)
set_propagated_clock [all_clocks]

# Refuse a constraint file whose multicycle registers of jr_cfg match nothing here
foreach list {bc_stable_registers tail_capture_registers} {
  if {![info exists $list] || [llength [set $list]] == 0} {
    error "time_slice: the constraints find no register for $list"
  }
  say "[llength [set $list]] registers in $list"
}

# Read the extracted parasitics of every block
dict for {instance block} $slice_blocks {
  read_spef -path $instance [file join $layout($block) 6_final.spef]
}

# A driver inside a block may lack parasitics only where its net leaves the block or has no
# load. Any other shows a parasitics file that does not match its netlist.
set annotation [file join $reports parasitic_annotation.txt]
report_parasitic_annotation -report_unannotated > $annotation
set file [open $annotation]
set unannotated [lrange [split [string trim [read $file]] "\n"] 1 end]
close $file
set port_drivers 0
foreach name $unannotated {
  set name [string trim $name]
  set pin [get_pins -quiet $name]
  if {[llength $pin] != 1} {
    continue
  }
  set owner ""
  dict for {instance block} $slice_blocks {
    if {[string first "$instance/" [get_full_name $pin]] == 0} {
      set owner $instance
    }
  }
  if {$owner eq ""} {
    continue
  }
  if {[llength [get_pins -of_objects [get_nets -of_objects $pin]]] > 1} {
    error "time_slice: [get_full_name $pin] drives loads in $owner but has no parasitics"
  }
  incr port_drivers
}
say "[llength $unannotated] drivers without parasitics, $port_drivers of them at block pins or unloaded"

# Every path, by corner, check and path group
foreach corner $corners {
  foreach delay {max min} {
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 -format end \
      -no_line_splits > [file join $reports paths_${corner}_$delay.txt]
  }
}
write_corner_slack $reports $corners [file join $reports corner_slack.txt]
say "slack over every path in [file join $reports corner_slack.txt]"

# Paths that pass a pin of a block, with the ten worst of each group in full
set block_pins [get_pins -of_objects [get_cells [dict keys $slice_blocks]]]
foreach corner $corners {
  foreach delay {max min} {
    report_checks -through $block_pins -scenes $corner -path_delay $delay -group_path_count 10 \
      -format end -no_line_splits > [file join $reports cross paths_${corner}_$delay.txt]
    report_checks -through $block_pins -scenes $corner -path_delay $delay -group_path_count 10 \
      -format full_clock_expanded -fields {capacitance slew fanout} -no_line_splits \
      > [file join $reports cross full_${corner}_$delay.txt]
  }
}
write_corner_slack [file join $reports cross] $corners [file join $reports cross corner_slack.txt]
say "slack over paths between blocks in [file join $reports cross corner_slack.txt]"

# Named paths, the worst of each in full
set named_summary [open [file join $reports named_slack.txt] w]
dict for {name pattern} $named_paths {
  set pins [get_pins -quiet $pattern]
  if {[llength $pins] == 0} {
    error "time_slice: no pin $pattern for the $name paths"
  }
  foreach corner $corners {
    foreach delay {max min} {
      set ends [find_timing_paths -through $pins -scenes $corner -path_delay $delay \
        -sort_by_slack]
      if {[llength $ends] == 0} {
        error "time_slice: no timed $name path at $corner $delay"
      }
      set slack [get_property [lindex $ends 0] slack]
      puts $named_summary "$name $corner $delay [format %.2f $slack]"
      say "$name $corner $delay: worst slack [format %.2f $slack] ps"
      report_checks -through $pins -scenes $corner -path_delay $delay -format full_clock_expanded \
        -fields {capacitance slew fanout} -no_line_splits \
        > [file join $reports named ${name}_${corner}_$delay.txt]
    }
  }
}
close $named_summary

# Clock skew between the block trees
report_clock_skew -setup > [file join $reports clock_skew.txt]
report_clock_skew -hold >> [file join $reports clock_skew.txt]
report_clock_latency >> [file join $reports clock_skew.txt]

set file [open [file join $reports cells.txt] w]
puts $file "cells $leaf_cells"
close $file
say "done"
