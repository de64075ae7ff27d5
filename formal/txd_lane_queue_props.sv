// Lane queue conservation properties

module txd_lane_queue_props
  import txd_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      o_free_valid,
    input entry_t                    o_free_entry,
    input logic                      i_create_valid,
    input logic                      o_ready_valid,
    input entry_t                    o_ready_entry,
    input logic                      i_pop,
    input logic                      i_s5_valid,
    input entry_t                    i_s5_entry,
    input logic                      i_s5_to_ready,
    input logic                      i_s5_to_parked,
    input logic                      i_s5_to_fetch,
    input logic                      i_s5_to_ending,
    input logic                      i_s5_to_held,
    input logic                      i_hold_release,
    input logic                      unhold_valid,
    input entry_t                    unhold_entry,
    input logic                      i_s5_reserve_set,
    input logic                      i_s5_marker,
    input logic                      i_s6_valid,
    input entry_t                    i_s6_entry,
    input logic                      i_issue_valid,
    input entry_t                    i_issue_entry,
    input logic                      i_wake_fire,
    input logic                      i_wake_lost,
    input entry_t                    i_wake_entry,
    input logic                      i_wake_to_fetch,
    input logic                      i_wake_to_ending,
    input logic                      i_wake_reserve_set,
    input logic                      i_wake_marker,
    input logic                      o_fetch_valid,
    input entry_t                    o_fetch_entry,
    input logic                      i_fetch_taken,
    input logic                      i_win_valid,
    input entry_t                    i_win_entry,
    input logic                      i_release_valid,
    input entry_t                    i_release_entry,
    input logic                      i_marker_sent,
    input entry_t                    i_marker_entry,
    input logic   [LANE_THREADS-1:0] o_reserve_busy,
    input logic                      o_credit_return,
    input logic   [LANE_THREADS-1:0] marker_pend,
    input logic                      done_valid,
    input entry_t                    done_entry
);

  localparam int COUNT_W = ENTRY_W + 2;
  localparam logic [2:0] T_FREE = 3'd0;
  localparam logic [2:0] T_READY = 3'd1;
  localparam logic [2:0] T_ACTIVE = 3'd2;
  localparam logic [2:0] T_PARKED = 3'd3;
  localparam logic [2:0] T_FETCH = 3'd4;
  localparam logic [2:0] T_REFILL = 3'd5;
  localparam logic [2:0] T_ENDING = 3'd6;
  localparam logic [2:0] T_HELD = 3'd7;
  localparam logic [1:0] W_NONE = 2'd0;
  localparam logic [1:0] W_FLIGHT = 2'd2;
  localparam logic [1:0] W_AHEAD = 2'd3;

  // Internal view of the entry states and of their next windows
  logic [2:0] state [LANE_THREADS];
  logic [1:0] window[LANE_THREADS];

  always_comb begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      state[e]  = txd_lane_queue.state_r[e];
      window[e] = txd_lane_queue.window_r[e];
    end
  end

  // Decode the events of each entry and the state each one leads to
  logic [LANE_THREADS-1:0] ev_create;
  logic [LANE_THREADS-1:0] ev_pop;
  logic [LANE_THREADS-1:0] ev_s5;
  logic [LANE_THREADS-1:0] ev_s6;
  logic [LANE_THREADS-1:0] ev_wake;
  logic [LANE_THREADS-1:0] ev_fetch;
  logic [LANE_THREADS-1:0] ev_win;
  logic [LANE_THREADS-1:0] ev_done;
  logic [LANE_THREADS-1:0] ev_unhold;
  logic [LANE_THREADS-1:0] ev_push;
  logic [             2:0] expect_nxt   [LANE_THREADS];
  logic [LANE_THREADS-1:0] one_event_ok;
  logic [             2:0] s5_target;
  logic [             2:0] wake_target;
  logic                    taken_any;

  // Return where a thread at the end of its window goes
  // It steps on when its next window is in or lands in this cycle, and
  // otherwise waits, with the fetch on its way or not yet taken.
  function automatic logic [2:0] window_end_target(input entry_t e);
    if (window[e] == W_AHEAD || (i_win_valid && i_win_entry == e)) return T_READY;
    if (window[e] == W_FLIGHT || (taken_any && o_fetch_entry == e)) return T_REFILL;
    return T_FETCH;
  endfunction

  always_comb begin
    taken_any = i_fetch_taken && o_fetch_valid;
    s5_target = i_s5_to_ready ? T_READY : i_s5_to_parked ? T_PARKED
              : i_s5_to_fetch ? window_end_target(i_s5_entry) : i_s5_to_held ? T_HELD : T_ENDING;
    wake_target = i_wake_lost ? T_READY : i_wake_to_fetch ? window_end_target(i_wake_entry)
                : i_wake_to_ending ? T_ENDING : T_READY;
    for (int e = 0; e < LANE_THREADS; e++) begin
      ev_create[e] = i_create_valid && o_free_entry == ENTRY_W'(e);
      ev_pop[e] = i_pop && o_ready_valid && o_ready_entry == ENTRY_W'(e);
      ev_s5[e]     = i_s5_valid && i_s5_entry == ENTRY_W'(e)
          && (i_s5_to_ready || i_s5_to_parked || i_s5_to_fetch || i_s5_to_ending || i_s5_to_held);
      ev_s6[e] = i_s6_valid && i_s6_entry == ENTRY_W'(e);
      ev_wake[e] = (i_wake_fire || i_wake_lost) && i_wake_entry == ENTRY_W'(e);
      ev_fetch[e] = taken_any && o_fetch_entry == ENTRY_W'(e) && state[e] == T_FETCH;
      ev_win[e] = i_win_valid && i_win_entry == ENTRY_W'(e) && state[e] == T_REFILL;
      ev_done[e] = done_valid && done_entry == ENTRY_W'(e);
      ev_unhold[e] = unhold_valid && unhold_entry == ENTRY_W'(e);
      one_event_ok[e] = $countones({ev_create[e], ev_pop[e], ev_s5[e], ev_s6[e], ev_wake[e],
                                    ev_fetch[e], ev_win[e], ev_done[e], ev_unhold[e]}) <= 1;
      expect_nxt[e] = state[e];
      if (ev_create[e]) expect_nxt[e] = T_FETCH;
      if (ev_pop[e]) expect_nxt[e] = T_ACTIVE;
      if (ev_s5[e]) expect_nxt[e] = s5_target;
      if (ev_s6[e]) expect_nxt[e] = T_READY;
      if (ev_wake[e]) expect_nxt[e] = wake_target;
      if (ev_fetch[e]) expect_nxt[e] = T_REFILL;
      if (ev_win[e]) expect_nxt[e] = T_READY;
      if (ev_done[e]) expect_nxt[e] = T_FREE;
      if (ev_unhold[e]) expect_nxt[e] = T_READY;
      ev_push[e] = state[e] != T_READY && expect_nxt[e] == T_READY;
    end
  end

  // Check the environment
  logic env_ok;

  always_comb begin
    env_ok = 1'b1;
    if (i_create_valid && !o_free_valid) env_ok = 1'b0;
    if (i_pop && !o_ready_valid) env_ok = 1'b0;
    if (i_fetch_taken && !o_fetch_valid) env_ok = 1'b0;
    if (i_s5_valid && (state[i_s5_entry] != T_ACTIVE || $countones(
            {i_s5_to_ready, i_s5_to_parked, i_s5_to_fetch, i_s5_to_ending, i_s5_to_held}
        ) > 1 || (i_s5_marker && !i_s5_to_ending) ||
            (i_s5_reserve_set && o_reserve_busy[i_s5_entry]))) begin
      env_ok = 1'b0;
    end
    if (i_s6_valid
        && (state[i_s6_entry] != T_ACTIVE || (i_s5_valid && i_s5_entry == i_s6_entry))) begin
      env_ok = 1'b0;
    end
    if (i_wake_fire && (state[i_wake_entry] != T_PARKED
        || (i_wake_to_fetch && i_wake_to_ending)
        || (i_wake_marker && !i_wake_to_ending)
        || (i_wake_reserve_set && o_reserve_busy[i_wake_entry]))) begin
      env_ok = 1'b0;
    end
    if (i_wake_lost && (state[i_wake_entry] != T_PARKED || i_wake_fire)) env_ok = 1'b0;
    if (i_win_valid && window[i_win_entry] != W_FLIGHT) env_ok = 1'b0;
    if (i_s5_valid && i_s5_to_fetch && window[i_s5_entry] == W_NONE) env_ok = 1'b0;
    if (i_wake_fire && i_wake_to_fetch && window[i_wake_entry] == W_NONE) env_ok = 1'b0;
    if (i_issue_valid && state[i_issue_entry] != T_ACTIVE) env_ok = 1'b0;
    if (i_release_valid && !o_reserve_busy[i_release_entry]) env_ok = 1'b0;
    if (i_marker_sent && !marker_pend[i_marker_entry]) env_ok = 1'b0;
  end

  // Count live entries and queued entries
  logic [COUNT_W-1:0] live_r;
  logic [COUNT_W-1:0] queued_r;
  logic [COUNT_W-1:0] live_now;
  logic [COUNT_W-1:0] ready_now;
  logic [COUNT_W-1:0] held_now;

  always_comb begin
    live_now  = '0;
    ready_now = '0;
    held_now  = '0;
    for (int e = 0; e < LANE_THREADS; e++) begin
      held_now += COUNT_W'(state[e] == T_HELD);
      live_now += COUNT_W'(state[e] != T_FREE);
      ready_now += COUNT_W'(state[e] == T_READY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= '0;
      queued_r <= '0;
    end else begin
      live_r   <= live_r + COUNT_W'(i_create_valid) - COUNT_W'(o_credit_return);
      queued_r <= queued_r + COUNT_W'($countones(ev_push)) - COUNT_W'(i_pop);
    end
  end

  // Count pops and fetches that pass each waiting entry
  logic [COUNT_W-1:0] ready_wait_r[LANE_THREADS];
  logic [COUNT_W-1:0] fetch_wait_r[LANE_THREADS];
  logic [COUNT_W-1:0] held_wait_r [LANE_THREADS];
  logic [        2:0] expect_r    [LANE_THREADS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < LANE_THREADS; e++) begin
        ready_wait_r[e] <= '0;
        fetch_wait_r[e] <= '0;
        held_wait_r[e] <= '0;
        expect_r[e] <= T_FREE;
      end
    end else begin
      for (int e = 0; e < LANE_THREADS; e++) begin
        expect_r[e] <= expect_nxt[e];
        if (expect_nxt[e] != T_READY) begin
          ready_wait_r[e] <= '0;
        end else if (state[e] == T_READY && i_pop && !ev_pop[e]) begin
          ready_wait_r[e] <= ready_wait_r[e] + 1'b1;
        end
        if (expect_nxt[e] != T_HELD) begin
          held_wait_r[e] <= '0;
        end else if (state[e] == T_HELD && unhold_valid && !ev_unhold[e]) begin
          held_wait_r[e] <= held_wait_r[e] + 1'b1;
        end
        if (expect_nxt[e] != T_FETCH) begin
          fetch_wait_r[e] <= '0;
        end else if (state[e] == T_FETCH && taken_any && !ev_fetch[e]) begin
          fetch_wait_r[e] <= fetch_wait_r[e] + 1'b1;
        end
      end
    end
  end

  // Number the pushes of one cycle by port
  localparam int PORT_W = 3;

  logic [PORT_W-1:0] push_port[LANE_THREADS];

  always_comb begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      push_port[e] = ev_s5[e] ? PORT_W'(0) : ev_s6[e] ? PORT_W'(1)
                   : ev_wake[e] ? PORT_W'(2) : ev_win[e] ? PORT_W'(3) : PORT_W'(4);
    end
  end

  // Count the queued entries ahead of each ready entry
  logic [COUNT_W-1:0] ahead_r  [LANE_THREADS];
  logic [COUNT_W-1:0] ahead_nxt[LANE_THREADS];

  always_comb begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      ahead_nxt[e] = ahead_r[e];
      if (ev_push[e]) begin
        ahead_nxt[e] = ready_now - COUNT_W'(i_pop);
        for (int f = 0; f < LANE_THREADS; f++) begin
          if (ev_push[f] && push_port[f] < push_port[e]) ahead_nxt[e] = ahead_nxt[e] + 1'b1;
        end
      end else if (state[e] == T_READY && i_pop && !ev_pop[e]) begin
        ahead_nxt[e] = ahead_r[e] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < LANE_THREADS; e++) begin
        ahead_r[e] <= '0;
      end
    end else begin
      ahead_r <= ahead_nxt;
    end
  end

  // Internal view of the ready FIFO
  logic   [COUNT_W-1:0] fifo_count;
  logic                 fifo_head_valid;
  logic                 fifo_head_more;
  entry_t               fifo_head;
  entry_t               fifo_read_ptr;
  entry_t               fifo_write_ptr;
  entry_t               fifo_slot       [LANE_THREADS];

  always_comb begin
    fifo_count = COUNT_W'(txd_lane_queue.count_r);
    fifo_head_valid = txd_lane_queue.head_valid_r;
    fifo_head_more = txd_lane_queue.head_more_r;
    fifo_head = txd_lane_queue.head_entry_r;
    fifo_read_ptr = txd_lane_queue.read_ptr_r;
    fifo_write_ptr = txd_lane_queue.write_ptr_r;
    for (int e = 0; e < LANE_THREADS; e++) begin
      fifo_slot[e] = txd_lane_queue.queue_r[e];
    end
  end

  // Property terms
  logic fifo_ok;
  logic order_ok;
  logic release_ok;
  logic track_ok;
  logic wait_ok;
  logic credit_ok;

  always_comb begin
    release_ok = (unhold_valid == (i_hold_release && held_now != '0))
        && (!unhold_valid || state[unhold_entry] == T_HELD);
    track_ok = 1'b1;
    wait_ok = 1'b1;
    order_ok = 1'b1;
    fifo_ok = fifo_count == ready_now && fifo_head_valid == (ready_now != '0)
        && fifo_head_more == (ready_now > COUNT_W'(1))
        && fifo_write_ptr == fifo_read_ptr - 1'b1 + ENTRY_W'(ready_now);
    for (int e = 0; e < LANE_THREADS; e++) begin
      if (int'(held_wait_r[e]) > LANE_THREADS - 1) wait_ok = 1'b0;
      if (state[e] != expect_r[e]) track_ok = 1'b0;
      if (int'(ready_wait_r[e]) > LANE_THREADS - 1) wait_ok = 1'b0;
      if (int'(fetch_wait_r[e]) > LANE_THREADS) wait_ok = 1'b0;
      if (ev_pop[e] && ahead_r[e] != '0) order_ok = 1'b0;
      if (state[e] == T_READY && ahead_r[e] >= ready_now) order_ok = 1'b0;
      if (state[e] == T_READY
          && fifo_slot[fifo_read_ptr-1'b1+ENTRY_W'(ahead_r[e])] != ENTRY_W'(e)) begin
        fifo_ok = 1'b0;
      end
      if (state[e] == T_READY && ahead_r[e] == '0 && fifo_head != ENTRY_W'(e)) fifo_ok = 1'b0;
      if (state[e] != T_READY && ready_wait_r[e] != '0) wait_ok = 1'b0;
      if (state[e] == T_READY && int'(ready_wait_r[e]) + int'(ahead_r[e]) > LANE_THREADS - 1) begin
        wait_ok = 1'b0;
      end
      for (int f = 0; f < e; f++) begin
        if (state[e] == T_READY && state[f] == T_READY && ahead_r[e] == ahead_r[f]) order_ok = 1'b0;
      end
    end
    credit_ok = !o_credit_return
        || (state[done_entry] == T_ENDING && !o_reserve_busy[done_entry]
            && !marker_pend[done_entry] && window[done_entry] != W_FLIGHT
            && !(o_fetch_valid && o_fetch_entry == done_entry));
  end

`ifdef FORMAL
  logic wait_full;

  assign wait_full = int'(ready_wait_r[0]) == LANE_THREADS - 1;

  logic held_full;

  assign held_full = int'(held_wait_r[0]) == LANE_THREADS - 1;

  // Hold reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (env_ok);
  end

  // Proof properties
  a_release :
  assert property (@(posedge i_clk) !i_rst_n || release_ok);
  a_one_event :
  assert property (@(posedge i_clk) !i_rst_n || one_event_ok == '1);
  a_event_applied :
  assert property (@(posedge i_clk) !i_rst_n || track_ok);
  a_live_count :
  assert property (@(posedge i_clk) !i_rst_n || live_r == live_now);
  a_queued_count :
  assert property (@(posedge i_clk) !i_rst_n || queued_r == ready_now);
  a_pop_ready :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || state[o_ready_entry] == T_READY);
  a_wait_bound :
  assert property (@(posedge i_clk) !i_rst_n || wait_ok);
  a_pop_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);
  a_fifo_image :
  assert property (@(posedge i_clk) !i_rst_n || fifo_ok);
  a_credit_clean :
  assert property (@(posedge i_clk) !i_rst_n || credit_ok);

  // Reachability
  c_ready_wait :
  cover property (@(posedge i_clk) i_rst_n && wait_full);
  c_held_wait :
  cover property (@(posedge i_clk) i_rst_n && held_full);
  c_lane_full :
  cover property (@(posedge i_clk) i_rst_n && !o_free_valid && o_credit_return);
  c_pushes_at_pop :
  cover property (@(posedge i_clk) i_rst_n && i_pop && $countones(ev_push) > 2);

`else
  // Concurrent properties
  a_env :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) env_ok)
  else $error("txd_lane_queue_props: request breaks the lane queue contract");
  a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_ok)
  else $error("txd_lane_queue_props: held thread not released while an MSHR is free");
  a_live_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r == live_now)
  else
    $error(
        "txd_lane_queue_props: entry lost or duplicated, %0d live, %0d expected", live_now, live_r
    );
  a_queued_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r == ready_now)
  else
    $error(
        "txd_lane_queue_props: ready queue holds %0d, %0d pushed and not popped",
        ready_now,
        queued_r
    );
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop |-> state[o_ready_entry] == T_READY)
  else $error("txd_lane_queue_props: pop of an entry that is not ready");
  a_credit_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_return |-> credit_ok)
  else $error("txd_lane_queue_props: credit returned for an entry still holding the pool");

  a_event_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_ok)
  else $error("txd_lane_queue_props: entry did not take its move");
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_ok)
  else $error("txd_lane_queue_props: ready, held or waiting entry passed over too often");
  a_pop_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok)
  else
    $error(
        "txd_lane_queue_props: pop of entry %0d ahead of an entry pushed before it", o_ready_entry
    );

  a_fifo_image :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_ok)
  else $error("txd_lane_queue_props: ready FIFO does not hold the ready entries in push order");

  for (genvar e = 0; e < LANE_THREADS; e++) begin : g_entry_check
    a_one_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) one_event_ok[e])
    else $error("txd_lane_queue_props: two moves of entry %0d in one cycle", e);
  end
