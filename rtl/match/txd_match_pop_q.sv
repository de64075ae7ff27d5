// Pop queue with two push ports

module txd_match_pop_q
  import txd_pkg::*;
  import txd_match_pkg::*;
#(
    parameter  int DEPTH   = 8,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [        1:0] i_push,
    input  pop_t               i_push_data[2],
    output logic               o_valid,
    input  logic               i_take,
    output pop_t               o_data,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int HALF = DEPTH / 2;
  localparam int HALF_LEVEL_W = $clog2(HALF + 1);

  // Two queues take alternate entries, so that two pushes of one cycle land
  // in different queues and the read side alternates between them in order
  logic wsel_r;
  logic rsel_r;
  logic [1:0] half_push;
  pop_t half_data[2];
  logic [1:0] half_ready;
  logic [1:0] half_valid;
  logic [1:0] half_take;
  pop_t half_out[2];
  logic [HALF_LEVEL_W-1:0] half_level[2];

  // Steer the first push to the queue whose turn it is
  always_comb begin
    half_push = '0;
    half_data[0] = i_push_data[0];
    half_data[1] = i_push_data[0];
    if (i_push[0]) begin
      half_push[wsel_r] = 1'b1;
      half_data[wsel_r] = i_push_data[0];
      if (i_push[1]) begin
        half_push[!wsel_r] = 1'b1;
        half_data[!wsel_r] = i_push_data[1];
      end
    end else if (i_push[1]) begin
      half_push[wsel_r] = 1'b1;
      half_data[wsel_r] = i_push_data[1];
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    txd_fifo #(
        .WIDTH($bits(pop_t)),
        .DEPTH(HALF)
    ) u_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (half_push[h]),
        .o_in_ready (half_ready[h]),
        .i_in_data  (half_data[h]),
        .o_out_valid(half_valid[h]),
        .i_out_ready(half_take[h]),
        .o_out_data (half_out[h]),
        .o_level    (half_level[h])
    );
  end

  // Read in turn
  assign o_valid = half_valid[rsel_r];
  assign o_data  = half_out[rsel_r];
  always_comb begin
    half_take = '0;
    half_take[rsel_r] = i_take;
  end
  assign o_level = LEVEL_W'(half_level[0]) + LEVEL_W'(half_level[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wsel_r <= 1'b0;
      rsel_r <= 1'b0;
    end else begin
      wsel_r <= wsel_r ^ (i_push[0] ^ i_push[1]);
      if (i_take && o_valid) rsel_r <= !rsel_r;
    end
  end

`ifndef SYNTHESIS
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (half_push & ~half_ready) == '0)
  else $error("txd_match_pop_q: overflow");
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("txd_match_pop_q: take from an empty queue");
  a_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      half_level[0] - half_level[1] <= 1 || half_level[1] - half_level[0] <= 1)
  else $error("txd_match_pop_q: halves out of balance");
`endif

endmodule
