// Ready-to-formation wait of every lane thread

module txd_ready_wait_mon
  import txd_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_pop,
    input logic   o_ready_valid,
    input entry_t o_ready_entry,
    input logic   i_s5_valid,
    input entry_t i_s5_entry,
    input logic   i_s5_to_ready,
    input logic   i_s6_valid,
    input entry_t i_s6_entry,
    input logic   i_wake_fire,
    input entry_t i_wake_entry,
    input logic   i_wake_to_fetch,
    input logic   i_wake_to_ending,
    input logic   i_win_valid,
    input entry_t i_win_entry
);

  longint unsigned now;
  longint unsigned since[LANE_THREADS];
  bit is_ready[LANE_THREADS];
  bit reported;

  // Mark an entry ready unless it already is
  function automatic void enter(entry_t entry);
    if (!is_ready[entry]) begin
      is_ready[entry] = 1'b1;
      since[entry] = now;
    end
  endfunction

  always @(posedge i_clk) begin
    now++;
    if (!i_rst_n) begin
      foreach (is_ready[e]) is_ready[e] = 1'b0;
      reported = 1'b0;
    end else begin
      // Close the wait of the head taken into a warp slot
      if (i_pop && o_ready_valid && is_ready[o_ready_entry]) begin
        txd_tb_pkg::txd_ready_wait::taken(now - since[o_ready_entry]);
        is_ready[o_ready_entry] = 1'b0;
      end

      // Check the head, which is the oldest ready entry of the lane
      if (o_ready_valid && is_ready[o_ready_entry] && !reported
          && now - since[o_ready_entry] > txd_tb_pkg::txd_ready_wait::bound) begin
        reported = 1'b1;
        txd_tb_pkg::tb_error($sformatf("%m: thread entry %0d ready for %0d cycles without issue",
                                       o_ready_entry, now - since[o_ready_entry]));
      end

      // Open the waits of entries that became ready
      if (i_s5_valid && i_s5_to_ready) enter(i_s5_entry);
      if (i_s6_valid) enter(i_s6_entry);
      if (i_wake_fire && !i_wake_to_fetch && !i_wake_to_ending) enter(i_wake_entry);
      if (i_win_valid) enter(i_win_entry);
    end
  end

endmodule

bind txd_lane_queue txd_ready_wait_mon u_ready_wait_mon (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_pop           (i_pop),
    .o_ready_valid   (o_ready_valid),
    .o_ready_entry   (o_ready_entry),
    .i_s5_valid      (i_s5_valid),
    .i_s5_entry      (i_s5_entry),
    .i_s5_to_ready   (i_s5_to_ready),
    .i_s6_valid      (i_s6_valid),
    .i_s6_entry      (i_s6_entry),
    .i_wake_fire     (i_wake_fire),
    .i_wake_entry    (i_wake_entry),
    .i_wake_to_fetch (i_wake_to_fetch),
    .i_wake_to_ending(i_wake_to_ending),
    .i_win_valid     (i_win_valid),
    .i_win_entry     (i_win_entry)
);
