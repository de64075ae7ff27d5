// Issue slots and steps of one cluster for the accounting

module txd_acct_xpipe_mon
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    parameter int CLUSTER_ID = 0
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic    [NUM_LANES-1:0] i_issue_valid,
    input logic    [NUM_LANES-1:0] i_hot_served,
    input logic    [NUM_LANES-1:0] o_result_valid,
    input result_t                 o_result      [NUM_LANES],
    input logic    [NUM_LANES-1:0] i_wake_fire,
    input wake_t                   i_wake        [NUM_LANES]
);

  always @(posedge i_clk) begin
    if (i_rst_n && txd_tb_pkg::txd_acct::open) begin
      if (CLUSTER_ID == 0) begin
        txd_tb_pkg::txd_acct::cycles++;
        txd_tb_pkg::txd_acct::lane_samples++;
      end
      txd_tb_pkg::txd_acct::issue_mask[CLUSTER_ID] = i_issue_valid;
      txd_tb_pkg::txd_acct::hot_hits += $countones(i_hot_served);

      // Take the outcome of each lane that leaves the pipeline, and each wake
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (o_result_valid[lane]) begin
          case (o_result[lane].outcome)
            STEP_HIT: begin
              txd_tb_pkg::txd_acct::lanes_hit++;
              txd_tb_pkg::txd_acct::hit_steps++;
              txd_tb_pkg::txd_acct::step(CLUSTER_ID, lane, int'(o_result[lane].entry));
            end
            STEP_PARKED: txd_tb_pkg::txd_acct::lanes_parked++;
            default: txd_tb_pkg::txd_acct::lanes_lost++;
          endcase
        end
        if (i_wake_fire[lane]) begin
          txd_tb_pkg::txd_acct::wake_steps++;
          txd_tb_pkg::txd_acct::step(CLUSTER_ID, lane, int'(i_wake[lane].entry));
        end
      end
    end else if (i_rst_n) begin
      // Keep the step times of threads that straddle the window's edge
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (o_result_valid[lane] && o_result[lane].outcome == STEP_HIT) begin
          txd_tb_pkg::txd_acct::step(CLUSTER_ID, lane, int'(o_result[lane].entry));
        end
        if (i_wake_fire[lane]) begin
          txd_tb_pkg::txd_acct::step(CLUSTER_ID, lane, int'(i_wake[lane].entry));
        end
      end
    end
  end

  // Charge the empty lanes once every lane monitor has classified the cycle
  always @(negedge i_clk) begin
    if (i_rst_n) txd_tb_pkg::txd_acct::settle(CLUSTER_ID);
  end

endmodule

bind txd_cluster txd_acct_xpipe_mon #(
    .CLUSTER_ID(CLUSTER_ID)
) u_acct_xpipe_mon (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_issue_valid (u_xpipe.s1_valid_r),
    .i_hot_served  (u_xpipe.i_hot_served),
    .o_result_valid(u_xpipe.o_result_valid),
    .o_result      (u_xpipe.o_result),
    .i_wake_fire   (wake_fire),
    .i_wake        (wake)
);
