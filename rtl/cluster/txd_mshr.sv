// L1 miss status holding registers

module txd_mshr
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    localparam int SET_W = $clog2(L1_SETS),
    localparam int WAY_W = $clog2(L1_WAYS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    output logic                        o_free,
    output logic       [ L1_MSHR_W-1:0] o_free_id,
    input  logic                        i_alloc_valid,
    input  line_addr_t                  i_alloc_line,
    input  logic                        i_alloc_slot,
    input  bank_hash_t                  i_alloc_bank,
    input  logic       [     WAY_W-1:0] i_alloc_way,
    input  logic       [ NUM_LANES-1:0] i_park,
    input  entry_t                      i_park_entry     [NUM_LANES],
    input  logic       [ L1_MSHR_W-1:0] i_park_id        [NUM_LANES],
    input  logic       [WORD_SEL_W-1:0] i_park_word      [NUM_LANES],
    output logic                        o_l2_req_valid,
    output l2_req_t                     o_l2_req,
    input  logic                        i_l2_req_open,
    input  logic       [  L2_BANKS-1:0] i_l2_req_credit,
    input  logic                        i_l2_resp_valid,
    output logic                        o_l2_resp_ready,
    input  l2_resp_t                    i_l2_resp,
    output logic                        o_fill_valid,
    output bank_hash_t                  o_fill_bank,
    output logic       [     SET_W-1:0] o_fill_set,
    output logic       [     WAY_W-1:0] o_fill_way,
    output logic                        o_fill_err,
    output line_t                       o_fill_data,
    input  logic       [ NUM_LANES-1:0] i_wake_ready,
    output logic       [ NUM_LANES-1:0] o_wake_load,
    output entry_t                      o_wake_load_entry[NUM_LANES],
    output wake_t                       o_wake_load_wake [NUM_LANES]
);

  localparam int FILL_DEPTH = 2;
  localparam int FILL_LEVEL_W = $clog2(FILL_DEPTH + 3);

  typedef enum logic [1:0] {
    MSHR_FREE    = 2'd0,
    MSHR_PENDING = 2'd1,
    MSHR_WAKING  = 2'd2
  } mshr_state_e;

  typedef struct packed {
    logic [L1_MSHR_W-1:0] id;
    logic                 err;
    bank_hash_t           bank;
    logic [SET_W-1:0]     set;
    logic [WAY_W-1:0]     way;
  } fill_t;

  // MSHR table
  mshr_state_e                    state_r        [  L1_MSHRS];
  line_addr_t                     line_r         [  L1_MSHRS];
  logic                           slot_r         [  L1_MSHRS];
  bank_hash_t                     bank_r         [  L1_MSHRS];
  logic        [       WAY_W-1:0] way_r          [  L1_MSHRS];
  logic        [    L1_MSHRS-1:0] req_pending_r;

  // Line request register
  logic        [   L2_BANK_W-1:0] l2_bank        [  L1_MSHRS];
  logic        [    L1_MSHRS-1:0] bank_member    [  L2_BANKS];
  logic        [    L2_BANKS-1:0] bank_pending;
  logic        [    L2_BANKS-1:0] has_credit;
  logic        [    L2_BANKS-1:0] bank_grant;
  logic        [   L2_BANK_W-1:0] bank_idx;
  logic                           bank_any;
  logic        [    L1_MSHRS-1:0] req_cand;
  logic                           open_r;
  logic                           req_valid_r;
  l2_req_t                        req_r;
  logic                           req_load;
  logic        [    L1_MSHRS-1:0] req_grant;
  logic        [   L1_MSHR_W-1:0] req_idx;
  logic                           req_any;

  // Response capture, fill queue and wake line buffer
  logic                           resp_ready_r;
  logic                           resp_take;
  logic                           cap_valid_r;
  l2_resp_t                       cap_r;
  logic        [   L1_MSHR_W-1:0] cap_id;
  logic        [  FILL_DEPTH-1:0] fill_q_valid_r;
  fill_t                          fill_q_r       [FILL_DEPTH];
  line_t                          fill_q_data_r  [FILL_DEPTH];
  logic                           fill_wr_r;
  logic                           fill_rd_r;
  logic        [FILL_LEVEL_W-1:0] fill_level;
  logic                           fill_valid;
  fill_t                          fill;
  line_t                          fill_data;
  logic                           fill_go;
  logic                           wake_active_r;
  logic        [   L1_MSHR_W-1:0] wake_id_r;
  line_t                          wake_data_r;

  // Per-lane waiter lists
  logic        [   NUM_LANES-1:0] wake_load;
  logic        [   NUM_LANES-1:0] lane_remaining;
  logic                           remaining;

  // Find the lowest free MSHR
  always_comb begin
    o_free = 1'b0;
    o_free_id = '0;
    for (int m = L1_MSHRS - 1; m >= 0; m--) begin
      if (state_r[m] == MSHR_FREE) begin
        o_free = 1'b1;
        o_free_id = L1_MSHR_W'(m);
      end
    end
  end

  // Sort the pending requests by L2 bank
  always_comb begin
    for (int m = 0; m < L1_MSHRS; m++) begin
      l2_bank[m] = l2_bank_of(line_r[m]);
    end
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int m = 0; m < L1_MSHRS; m++) begin
        bank_member[b][m] = l2_bank[m] == L2_BANK_W'(b);
      end
      bank_pending[b] = (req_pending_r & bank_member[b]) != '0 && has_credit[b];
    end
  end

  // Pick a bank with a credit, then a request of that bank
  txd_rr_arb #(
      .N(L2_BANKS)
  ) u_bank_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (bank_pending),
      .i_advance  (req_load),
      .o_grant    (bank_grant),
      .o_grant_idx(bank_idx),
      .o_valid    (bank_any)
  );

  always_comb begin
    req_cand = '0;
    for (int b = 0; b < L2_BANKS; b++) begin
      if (bank_grant[b]) req_cand = req_pending_r & bank_member[b];
    end
  end

  txd_rr_arb #(
      .N(L1_MSHRS)
  ) u_req_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req_cand),
      .i_advance  (req_load),
      .o_grant    (req_grant),
      .o_grant_idx(req_idx),
      .o_valid    (req_any)
  );

  // Take the port-open flag into a flop first
  // It comes from one flop of the L2 across the die, and it only rises once after
  // reset, so a cycle of delay costs nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= i_l2_req_open;
    end
  end

  assign req_load = open_r && bank_any && req_any;

  txd_l2_credits u_credits (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_credit    (i_l2_req_credit),
      .i_spend     (req_load),
      .i_spend_bank(bank_idx),
      .o_has_credit(has_credit)
  );

  // Send each request from a register for one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= req_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_r <= '{line: line_r[req_idx], slot: slot_r[req_idx], tag: req_tag_t'(req_idx)};
    end
  end

  assign o_l2_req_valid = req_valid_r;
  assign o_l2_req = req_r;

  // Capture every response in a register
  // The response crosses the die from the L2, so it meets flops first and the
  // ready comes from a flop. The ready falls while one more response fits,
  // because a response can arrive in the cycle after it falls.
  assign resp_take = i_l2_resp_valid && resp_ready_r;
  assign o_l2_resp_ready = resp_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
    end else begin
      cap_valid_r <= resp_take;
    end
  end

  always_ff @(posedge i_clk) begin
    cap_r <= i_l2_resp;
  end

  assign fill_level = FILL_LEVEL_W'($countones(fill_q_valid_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_ready_r <= 1'b0;
    end else begin
      resp_ready_r <= fill_level + FILL_LEVEL_W'(cap_valid_r) + FILL_LEVEL_W'(resp_take)
          - FILL_LEVEL_W'(fill_go) <= FILL_LEVEL_W'(FILL_DEPTH - 1);
    end
  end

  // Queue the fill with its L1 way
  // The MSHR table is read here rather than at the tag compare stage, where the
  // fill bank gates every bank's hit and miss.
  assign cap_id = L1_MSHR_W'(cap_r.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_q_valid_r <= '0;
      fill_wr_r <= 1'b0;
      fill_rd_r <= 1'b0;
    end else begin
      if (fill_go) begin
        fill_q_valid_r[fill_rd_r] <= 1'b0;
        fill_rd_r <= !fill_rd_r;
      end
      if (cap_valid_r) begin
        fill_q_valid_r[fill_wr_r] <= 1'b1;
        fill_wr_r <= !fill_wr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_valid_r) begin
      fill_q_r[fill_wr_r] <= '{
          id: cap_id,
          err: cap_r.err,
          bank: bank_r[cap_id],
          set: line_r[cap_id][SET_W-1:0],
          way: way_r[cap_id]
      };
      fill_q_data_r[fill_wr_r] <= cap_r.data;
    end
  end

  assign fill_valid = fill_q_valid_r[fill_rd_r];
  assign fill = fill_q_r[fill_rd_r];
  assign fill_data = fill_q_data_r[fill_rd_r];
  assign fill_go = fill_valid && !wake_active_r;

  // Write the line into its L1 way
  // The fill goes only when the wake engine is idle. Its bank is closed to reads for
  // that cycle, so the last join to this MSHR is registered before waking starts.
  assign o_fill_valid = fill_go;
  assign o_fill_bank = fill.bank;
  assign o_fill_set = fill.set;
  assign o_fill_way = fill.way;
  assign o_fill_err = fill.err;
  assign o_fill_data = fill_data;

  // Wake one waiter per lane and cycle
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    txd_mshr_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_park       (i_park[l]),
        .i_park_entry (i_park_entry[l]),
        .i_park_id    (i_park_id[l]),
        .i_park_word  (i_park_word[l]),
        .i_wake_active(wake_active_r),
        .i_wake_id    (wake_id_r),
        .i_fill_go    (fill_go),
        .i_fill_err   (fill.err),
        .i_wake_data  (wake_data_r),
        .o_load       (wake_load[l]),
        .o_load_entry (o_wake_load_entry[l]),
        .o_load_wake  (o_wake_load_wake[l]),
        .o_remaining  (lane_remaining[l]),
        .i_wake_ready (i_wake_ready[l])
    );
  end

  assign remaining   = lane_remaining != '0;
  assign o_wake_load = wake_load;

  // Run the wake engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_active_r <= 1'b0;
    end else if (fill_go) begin
      wake_active_r <= 1'b1;
    end else if (wake_active_r && !remaining) begin
      wake_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_go) begin
      wake_id_r   <= fill.id;
      wake_data_r <= fill_data;
    end
  end

  // Update MSHR states
  // An MSHR frees in the cycle its last waiter moves to a wake register. The record
  // there already holds its word, so the MSHR can be reused at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < L1_MSHRS; m++) begin
        state_r[m] <= MSHR_FREE;
      end
      req_pending_r <= '0;
    end else begin
      req_pending_r <= (req_pending_r & ~(req_load ? req_grant : '0))
                     | (i_alloc_valid ? L1_MSHRS'(1) << o_free_id : '0);
      if (i_alloc_valid) begin
        state_r[o_free_id] <= MSHR_PENDING;
      end
      if (fill_go) begin
        state_r[fill.id] <= MSHR_WAKING;
      end
      if (wake_active_r && !remaining) begin
        state_r[wake_id_r] <= MSHR_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      line_r[o_free_id] <= i_alloc_line;
      slot_r[o_free_id] <= i_alloc_slot;
      bank_r[o_free_id] <= i_alloc_bank;
      way_r[o_free_id]  <= i_alloc_way;
    end
  end

`ifndef SYNTHESIS
  // Count waiters per MSHR
  int waiters[L1_MSHRS];
  logic wake_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < L1_MSHRS; m++) begin
        waiters[m] <= 0;
      end
      wake_first_r <= 1'b0;
    end else begin
      for (int m = 0; m < L1_MSHRS; m++) begin
        int count;
        count = waiters[m];
        for (int l = 0; l < NUM_LANES; l++) begin
          if (i_park[l] && i_park_id[l] == L1_MSHR_W'(m)) count++;
          if (wake_load[l] && wake_id_r == L1_MSHR_W'(m)) count--;
        end
        waiters[m] <= count;
      end
      wake_first_r <= fill_go;
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_free)
  else $error("txd_mshr: allocation with no free MSHR");

  a_wake_starts_with_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wake_first_r |-> wake_active_r && waiters[wake_id_r] > 0)
  else $error("txd_mshr: MSHR %0d filled with no waiter", wake_id_r);

  a_free_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wake_active_r && !remaining |-> waiters[wake_id_r] == int'($countones(
      wake_load
  )))
  else $error("txd_mshr: MSHR %0d freed with waiters left", wake_id_r);

  a_resp_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_take |-> (int'(i_l2_resp.tag) < L1_MSHRS)
                 && state_r[L1_MSHR_W'(i_l2_resp.tag)] == MSHR_PENDING
                 && !req_pending_r[L1_MSHR_W'(i_l2_resp.tag)])
  else $error("txd_mshr: fill for an MSHR that has no request out");

  a_req_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_load |-> i_l2_req_open)
  else $error("txd_mshr: line request before the L2 is open");

  a_req_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_load |-> l2_bank[req_idx] == bank_idx && has_credit[bank_idx])
  else $error("txd_mshr: line request %0d sent to bank %0d without its credit", req_idx, bank_idx);

  // Keep the line of every response whole, to check the capture and queue
  line_t taken_data_r[L1_MSHRS];

  always_ff @(posedge i_clk) begin
    if (resp_take) begin
      taken_data_r[L1_MSHR_W'(i_l2_resp.tag)] <= i_l2_resp.data;
    end
  end

  a_fill_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_go |-> fill_data == taken_data_r[fill.id])
  else $error("txd_mshr: MSHR %0d filled with another line", fill.id);

  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_valid_r |-> !fill_q_valid_r[fill_wr_r])
  else $error("txd_mshr: response lost at a full fill queue");

  a_resp_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_l2_resp_ready)
  else $error("txd_mshr: fill accepted in reset");

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    // A parity conversion allocates its MSHR in the cycle its waiters park
    a_park_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_park[l] |-> state_r[i_park_id[l]] == MSHR_PENDING
                      || (i_alloc_valid && o_free_id == i_park_id[l]))
    else $error("txd_mshr: lane %0d parked on MSHR %0d that is not pending", l, i_park_id[l]);
  end

  for (genvar i = 0; i < L1_MSHRS; i++) begin : g_unique
    for (genvar j = i + 1; j < L1_MSHRS; j++) begin : g_pair
      a_one_pending_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(state_r[i] == MSHR_PENDING && state_r[j] == MSHR_PENDING
            && line_r[i] == line_r[j] && slot_r[i] == slot_r[j]))
      else $error("txd_mshr: MSHRs %0d and %0d pending on one line", i, j);
    end
  end

  for (genvar m = 0; m < L1_MSHRS; m++) begin : g_count_check
    a_count_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[m] == MSHR_FREE |-> waiters[m] == 0)
    else $error("txd_mshr: free MSHR %0d has waiters", m);

    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waiters[m] <= NUM_LANES * LANE_THREADS)
    else $error("txd_mshr: MSHR %0d waiter count out of range", m);
  end
`endif

endmodule
