// Thread monitor of one cluster

module txd_cnt_cluster_mon
  import txd_pkg::*;
#(
    parameter int CLUSTER_ID = 0
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_create_valid,
    input logic           o_create_ready,
    input thread_create_t i_create,
    input logic           o_credit_return[NUM_LANES]
);

  longint unsigned held;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      held = 0;
      txd_tb_pkg::txd_cnt_probe::cluster_reset(CLUSTER_ID);
    end else begin
      // Report whether a thread was held in the cycle that ends here
      txd_tb_pkg::txd_cnt_probe::cluster_cycle(CLUSTER_ID, held > 0);

      // Take the threads created and freed in that cycle
      if (i_create_valid && o_create_ready) begin
        held++;
        txd_tb_pkg::txd_cnt_probe::created(CLUSTER_ID, i_create.flow_id, int'(i_create.svec.gidx));
      end
      foreach (o_credit_return[lane]) begin
        if (o_credit_return[lane]) begin
          if (held == 0) txd_tb_pkg::tb_error($sformatf("%m: credit returned with no thread held"));
          else held--;
          txd_tb_pkg::txd_cnt_probe::freed(CLUSTER_ID);
        end
      end
    end
  end

  // Combine with the issue of the same cycle once both monitors have reported it
  always @(negedge i_clk) begin
    if (i_rst_n) txd_tb_pkg::txd_cnt_probe::settle(CLUSTER_ID);
  end

endmodule

bind txd_cluster txd_cnt_cluster_mon #(
    .CLUSTER_ID(CLUSTER_ID)
) u_cnt_cluster_mon (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_create_valid (i_create_valid),
    .o_create_ready (o_create_ready),
    .i_create       (i_create),
    .o_credit_return(o_credit_return)
);
