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
    input logic   [LANE_THREADS-1:0] o_parked
);

  int cluster;
  int lane;
  logic [LANE_THREADS-1:0] active;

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
    .o_parked      (o_parked)
);
