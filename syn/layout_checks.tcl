# Layout checks by corner

set checks_path $::env(REPORTS_DIR)/6_layout_checks.rpt
set checks [open $checks_path w]

# Give the worst and total slack of each corner
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    set worst [worst_slack -corner $corner -$min_max]
    set total [total_negative_slack -corner $corner -$min_max]
    puts $checks [format "slack %s %s worst %.2f total %.2f" $corner $min_max $worst $total]
  }
}

# Give the area of the cells and macros and the core utilization
set block [ord::get_db_block]
set cell_area 0.0
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area [expr {$cell_area / $dbu / $dbu}]
puts $checks [format "area cells %d macros %d instances %.1f core %.1f utilization %.1f" \
  $cells $macros $cell_area $core_area [expr {100.0 * $cell_area / $core_area}]]

# Count the signal nets of two pins or more that have no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $checks "nets $nets unrouted $unrouted"
close $checks
puts "layout checks in $checks_path"
