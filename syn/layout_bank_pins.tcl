# Pin sides of an L2 bank

# The memory read port, the statistics and the parity reports go straight to
# ports of the L2, so they take the outer edge, next to the die edge of the
# L2. Every other pin takes the inner edge, which faces the L2's queues and
# crossbar. No pin goes on the sides, which face the neighbouring banks.
set outer_edge $::env(LAYOUT_BANK_OUTER_EDGE)
set inner_edge [expr {$outer_edge eq "top" ? "bottom" : "top"}]
set outer_patterns {i_mem_rd_* o_mem_rd* o_stat_* o_par_tag_report* o_par_data_report*}

# Sort the pins by side
set outer_pins {}
set inner_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  set outer 0
  foreach pattern $outer_patterns {
    if {[string match $pattern $name]} {
      set outer 1
      break
    }
  }
  if {$outer} {
    lappend outer_pins $name
  } else {
    lappend inner_pins $name
  }
}

# Restrict each group to its edge
puts "bank pins: [llength $outer_pins] on the $outer_edge edge, [llength $inner_pins] on the $inner_edge edge"
set_io_pin_constraint -pin_names $outer_pins -region $outer_edge:*
set_io_pin_constraint -pin_names $inner_pins -region $inner_edge:*
