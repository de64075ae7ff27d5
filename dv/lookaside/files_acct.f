-f dv/lookaside/files.f
dv/top/txd_acct_lane_mon.sv
dv/top/txd_acct_xpipe_mon.sv
dv/top/txd_acct_mshr_mon.sv
dv/top/txd_acct_l2_mon.sv
dv/top/txd_acct_page_mon.sv
dv/top/txd_acct_create_mon.sv
