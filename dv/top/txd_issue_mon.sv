// Issues of one cluster's warp scheduler

module txd_issue_mon
  import txd_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic   [NUM_LANES-1:0] o_pick_valid,
    input logic   [NUM_LANES-1:0] o_pick_again,
    input entry_t                 o_pick_entry[NUM_LANES]
);

  int cluster;
  longint unsigned now;

  initial cluster = txd_tb_pkg::txd_ready_wait::add_cluster($sformatf("%m"));

  // Record each lane's issue of this cycle; the lane's monitor takes it a cycle later
  always @(posedge i_clk) begin
    now++;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      txd_tb_pkg::txd_ready_wait::issue(cluster * NUM_LANES + lane, now,
                                        i_rst_n && o_pick_valid[lane], o_pick_again[lane],
                                        o_pick_entry[lane]);
    end
  end

endmodule

bind txd_warp_sched txd_issue_mon u_issue_mon (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_pick_valid(o_pick_valid),
    .o_pick_again(o_pick_again),
    .o_pick_entry(o_pick_entry)
);