`endif

endmodule

bind txd_lane_queue txd_lane_queue_props u_lane_queue_props (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .o_free_valid      (o_free_valid),
    .o_free_entry      (o_free_entry),
    .i_create_valid    (i_create_valid),
    .o_ready_valid     (o_ready_valid),
    .o_ready_entry     (o_ready_entry),
    .i_pop             (i_pop),
    .i_s5_valid        (i_s5_valid),
    .i_s5_entry        (i_s5_entry),
    .i_s5_to_ready     (i_s5_to_ready),
    .i_s5_to_parked    (i_s5_to_parked),
    .i_s5_to_fetch     (i_s5_to_fetch),
    .i_s5_to_ending    (i_s5_to_ending),
    .i_s5_to_held      (i_s5_to_held),
    .i_hold_release    (i_hold_release),
    .unhold_valid      (unhold_valid),
    .unhold_entry      (unhold_entry),
    .i_s5_reserve_set  (i_s5_reserve_set),
    .i_s5_marker       (i_s5_marker),
    .i_s6_valid        (i_s6_valid),
    .i_s6_entry        (i_s6_entry),
    .i_issue_valid     (i_issue_valid),
    .i_issue_entry     (i_issue_entry),
    .i_wake_fire       (i_wake_fire),
    .i_wake_lost       (i_wake_lost),
    .i_wake_entry      (i_wake_entry),
    .i_wake_to_fetch   (i_wake_to_fetch),
    .i_wake_to_ending  (i_wake_to_ending),
    .i_wake_reserve_set(i_wake_reserve_set),
    .i_wake_marker     (i_wake_marker),
    .o_fetch_valid     (o_fetch_valid),
    .o_fetch_entry     (o_fetch_entry),
    .i_fetch_taken     (i_fetch_taken),
    .i_win_valid       (i_win_valid),
    .i_win_entry       (i_win_entry),
    .i_release_valid   (i_release_valid),
    .i_release_entry   (i_release_entry),
    .i_marker_sent     (i_marker_sent),
    .i_marker_entry    (i_marker_entry),
    .o_reserve_busy    (o_reserve_busy),
    .o_credit_return   (o_credit_return),
    .marker_pend       (marker_pend_r),
    .done_valid        (done_valid),
    .done_entry        (done_entry)
);
