+define+TXD_CTX_ENTRIES=64
+define+TXD_NUM_CLUSTERS=2
+define+TXD_NUM_LANES=4
-Irtl/pkg
rtl/pkg/txd_pkg.sv
rtl/lib/txd_fifo.sv
rtl/lib/txd_ram_1r1w.sv
rtl/lib/txd_rr_arb.sv
rtl/fcm/txd_fcm_pkg.sv
rtl/fcm/txd_ctx_sweep_ram.sv
rtl/fcm/txd_ctx_pins.sv
rtl/fcm/txd_ctx_lookup.sv
rtl/fcm/txd_ctx_writer.sv
rtl/fcm/txd_ctx_cache.sv
rtl/fcm/txd_fcm_start.sv
rtl/fcm/txd_fcm_finish.sv
rtl/fcm/txd_fcm.sv
dv/unit/fcm_ctx/tb_fcm_ctx.sv
