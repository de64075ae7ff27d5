-f rtl/txd_core.f
rtl/dma/txd_dma_pkg.sv
rtl/dma/txd_dma_fetch.sv
rtl/dma/txd_dma_read.sv
rtl/dma/txd_dma_play.sv
rtl/dma/txd_dma_regs.sv
rtl/dma/txd_dma.sv
rtl/egress/txd_egress_lookaside.sv
rtl/top/txd_lookaside_top.sv
