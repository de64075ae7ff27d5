// Cover points of an L1 bank

module txd_cover_l1_bank
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_fill,
    input logic i_fill_line
);

  // A lookup of the line being written, in the fill cycle
  cp_request_meets_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_fill && i_fill_line);

endmodule
