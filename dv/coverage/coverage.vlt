`verilator_config

// Count the RTL only; testbench code is not part of the figure
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/lookaside/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*formal/*"
