# Block placement

# The macro placer may flip a block, and a flipped block cannot have its pins
# on M4 and M6 on their tracks at once, because the two pitches do not divide
# each other. So the blocks are placed unflipped here, in rows from the lower
# left corner of the core, and fixed. The grid is a common multiple of the
# pin tracks, the site width and the row height.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set step_x [expr {round(1.728 * $dbu)}]
set step_y [expr {round(8.64 * $dbu)}]
set gap [expr {round(10.0 * $dbu)}]

# Collect the blocks, largest first
set blocks {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $::env(LAYOUT_BLOCKS)} {
    lappend blocks [list [expr {double([$master getWidth]) * [$master getHeight]}] $inst]
  }
}

# Place them in rows
set x [$core xMin]
set y [$core yMin]
set row_height 0
foreach entry [lsort -decreasing -real -index 0 $blocks] {
  set inst [lindex $entry 1]
  set width [[$inst getMaster] getWidth]
  set height [[$inst getMaster] getHeight]
  if {$x + $width > [$core xMax]} {
    set x [$core xMin]
    set y [expr {$y + $row_height + $gap}]
    set row_height 0
  }
  set place_x [expr {(($x + $step_x - 1) / $step_x) * $step_x}]
  set place_y [expr {(($y + $step_y - 1) / $step_y) * $step_y}]
  $inst setOrient R0
  $inst setLocation $place_x $place_y
  $inst setPlacementStatus FIRM
  puts [format "block %s placed at %.3f %.3f um" [$inst getName] \
    [expr {double($place_x) / $dbu}] [expr {double($place_y) / $dbu}]]
  set x [expr {$place_x + $width + $gap}]
  set row_height [expr {max($row_height, $place_y + $height - $y)}]
}
