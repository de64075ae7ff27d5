// MSHR occupancy monitor of one L2 bank

module txd_cnt_l2_mon
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_req_valid,
    input logic o_req_ready,
    input logic o_mem_rd_valid,
    input logic i_mem_rd_ready,
    input logic i_mem_rd_resp_valid,
    input logic o_mem_rd_resp_ready
);

  int unsigned outstanding;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding = 0;
    end else begin
      // Every MSHR in use has its read waiting to issue or in flight
      txd_tb_pkg::txd_cnt_probe::l2_cycle(outstanding + (o_mem_rd_valid && !i_mem_rd_ready),
                                          i_req_valid && !o_req_ready);

      if (o_mem_rd_valid && i_mem_rd_ready) outstanding++;
      if (i_mem_rd_resp_valid && o_mem_rd_resp_ready) begin
        if (outstanding == 0) txd_tb_pkg::tb_error($sformatf("%m: line returned with no read in flight"));
        else outstanding--;
      end
    end
  end

endmodule

bind txd_l2_bank txd_cnt_l2_mon u_cnt_l2_mon (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_req_valid        (i_req_valid),
    .o_req_ready        (o_req_ready),
    .o_mem_rd_valid     (o_mem_rd_valid),
    .i_mem_rd_ready     (i_mem_rd_ready),
    .i_mem_rd_resp_valid(i_mem_rd_resp_valid),
    .o_mem_rd_resp_ready(o_mem_rd_resp_ready)
);
