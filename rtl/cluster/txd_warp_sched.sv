// Warp scheduler

module txd_warp_sched
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [ 5:0] i_warp_threshold,
    input logic [15:0] i_oldest_bound,

    input  logic   [NUM_LANES-1:0] i_lane_ready,
    input  logic   [NUM_LANES-1:0] i_lane_ready_more,
    input  entry_t                 i_lane_ready_entry[NUM_LANES],
    output logic   [NUM_LANES-1:0] o_pop,

    output logic   [NUM_LANES-1:0] o_pick_valid,
    output logic   [NUM_LANES-1:0] o_pick_again,
    output entry_t                 o_pick_entry[NUM_LANES],

    input  logic [NUM_LANES-1:0] i_stay,
    output logic [NUM_LANES-1:0] o_s5_mask,
    output logic                 o_switch_out
);

  localparam int PIPE = 2 + XPIPE_LATENCY;
  localparam int COUNT_W = $clog2(NUM_LANES + 1);
  localparam int AGE_W = 16;

  typedef enum logic [1:0] {
    SLOT_EMPTY  = 2'd0,
    SLOT_READY  = 2'd1,
    SLOT_FLIGHT = 2'd2
  } slot_state_e;

  slot_state_e                      slot_state_r        [NUM_WARP_SLOTS];
  logic        [     NUM_LANES-1:0] slot_mask_r         [NUM_WARP_SLOTS];
  entry_t                           slot_entry_r        [NUM_WARP_SLOTS] [     NUM_LANES];
  logic        [         AGE_W-1:0] slot_age_r          [NUM_WARP_SLOTS];

  logic        [NUM_WARP_SLOTS-1:0] empty_bits;
  logic        [NUM_WARP_SLOTS-1:0] waiting_bits;
  logic        [NUM_WARP_SLOTS-1:0] again_bits;
  logic        [NUM_WARP_SLOTS-1:0] ready_bits;
  logic        [NUM_WARP_SLOTS-1:0] flight_bits;
  logic                             form_go;
  logic        [       WSLOT_W-1:0] form_slot;
  logic        [       COUNT_W-1:0] lanes_ready_count_q;
  logic        [       COUNT_W-1:0] lanes_ready_count_r;

  // The rotating arbiter's one-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_WARP_SLOTS-1:0] rr_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       WSLOT_W-1:0] rr_slot;
  logic                             rr_valid;
  logic                             pick_go;
  logic                             pick_again;
  logic        [       WSLOT_W-1:0] pick_slot;
  logic                             use_oldest;

  logic                             oldest_valid_r;
  logic        [       WSLOT_W-1:0] oldest_slot_r;
  logic                             oldest_valid_nxt;
  logic        [       WSLOT_W-1:0] oldest_slot_nxt;
  logic        [NUM_WARP_SLOTS-1:0] overdue;
  logic        [               1:0] pair_valid_r;
  logic        [         AGE_W-1:0] pair_age_r          [             2];
  logic        [       WSLOT_W-1:0] pair_slot_r         [             2];
  logic                             tree_valid          [       WSLOT_W] [NUM_WARP_SLOTS];
  logic        [         AGE_W-1:0] tree_age            [       WSLOT_W] [NUM_WARP_SLOTS];
  logic        [       WSLOT_W-1:0] tree_slot           [       WSLOT_W] [NUM_WARP_SLOTS];

  logic        [          PIPE-1:0] pipe_valid_r;
  logic        [       WSLOT_W-1:0] pipe_slot_r         [          PIPE];
  logic        [     NUM_LANES-1:0] pipe_mask_r         [          PIPE];
  logic        [       COUNT_W-1:0] stay_count;
  logic        [       WSLOT_W-1:0] s5_slot;
  logic                             s5_valid;
  logic                             switch_out;
  logic                             switch_out_r;
  logic                             oldest_pick;

  always_comb begin
    for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
      empty_bits[s]   = slot_state_r[s] == SLOT_EMPTY;
      waiting_bits[s] = slot_state_r[s] == SLOT_READY;
      flight_bits[s]  = slot_state_r[s] == SLOT_FLIGHT;
    end
  end

  // Offer the slot in write-back for its next step when no other slot waits.
  // Its lanes are picked before their results are decoded, and the lanes
  // that leave the warp are dropped from the issue one cycle later. Slots
  // that already wait go first because a switch-out cancels the whole pick.
  always_comb begin
    again_bits = '0;
    again_bits[s5_slot] = s5_valid && !(|waiting_bits);
  end

  assign ready_bits = waiting_bits | again_bits;

  // Form a warp in the lowest empty slot. A warp smaller than the threshold
  // is formed only when at most one slot waits to issue, so that the next
  // cycle still has one. While no slot is in flight it waits instead until
  // no slot waits and no lane became ready in the cycle before, so that
  // lanes whose windows arrive together share a warp. The lane counts are
  // one cycle old to keep the popcount off the pop path.
  always_comb begin
    form_slot = '0;
    for (int s = NUM_WARP_SLOTS - 1; s >= 0; s--) begin
      if (empty_bits[s]) form_slot = WSLOT_W'(s);
    end
  end

  assign form_go = (|empty_bits) && (|i_lane_ready)
      && ((int'(lanes_ready_count_r) >= int'(i_warp_threshold))
      || (((waiting_bits & (waiting_bits - 1'b1)) == '0) && (|flight_bits))
      || (!(|waiting_bits) && (lanes_ready_count_r <= lanes_ready_count_q)));
  assign o_pop = form_go ? i_lane_ready : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_ready_count_r <= '0;
      lanes_ready_count_q <= '0;
    end else begin
      lanes_ready_count_r <= form_go ? COUNT_W'($countones(
          i_lane_ready_more
      )) : COUNT_W'($countones(
          i_lane_ready
      ));
      lanes_ready_count_q <= lanes_ready_count_r;
    end
  end

  // Pick a ready slot in rotation, or the oldest once one waited too long
  txd_rr_arb #(
      .N(NUM_WARP_SLOTS)
  ) u_slot_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ready_bits),
      .i_advance  (pick_go && !use_oldest),
      .o_grant    (rr_grant),
      .o_grant_idx(rr_slot),
      .o_valid    (rr_valid)
  );

  assign use_oldest  = oldest_valid_r && ready_bits[oldest_slot_r];
  assign pick_go     = rr_valid;
  assign pick_slot   = use_oldest ? oldest_slot_r : rr_slot;
  assign oldest_pick = pick_go && use_oldest;
  assign pick_again  = pick_go && again_bits[pick_slot];

  // A slot in flight keeps the mask it issued with
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_pick_valid[l] = pick_go && slot_mask_r[pick_slot][l];
      o_pick_again[l] = pick_again && slot_mask_r[pick_slot][l];
      o_pick_entry[l] = slot_entry_r[pick_slot][l];
    end
  end

  // Find the oldest ready slot with a tree of comparisons
  always_comb begin
    for (int v = 0; v < WSLOT_W; v++) begin
      for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
        tree_valid[v][s] = 1'b0;
        tree_age[v][s]   = '0;
        tree_slot[v][s]  = '0;
      end
    end
    for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
      tree_valid[0][s] = ready_bits[s];
      tree_age[0][s]   = slot_age_r[s];
      tree_slot[0][s]  = WSLOT_W'(s);
    end
    for (int v = 0; v < WSLOT_W - 1; v++) begin
      for (int s = 0; s < (NUM_WARP_SLOTS >> (v + 1)); s++) begin
        if (tree_valid[v][2*s+1]
            && (!tree_valid[v][2*s] || (tree_age[v][2*s+1] > tree_age[v][2*s]))) begin
          tree_valid[v+1][s] = 1'b1;
          tree_age[v+1][s]   = tree_age[v][2*s+1];
          tree_slot[v+1][s]  = tree_slot[v][2*s+1];
        end else begin
          tree_valid[v+1][s] = tree_valid[v][2*s];
          tree_age[v+1][s]   = tree_age[v][2*s];
          tree_slot[v+1][s]  = tree_slot[v][2*s];
        end
      end
    end
  end

  // Fall back once any ready slot waited past the bound
  always_comb begin
    for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
      overdue[s] = ready_bits[s] && (slot_age_r[s] > i_oldest_bound);
    end
  end

  assign oldest_valid_nxt = |overdue;

  // Finish the tree one cycle later. The oldest slot is a hint that the
  // pick checks against the ready slots, so the extra cycle is harmless.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= '0;
    end else begin
      pair_valid_r <= {tree_valid[WSLOT_W-1][1], tree_valid[WSLOT_W-1][0]};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      pair_age_r[i]  <= tree_age[WSLOT_W-1][i];
      pair_slot_r[i] <= tree_slot[WSLOT_W-1][i];
    end
  end

  assign oldest_slot_nxt = (pair_valid_r[1] && (!pair_valid_r[0] || (pair_age_r[1] > pair_age_r[0])))
      ? pair_slot_r[1] : pair_slot_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_valid_r <= 1'b0;
      oldest_slot_r  <= '0;
    end else begin
      oldest_valid_r <= oldest_valid_nxt;
      oldest_slot_r  <= oldest_slot_nxt;
    end
  end

  // Carry the slot of each issue to its write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[PIPE-2:0], pick_go && !(pick_again && switch_out)};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_slot_r[0] <= pick_slot;
    pipe_mask_r[0] <= pick_again ? i_stay : slot_mask_r[pick_slot];
    for (int i = 1; i < PIPE; i++) begin
      pipe_slot_r[i] <= pipe_slot_r[i-1];
      pipe_mask_r[i] <= pipe_mask_r[i-1];
    end
  end

  // Switch the slot out when too few lanes stay
  assign s5_slot = pipe_slot_r[PIPE-1];
  assign s5_valid = pipe_valid_r[PIPE-1];
  assign o_s5_mask = s5_valid ? pipe_mask_r[PIPE-1] : '0;
  assign stay_count = COUNT_W'($countones(i_stay));
  assign switch_out = s5_valid
      && ((stay_count == '0) || (int'(stay_count) < int'(i_warp_threshold)));

  // The lanes move the threads that stayed one cycle later, to keep the
  // lane count out of the entry state paths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_out_r <= 1'b0;
    end else begin
      switch_out_r <= switch_out;
    end
  end

  assign o_switch_out = switch_out_r;

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
        slot_state_r[s] <= SLOT_EMPTY;
        slot_mask_r[s]  <= '0;
        slot_age_r[s]   <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
        if (ready_bits[s] && slot_age_r[s] != '1) begin
          slot_age_r[s] <= slot_age_r[s] + 1'b1;
        end
      end

      if (form_go) begin
        slot_state_r[form_slot] <= SLOT_READY;
        slot_mask_r[form_slot]  <= i_lane_ready;
        slot_age_r[form_slot]   <= '0;
      end

      if (pick_go) begin
        slot_state_r[pick_slot] <= SLOT_FLIGHT;
        slot_age_r[pick_slot]   <= '0;
      end

      if (s5_valid) begin
        if (switch_out) begin
          slot_state_r[s5_slot] <= SLOT_EMPTY;
          slot_mask_r[s5_slot]  <= '0;
        end else begin
          slot_state_r[s5_slot] <= pick_again ? SLOT_FLIGHT : SLOT_READY;
          slot_mask_r[s5_slot]  <= i_stay;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (form_go) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        slot_entry_r[form_slot][l] <= i_lane_ready_entry[l];
      end
    end
  end

`ifndef SYNTHESIS
  c_oldest_pick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) oldest_pick);
  c_switch_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) switch_out && (i_stay != '0));
  a_slot_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_state_r[pick_slot] != SLOT_EMPTY || !pick_go)
  else $error("txd_warp_sched: empty slot picked");
  a_s5_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_valid |-> slot_state_r[s5_slot] == SLOT_FLIGHT)
  else $error("txd_warp_sched: write-back for a slot not in flight");
  a_stay_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_stay & ~o_s5_mask) == '0)
  else $error("txd_warp_sched: lane stays that was not issued");
  a_form_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      form_go |-> !(pick_go && pick_slot == form_slot) && !(s5_valid && s5_slot == form_slot))
  else $error("txd_warp_sched: slot formed while in use");
  c_pick_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pick_again && !switch_out);
  a_again_s5 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_again |-> s5_valid && (pick_slot == s5_slot) && (o_pick_again == o_s5_mask))
  else $error("txd_warp_sched: slot picked again outside its write-back");
  a_again_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_again |=> (pipe_valid_r[0] == !switch_out_r) && (pipe_mask_r[0] == $past(i_stay)))
  else $error("txd_warp_sched: issue differs from the lanes that stayed");
  a_pick_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_go |-> |o_pick_valid)
  else $error("txd_warp_sched: warp issued with no lane");

  // A formed warp never takes an entry that another slot holds
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_check
    for (genvar s = 0; s < NUM_WARP_SLOTS; s++) begin : g_slot
      a_entry_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_pop[l] && (slot_state_r[s] != SLOT_EMPTY) && slot_mask_r[s][l]
          |-> slot_entry_r[s][l] != i_lane_ready_entry[l])
      else $error("txd_warp_sched: lane %0d entry taken twice", l);
    end
  end
`endif

endmodule
