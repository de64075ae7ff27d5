// Statistics and error counters

module txd_counters
  import txd_pkg::*;
  import txd_regs_pkg::*;
  import txd_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cnt_inc_t i_inc     [NUM_COUNTERS],
    output cnt_t     o_counters[NUM_COUNTERS],

    // Cluster counters take increments that are already registered
    input  cnt_inc_t i_cluster_inc     [NUM_CLUSTERS][NUM_CLUSTER_COUNTERS],
    output cnt_t     o_cluster_counters[NUM_CLUSTERS][NUM_CLUSTER_COUNTERS]
);

  cnt_inc_t inc_r          [NUM_COUNTERS];
  cnt_t     count_r        [NUM_COUNTERS];
  cnt_t     cluster_count_r[NUM_CLUSTERS] [NUM_CLUSTER_COUNTERS];

  // Register the increments, then add them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        inc_r[i]   <= '0;
        count_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        inc_r[i]   <= i_inc[i];
        count_r[i] <= count_r[i] + cnt_t'(inc_r[i]);
      end
    end
  end

  assign o_counters = count_r;

  // Add the cluster increments
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int k = 0; k < NUM_CLUSTER_COUNTERS; k++) begin
          cluster_count_r[c][k] <= '0;
        end
      end
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int k = 0; k < NUM_CLUSTER_COUNTERS; k++) begin
          cluster_count_r[c][k] <= cluster_count_r[c][k] + cnt_t'(i_cluster_inc[c][k]);
        end
      end
    end
  end

  assign o_cluster_counters = cluster_count_r;

`ifndef SYNTHESIS
  // Keep the last values by hand. Verilator 5.052 loads the $past history of every
  // iteration of a generate loop from its first one, so $past would compare each
  // counter with counter 0.
  logic     past_rst_n;
  cnt_t     past_count        [NUM_COUNTERS];
  cnt_inc_t past_inc          [NUM_COUNTERS];
  cnt_t     past_cluster_count[NUM_CLUSTERS] [NUM_CLUSTER_COUNTERS];
  cnt_inc_t past_cluster_inc  [NUM_CLUSTERS] [NUM_CLUSTER_COUNTERS];

  always_ff @(posedge i_clk) begin
    past_rst_n         <= i_rst_n;
    past_count         <= count_r;
    past_inc           <= inc_r;
    past_cluster_count <= cluster_count_r;
    past_cluster_inc   <= i_cluster_inc;
  end

  // Counters move by exactly the registered increment
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_check
    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        past_rst_n |-> count_r[i] == past_count[i] + cnt_t'(past_inc[i]))
    else $error("txd_counters: counter %0d skipped", i);
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    for (genvar k = 0; k < NUM_CLUSTER_COUNTERS; k++) begin : g_check
      a_cluster_count_step :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          past_rst_n |-> cluster_count_r[c][k] == past_cluster_count[c][k] + cnt_t'(past_cluster_inc[c][k]))
      else $error("txd_counters: cluster %0d counter %0d skipped", c, k);
    end
  end
`endif

endmodule
