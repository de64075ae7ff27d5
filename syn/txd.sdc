# Texoma-DFA timing constraints

# Times are in picoseconds, the unit of the ASAP7 cell libraries
set clock_period 2500.0
set clock_port i_clk

# Port delays, as shares of the period: the neighbours launch and capture
# on flops of the same clock
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 50.0
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -50.0

# Clock
create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Inputs, the reset among them
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -max $input_delay_max -clock core_clk $data_inputs
set_input_delay -min $input_delay_min -clock core_clk $data_inputs

# Outputs
set_output_delay -max $output_delay_max -clock core_clk [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk [all_outputs]
