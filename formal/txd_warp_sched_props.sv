// Warp scheduler progress properties

module txd_warp_sched_props
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    localparam int PIPE = 2 + XPIPE_LATENCY
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [     NUM_LANES-1:0] i_stay,
    input logic [     NUM_LANES-1:0] o_s5_mask,
    input logic [NUM_WARP_SLOTS-1:0] empty_bits,
    input logic [NUM_WARP_SLOTS-1:0] ready_bits,
    input logic [NUM_WARP_SLOTS-1:0] flight_bits,
    input logic [          PIPE-1:0] pipe_valid,
    input logic [       WSLOT_W-1:0] pipe_slot  [PIPE],
    input logic                      pick_go,
    input logic [       WSLOT_W-1:0] pick_slot,
    input logic                      form_go,
    input logic [       WSLOT_W-1:0] form_slot,
    input logic                      s5_valid,
    input logic [       WSLOT_W-1:0] s5_slot
);

  // A ready slot is passed over at most once for every other slot
  localparam int ISSUE_BOUND = NUM_WARP_SLOTS - 1;
  localparam int WAIT_W = $clog2(NUM_WARP_SLOTS) + 2;

  // Count the cycles each slot has been ready and not picked
  logic [        WAIT_W-1:0] wait_r [NUM_WARP_SLOTS];
  logic [NUM_WARP_SLOTS-1:0] picked;

  always_comb begin
    for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
      picked[s] = pick_go && pick_slot == WSLOT_W'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
        wait_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
        if (!ready_bits[s] || picked[s]) begin
          wait_r[s] <= '0;
        end else if (wait_r[s] != '1) begin
          wait_r[s] <= wait_r[s] + 1'b1;
        end
      end
    end
  end

  // Property terms
  logic bound_ok;
  logic flight_ok;
  logic pick_ok;
  logic form_ok;

  always_comb begin
    bound_ok = 1'b1;
    for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
      if (int'(wait_r[s]) > ISSUE_BOUND) bound_ok = 1'b0;
    end
    flight_ok = 1'b1;
    for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
      int steps;
      steps = 0;
      for (int i = 0; i < PIPE; i++) begin
        if (pipe_valid[i] && pipe_slot[i] == WSLOT_W'(s)) steps++;
      end
      if (steps != int'(flight_bits[s])) flight_ok = 1'b0;
    end
    pick_ok = !pick_go || ready_bits[pick_slot];
    form_ok = !form_go || (empty_bits[form_slot] && !(s5_valid && s5_slot == form_slot));
  end

`ifdef FORMAL
  // Longest current wait of any slot
  logic [WAIT_W-1:0] wait_longest;

  always_comb begin
    wait_longest = '0;
    for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
      if (wait_r[s] > wait_longest) wait_longest = wait_r[s];
    end
  end

  // Hold reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume ((i_stay & ~o_s5_mask) == '0);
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

  // Reachability
  // A wait of the full bound needs every other slot to issue ahead of the
  // waiting one in a single rotation that starts just past it, so the waiting
  // slot issued last and is normally still in flight. Such a wait was not
  // reached, so the cover takes one cycle under the bound, on any slot.
  c_issue_bound :
  cover property (@(posedge i_clk) i_rst_n && int'(wait_longest) == ISSUE_BOUND - 1);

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
  else $error("txd_warp_sched_props: ready slot waited more than %0d cycles", ISSUE_BOUND);
`endif

endmodule

bind txd_warp_sched txd_warp_sched_props u_warp_sched_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_stay     (i_stay),
    .o_s5_mask  (o_s5_mask),
    .empty_bits (empty_bits),
    .ready_bits (ready_bits),
    .flight_bits(flight_bits),
    .pipe_valid (pipe_valid_r),
    .pipe_slot  (pipe_slot_r),
    .pick_go    (pick_go),
    .pick_slot  (pick_slot),
    .form_go    (form_go),
    .form_slot  (form_slot),
    .s5_valid   (s5_valid),
    .s5_slot    (s5_slot)
);
