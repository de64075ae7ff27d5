+define+TXD_CTX_ENTRIES=64
+define+TXD_NUM_CLUSTERS=2
+define+TXD_NUM_LANES=4
-Irtl/pkg
rtl/pkg/txd_pkg.sv
rtl/lib/txd_fifo.sv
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
rtl/lib/txd_ram_1r1w.sv
rtl/lib/txd_rr_arb.sv
rtl/fcm/txd_fcm_pkg.sv
rtl/fcm/txd_ctx_sweep_ram.sv
rtl/fcm/txd_ctx_pins.sv
rtl/fcm/txd_ctx_lookup.sv
rtl/fcm/txd_ctx_writer.sv
rtl/fcm/txd_ctx_cache.sv
rtl/fcm/txd_fcm_create.sv
rtl/fcm/txd_fcm_start.sv
rtl/fcm/txd_fcm_finish.sv
rtl/fcm/txd_fcm.sv
dv/unit/fcm_ctx/tb_fcm_ctx.sv
