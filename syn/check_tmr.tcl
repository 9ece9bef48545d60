# Triplicated register check

proc say {text} {
  puts "\[tmr\] $::env(CHECK_TOP): $text"
}

# Read the netlist
foreach library $::env(CHECK_LIBS) {
  read_liberty $library
}
read_verilog $::env(CHECK_NETLIST)
link_design $::env(CHECK_TOP)

# Read the bits that the source triplicates, as owner, copy and bit
set expected_file [open $::env(CHECK_EXPECTED)]
set expected_count 0
foreach line [split [read $expected_file] "\n"] {
  if {[llength $line] != 3} {
    continue
  }
  lassign $line owner copy bit
  set expected($owner,$copy,$bit) 1
  set owners($owner) 1
  incr expected_count
}
close $expected_file

# Find the flip-flop of each copy bit in the netlist by its name
set faults 0
set flops 0
foreach cell [get_cells -hierarchical *value_q*] {
  set name [string map {"\\" ""} [get_full_name $cell]]
  if {![regexp {^(.*)u_copy_([abc])[./]value_q\[([0-9]+)\]} $name match owner copy bit]} {
    continue
  }
  # Pass over cells that layout named after a copy, such as its tie cells
  if {![string match DFF* [get_property $cell ref_name]]} {
    continue
  }
  if {![info exists expected($owner,$copy,$bit)]} {
    say "$name is not a triplicated bit of the source"
    incr faults
    continue
  }
  set found($owner,$copy,$bit) $name
  incr flops
}

# Every source bit needs its own flip-flop in each of the three copies
foreach key [array names expected] {
  if {![info exists found($key)]} {
    lassign [split $key ,] owner copy bit
    say "missing: ${owner}u_copy_$copy/value_q\[$bit\]"
    incr faults
  }
}

# Every register that the design must triplicate, listed by top in tmr_required.txt
set required 0
set required_file [open [file join [file dirname [info script]] tmr_required.txt]]
foreach line [split [read $required_file] "\n"] {
  if {[string match "#*" $line] || [llength $line] != 2 || [lindex $line 0] ne $::env(CHECK_TOP)} {
    continue
  }
  set wanted [lindex $line 1]
  incr required
  set present 0
  foreach owner [array names owners] {
    if {[string trimright [string map {/ .} $owner] .] eq $wanted} {
      set present 1
    }
  }
  if {!$present} {
    say "required: $wanted is not triplicated in the source"
    incr faults
  }
}
close $required_file

set registers [array size owners]
say "$registers jr_tmr_reg instances, $required of them required, $expected_count copy bits in the source, $flops of them found as flip-flops"
if {$faults > 0 || $expected_count == 0} {
  say "FAIL: $faults faults"
  exit 1
}
say "pass: all three copies of every bit are separate flip-flops"
exit 0
