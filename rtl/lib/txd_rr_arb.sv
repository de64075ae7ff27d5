// Rotating-priority arbiter

module txd_rr_arb #(
    parameter int N = 4,
    localparam int IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic [ N-1:0] i_req,
    input  logic          i_advance,
    output logic [ N-1:0] o_grant,
    output logic [IW-1:0] o_grant_idx,
    output logic          o_valid
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_all;

  assign masked_req = i_req & mask_r;

  // Lowest requester at or above the pointer, else lowest overall
  assign pick_masked = masked_req & ~(masked_req - 1'b1);
  assign pick_all = i_req & ~(i_req - 1'b1);
  assign o_grant = (masked_req != '0) ? pick_masked : pick_all;
  assign o_valid = (i_req != '0);

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) o_grant_idx = IW'(i);
    end
  end

  // Move the pointer past the winner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_valid) begin
      mask_r <= (masked_req != '0) ? ~(masked_req ^ (masked_req - 1'b1)) : ~(i_req ^ (i_req - 1'b1));
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("txd_rr_arb: grant not one-hot");
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("txd_rr_arb: grant without request");
`endif

endmodule
