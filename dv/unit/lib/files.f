rtl/lib/txd_fifo.sv
rtl/lib/txd_pipe_reg.sv
rtl/lib/txd_rr_arb.sv
rtl/lib/txd_ram_1rw.sv
rtl/lib/txd_ram_1r1w.sv
dv/unit/lib/lib_fifo_bench.sv
dv/unit/lib/lib_arb_bench.sv
dv/unit/lib/lib_ram_bench.sv
dv/unit/lib/tb_lib.sv
