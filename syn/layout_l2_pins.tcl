# Pin sides of the L2

# Sizes of the bank grid of syn/layout_l2_banks.tcl, from the floorplan
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_width [expr {double([$die dx]) / $dbu}]
set column_width [expr {$die_width / 4.0}]

# Put each bank's request credits on the die edge beside that bank, because
# they leave the bank's ready output through one gate and have little of the
# period left. Bank b stands in column b/2, below the channel if b is even.
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {![regexp {^o_req_credit\[(\d+)\]$} $name -> bit]} {
    continue
  }
  set bank [expr {$bit % 8}]
  set column [expr {$bank / 2}]
  set edge [expr {$bank % 2 ? "top" : "bottom"}]
  set begin [expr {$column * $column_width + 10.0}]
  set end [expr {($column + 1) * $column_width - 10.0}]
  set_io_pin_constraint -pin_names [list $name] -region [format "%s:%.1f-%.1f" $edge $begin $end]
}

# Put the clock, the reset and the signals that every bank shares in the
# middle of the die edges, halfway to the outer banks
set middle_begin [expr {$die_width / 2.0 - 40.0}]
set middle_end [expr {$die_width / 2.0 + 40.0}]
set shared_inputs {i_clk i_rst_n i_sweep i_sweep_slot i_par_inject*}
set shared_outputs {o_par_injected o_sweep_done o_init_done}
set_io_pin_constraint -pin_names $shared_inputs -region [format "bottom:%.1f-%.1f" $middle_begin $middle_end]
set_io_pin_constraint -pin_names $shared_outputs -region [format "top:%.1f-%.1f" $middle_begin $middle_end]
puts "L2 pins: request credits beside their banks, shared pins between [format %.1f $middle_begin] and [format %.1f $middle_end] um"
