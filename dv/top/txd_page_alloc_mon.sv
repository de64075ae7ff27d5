// Pages taken from the ingress free list

module txd_page_alloc_mon
  import txd_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_page_valid,
    input logic  o_page_pop,
    input page_t i_page
);

  always @(posedge i_clk) begin
    if (!i_rst_n) txd_tb_pkg::txd_page_count::reset();
    else if (i_page_valid && o_page_pop) txd_tb_pkg::txd_page_count::take(i_page);
  end

endmodule

bind txd_ingress_seg txd_page_alloc_mon u_page_alloc_mon (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_page_valid(i_page_valid),
    .o_page_pop  (o_page_pop),
    .i_page      (i_page)
);
