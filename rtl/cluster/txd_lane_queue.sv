// Lane thread queue

module txd_lane_queue
  import txd_pkg::*;
#(
    parameter bit PREFETCH_PAGE_END = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic   o_free_valid,
    output entry_t o_free_entry,
    input  logic   i_create_valid,

    output logic   o_ready_valid,
    output logic   o_ready_more,
    output entry_t o_ready_entry,
    input  logic   i_pop,

    input logic   i_s5_valid,
    input entry_t i_s5_entry,
    input logic   i_s5_to_ready,
    input logic   i_s5_to_parked,
    input logic   i_s5_to_fetch,
    input logic   i_s5_to_ending,
    input logic   i_s5_to_held,
    input logic   i_s5_reserve_set,
    input logic   i_s5_marker,

    input logic   i_s6_valid,
    input entry_t i_s6_entry,

    input  logic   i_issue_valid,
    input  entry_t i_issue_entry,
    input  logic   i_issue_window_end,
    input  logic   i_issue_more,
    output logic   o_issue_ahead,

    input logic i_hold_release,

    input logic   i_wake_fire,
    input logic   i_wake_lost,
    input entry_t i_wake_entry,
    input logic   i_wake_to_fetch,
    input logic   i_wake_to_ending,
    input logic   i_wake_reserve_set,
    input logic   i_wake_marker,

    output logic   o_fetch_valid,
    output entry_t o_fetch_entry,
    output logic   o_fetch_load,
    output entry_t o_fetch_pick,
    input  logic   i_fetch_taken,
    input  logic   i_win_valid,
    input  entry_t i_win_entry,
    input  logic   [LANE_THREADS-1:0] i_page_end,

    input logic   i_release_valid,
    input entry_t i_release_entry,
    input logic   i_marker_sent,
    input entry_t i_marker_entry,

    output logic [LANE_THREADS-1:0] o_reserve_busy,
    output logic [LANE_THREADS-1:0] o_parked,
    output logic                    o_credit_return,
    output logic                    o_holds_thread
);

  typedef enum logic [2:0] {
    T_FREE   = 3'd0,
    T_READY  = 3'd1,
    T_ACTIVE = 3'd2,
    T_PARKED = 3'd3,
    T_FETCH  = 3'd4,
    T_REFILL = 3'd5,
    T_ENDING = 3'd6,
    T_HELD   = 3'd7
  } thread_state_e;

  // Next window of an entry, beyond the one it steps in
  typedef enum logic [1:0] {
    W_NONE   = 2'd0,
    W_WANT   = 2'd1,
    W_FLIGHT = 2'd2,
    W_AHEAD  = 2'd3
  } window_state_e;

  // Ready FIFO push ports, in the order of their slots within a cycle
  localparam int PUSH_LOSER = 0;
  localparam int PUSH_SWITCH = 1;
  localparam int PUSH_WAKE = 2;
  localparam int PUSH_WINDOW = 3;
  localparam int PUSH_UNHOLD = 4;
  localparam int PUSH_PORTS = 5;
  localparam int RANK_W = $clog2(PUSH_PORTS);
  localparam int COUNT_W = ENTRY_W + 1;

  thread_state_e                    state_r            [LANE_THREADS];
  thread_state_e                    state_nxt          [LANE_THREADS];
  logic          [LANE_THREADS-1:0] reserve_busy_r;
  logic          [LANE_THREADS-1:0] marker_pend_r;
  window_state_e                    window_r           [LANE_THREADS];
  window_state_e                    window_nxt         [LANE_THREADS];
  logic          [LANE_THREADS-1:0] cross_pend_r;
  logic          [LANE_THREADS-1:0] wait_bits;
  logic          [LANE_THREADS-1:0] want_bits;
  logic                             s5_window_there;
  logic                             wake_window_there;
  logic                             s5_cross;
  logic                             wake_cross;

  logic          [LANE_THREADS-1:0] free_bits;
  logic          [LANE_THREADS-1:0] ready_bits;
  logic          [LANE_THREADS-1:0] done_bits;
  logic          [LANE_THREADS-1:0] held_bits;
  // The release arbiter's one-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [LANE_THREADS-1:0] unhold_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             unhold_any;
  logic                             unhold_valid;
  entry_t                           unhold_entry;
  logic          [LANE_THREADS-1:0] fetch_req;
  // The fetch arbiter's one-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [LANE_THREADS-1:0] fetch_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t                           fetch_pick;
  logic                             fetch_pick_valid;
  logic                             fetch_load;
  logic                             fetch_cand_valid_r;
  entry_t                           fetch_cand_r;
  logic                             done_valid;
  entry_t                           done_entry;

  logic          [  PUSH_PORTS-1:0] push_valid;
  entry_t                           push_entry         [  PUSH_PORTS];
  logic          [      RANK_W-1:0] push_rank          [  PUSH_PORTS];
  logic          [     COUNT_W-1:0] push_count;
  entry_t                           push_first;
  entry_t                           queue_r            [LANE_THREADS];
  entry_t                           write_ptr_r;
  entry_t                           read_ptr_r;
  logic          [     COUNT_W-1:0] count_r;
  logic          [     COUNT_W-1:0] count_nxt;
  logic                             head_valid_r;
  logic                             head_valid_nxt;
  entry_t                           head_entry_r;
  entry_t                           head_entry_nxt;
  logic                             head_more_r;
  logic                             head_more_nxt;

  // Decode the entry states
  always_comb begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      free_bits[e]  = state_r[e] == T_FREE;
      ready_bits[e] = state_r[e] == T_READY;
      wait_bits[e]  = (state_r[e] == T_FETCH) || (state_r[e] == T_REFILL);
      want_bits[e]  = window_r[e] == W_WANT;
      done_bits[e]  = (state_r[e] == T_ENDING) && !reserve_busy_r[e] && !marker_pend_r[e]
          && (window_r[e] != W_FLIGHT) && !(fetch_cand_valid_r && fetch_cand_r == ENTRY_W'(e));
      held_bits[e]  = state_r[e] == T_HELD;
      o_parked[e]   = (state_r[e] == T_PARKED) || held_bits[e];
    end
  end

  // Pick the lowest free entry for creation
  always_comb begin
    o_free_valid = |free_bits;
    o_free_entry = '0;
    for (int e = LANE_THREADS - 1; e >= 0; e--) begin
      if (free_bits[e]) o_free_entry = ENTRY_W'(e);
    end
  end

  // Pick the lowest ended entry to free
  always_comb begin
    done_valid = |done_bits;
    done_entry = '0;
    for (int e = LANE_THREADS - 1; e >= 0; e--) begin
      if (done_bits[e]) done_entry = ENTRY_W'(e);
    end
  end

  // Release held threads in rotation while an MSHR is free
  txd_rr_arb #(
      .N(LANE_THREADS)
  ) u_unhold_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (held_bits),
      .i_advance  (unhold_valid),
      .o_grant    (unhold_grant),
      .o_grant_idx(unhold_entry),
      .o_valid    (unhold_any)
  );

  assign unhold_valid = i_hold_release && unhold_any;

  // Find the next window at the end of the current one
  // A window that lands after the step was issued still counts, so the
  // thread goes back to the ready FIFO instead of waiting.
  assign s5_window_there = (window_r[i_s5_entry] == W_AHEAD)
      || (i_win_valid && i_win_entry == i_s5_entry);
  assign wake_window_there = (window_r[i_wake_entry] == W_AHEAD)
      || (i_win_valid && i_win_entry == i_wake_entry);

  // Tell the issue whether the next window is in, and note the crossing
  // The issue then leaves the window end unflagged and the thread stays in
  // its slot. The crossing is done at the write-back that takes the step.
  assign o_issue_ahead = window_r[i_issue_entry] == W_AHEAD;
  assign s5_cross = i_s5_valid && cross_pend_r[i_s5_entry]
      && !i_s5_to_ready && !i_s5_to_parked && !i_s5_to_held;
  assign wake_cross = i_wake_fire && cross_pend_r[i_wake_entry];

  // Collect the entries that become ready
  always_comb begin
    push_valid[PUSH_LOSER]  = i_s5_valid && (i_s5_to_ready || (i_s5_to_fetch && s5_window_there));
    push_entry[PUSH_LOSER]  = i_s5_entry;
    push_valid[PUSH_SWITCH] = i_s6_valid;
    push_entry[PUSH_SWITCH] = i_s6_entry;
    push_valid[PUSH_WAKE]   = i_wake_lost || (i_wake_fire && !i_wake_to_ending
        && (!i_wake_to_fetch || wake_window_there));
    push_entry[PUSH_WAKE]   = i_wake_entry;
    push_valid[PUSH_WINDOW] = i_win_valid && (state_r[i_win_entry] == T_REFILL);
    push_entry[PUSH_WINDOW] = i_win_entry;
    push_valid[PUSH_UNHOLD] = unhold_valid;
    push_entry[PUSH_UNHOLD] = unhold_entry;
  end

  // Rank the pushes of one cycle by port
  always_comb begin
    push_count = '0;
    for (int p = 0; p < PUSH_PORTS; p++) begin
      push_rank[p] = RANK_W'(push_count);
      push_count   = push_count + COUNT_W'(push_valid[p]);
    end
    push_first = '0;
    for (int p = PUSH_PORTS - 1; p >= 0; p--) begin
      if (push_valid[p]) push_first = push_entry[p];
    end
  end

  // Write the pushes at the tail
  // The FIFO has a slot for every thread entry, so it never fills. The slot
  // of the head is kept too, and the read pointer names the slot behind it.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PUSH_PORTS; p++) begin
      if (push_valid[p]) queue_r[write_ptr_r+ENTRY_W'(push_rank[p])] <= push_entry[p];
    end
  end

  // Load the next head
  // Both outcomes are prepared, and the pop only selects one, because it
  // arrives late from the scheduler.
  always_comb begin
    count_nxt = count_r + push_count - COUNT_W'(i_pop);
    if (i_pop) begin
      head_valid_nxt = head_more_r || (push_count != '0);
      head_entry_nxt = head_more_r ? queue_r[read_ptr_r] : push_first;
      head_more_nxt  = count_r + push_count > COUNT_W'(2);
    end else begin
      head_valid_nxt = head_valid_r || (push_count != '0);
      head_entry_nxt = head_valid_r ? head_entry_r : push_first;
      head_more_nxt  = count_r + push_count > COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= ENTRY_W'(1);
      count_r      <= '0;
      head_valid_r <= 1'b0;
      head_entry_r <= '0;
      head_more_r  <= 1'b0;
    end else begin
      write_ptr_r  <= write_ptr_r + ENTRY_W'(push_count);
      read_ptr_r   <= read_ptr_r + ENTRY_W'(i_pop);
      count_r      <= count_nxt;
      head_valid_r <= head_valid_nxt;
      head_entry_r <= head_entry_nxt;
      head_more_r  <= head_more_nxt;
    end
  end

  assign o_ready_valid = head_valid_r;
  assign o_ready_entry = head_entry_r;
  assign o_ready_more  = head_more_r;

  // Hold the next window fetch in a register, so that the fetch ports
  // arbitrate between lanes on flops
  // Prefetches and the fetches of waiting threads take turns. Putting the
  // waiting threads first starves the prefetches whenever the ports are busy,
  // and then most threads wait at the end of every window. Without
  // PREFETCH_PAGE_END a window that finishes a page is fetched only when its
  // thread waits for it, because its page report must not pass the thread's
  // end report.
  always_comb begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      fetch_req[e] = want_bits[e] && (state_r[e] != T_ENDING)
          && (wait_bits[e] || PREFETCH_PAGE_END || !i_page_end[e])
          && !(fetch_cand_valid_r && fetch_cand_r == ENTRY_W'(e));
    end
  end

  assign fetch_load = !fetch_cand_valid_r || i_fetch_taken;

  txd_rr_arb #(
      .N(LANE_THREADS)
  ) u_fetch_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fetch_req),
      .i_advance  (fetch_load),
      .o_grant    (fetch_grant),
      .o_grant_idx(fetch_pick),
      .o_valid    (fetch_pick_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_cand_valid_r <= 1'b0;
    end else if (fetch_load) begin
      fetch_cand_valid_r <= fetch_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_load) begin
      fetch_cand_r <= fetch_pick;
    end
  end

  assign o_fetch_valid = fetch_cand_valid_r;
  assign o_fetch_entry = fetch_cand_r;

  // Let the operand collector read the pages of the next candidate as it loads
  assign o_fetch_load  = fetch_load && fetch_pick_valid;
  assign o_fetch_pick  = fetch_pick;

  // Return the state of a thread that reached the end of its window
  function automatic thread_state_e fetch_wait(input entry_t e, input logic there);
    if (there) return T_READY;
    if ((window_r[e] == W_FLIGHT) || (i_fetch_taken && fetch_cand_r == e)) return T_REFILL;
    return T_FETCH;
  endfunction

  // Next entry states
  always_comb begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      state_nxt[e] = state_r[e];
      if (i_create_valid && o_free_entry == ENTRY_W'(e)) begin
        state_nxt[e] = T_FETCH;
      end
      if (i_pop && head_entry_r == ENTRY_W'(e)) begin
        state_nxt[e] = T_ACTIVE;
      end
      if (i_fetch_taken && fetch_cand_r == ENTRY_W'(e) && state_r[e] == T_FETCH) begin
        state_nxt[e] = T_REFILL;
      end
      if (i_s5_valid && i_s5_entry == ENTRY_W'(e)) begin
        if (i_s5_to_ready) state_nxt[e] = T_READY;
        if (i_s5_to_parked) state_nxt[e] = T_PARKED;
        if (i_s5_to_fetch) state_nxt[e] = fetch_wait(ENTRY_W'(e), s5_window_there);
        if (i_s5_to_ending) state_nxt[e] = T_ENDING;
        if (i_s5_to_held) state_nxt[e] = T_HELD;
      end
      if (unhold_valid && unhold_entry == ENTRY_W'(e)) begin
        state_nxt[e] = T_READY;
      end
      if (i_s6_valid && i_s6_entry == ENTRY_W'(e)) begin
        state_nxt[e] = T_READY;
      end
      if (i_wake_fire && i_wake_entry == ENTRY_W'(e)) begin
        state_nxt[e] = T_READY;
        if (i_wake_to_fetch) state_nxt[e] = fetch_wait(ENTRY_W'(e), wake_window_there);
        if (i_wake_to_ending) state_nxt[e] = T_ENDING;
      end
      if (i_wake_lost && i_wake_entry == ENTRY_W'(e)) begin
        state_nxt[e] = T_READY;
      end
      if (i_win_valid && i_win_entry == ENTRY_W'(e) && state_r[e] == T_REFILL) begin
        state_nxt[e] = T_READY;
      end
      if (done_valid && done_entry == ENTRY_W'(e)) begin
        state_nxt[e] = T_FREE;
      end
    end
  end

  // Next window states
  always_comb begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      window_nxt[e] = window_r[e];
      if (i_issue_valid && i_issue_entry == ENTRY_W'(e) && i_issue_more
          && window_r[e] == W_NONE) begin
        window_nxt[e] = W_WANT;
      end
      if (i_fetch_taken && fetch_cand_r == ENTRY_W'(e)) begin
        window_nxt[e] = W_FLIGHT;
      end
      if (i_win_valid && i_win_entry == ENTRY_W'(e)) begin
        window_nxt[e] = W_AHEAD;
      end
      if ((s5_cross && i_s5_entry == ENTRY_W'(e)) || (wake_cross && i_wake_entry == ENTRY_W'(e))) begin
        window_nxt[e] = W_NONE;
      end
      if (push_valid[PUSH_WINDOW] && i_win_entry == ENTRY_W'(e)) begin
        window_nxt[e] = W_NONE;
      end
      if (push_valid[PUSH_LOSER] && i_s5_to_fetch && i_s5_entry == ENTRY_W'(e)) begin
        window_nxt[e] = W_NONE;
      end
      if (push_valid[PUSH_WAKE] && i_wake_fire && i_wake_to_fetch && i_wake_entry == ENTRY_W'(e)) begin
        window_nxt[e] = W_NONE;
      end
      if (i_create_valid && o_free_entry == ENTRY_W'(e)) begin
        window_nxt[e] = W_WANT;
      end
      if (done_valid && done_entry == ENTRY_W'(e)) begin
        window_nxt[e] = W_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < LANE_THREADS; e++) begin
        state_r[e]  <= T_FREE;
        window_r[e] <= W_NONE;
      end
      cross_pend_r <= '0;
      reserve_busy_r <= '0;
      marker_pend_r  <= '0;
    end else begin
      state_r  <= state_nxt;
      window_r <= window_nxt;
      for (int e = 0; e < LANE_THREADS; e++) begin
        if ((s5_cross && i_s5_entry == ENTRY_W'(e)) || (wake_cross && i_wake_entry == ENTRY_W'(e))) begin
          cross_pend_r[e] <= 1'b0;
        end
        if (i_issue_valid && i_issue_entry == ENTRY_W'(e)) begin
          cross_pend_r[e] <= i_issue_window_end && o_issue_ahead;
        end
        if (i_release_valid && i_release_entry == ENTRY_W'(e)) begin
          reserve_busy_r[e] <= 1'b0;
        end
        if ((i_s5_valid && i_s5_reserve_set && i_s5_entry == ENTRY_W'(e))
            || (i_wake_fire && i_wake_reserve_set && i_wake_entry == ENTRY_W'(e))) begin
          reserve_busy_r[e] <= 1'b1;
        end
        if (i_marker_sent && i_marker_entry == ENTRY_W'(e)) begin
          marker_pend_r[e] <= 1'b0;
        end
        if ((i_s5_valid && i_s5_marker && i_s5_entry == ENTRY_W'(e))
            || (i_wake_fire && i_wake_marker && i_wake_entry == ENTRY_W'(e))) begin
          marker_pend_r[e] <= 1'b1;
        end
      end
    end
  end

  assign o_reserve_busy  = reserve_busy_r;
  assign o_credit_return = done_valid;
  assign o_holds_thread  = !(&free_bits);

`ifndef SYNTHESIS
  for (genvar e = 0; e < LANE_THREADS; e++) begin : g_check
    a_wait_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((state_r[e] != T_FETCH) || (window_r[e] == W_WANT))
        && ((state_r[e] != T_REFILL) || (window_r[e] == W_FLIGHT)))
    else $error("txd_lane_queue: entry %0d waits with no window on the way", e);
    a_free_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[e] == T_FREE |-> window_r[e] == W_NONE && !cross_pend_r[e])
    else $error("txd_lane_queue: free entry %0d keeps a window state", e);
    a_held_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[e] == T_HELD |-> !marker_pend_r[e])
    else $error("txd_lane_queue: held entry %0d has a marker pending", e);
    a_free_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[e] == T_FREE |-> !reserve_busy_r[e] && !marker_pend_r[e])
    else $error("txd_lane_queue: free entry %0d holds a pool entry or marker", e);
    a_marker_ending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        marker_pend_r[e] |-> state_r[e] == T_ENDING)
    else $error("txd_lane_queue: marker of entry %0d pending outside ending", e);
    a_release_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_release_valid && i_release_entry == ENTRY_W'(e) |-> reserve_busy_r[e])
    else $error("txd_lane_queue: release of entry %0d without a reserve", e);
  end

  a_create_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_create_valid |-> o_free_valid)
  else $error("txd_lane_queue: creation without a free entry");
  a_ready_more :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready_more == !$onehot0(ready_bits))
  else $error("txd_lane_queue: ready count after a pop is wrong");
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_ready_valid)
  else $error("txd_lane_queue: pop of an empty ready queue");
  a_ready_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) == $countones(ready_bits))
  else
    $error(
        "txd_lane_queue: ready FIFO holds %0d, %0d entries ready", count_r, $countones(ready_bits)
    );
  a_head_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r == (count_r != '0) && head_more_r == (count_r > COUNT_W'(1)))
  else $error("txd_lane_queue: ready FIFO head flags disagree with its count");
  a_head_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r |-> state_r[head_entry_r] == T_READY)
  else $error("txd_lane_queue: ready FIFO head %0d is not ready", head_entry_r);
  a_s5_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s5_valid |-> state_r[i_s5_entry] == T_ACTIVE)
  else $error("txd_lane_queue: result for an entry that is not active");
  a_s5_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s5_valid |-> $onehot0(
      {i_s5_to_ready, i_s5_to_parked, i_s5_to_fetch, i_s5_to_ending, i_s5_to_held}
  ))
  else $error("txd_lane_queue: write-back names two targets");
  a_s6_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s6_valid |-> state_r[i_s6_entry] == T_ACTIVE)
  else $error("txd_lane_queue: switched entry is not active");
  a_s5_s6_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s5_valid && i_s6_valid |-> i_s5_entry != i_s6_entry)
  else $error("txd_lane_queue: write-back and switch name one entry");
  a_unhold_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unhold_valid |-> state_r[unhold_entry] == T_HELD)
  else $error("txd_lane_queue: release of an entry that is not held");
  c_unhold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) unhold_valid);
  a_wake_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake_fire || i_wake_lost |-> state_r[i_wake_entry] == T_PARKED)
  else $error("txd_lane_queue: wake for an entry that is not parked");
  a_wake_lost_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wake_fire && i_wake_lost))
  else $error("txd_lane_queue: wake both taken and sent back");
  c_wake_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wake_lost);
  a_fetch_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_cand_valid_r |-> window_r[fetch_cand_r] == W_WANT)
  else $error("txd_lane_queue: window fetch held for an entry that does not want one");
  a_win_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid |-> window_r[i_win_entry] == W_FLIGHT)
  else $error("txd_lane_queue: window for an entry with none in flight");
  a_s5_fetch_coming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s5_valid && i_s5_to_fetch |-> window_r[i_s5_entry] != W_NONE)
  else $error("txd_lane_queue: entry %0d waits for a window never asked for", i_s5_entry);
  a_wake_fetch_coming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake_fire && i_wake_to_fetch |-> window_r[i_wake_entry] != W_NONE)
  else $error("txd_lane_queue: entry %0d waits for a window never asked for", i_wake_entry);
  a_cross_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!s5_cross || window_r[i_s5_entry] == W_AHEAD)
      && (!wake_cross || window_r[i_wake_entry] == W_AHEAD))
  else $error("txd_lane_queue: window crossed without the next one in");
  c_cross :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s5_cross);
  c_late_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s5_valid && i_s5_to_fetch && s5_window_there);
  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s5_valid && i_s5_reserve_set |-> !reserve_busy_r[i_s5_entry])
  else $error("txd_lane_queue: second reserve taken");
  a_wake_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake_fire && i_wake_reserve_set |-> !reserve_busy_r[i_wake_entry])
  else $error("txd_lane_queue: second reserve taken at a wake");

  for (genvar p = 0; p < PUSH_PORTS; p++) begin : g_push_check
    a_push_unqueued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push_valid[p] |-> state_r[push_entry[p]] != T_READY)
    else $error("txd_lane_queue: push of entry %0d, already in the ready FIFO", push_entry[p]);
    a_push_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push_valid[p] |-> state_nxt[push_entry[p]] == T_READY)
    else $error("txd_lane_queue: push of entry %0d, which does not become ready", push_entry[p]);
  end
`endif

endmodule
