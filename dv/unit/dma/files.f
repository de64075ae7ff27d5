+incdir+rtl/pkg
rtl/pkg/txd_pkg.sv
rtl/dma/txd_dma_pkg.sv
rtl/lib/txd_fifo.sv
rtl/lib/txd_pipe_reg.sv
rtl/lib/txd_ram_1r1w.sv
rtl/ingress/txd_ingress_queue.sv
rtl/dma/txd_dma_fetch.sv
rtl/dma/txd_dma_read.sv
rtl/dma/txd_dma_play.sv
rtl/dma/txd_dma.sv
dv/unit/dma/tb_dma.sv
