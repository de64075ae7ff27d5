-f syn/layout.f
+incdir+dv/top
dv/top/txd_ref_pkg.sv
dv/top/txd_tb_if.sv
dv/top/txd_tb_pkg.sv
dv/top/tb_top.sv
dv/gate/txd_gate_known.sv
