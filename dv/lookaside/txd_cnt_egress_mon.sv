// Record write monitor of the lookaside egress

module txd_cnt_egress_mon (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_in_valid,
    input logic o_in_ready,
    input logic o_cq_full,
    input logic o_m_dma_awvalid,
    input logic i_m_dma_awready,
    input logic o_m_dma_wvalid,
    input logic i_m_dma_wready
);

  // Records taken from the match unit whose write has not yet started
  longint unsigned held;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      held = 0;
    end else begin
      txd_tb_pkg::txd_cnt_probe::egress_cycle(i_in_valid || held > 0, o_cq_full,
                                              o_m_dma_awvalid && !i_m_dma_awready,
                                              o_m_dma_wvalid && !i_m_dma_wready);
      if (i_in_valid && o_in_ready) held++;
      if (o_m_dma_awvalid && i_m_dma_awready) begin
        if (held == 0) txd_tb_pkg::tb_error($sformatf("%m: record write started with no record taken"));
        else held--;
      end
    end
  end

endmodule

bind txd_egress_lookaside txd_cnt_egress_mon u_cnt_egress_mon (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_in_valid     (i_in_valid),
    .o_in_ready     (o_in_ready),
    .o_cq_full      (o_cq_full),
    .o_m_dma_awvalid(o_m_dma_awvalid),
    .i_m_dma_awready(i_m_dma_awready),
    .o_m_dma_wvalid (o_m_dma_wvalid),
    .i_m_dma_wready (i_m_dma_wready)
);
