// DRAM fills of one L2 bank for the accounting

module txd_acct_l2_mon
  import txd_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         o_mem_rd_valid,
    input logic         i_mem_rd_ready,
    input mem_rd_req_t  o_mem_rd,
    input logic         i_mem_rd_resp_valid,
    input logic         o_mem_rd_resp_ready,
    input mem_rd_resp_t i_mem_rd_resp
);

  line_addr_t read_line[req_tag_t];

  // Note the cycle each line arrives from DRAM
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_line.delete();
    end else begin
      if (o_mem_rd_valid && i_mem_rd_ready) read_line[o_mem_rd.tag] = o_mem_rd.line;
      if (i_mem_rd_resp_valid && o_mem_rd_resp_ready && read_line.exists(i_mem_rd_resp.tag)) begin
        txd_tb_pkg::txd_acct::line_filled[longint'(read_line[i_mem_rd_resp.tag])] = txd_tb_pkg::tb_cycle;
      end
    end
  end

endmodule

bind txd_l2_bank txd_acct_l2_mon u_acct_l2_mon (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .o_mem_rd_valid     (o_mem_rd_valid),
    .i_mem_rd_ready     (i_mem_rd_ready),
    .o_mem_rd           (o_mem_rd),
    .i_mem_rd_resp_valid(i_mem_rd_resp_valid),
    .o_mem_rd_resp_ready(o_mem_rd_resp_ready),
    .i_mem_rd_resp      (i_mem_rd_resp)
);
