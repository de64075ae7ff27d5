// Texoma-DFA inline top level

module txd_inline_top
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Packets in
    input  logic                  i_s_axis_tvalid,
    output logic                  o_s_axis_tready,
    input  logic [  STREAM_W-1:0] i_s_axis_tdata,
    input  logic [    KEEP_W-1:0] i_s_axis_tkeep,
    input  logic                  i_s_axis_tlast,
    input  logic [IN_TUSER_W-1:0] i_s_axis_tuser,

    // Packets out
    output logic                   o_m_axis_tvalid,
    input  logic                   i_m_axis_tready,
    output logic [   STREAM_W-1:0] o_m_axis_tdata,
    output logic [     KEEP_W-1:0] o_m_axis_tkeep,
    output logic                   o_m_axis_tlast,
    output logic [OUT_TUSER_W-1:0] o_m_axis_tuser,

    // Match events
    output logic               o_ev_axis_tvalid,
    input  logic               i_ev_axis_tready,
    output logic [EVENT_W-1:0] o_ev_axis_tdata,
    output logic               o_ev_axis_tlast,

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

  logic        out_valid;
  logic        out_ready;
  match_out_t  out;
  logic        desc_rd_valid;
  logic        desc_rd_ready;
  seg_id_t     desc_rd;
  logic        desc_rd_resp_valid;
  logic        desc_rd_resp_ready;
  seg_desc_t   desc_rd_resp;
  logic        rd_req_valid;
  logic        rd_req_ready;
  pb_rd_req_t  rd_req;
  logic        rd_resp_valid;
  pb_rd_resp_t rd_resp;
  logic        page_free_valid;
  logic        page_free_ready;
  page_t       page_free;
  logic        seg_free_valid;
  logic        seg_free_ready;
  seg_id_t     seg_free;
  logic        seg_released;
  logic        seg_released_slot;
  epoch_t      slot_epoch         [NUM_VSLOTS];
  logic        stat_out_held;

  // The inline variant maps no register of its own
  // verilator lint_off UNUSEDSIGNAL
  logic                              ext_wr_valid;
  logic        [    AXIL_ADDR_W-1:0] ext_wr_addr;
  logic        [    AXIL_DATA_W-1:0] ext_wr_data;
  logic        [  AXIL_DATA_W/8-1:0] ext_wr_strb;
  logic                              ext_rd_valid;
  logic        [    AXIL_ADDR_W-1:0] ext_rd_addr;
  // verilator lint_on UNUSEDSIGNAL

  // Segment reports serve the lookaside variant only
  // verilator lint_off UNUSEDSIGNAL
  logic                              seg_new_valid;
  seg_id_t                           seg_new_id;
  logic                              input_open;
  logic        [           PAGE_W:0] pages_free;
  // verilator lint_on UNUSEDSIGNAL

  // Shared core
  txd_core u_core (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_s_axis_tvalid     (i_s_axis_tvalid),
      .o_s_axis_tready     (o_s_axis_tready),
      .i_s_axis_tdata      (i_s_axis_tdata),
      .i_s_axis_tkeep      (i_s_axis_tkeep),
      .i_s_axis_tlast      (i_s_axis_tlast),
      .i_s_axis_tuser      (i_s_axis_tuser),
      .i_s_axis_noscan     (1'b0),
      .o_seg_new_valid     (seg_new_valid),
      .o_seg_new_id        (seg_new_id),
      .o_input_open        (input_open),
      .o_pages_free        (pages_free),
      .o_out_valid         (out_valid),
      .i_out_ready         (out_ready),
      .o_out               (out),
      .i_desc_rd_valid     (desc_rd_valid),
      .o_desc_rd_ready     (desc_rd_ready),
      .i_desc_rd           (desc_rd),
      .o_desc_rd_resp_valid(desc_rd_resp_valid),
      .i_desc_rd_resp_ready(desc_rd_resp_ready),
      .o_desc_rd_resp      (desc_rd_resp),
      .i_rd_req_valid      (rd_req_valid),
      .o_rd_req_ready      (rd_req_ready),
      .i_rd_req            (rd_req),
      .o_rd_resp_valid     (rd_resp_valid),
      .o_rd_resp           (rd_resp),
      .i_page_free_valid   (page_free_valid),
      .o_page_free_ready   (page_free_ready),
      .i_page_free         (page_free),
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
      .i_ext_wr_ok         (1'b0),
      .o_ext_rd_valid      (ext_rd_valid),
      .o_ext_rd_addr       (ext_rd_addr),
      .i_ext_rd_mapped     (1'b0),
      .i_ext_rd_data       ('0),
      .i_ext_int_set       ('0),
      .i_stat_out_held     (stat_out_held)
  );

  // Inline egress
  txd_egress_inline u_egress (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_in_valid          (out_valid),
      .o_in_ready          (out_ready),
      .i_in                (out),
      .o_ev_axis_tvalid    (o_ev_axis_tvalid),
      .i_ev_axis_tready    (i_ev_axis_tready),
      .o_ev_axis_tdata     (o_ev_axis_tdata),
      .o_ev_axis_tlast     (o_ev_axis_tlast),
      .o_m_axis_tvalid     (o_m_axis_tvalid),
      .i_m_axis_tready     (i_m_axis_tready),
      .o_m_axis_tdata      (o_m_axis_tdata),
      .o_m_axis_tkeep      (o_m_axis_tkeep),
      .o_m_axis_tlast      (o_m_axis_tlast),
      .o_m_axis_tuser      (o_m_axis_tuser),
      .o_desc_rd_valid     (desc_rd_valid),
      .i_desc_rd_ready     (desc_rd_ready),
      .o_desc_rd           (desc_rd),
      .i_desc_rd_resp_valid(desc_rd_resp_valid),
      .o_desc_rd_resp_ready(desc_rd_resp_ready),
      .i_desc_rd_resp      (desc_rd_resp),
      .o_rd_req_valid      (rd_req_valid),
      .i_rd_req_ready      (rd_req_ready),
      .o_rd_req            (rd_req),
      .i_rd_resp_valid     (rd_resp_valid),
      .i_rd_resp           (rd_resp),
      .o_page_free_valid   (page_free_valid),
      .i_page_free_ready   (page_free_ready),
      .o_page_free         (page_free),
      .o_seg_free_valid    (seg_free_valid),
      .i_seg_free_ready    (seg_free_ready),
      .o_seg_free          (seg_free),
      .o_seg_released      (seg_released),
      .o_seg_released_slot (seg_released_slot),
      .i_slot_epoch        (slot_epoch),
      .o_stat_out_held     (stat_out_held)
  );

endmodule
