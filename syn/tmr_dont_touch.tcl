# Hold triplicated copies as synthesized

# Keep the repair steps off every copy flip-flop, so that none is resized or removed
set copy_cells {}
foreach cell [get_cells -hierarchical *value_q*] {
  if {[regexp {u_copy_[abc][./]value_q\[[0-9]+\]} [get_full_name $cell]]
      && [string match DFF* [get_property $cell ref_name]]} {
    lappend copy_cells $cell
  }
}
if {[llength $copy_cells] > 0} {
  set_dont_touch $copy_cells
}
puts "\[tmr\] [llength $copy_cells] copy flip-flops held"
