// Thread creations and window ports of one cluster for the accounting

module txd_acct_create_mon
  import txd_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_create_valid,
    input logic           o_create_ready,
    input thread_create_t i_create,
    input logic           o_win_req_valid[WIN_PORTS],
    input logic           i_win_req_ready[WIN_PORTS]
);

  always @(posedge i_clk) begin
    if (i_rst_n && i_create_valid && o_create_ready) begin
      txd_tb_pkg::txd_acct::thread_created(int'(i_create.seg_id), int'(i_create.flow_id));
    end
  end

  // Count the window requests offered and taken at the payload buffer
  always @(posedge i_clk) begin
    if (i_rst_n && txd_tb_pkg::txd_acct::open) begin
      for (int p = 0; p < WIN_PORTS; p++) begin
        txd_tb_pkg::txd_acct::port_cycles++;
        if (o_win_req_valid[p]) txd_tb_pkg::txd_acct::port_offered++;
        if (o_win_req_valid[p] && i_win_req_ready[p]) txd_tb_pkg::txd_acct::port_taken++;
      end
    end
  end

endmodule

bind txd_cluster txd_acct_create_mon u_acct_create_mon (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_create_valid(i_create_valid),
    .o_create_ready(o_create_ready),
    .i_create       (i_create),
    .o_win_req_valid(o_win_req_valid),
    .i_win_req_ready(i_win_req_ready)
);
