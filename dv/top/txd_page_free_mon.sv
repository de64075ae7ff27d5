// Pages returned to the ingress free list

module txd_page_free_mon
  import txd_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_page_free_valid,
    input logic  o_page_free_ready,
    input page_t i_page_free
);

  always @(posedge i_clk) begin
    if (i_rst_n && i_page_free_valid && o_page_free_ready)
      txd_tb_pkg::txd_page_count::give(i_page_free);
  end

endmodule

bind txd_ingress txd_page_free_mon u_page_free_mon (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_page_free_valid(i_page_free_valid),
    .o_page_free_ready(o_page_free_ready),
    .i_page_free      (i_page_free)
);
