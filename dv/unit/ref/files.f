+incdir+rtl/pkg
rtl/pkg/txd_pkg.sv
rtl/pkg/txd_regs_pkg.sv
dv/top/txd_ref_pkg.sv
dv/unit/ref/tb_ref.sv
