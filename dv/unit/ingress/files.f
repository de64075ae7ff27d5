+define+TXD_NUM_PAGES=64
-Irtl/pkg
rtl/pkg/txd_pkg.sv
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
rtl/ingress/txd_ingress_queue.sv
rtl/ingress/txd_ingress_seg.sv
rtl/ingress/txd_ingress_pft_sets.sv
rtl/ingress/txd_ingress_pft.sv
rtl/ingress/txd_ingress.sv
rtl/ingress/txd_payload_buf.sv
rtl/ingress/txd_page_walk.sv
rtl/ingress/txd_page_free.sv
dv/unit/ingress/tb_ingress.sv
dv/unit/ingress/tb_payload_buf.sv
dv/unit/ingress/tb_page_free.sv
