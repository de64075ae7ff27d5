# Pin side of the operand collector

# Every signal pin goes to the right side
set signal_ports {}
foreach term [[ord::get_db_block] getBTerms] {
  if {[$term getSigType] ni {POWER GROUND}} {
    lappend signal_ports [get_ports [$term getName]]
  }
}
set_io_pin_constraint -pin_names $signal_ports -region right:*
