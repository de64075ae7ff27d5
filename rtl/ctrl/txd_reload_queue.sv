// Parity reload queue

module txd_reload_queue
  import txd_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests of the clusters
    input  logic        [NUM_CLUSTERS-1:0] i_valid,
    input  par_reload_t                    i_reload[NUM_CLUSTERS],
    output logic        [NUM_CLUSTERS-1:0] o_ready,

    // Head, to the commit sequencer
    output logic        o_head_valid,
    output par_reload_t o_head,
    input  logic        i_pop,

    // Requests held for each slot
    output logic [NUM_VSLOTS-1:0] o_queued
);

  localparam int HELD_W = $clog2(NUM_CLUSTERS + DEPTH + 1);
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic        [NUM_CLUSTERS-1:0] hold_valid_r;
  par_reload_t                    hold_r      [NUM_CLUSTERS];
  logic        [NUM_CLUSTERS-1:0] grant;
  logic        [   CLUSTER_W-1:0] grant_idx;
  logic                           grant_valid;
  logic                           fifo_ready;
  logic                           push;
  logic        [     LEVEL_W-1:0] level;
  logic        [      HELD_W-1:0] held_r      [  NUM_VSLOTS];
  logic        [      HELD_W-1:0] held_nxt    [  NUM_VSLOTS];
  logic        [NUM_CLUSTERS-1:0] take;

  // Take each cluster's request into a register of its own
  // Ready comes from that register alone, so no path runs from a cluster's
  // valid back to its ready across the die.
  assign o_ready = ~hold_valid_r;
  assign take = i_valid & o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (take[c]) begin
          hold_valid_r[c] <= 1'b1;
        end else if (push && grant[c]) begin
          hold_valid_r[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (take[c]) hold_r[c] <= i_reload[c];
    end
  end

  // Move one held request a cycle into the queue, clusters in turn
  txd_rr_arb #(
      .N(NUM_CLUSTERS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (hold_valid_r),
      .i_advance  (push),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  assign push = grant_valid && fifo_ready;

  txd_fifo #(
      .WIDTH($bits(par_reload_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (grant_valid),
      .o_in_ready (fifo_ready),
      .i_in_data  (hold_r[grant_idx]),
      .o_out_valid(o_head_valid),
      .i_out_ready(i_pop),
      .o_out_data (o_head),
      .o_level    (level)
  );

  // Count the requests of each slot from intake to pop
  always_comb begin
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      held_nxt[s] = held_r[s];
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (take[c] && i_reload[c].slot == 1'(s)) held_nxt[s] = held_nxt[s] + 1'b1;
      end
      if (i_pop && o_head_valid && o_head.slot == 1'(s)) held_nxt[s] = held_nxt[s] - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        held_r[s] <= '0;
      end
    end else begin
      held_r <= held_nxt;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      o_queued[s] = held_r[s] != '0;
    end
  end

`ifndef SYNTHESIS
  // Keep the last requests by hand. A $stable in a generate loop would take its
  // history from the first iteration in Verilator 5.052.
  par_reload_t past_reload[NUM_CLUSTERS];

  always_ff @(posedge i_clk) begin
    past_reload <= i_reload;
  end

  // Requests held until taken
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_check
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[c] && !o_ready[c] |=> i_valid[c] && i_reload[c] === past_reload[c])
    else $error("txd_reload_queue: cluster %0d changed its request before ready", c);
  end

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("txd_reload_queue: pop of an empty queue");
  int held_total;
  always_comb begin
    held_total = 0;
    for (int s = 0; s < NUM_VSLOTS; s++) held_total += int'(held_r[s]);
  end

  a_held_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_total == $countones(hold_valid_r) + int'(level))
  else $error("txd_reload_queue: slot counts disagree with the queue");
`endif

endmodule
