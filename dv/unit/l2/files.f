+define+TXD_NUM_CLUSTERS=1
+define+TXD_L2_BANK_KIB=4
+incdir+rtl/pkg
rtl/pkg/txd_pkg.sv
rtl/lib/txd_fifo.sv
rtl/lib/txd_pipe_reg.sv
rtl/lib/txd_rr_arb.sv
rtl/lib/txd_ram_1rw.sv
rtl/lib/txd_ram_1r1w.sv
rtl/l2/txd_l2_bank.sv
rtl/l2/txd_l2.sv
dv/unit/l2/tb_l2.sv
