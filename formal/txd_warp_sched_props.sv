// Warp scheduler progress properties

module txd_warp_sched_props
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    parameter  int SLOTS   = NUM_WARP_SLOTS,
    parameter  int AGE_W   = 16,
    localparam int SLOT_W  = $clog2(SLOTS),
    localparam int PIPE    = 2 + XPIPE_LATENCY,
    localparam int ISSUE_W = $clog2(16 + 1)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_LANES-1:0] i_stay,
    input logic [NUM_LANES-1:0] o_s5_mask,
    input logic [    SLOTS-1:0] empty_bits,
    input logic [    SLOTS-1:0] ready_bits,
    input logic [    SLOTS-1:0] flight_bits,
    input logic [     PIPE-1:0] pipe_valid,
    input logic [   SLOT_W-1:0] pipe_slot   [ PIPE],
    input logic [NUM_LANES-1:0] pipe_mask   [ PIPE],
    input logic [NUM_LANES-1:0] slot_mask   [SLOTS],
    input logic [NUM_LANES-1:0] slot_fold   [SLOTS],
    input logic [  ISSUE_W-1:0] slot_issues [SLOTS],
    input logic [    AGE_W-1:0] slot_age    [SLOTS],
    input logic [         15:0] oldest_bound,
    input logic                 issue_go,
    input logic                 switch_out,
    input logic [NUM_LANES-1:0] fold_lanes,
    input logic [   SLOT_W-1:0] target_slot,
    input logic                 pick_go,
    input logic [   SLOT_W-1:0] pick_slot,
    input logic                 form_go,
    input logic [   SLOT_W-1:0] form_slot,
    input logic                 s5_valid,
    input logic [   SLOT_W-1:0] s5_slot,
    input logic [NUM_LANES-1:0] lane_ready,
    input logic [NUM_LANES-1:0] pop,
    input logic [NUM_LANES-1:0] refill_lanes,
    input logic [   SLOT_W-1:0] refill_slot,
    input logic                 form_overdue
);

  // A ready slot issues within the oldest-first bound plus three cycles for
  // every slot, which covers the fallback's latency and the older slots
  // that go first. A slot issues at most 16 times after it was formed.
  localparam int WAIT_MARGIN = 3 * SLOTS;
  localparam int ISSUE_CAP = 16;
  localparam int WAIT_W = AGE_W + 1;

  // Count the cycles each slot has been ready and not picked
  logic [WAIT_W-1:0] wait_r [SLOTS];
  logic [ SLOTS-1:0] picked;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      picked[s] = pick_go && pick_slot == SLOT_W'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        wait_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!ready_bits[s] || picked[s]) begin
          wait_r[s] <= '0;
        end else if (wait_r[s] != '1) begin
          wait_r[s] <= wait_r[s] + 1'b1;
        end
      end
    end
  end

  // Remember the write-back of the cycle before
  logic              wb_valid_r;
  logic [SLOT_W-1:0] wb_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
    end else begin
      wb_valid_r <= s5_valid && !switch_out;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_slot_r <= s5_slot;
  end

  // Property terms
  logic refill_ok;
  logic pop_ok;
  logic bound_ok;
  logic flight_ok;
  logic pick_ok;
  logic form_ok;
  logic cap_ok;
  logic fold_ok;
  logic age_ok;

  always_comb begin
    bound_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (int'(wait_r[s]) > int'(oldest_bound) + WAIT_MARGIN) bound_ok = 1'b0;
    end

    // Cap issues, and switch out at the write-back of the last one
    cap_ok = !(issue_go && int'(slot_issues[pick_slot]) >= ISSUE_CAP)
        && !(s5_valid && int'(slot_issues[s5_slot]) >= ISSUE_CAP && !switch_out);
    for (int s = 0; s < SLOTS; s++) begin
      if (int'(slot_issues[s]) > ISSUE_CAP) cap_ok = 1'b0;
    end

    // Folded threads issue only after the target's step in flight was
    // written back, and the target never switches out before they issue
    fold_ok = !(s5_valid && slot_fold[s5_slot] != '0 && switch_out)
        && !(fold_lanes != '0 && s5_valid && s5_slot == target_slot);
    for (int i = 0; i < PIPE; i++) begin
      if (pipe_valid[i] && (pipe_mask[i] & slot_fold[pipe_slot[i]]) != '0) fold_ok = 1'b0;
    end

    age_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (wait_r[s] > WAIT_W'(slot_age[s])) age_ok = 1'b0;
    end
    flight_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      int steps;
      steps = 0;
      for (int i = 0; i < PIPE; i++) begin
        if (pipe_valid[i] && pipe_slot[i] == SLOT_W'(s)) steps++;
      end
      if (steps != int'(flight_bits[s])) flight_ok = 1'b0;
    end
    // Refill only the free lanes of the slot written back without a switch-out
    // in the cycle before, with two issues left and never beside a fold into
    // it or a formation
    refill_ok = (refill_lanes == '0) || (wb_valid_r && (wb_slot_r == refill_slot) && !form_go
        && !empty_bits[refill_slot] && !(s5_valid && s5_slot == refill_slot)
        && !(fold_lanes != '0 && target_slot == refill_slot)
        && ((refill_lanes & (slot_mask[refill_slot] | slot_fold[refill_slot])) == '0)
        && (int'(slot_issues[refill_slot]) <= ISSUE_CAP - 2));

    // Pop only ready heads, a formation first, and form once lanes are overdue
    pop_ok = ((pop & ~lane_ready) == '0) && (form_go ? (pop == lane_ready) : (pop == refill_lanes))
        && (form_go || !((|empty_bits) && form_overdue && (|lane_ready)));

    pick_ok = !pick_go || ready_bits[pick_slot];
    form_ok = !form_go || (empty_bits[form_slot] && !(s5_valid && s5_slot == form_slot));
  end

`ifdef FORMAL
  // Longest current wait of any slot
  logic [WAIT_W-1:0] wait_longest;

  always_comb begin
    wait_longest = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (wait_r[s] > wait_longest) wait_longest = wait_r[s];
    end
  end

  // Hold reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Keep the bound small and fixed so that a wait past it is reachable
  logic [15:0] bound_r;

  always_ff @(posedge i_clk) begin
    bound_r <= oldest_bound;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume ((i_stay & ~o_s5_mask) == '0);
    assume (oldest_bound <= 16'd`TXD_FORMAL_BOUND);
    if (!init_r) assume (oldest_bound == bound_r);
  end

  // Proof properties
  a_issue_bound :
  assert property (@(posedge i_clk) !i_rst_n || bound_ok);
  a_pick_ready :
  assert property (@(posedge i_clk) !i_rst_n || pick_ok);
  a_one_in_flight :
  assert property (@(posedge i_clk) !i_rst_n || flight_ok);
  a_form_empty :
  assert property (@(posedge i_clk) !i_rst_n || form_ok);
  a_issue_cap :
  assert property (@(posedge i_clk) !i_rst_n || cap_ok);
  a_fold_written :
  assert property (@(posedge i_clk) !i_rst_n || fold_ok);
  a_refill :
  assert property (@(posedge i_clk) !i_rst_n || refill_ok);
  a_pop :
  assert property (@(posedge i_clk) !i_rst_n || pop_ok);

  // Strengthen the induction: a wait never exceeds the slot's age
  a_wait_age :
  assert property (@(posedge i_clk) !i_rst_n || age_ok);

  // Reachability
  c_wait_past_bound :
  cover property (@(posedge i_clk) i_rst_n && (int'(wait_longest) > int'(oldest_bound) + 1));
  c_fold :
  cover property (@(posedge i_clk) i_rst_n && (fold_lanes != '0));
  c_refill_flight :
  cover property (@(posedge i_clk) i_rst_n && (refill_lanes != '0) && flight_bits[refill_slot]);
  c_refill_picked :
  cover property (@(posedge i_clk) i_rst_n && (refill_lanes != '0) && pick_go
      && (pick_slot == refill_slot));

`else
  // Concurrent properties
  a_stay_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_stay & ~o_s5_mask) == '0)
  else $error("txd_warp_sched_props: lane stays that was not issued");
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_ok)
  else $error("txd_warp_sched_props: slot issued again before its write-back");
  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_go |-> pick_ok)
  else $error("txd_warp_sched_props: issue from a slot that is not ready");
  a_form_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) form_go |-> form_ok)
  else $error("txd_warp_sched_props: warp formed in a slot that is in use");

  a_issue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_ok)
  else
    $error(
        "txd_warp_sched_props: ready slot waited more than %0d cycles", oldest_bound + WAIT_MARGIN
    );
  a_issue_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_ok)
  else $error("txd_warp_sched_props: slot issued past its cap or kept after it");
  a_fold_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fold_ok)
  else $error("txd_warp_sched_props: folded threads issued before the target's write-back");
  a_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_ok)
  else $error("txd_warp_sched_props: refill into a slot or lane that cannot take it");
  a_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_ok)
  else $error("txd_warp_sched_props: pop that is neither a formation nor a refill");
`endif

endmodule

bind txd_warp_sched txd_warp_sched_props #(
    .SLOTS(SLOTS),
    .AGE_W(AGE_W)
) u_warp_sched_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_stay      (i_stay),
    .o_s5_mask   (o_s5_mask),
    .empty_bits  (empty_bits),
    .ready_bits  (ready_bits),
    .flight_bits (flight_bits),
    .pipe_valid  (pipe_valid_r),
    .pipe_slot   (pipe_slot_r),
    .pipe_mask   (pipe_mask_r),
    .slot_mask   (slot_mask_r),
    .slot_fold   (slot_fold_r),
    .slot_issues (slot_issues_r),
    .slot_age    (slot_age_r),
    .oldest_bound(i_oldest_bound),
    .issue_go    (issue_go),
    .switch_out  (switch_out),
    .fold_lanes  (fold_lanes),
    .target_slot (target_slot_r),
    .pick_go     (pick_go),
    .pick_slot   (pick_slot),
    .form_go     (form_go),
    .form_slot   (form_slot),
    .s5_valid    (s5_valid),
    .s5_slot     (s5_slot),
    .lane_ready  (i_lane_ready),
    .pop         (o_pop),
    .refill_lanes(refill_lanes),
    .refill_slot (source_slot_r),
    .form_overdue(form_overdue_r)
);
