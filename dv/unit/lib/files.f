rtl/lib/txd_fifo.sv
rtl/lib/txd_pipe_reg.sv
rtl/lib/txd_rr_arb.sv
rtl/lib/txd_macro_model.sv
rtl/lib/macros/fakeram7_2048x39.sv
rtl/lib/macros/fakeram7_256x256.sv
rtl/lib/macros/fakeram7_256x32.sv
rtl/lib/macros/fakeram7_64x25.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeram_32x46.sv
rtl/lib/macros/fakeram_512x8.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/txd_ram_1rw.sv
rtl/lib/txd_ram_1r1w.sv
dv/unit/lib/lib_fifo_bench.sv
dv/unit/lib/lib_arb_bench.sv
dv/unit/lib/lib_ram_bench.sv
dv/unit/lib/tb_lib.sv
