// Texoma-DFA lookaside top level

module txd_lookaside_top
  import txd_pkg::*;
  import txd_dma_pkg::*;
  import txd_regs_pkg::NUM_EXT_INTS;
(
    input logic i_clk,
    input logic i_rst_n,

    // DRAM
    output logic [  AXI_ID_W-1:0] o_m_axi_awid,
    output logic [    ADDR_W-1:0] o_m_axi_awaddr,
    output logic [           7:0] o_m_axi_awlen,
    output logic [           2:0] o_m_axi_awsize,
    output logic [           1:0] o_m_axi_awburst,
    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [    LINE_W-1:0] o_m_axi_wdata,
    output logic [LINE_BYTES-1:0] o_m_axi_wstrb,
    output logic                  o_m_axi_wlast,
    output logic                  o_m_axi_wvalid,
    input  logic                  i_m_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [           1:0] i_m_axi_bresp,
    input  logic                  i_m_axi_bvalid,
    output logic                  o_m_axi_bready,
    output logic [  AXI_ID_W-1:0] o_m_axi_arid,
    output logic [    ADDR_W-1:0] o_m_axi_araddr,
    output logic [           7:0] o_m_axi_arlen,
    output logic [           2:0] o_m_axi_arsize,
    output logic [           1:0] o_m_axi_arburst,
    output logic                  o_m_axi_arvalid,
    input  logic                  i_m_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [    LINE_W-1:0] i_m_axi_rdata,
    input  logic [           1:0] i_m_axi_rresp,
    input  logic                  i_m_axi_rlast,
    input  logic                  i_m_axi_rvalid,
    output logic                  o_m_axi_rready,

    // DMA master for rings and payload
    output logic [  DMA_ID_W-1:0] o_m_dma_awid,
    output logic [    ADDR_W-1:0] o_m_dma_awaddr,
    output logic [           7:0] o_m_dma_awlen,
    output logic [           2:0] o_m_dma_awsize,
    output logic [           1:0] o_m_dma_awburst,
    output logic                  o_m_dma_awvalid,
    input  logic                  i_m_dma_awready,
    output logic [    LINE_W-1:0] o_m_dma_wdata,
    output logic [LINE_BYTES-1:0] o_m_dma_wstrb,
    output logic                  o_m_dma_wlast,
    output logic                  o_m_dma_wvalid,
    input  logic                  i_m_dma_wready,
    input  logic [  DMA_ID_W-1:0] i_m_dma_bid,
    input  logic [           1:0] i_m_dma_bresp,
    input  logic                  i_m_dma_bvalid,
    output logic                  o_m_dma_bready,
    output logic [  DMA_ID_W-1:0] o_m_dma_arid,
    output logic [    ADDR_W-1:0] o_m_dma_araddr,
    output logic [           7:0] o_m_dma_arlen,
    output logic [           2:0] o_m_dma_arsize,
    output logic [           1:0] o_m_dma_arburst,
    output logic                  o_m_dma_arvalid,
    input  logic                  i_m_dma_arready,
    input  logic [  DMA_ID_W-1:0] i_m_dma_rid,
    input  logic [    LINE_W-1:0] i_m_dma_rdata,
    input  logic [           1:0] i_m_dma_rresp,
    input  logic                  i_m_dma_rlast,
    input  logic                  i_m_dma_rvalid,
    output logic                  o_m_dma_rready,

    // Registers
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [            3:0] i_s_axil_wstrb,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    output logic [            1:0] o_s_axil_bresp,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,
    output logic                   o_irq
);

  // Core side of the stream and the egress
  logic                            s_axis_tvalid;
  logic                            s_axis_tready;
  logic        [     STREAM_W-1:0] s_axis_tdata;
  logic        [       KEEP_W-1:0] s_axis_tkeep;
  logic                            s_axis_tlast;
  logic        [   IN_TUSER_W-1:0] s_axis_tuser;
  logic                            s_axis_noscan;
  logic                            seg_new_valid;
  seg_id_t                         seg_new_id;
  logic                            input_open;
  logic                            out_valid;
  logic                            out_ready;
  match_out_t                      out;
  // The core frees pages itself, so its descriptor and row reads are idle
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            desc_rd_ready;
  logic                            desc_rd_resp_valid;
  seg_desc_t                       desc_rd_resp;
  logic                            rd_req_ready;
  logic                            rd_resp_valid;
  pb_rd_resp_t                     rd_resp;
  logic                            page_free_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [         PAGE_W:0] pages_free;
  logic                            seg_free_valid;
  logic                            seg_free_ready;
  seg_id_t                         seg_free;
  logic                            seg_released;
  logic                            seg_released_slot;
  logic                            stat_out_held;
  epoch_t                          slot_epoch         [NUM_VSLOTS];

  // Register window
  logic                            ext_wr_valid;
  logic        [  AXIL_ADDR_W-1:0] ext_wr_addr;
  logic        [  AXIL_DATA_W-1:0] ext_wr_data;
  logic        [AXIL_DATA_W/8-1:0] ext_wr_strb;
  logic                            ext_wr_ok;
  logic                            ext_rd_valid;
  logic        [  AXIL_ADDR_W-1:0] ext_rd_addr;
  logic                            ext_rd_mapped;
  logic        [  AXIL_DATA_W-1:0] ext_rd_data;
  logic        [ NUM_EXT_INTS-1:0] ext_int_set;

  // Rings
  ring_cfg_t                       ring_cfg;
  logic                            sq_reset;
  logic                            cq_reset;
  logic                            stop_clear;
  ring_idx_t                       sq_head;
  logic                            sq_stopped;
  logic                            fetch_busy;
  ring_idx_t                       cq_tail;
  logic                            cq_phase;
  logic                            cq_full;
  logic        [              1:0] desc_taken;
  logic                            desc_err;
  logic                            payload_err;
  logic                            len_err;
  logic                            tag_wr_valid;
  seg_tag_wr_t                     tag_wr;
  logic                            record_done;
  logic                            record_err;
  logic                            seg_done;

  // Shared core
  txd_core #(
      .EARLY_FREE(1'b1)
  ) u_core (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_s_axis_tvalid     (s_axis_tvalid),
      .o_s_axis_tready     (s_axis_tready),
      .i_s_axis_tdata      (s_axis_tdata),
      .i_s_axis_tkeep      (s_axis_tkeep),
      .i_s_axis_tlast      (s_axis_tlast),
      .i_s_axis_tuser      (s_axis_tuser),
      .i_s_axis_noscan     (s_axis_noscan),
      .o_seg_new_valid     (seg_new_valid),
      .o_seg_new_id        (seg_new_id),
      .o_input_open        (input_open),
      .o_pages_free        (pages_free),
      .o_out_valid         (out_valid),
      .i_out_ready         (out_ready),
      .o_out               (out),
      .i_desc_rd_valid     (1'b0),
      .o_desc_rd_ready     (desc_rd_ready),
      .i_desc_rd           ('0),
      .o_desc_rd_resp_valid(desc_rd_resp_valid),
      .i_desc_rd_resp_ready(1'b1),
      .o_desc_rd_resp      (desc_rd_resp),
      .i_rd_req_valid      (1'b0),
      .o_rd_req_ready      (rd_req_ready),
      .i_rd_req            ('0),
      .o_rd_resp_valid     (rd_resp_valid),
      .o_rd_resp           (rd_resp),
      .i_page_free_valid   (1'b0),
      .o_page_free_ready   (page_free_ready),
      .i_page_free         ('0),
      .i_seg_free_valid    (seg_free_valid),
      .o_seg_free_ready    (seg_free_ready),
      .i_seg_free          (seg_free),
      .i_seg_released      (seg_released),
      .i_seg_released_slot (seg_released_slot),
      .o_slot_epoch        (slot_epoch),
      .o_m_axi_awid        (o_m_axi_awid),
      .o_m_axi_awaddr      (o_m_axi_awaddr),
      .o_m_axi_awlen       (o_m_axi_awlen),
      .o_m_axi_awsize      (o_m_axi_awsize),
      .o_m_axi_awburst     (o_m_axi_awburst),
      .o_m_axi_awvalid     (o_m_axi_awvalid),
      .i_m_axi_awready     (i_m_axi_awready),
      .o_m_axi_wdata       (o_m_axi_wdata),
      .o_m_axi_wstrb       (o_m_axi_wstrb),
      .o_m_axi_wlast       (o_m_axi_wlast),
      .o_m_axi_wvalid      (o_m_axi_wvalid),
      .i_m_axi_wready      (i_m_axi_wready),
      .i_m_axi_bid         (i_m_axi_bid),
      .i_m_axi_bresp       (i_m_axi_bresp),
      .i_m_axi_bvalid      (i_m_axi_bvalid),
      .o_m_axi_bready      (o_m_axi_bready),
      .o_m_axi_arid        (o_m_axi_arid),
      .o_m_axi_araddr      (o_m_axi_araddr),
      .o_m_axi_arlen       (o_m_axi_arlen),
      .o_m_axi_arsize      (o_m_axi_arsize),
      .o_m_axi_arburst     (o_m_axi_arburst),
      .o_m_axi_arvalid     (o_m_axi_arvalid),
      .i_m_axi_arready     (i_m_axi_arready),
      .i_m_axi_rid         (i_m_axi_rid),
      .i_m_axi_rdata       (i_m_axi_rdata),
      .i_m_axi_rresp       (i_m_axi_rresp),
      .i_m_axi_rlast       (i_m_axi_rlast),
      .i_m_axi_rvalid      (i_m_axi_rvalid),
      .o_m_axi_rready      (o_m_axi_rready),
      .i_s_axil_awaddr     (i_s_axil_awaddr),
      .i_s_axil_awvalid    (i_s_axil_awvalid),
      .o_s_axil_awready    (o_s_axil_awready),
      .i_s_axil_wdata      (i_s_axil_wdata),
      .i_s_axil_wstrb      (i_s_axil_wstrb),
      .i_s_axil_wvalid     (i_s_axil_wvalid),
      .o_s_axil_wready     (o_s_axil_wready),
      .o_s_axil_bresp      (o_s_axil_bresp),
      .o_s_axil_bvalid     (o_s_axil_bvalid),
      .i_s_axil_bready     (i_s_axil_bready),
      .i_s_axil_araddr     (i_s_axil_araddr),
      .i_s_axil_arvalid    (i_s_axil_arvalid),
      .o_s_axil_arready    (o_s_axil_arready),
      .o_s_axil_rdata      (o_s_axil_rdata),
      .o_s_axil_rresp      (o_s_axil_rresp),
      .o_s_axil_rvalid     (o_s_axil_rvalid),
      .i_s_axil_rready     (i_s_axil_rready),
      .o_irq               (o_irq),
      .o_ext_wr_valid      (ext_wr_valid),
      .o_ext_wr_addr       (ext_wr_addr),
      .o_ext_wr_data       (ext_wr_data),
      .o_ext_wr_strb       (ext_wr_strb),
      .i_ext_wr_ok         (ext_wr_ok),
      .o_ext_rd_valid      (ext_rd_valid),
      .o_ext_rd_addr       (ext_rd_addr),
      .i_ext_rd_mapped     (ext_rd_mapped),
      .i_ext_rd_data       (ext_rd_data),
      .i_ext_int_set       (ext_int_set),
      .i_stat_out_held     (stat_out_held)
  );

  // Ring registers and counters
  txd_dma_regs u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (ext_wr_valid),
      .i_wr_addr    (ext_wr_addr),
      .i_wr_data    (ext_wr_data),
      .i_wr_strb    (ext_wr_strb),
      .o_wr_ok      (ext_wr_ok),
      .i_rd_valid   (ext_rd_valid),
      .i_rd_addr    (ext_rd_addr),
      .o_rd_mapped  (ext_rd_mapped),
      .o_rd_data    (ext_rd_data),
      .o_int_set    (ext_int_set),
      .o_cfg        (ring_cfg),
      .o_sq_reset   (sq_reset),
      .o_cq_reset   (cq_reset),
      .o_stop_clear (stop_clear),
      .i_sq_head    (sq_head),
      .i_sq_stopped (sq_stopped),
      .i_fetch_busy (fetch_busy),
      .i_cq_tail    (cq_tail),
      .i_cq_phase   (cq_phase),
      .i_cq_full    (cq_full),
      .i_pages_free (pages_free),
      .i_desc_taken (desc_taken),
      .i_desc_err   (desc_err),
      .i_payload_err(payload_err),
      .i_len_err    (len_err),
      .i_record_done(record_done),
      .i_record_err (record_err),
      .i_seg_done   (seg_done)
  );

  // Descriptor fetch and payload DMA
  txd_dma u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_open         (input_open),
      .i_cfg          (ring_cfg),
      .i_sq_reset     (sq_reset),
      .i_stop_clear   (stop_clear),
      .o_sq_head      (sq_head),
      .o_sq_stopped   (sq_stopped),
      .o_fetch_busy   (fetch_busy),
      .o_desc_taken   (desc_taken),
      .o_desc_err     (desc_err),
      .o_payload_err  (payload_err),
      .o_len_err      (len_err),
      .o_m_dma_arid   (o_m_dma_arid),
      .o_m_dma_araddr (o_m_dma_araddr),
      .o_m_dma_arlen  (o_m_dma_arlen),
      .o_m_dma_arsize (o_m_dma_arsize),
      .o_m_dma_arburst(o_m_dma_arburst),
      .o_m_dma_arvalid(o_m_dma_arvalid),
      .i_m_dma_arready(i_m_dma_arready),
      .i_m_dma_rid    (i_m_dma_rid),
      .i_m_dma_rdata  (i_m_dma_rdata),
      .i_m_dma_rresp  (i_m_dma_rresp),
      .i_m_dma_rlast  (i_m_dma_rlast),
      .i_m_dma_rvalid (i_m_dma_rvalid),
      .o_m_dma_rready (o_m_dma_rready),
      .o_s_axis_tvalid(s_axis_tvalid),
      .i_s_axis_tready(s_axis_tready),
      .o_s_axis_tdata (s_axis_tdata),
      .o_s_axis_tkeep (s_axis_tkeep),
      .o_s_axis_tlast (s_axis_tlast),
      .o_s_axis_tuser (s_axis_tuser),
      .o_s_axis_noscan(s_axis_noscan),
      .i_seg_new_valid(seg_new_valid),
      .i_seg_new_id   (seg_new_id),
      .o_tag_wr_valid (tag_wr_valid),
      .o_tag_wr       (tag_wr)
  );

  // Completion records and release
  txd_egress_lookaside u_egress (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_open             (input_open),
      .i_in_valid         (out_valid),
      .o_in_ready         (out_ready),
      .i_in               (out),
      .i_tag_wr_valid     (tag_wr_valid),
      .i_tag_wr           (tag_wr),
      .i_cfg              (ring_cfg),
      .i_cq_reset         (cq_reset),
      .o_cq_tail          (cq_tail),
      .o_cq_phase         (cq_phase),
      .o_cq_full          (cq_full),
      .o_m_dma_awid       (o_m_dma_awid),
      .o_m_dma_awaddr     (o_m_dma_awaddr),
      .o_m_dma_awlen      (o_m_dma_awlen),
      .o_m_dma_awsize     (o_m_dma_awsize),
      .o_m_dma_awburst    (o_m_dma_awburst),
      .o_m_dma_awvalid    (o_m_dma_awvalid),
      .i_m_dma_awready    (i_m_dma_awready),
      .o_m_dma_wdata      (o_m_dma_wdata),
      .o_m_dma_wstrb      (o_m_dma_wstrb),
      .o_m_dma_wlast      (o_m_dma_wlast),
      .o_m_dma_wvalid     (o_m_dma_wvalid),
      .i_m_dma_wready     (i_m_dma_wready),
      .i_m_dma_bid        (i_m_dma_bid),
      .i_m_dma_bresp      (i_m_dma_bresp),
      .i_m_dma_bvalid     (i_m_dma_bvalid),
      .o_m_dma_bready     (o_m_dma_bready),
      .o_record_done      (record_done),
      .o_record_err       (record_err),
      .o_seg_done         (seg_done),
      .o_stat_out_held    (stat_out_held),
      .o_seg_free_valid   (seg_free_valid),
      .i_seg_free_ready   (seg_free_ready),
      .o_seg_free         (seg_free),
      .o_seg_released     (seg_released),
      .o_seg_released_slot(seg_released_slot),
      .i_slot_epoch       (slot_epoch)
  );

endmodule
