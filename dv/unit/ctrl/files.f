+define+TXD_NUM_CLUSTERS=4
+define+TXD_L2_BANK_KIB=4
+incdir+rtl/pkg
rtl/pkg/txd_pkg.sv
rtl/pkg/txd_regs_pkg.sv
rtl/ctrl/txd_ctrl_pkg.sv
rtl/lib/txd_fifo.sv
rtl/lib/txd_rr_arb.sv
rtl/l2/txd_l2_credits.sv
rtl/l2/txd_l2_req_port.sv
rtl/ctrl/txd_commit_seq.sv
rtl/ctrl/txd_reload_queue.sv
rtl/ctrl/txd_parity_log.sv
rtl/ctrl/txd_counters.sv
rtl/ctrl/txd_ctrl_axil.sv
rtl/ctrl/txd_ctrl_slot_regs.sv
rtl/ctrl/txd_ctrl_regs.sv
rtl/ctrl/txd_version_mgr.sv
rtl/ctrl/txd_ctrl.sv
dv/unit/ctrl/tb_ctrl.sv
