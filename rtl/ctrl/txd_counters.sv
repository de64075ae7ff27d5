// Statistics and error counters

module txd_counters
  import txd_regs_pkg::*;
  import txd_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cnt_inc_t i_inc     [NUM_COUNTERS],
    output cnt_t     o_counters[NUM_COUNTERS]
);

  cnt_inc_t inc_r  [NUM_COUNTERS];
  cnt_t     count_r[NUM_COUNTERS];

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

`ifndef SYNTHESIS
  // Counters move by exactly the registered increment
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_check
    cnt_t     count;
    cnt_inc_t step;
    assign count = count_r[i];
    assign step  = inc_r[i];
    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> count == $past(
        count
    ) + cnt_t'($past(
        step
    )))
    else $error("txd_counters: counter %0d skipped", i);
  end
`endif

endmodule
