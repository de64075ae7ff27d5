-f rtl/txd_inline.f
+incdir+dv/top
dv/top/txd_ref_pkg.sv
dv/top/txd_tb_if.sv
dv/top/txd_tb_pkg.sv
dv/top/tb_top.sv
dv/top/txd_ready_wait_mon.sv
dv/top/txd_acct_lane_mon.sv
dv/top/txd_acct_xpipe_mon.sv
dv/top/txd_acct_mshr_mon.sv
dv/top/txd_acct_l2_mon.sv
dv/top/txd_acct_page_mon.sv
dv/top/txd_acct_create_mon.sv
dv/top/txd_issue_mon.sv
