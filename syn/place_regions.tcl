# Region macros of the core column

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Find each region by its row and column
set regions {}
set rows 0
set cols 0
set width 0
set height 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [string map {"\\" ""} [$inst getName]]
  if {![regexp {g_row\[([0-9]+)\]\.g_col\[([0-9]+)\]\.u_region$} $name match row col]} {
    error "place_regions: macro [$inst getName] is not a region"
  }
  lappend regions [list $inst $row $col]
  set rows [expr {max($rows, $row + 1)}]
  set cols [expr {max($cols, $col + 1)}]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
}
if {[llength $regions] != $rows * $cols} {
  error "place_regions: [llength $regions] regions do not fill $rows rows of $cols"
}

# Spread the grid evenly over the core, region row 0 at the bottom as in the column
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
set gap_x [expr {($core_width - $cols * $width) / ($cols + 1)}]
set gap_y [expr {($core_height - $rows * $height) / ($rows + 1)}]
if {$gap_x < 4 || $gap_y < 4} {
  error "place_regions: core of $core_width x $core_height um leaves too little room between regions"
}
puts [format {[place] %d x %d regions of %.2f x %.2f um, channels %.2f um wide and %.2f um high} \
  $cols $rows $width $height $gap_x $gap_y]

foreach region $regions {
  lassign $region inst row col
  set x [expr {$core_x + $gap_x + $col * ($width + $gap_x)}]
  set y [expr {$core_y + $gap_y + $row * ($height + $gap_y)}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
