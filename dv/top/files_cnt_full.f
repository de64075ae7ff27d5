-f rtl/txd_inline.f
+incdir+dv/top
dv/top/txd_ref_pkg.sv
dv/top/txd_tb_if.sv
dv/top/txd_tb_pkg.sv
dv/top/tb_top.sv
dv/top/txd_cnt_cluster_mon.sv
dv/top/txd_cnt_xpipe_mon.sv
dv/top/txd_cnt_l2_mon.sv
dv/top/txd_cnt_axi_mon.sv
