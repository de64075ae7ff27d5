// MSHR allocation after reset

module txd_xpipe_alloc_props (
    input logic i_clk,
    input logic i_rst_n,
    input logic alloc_valid
);

`ifdef FORMAL
  logic started_r = 1'b0;
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    reset_seen_r <= !i_rst_n;
  end

  // Start in reset
  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // No MSHR is taken in the cycle after a reset cycle, which the M10 equivalence proof assumes
  always_comb begin
    if (started_r && reset_seen_r) assert (!alloc_valid);
  end
`else
  a_no_alloc_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !alloc_valid)
  else $error("txd_xpipe_alloc_props: MSHR taken in the cycle after reset");
`endif

endmodule

bind txd_xpipe txd_xpipe_alloc_props u_alloc_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .alloc_valid(alloc_valid)
);
