# Hold repair of the L2 after its clock tree

# Every bit of the eight read responses goes from its port straight to a
# bank, whose clock pin the tree reaches some 400 ps after the port. Each of
# these 4,168 inputs needs a chain of hold buffers that long, more than the
# default cap of the repair (a fifth of the cells) allows, so the repair is
# run again with a higher cap before the cells are legalized.
puts "L2 hold repair with up to $::env(LAYOUT_HOLD_BUFFER_PERCENT)% of the cells as buffers"
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(LAYOUT_HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
