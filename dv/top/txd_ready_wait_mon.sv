// Ready waits and resident threads of one lane

module txd_ready_wait_mon
  import txd_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_create_valid,
    input logic   o_credit_return,
    input logic   o_holds_thread,
    input logic   i_pop,
    input logic   o_ready_valid,
    input entry_t o_ready_entry,
    input logic   i_s5_valid,
    input entry_t i_s5_entry,
    input logic   i_s5_to_ready,
    input logic   i_s5_to_parked,
    input logic   i_s5_to_fetch,
    input logic   i_s5_to_ending,
    input logic   i_s5_to_held,
    input logic   i_unhold_valid,
    input entry_t i_unhold_entry,
    input logic   i_s6_valid,
    input entry_t i_s6_entry,
    input logic   i_wake_fire,
    input logic   i_wake_lost,
    input entry_t i_wake_entry,
    input logic   i_wake_to_fetch,
    input logic   i_wake_to_ending,
    input logic   i_win_valid,
    input entry_t i_win_entry,
    input logic   i_s5_window_there,
    input logic   i_wake_window_there,
    input logic   [LANE_THREADS-1:0] i_waiting
);

  // A thread that ends its window steps on when the next one is in, and only a
  // window for a waiting thread makes it ready
  logic s5_waits;
  logic wake_waits;
  logic win_ready;

  assign s5_waits   = i_s5_to_fetch && !i_s5_window_there;
  assign wake_waits = i_wake_to_fetch && !i_wake_window_there;
  assign win_ready  = i_win_valid && i_waiting[i_win_entry];

  int key = -1;
  longint unsigned now;
  int resident;
  int holds_mismatch;
  bit reported;

  initial begin
    txd_tb_pkg::txd_ready_wait::order_setup();
    txd_tb_pkg::txd_ready_wait::stay_setup();
  end

  always @(posedge i_clk) begin
    now++;
    if (key < 0) key = txd_tb_pkg::txd_ready_wait::lane_of($sformatf("%m"));
    if (key < 0) begin
      // Not matched to a scheduler; lane_of() has reported it
    end else if (!i_rst_n) begin
      txd_tb_pkg::txd_ready_wait::lane_reset(key);
      resident = 0;
      holds_mismatch = 0;
    end else begin
      // Close the waits of the previous cycle's issues first
      txd_tb_pkg::txd_ready_wait::take_issue(key, now - 1);

      // Follow the FIFO head, and check each pop against the order of the ready entries
      txd_tb_pkg::txd_ready_wait::head(key, o_ready_valid, o_ready_entry, now);
      if (i_pop && o_ready_valid) txd_tb_pkg::txd_ready_wait::popped_in_order(key, o_ready_entry, now);

      // Follow the entries into and out of the warp slot
      if (i_pop && o_ready_valid) txd_tb_pkg::txd_ready_wait::taken(key, o_ready_entry, now);
      if (i_s5_valid && (i_s5_to_parked || s5_waits || i_s5_to_ending || i_s5_to_held)) begin
        txd_tb_pkg::txd_ready_wait::left(key, i_s5_entry);
      end
      if (i_s5_valid && !(i_s5_to_ready || i_s5_to_parked || i_s5_to_fetch || i_s5_to_ending || i_s5_to_held)) begin
        txd_tb_pkg::txd_ready_wait::stayed(key, i_s5_entry, now);
      end

      // Open the waits of entries that became ready, and queue them in the order model
      if (i_s5_valid && (i_s5_to_ready || (i_s5_to_fetch && !s5_waits))) begin
        txd_tb_pkg::txd_ready_wait::ready(key, i_s5_entry, now);
        txd_tb_pkg::txd_ready_wait::pushed(key, i_s5_entry, now, 0);
      end
      if (i_s6_valid) begin
        txd_tb_pkg::txd_ready_wait::ready(key, i_s6_entry, now);
        txd_tb_pkg::txd_ready_wait::pushed(key, i_s6_entry, now, 1);
      end
      if (i_wake_lost || (i_wake_fire && !wake_waits && !i_wake_to_ending)) begin
        txd_tb_pkg::txd_ready_wait::ready(key, i_wake_entry, now);
        txd_tb_pkg::txd_ready_wait::pushed(key, i_wake_entry, now, 2);
      end
      if (win_ready) begin
        txd_tb_pkg::txd_ready_wait::ready(key, i_win_entry, now);
        txd_tb_pkg::txd_ready_wait::pushed(key, i_win_entry, now, 3);
      end
      if (i_unhold_valid) begin
        txd_tb_pkg::txd_ready_wait::ready(key, i_unhold_entry, now);
        txd_tb_pkg::txd_ready_wait::pushed(key, i_unhold_entry, now, 4);
      end

      // Count the resident threads, and check the count against the lane's own flag
      resident += int'(i_create_valid) - int'(o_credit_return);
      if ((resident < 0 || resident > LANE_THREADS) && !reported) begin
        reported = 1'b1;
        txd_tb_pkg::tb_error(
            $sformatf("%m: %0d resident threads counted from creations and credits", resident));
      end
      holds_mismatch = (o_holds_thread != (resident > 0)) ? holds_mismatch + 1 : 0;
      if (holds_mismatch > 8 && !reported) begin
        reported = 1'b1;
        txd_tb_pkg::tb_error(
            $sformatf(
            "%m: %0d resident threads counted, but the lane reports %0b", resident, o_holds_thread
            ));
      end
      txd_tb_pkg::txd_ready_wait::sample (key, resident);

      // Look for waits still open past the bound
      if (now % 256 == 0) txd_tb_pkg::txd_ready_wait::check_open(key, now);
    end
  end

endmodule

bind txd_lane_queue txd_ready_wait_mon u_ready_wait_mon (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_create_valid  (i_create_valid),
    .o_credit_return (o_credit_return),
    .o_holds_thread  (o_holds_thread),
    .i_pop           (i_pop),
    .o_ready_valid   (o_ready_valid),
    .o_ready_entry   (o_ready_entry),
    .i_s5_valid      (i_s5_valid),
    .i_s5_entry      (i_s5_entry),
    .i_s5_to_ready   (i_s5_to_ready),
    .i_s5_to_parked  (i_s5_to_parked),
    .i_s5_to_fetch   (i_s5_to_fetch),
    .i_s5_to_ending  (i_s5_to_ending),
    .i_s5_to_held    (i_s5_to_held),
    .i_unhold_valid  (unhold_valid),
    .i_unhold_entry  (unhold_entry),
    .i_s6_valid      (i_s6_valid),
    .i_s6_entry      (i_s6_entry),
    .i_wake_fire     (i_wake_fire),
    .i_wake_lost     (i_wake_lost),
    .i_wake_entry    (i_wake_entry),
    .i_wake_to_fetch (i_wake_to_fetch),
    .i_wake_to_ending(i_wake_to_ending),
    .i_win_valid     (i_win_valid),
    .i_win_entry     (i_win_entry),
    .i_s5_window_there  (s5_window_there),
    .i_wake_window_there(wake_window_there),
    .i_waiting          (wait_bits)
);
