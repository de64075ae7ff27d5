// Thread states of one lane for the accounting

module txd_acct_lane_mon
  import txd_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_create_valid,
    input entry_t                    o_free_entry,
    input logic                      i_pop,
    input entry_t                    o_ready_entry,
    input logic                      i_s5_valid,
    input entry_t                    i_s5_entry,
    input logic                      i_s6_valid,
    input entry_t                    i_s6_entry,
    input logic   [LANE_THREADS-1:0] i_free,
    input logic   [LANE_THREADS-1:0] i_ready,
    input logic   [LANE_THREADS-1:0] i_wait,
    input logic   [LANE_THREADS-1:0] o_parked,
    input logic                      i_s5_cross,
    input logic                      i_wake_cross,
    input logic                      i_s5_late,
    input logic                      i_wake_late,
    input logic                      i_s5_wait,
    input entry_t                    i_wake_entry,
    input logic                      i_wake_wait,
    input logic                      i_fetch_taken,
    input entry_t                    o_fetch_entry,
    input logic                      i_win_valid,
    input entry_t                    i_win_entry
);

  int cluster;
  int lane;
  logic [LANE_THREADS-1:0] active;
  longint unsigned now = 1;
  longint unsigned wait_from[LANE_THREADS];
  bit first[LANE_THREADS];
  longint unsigned taken_at[LANE_THREADS];

  initial begin
    cluster = txd_tb_pkg::txd_acct::path_index($sformatf("%m"), "g_cluster");
    lane = txd_tb_pkg::txd_acct::path_index($sformatf("%m"), "g_lane");
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      active = '0;
    end else begin
      // Classify the cycle that ends here
      // A thread waits for its window only at the end of the current one, so
      // a prefetch in flight for a thread that still steps is not a wait.
      if (txd_tb_pkg::txd_acct::open) begin
        logic [LANE_THREADS-1:0] ending;
        txd_tb_pkg::txd_empty_e cause;
        ending = ~i_free & ~i_ready & ~i_wait & ~o_parked & ~active;
        if (i_ready != '0) cause = txd_tb_pkg::EMPTY_READY;
        else if (active != '0) cause = txd_tb_pkg::EMPTY_ACTIVE;
        else if (o_parked != '0) cause = txd_tb_pkg::EMPTY_PARKED;
        else if (i_wait != '0) cause = txd_tb_pkg::EMPTY_WINDOW;
        else if (ending != '0) cause = txd_tb_pkg::EMPTY_ENDING;
        else cause = txd_tb_pkg::EMPTY_NONE;
        txd_tb_pkg::txd_acct::lane_cause[cluster][lane] = cause;
        txd_tb_pkg::txd_acct::resident_sum[cluster][lane] += $countones(~i_free);
        txd_tb_pkg::txd_acct::ready_sum[cluster][lane] += $countones(i_ready);
      end

      // Follow the entries in a warp slot
      if (i_pop) active[o_ready_entry] = 1'b1;
      if (i_s5_valid) active[i_s5_entry] = 1'b0;
      if (i_s6_valid) active[i_s6_entry] = 1'b0;
      if (i_create_valid) txd_tb_pkg::txd_acct::created(cluster, lane, int'(o_free_entry));

      // Time the waits for a window and the fetches
      if (txd_tb_pkg::txd_acct::open) begin
        txd_tb_pkg::txd_acct::window_in_slot += longint'(i_s5_cross) + longint'(i_wake_cross);
        txd_tb_pkg::txd_acct::window_late += longint'(i_s5_late) + longint'(i_wake_late);
        if (i_fetch_taken) taken_at[o_fetch_entry] = now;
        if (i_win_valid && taken_at[i_win_entry] != 0) begin
          txd_tb_pkg::txd_acct::fetches++;
          txd_tb_pkg::txd_acct::fetch_sum += now - taken_at[i_win_entry];
        end
        if (i_win_valid && i_wait[i_win_entry] && wait_from[i_win_entry] != 0) begin
          if (first[i_win_entry]) begin
            txd_tb_pkg::txd_acct::first_waits++;
            txd_tb_pkg::txd_acct::first_wait_sum += now - wait_from[i_win_entry];
          end else begin
            txd_tb_pkg::txd_acct::window_waits++;
            txd_tb_pkg::txd_acct::window_wait_sum += now - wait_from[i_win_entry];
          end
        end
      end
      if (i_win_valid) taken_at[i_win_entry] = 0;
      if (i_win_valid && i_wait[i_win_entry]) wait_from[i_win_entry] = 0;
      if (i_s5_wait) begin
        wait_from[i_s5_entry] = now;
        first[i_s5_entry] = 1'b0;
      end
      if (i_wake_wait) begin
        wait_from[i_wake_entry] = now;
        first[i_wake_entry] = 1'b0;
      end
      if (i_create_valid) begin
        wait_from[o_free_entry] = now;
        first[o_free_entry] = 1'b1;
      end
      now++;
    end
  end

endmodule

bind txd_lane_queue txd_acct_lane_mon u_acct_lane_mon (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_create_valid(i_create_valid),
    .o_free_entry  (o_free_entry),
    .i_pop         (i_pop),
    .o_ready_entry (o_ready_entry),
    .i_s5_valid    (i_s5_valid),
    .i_s5_entry    (i_s5_entry),
    .i_s6_valid    (i_s6_valid),
    .i_s6_entry    (i_s6_entry),
    .i_free        (free_bits),
    .i_ready       (ready_bits),
    .i_wait        (wait_bits),
    .o_parked      (o_parked),
    .i_s5_cross    (s5_cross),
    .i_wake_cross  (wake_cross),
    .i_s5_late     (i_s5_valid && i_s5_to_fetch && s5_window_there),
    .i_wake_late   (i_wake_fire && i_wake_to_fetch && wake_window_there),
    .i_s5_wait     (i_s5_valid && i_s5_to_fetch && !s5_window_there),
    .i_wake_entry  (i_wake_entry),
    .i_wake_wait   (i_wake_fire && i_wake_to_fetch && !wake_window_there),
    .i_fetch_taken (i_fetch_taken),
    .o_fetch_entry (o_fetch_entry),
    .i_win_valid   (i_win_valid),
    .i_win_entry   (i_win_entry)
);
