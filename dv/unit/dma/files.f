+define+TXD_NUM_CLUSTERS=1
-f rtl/txd_lookaside.f
+incdir+dv/top
dv/top/txd_ref_pkg.sv
dv/top/txd_tb_if.sv
dv/top/txd_tb_pkg.sv
dv/unit/dma/tb_dma.sv
dv/unit/dma/tb_dma_top.sv
