# Bank placement of the L2

# The banks stand in two rows with a channel between them for the L2's own
# queues and crossbar: bank 2c below the channel and bank 2c+1 above it, in
# column c, because the response crossbar joins the banks in pairs of
# neighbouring numbers first. Each bank takes its request and response pins
# on the edge that faces the channel and its memory pins on the edge that
# faces the die edge (syn/layout_bank_pins.tcl). The banks are placed
# unflipped and fixed, on the grid of syn/layout_blocks.tcl.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set step_x [expr {round(1.728 * $dbu)}]
set step_y [expr {round(8.64 * $dbu)}]

# Keep the rows in the gaps at least 14 um long, or they get no tap cells
set edge_x [expr {round(16.0 * $dbu)}]
set gap_x [expr {round(20.0 * $dbu)}]
set edge_y [expr {round(16.0 * $dbu)}]
set channel_min [expr {round(60.0 * $dbu)}]

# Collect the banks by number
set banks {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {$master in $::env(LAYOUT_BLOCKS) && [regexp {_(\d+)$} $master -> number]} {
    dict set banks $number $inst
  }
}
if {[dict size $banks] == 0} {
  error "no L2 bank among the blocks $::env(LAYOUT_BLOCKS)"
}

# Size the columns and rows by the largest bank
set width 0
set height 0
dict for {number inst} $banks {
  set width [expr {max($width, [[$inst getMaster] getWidth])}]
  set height [expr {max($height, [[$inst getMaster] getHeight])}]
}
set columns [expr {([dict size $banks] + 1) / 2}]
set bottom_y [expr {(([$core yMin] + $edge_y + $step_y - 1) / $step_y) * $step_y}]
set top_y [expr {(([$core yMax] - $edge_y - $height) / $step_y) * $step_y}]
set channel [expr {$top_y - $bottom_y - $height}]
if {$channel < $channel_min} {
  error [format "L2 channel of %.1f um between the bank rows, less than %.1f um" \
    [expr {double($channel) / $dbu}] [expr {double($channel_min) / $dbu}]]
}

# Place each bank in its column and row
dict for {number inst} $banks {
  set column [expr {$number / 2}]
  set x [expr {[$core xMin] + $edge_x + $column * ($width + $gap_x)}]
  set place_x [expr {(($x + $step_x - 1) / $step_x) * $step_x}]
  set place_y [expr {$number % 2 ? $top_y : $bottom_y}]
  if {$place_x + [[$inst getMaster] getWidth] > [$core xMax] - $edge_x} {
    error "bank [$inst getName] in column $column passes the right edge of the core"
  }
  $inst setOrient R0
  $inst setLocation $place_x $place_y
  $inst setPlacementStatus FIRM
  puts [format "bank %s placed at %.3f %.3f um" [$inst getName] \
    [expr {double($place_x) / $dbu}] [expr {double($place_y) / $dbu}]]
}
puts [format "L2 channel of %.1f um between the bank rows" [expr {double($channel) / $dbu}]]
