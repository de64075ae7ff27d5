// Read-tag monitor of the DRAM master

module txd_cnt_axi_mon
  import txd_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [L2_BANKS-1:0] i_l2_rd_valid,
    input logic                i_ctx_rd_valid,
    input logic                o_m_axi_arvalid,
    input logic                i_m_axi_arready,
    input logic                i_m_axi_rvalid,
    input logic                o_m_axi_rready,
    input logic                i_m_axi_rlast
);

  int unsigned outstanding;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding = 0;
    end else begin
      // A read waits at the master's request ports while every tag is out
      txd_tb_pkg::txd_cnt_probe::axi_cycle(outstanding, |i_l2_rd_valid, i_ctx_rd_valid,
                                           o_m_axi_arvalid && !i_m_axi_arready);

      if (o_m_axi_arvalid && i_m_axi_arready) outstanding++;
      if (i_m_axi_rvalid && o_m_axi_rready && i_m_axi_rlast) begin
        if (outstanding == 0) txd_tb_pkg::tb_error($sformatf("%m: read data with no read outstanding"));
        else outstanding--;
      end
      if (outstanding > AXI_READ_TAGS) begin
        txd_tb_pkg::tb_error($sformatf("%m: %0d reads outstanding, above the %0d read tags", outstanding,
                                       AXI_READ_TAGS));
      end
    end
  end

endmodule

bind txd_axi_master txd_cnt_axi_mon u_cnt_axi_mon (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_l2_rd_valid  (i_l2_rd_valid),
    .i_ctx_rd_valid (i_ctx_rd_valid),
    .o_m_axi_arvalid(o_m_axi_arvalid),
    .i_m_axi_arready(i_m_axi_arready),
    .i_m_axi_rvalid (i_m_axi_rvalid),
    .o_m_axi_rready (o_m_axi_rready),
    .i_m_axi_rlast  (i_m_axi_rlast)
);
