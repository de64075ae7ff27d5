-f dv/top/files.f
dv/top/txd_cnt_cluster_mon.sv
dv/top/txd_cnt_xpipe_mon.sv
dv/top/txd_cnt_l2_mon.sv
dv/top/txd_cnt_axi_mon.sv
