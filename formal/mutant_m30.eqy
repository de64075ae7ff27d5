# M30 against the AXI master
[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg --top txd_axi_master gold/pkg/txd_pkg.sv gold/rtl/pkg/txd_regs_pkg.sv gold/rtl/lib/txd_pipe_reg.sv gold/rtl/lib/txd_rr_arb.sv gold/rtl/l2/txd_axi_master.sv
prep -top txd_axi_master
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg --top txd_axi_master gate/pkg/txd_pkg.sv gate/rtl/pkg/txd_regs_pkg.sv gate/rtl/lib/txd_pipe_reg.sv gate/rtl/lib/txd_rr_arb.sv gate/rtl/l2/txd_axi_master.sv
prep -top txd_axi_master
flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 5
