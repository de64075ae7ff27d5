# Exceptions that hold only before placement

# The synchronous reset reaches every control flop through one net that is
# not buffered before placement, so its delay there means nothing. Its paths
# are cut here and timed after placement, once the reset tree is built.
set_false_path -from [get_ports i_rst_n]
