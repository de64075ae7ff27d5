// Payload pages and segment events of the ingress for the accounting

module txd_acct_page_mon
  import txd_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_page_valid,
    input logic            i_page_pop,
    input page_t           i_page,
    input logic            o_pb_wr_valid,
    input logic            i_pb_wr_ready,
    input pb_wr_t          o_pb_wr,
    input logic            o_seg_new_valid,
    input seg_desc_t       i_seg_new,
    input logic            i_finish_valid,
    input logic            o_finish_ready,
    input seg_finish_t     i_finish,
    input logic            i_page_free_valid,
    input logic            o_page_free_ready,
    input page_t           i_page_free,
    input logic            o_init_done,
    input logic [PAGE_W:0] o_pages_free
);

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      txd_tb_pkg::txd_acct::page_reset();
    end else begin
      if (o_init_done) txd_tb_pkg::txd_acct::page_check(int'(o_pages_free));
      txd_tb_pkg::txd_acct::page_sample();

      // Take the cycle's events in the order the pages move
      if (i_page_valid && i_page_pop) txd_tb_pkg::txd_acct::page_taken(int'(i_page));
      if (o_pb_wr_valid && i_pb_wr_ready) txd_tb_pkg::txd_acct::page_written(int'(o_pb_wr.page));
      if (o_seg_new_valid) begin
        txd_tb_pkg::txd_acct::seg_arrived(int'(i_seg_new.seg_id), int'(i_seg_new.flow_id),
                                            int'(i_seg_new.first_page));
      end
      if (i_finish_valid && o_finish_ready) begin
        txd_tb_pkg::txd_acct::seg_finished(int'(i_finish.seg_id), int'(i_finish.flow_id));
      end
      if (i_page_free_valid && o_page_free_ready)
        txd_tb_pkg::txd_acct::page_freed(int'(i_page_free));
    end
  end

endmodule

bind txd_ingress txd_acct_page_mon u_acct_page_mon (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_page_valid     (page_valid),
    .i_page_pop       (page_pop),
    .i_page           (page_head),
    .o_pb_wr_valid    (o_pb_wr_valid),
    .i_pb_wr_ready    (i_pb_wr_ready),
    .o_pb_wr          (o_pb_wr),
    .o_seg_new_valid  (o_seg_new_valid),
    .i_seg_new        (desc_wdata),
    .i_finish_valid   (i_finish_valid),
    .o_finish_ready   (o_finish_ready),
    .i_finish         (i_finish),
    .i_page_free_valid(i_page_free_valid),
    .o_page_free_ready(o_page_free_ready),
    .i_page_free      (i_page_free),
    .o_init_done      (o_init_done),
    .o_pages_free     (o_pages_free)
);
