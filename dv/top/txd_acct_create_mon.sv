// Thread creations of one cluster for the page accounting

module txd_acct_create_mon
  import txd_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_create_valid,
    input logic           o_create_ready,
    input thread_create_t i_create
);

  always @(posedge i_clk) begin
    if (i_rst_n && i_create_valid && o_create_ready) begin
      txd_tb_pkg::txd_acct::thread_created(int'(i_create.seg_id), int'(i_create.flow_id));
    end
  end

endmodule

bind txd_cluster txd_acct_create_mon u_acct_create_mon (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_create_valid(i_create_valid),
    .o_create_ready(o_create_ready),
    .i_create      (i_create)
);
