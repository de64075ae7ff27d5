// Texoma-DFA shared core

module txd_core
  import txd_pkg::*;
  import txd_regs_pkg::NUM_EXT_INTS;
#(
    // Free each page once every thread of its segment has passed it, and take
    // the descriptor frees of the egress as segment releases
    parameter bit EARLY_FREE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Segments in
    input  logic                  i_s_axis_tvalid,
    output logic                  o_s_axis_tready,
    input  logic [  STREAM_W-1:0] i_s_axis_tdata,
    input  logic [    KEEP_W-1:0] i_s_axis_tkeep,
    input  logic                  i_s_axis_tlast,
    input  logic [IN_TUSER_W-1:0] i_s_axis_tuser,
    input  logic                  i_s_axis_noscan,
    output logic                  o_seg_new_valid,
    output logic [  SEG_ID_W-1:0] o_seg_new_id,
    output logic                  o_input_open,
    output logic [      PAGE_W:0] o_pages_free,

    // Events and done tokens out
    output logic       o_out_valid,
    input  logic       i_out_ready,
    output match_out_t o_out,

    // Egress access to descriptors and payload
    input  logic        i_desc_rd_valid,
    output logic        o_desc_rd_ready,
    input  seg_id_t     i_desc_rd,
    output logic        o_desc_rd_resp_valid,
    input  logic        i_desc_rd_resp_ready,
    output seg_desc_t   o_desc_rd_resp,
    input  logic        i_rd_req_valid,
    output logic        o_rd_req_ready,
    input  pb_rd_req_t  i_rd_req,
    output logic        o_rd_resp_valid,
    output pb_rd_resp_t o_rd_resp,
    // Unused when the core frees pages itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        i_page_free_valid,
    input  page_t       i_page_free,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_page_free_ready,
    input  logic        i_seg_free_valid,
    output logic        o_seg_free_ready,
    input  seg_id_t     i_seg_free,
    input  logic        i_seg_released,
    input  logic        i_seg_released_slot,
    output epoch_t      o_slot_epoch        [NUM_VSLOTS],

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
    output logic                   o_irq,

    // Variant register window (0x0200 to 0x02FF) and interrupt causes
    output logic                     o_ext_wr_valid,
    output logic [  AXIL_ADDR_W-1:0] o_ext_wr_addr,
    output logic [  AXIL_DATA_W-1:0] o_ext_wr_data,
    output logic [AXIL_DATA_W/8-1:0] o_ext_wr_strb,
    input  logic                     i_ext_wr_ok,
    output logic                     o_ext_rd_valid,
    output logic [  AXIL_ADDR_W-1:0] o_ext_rd_addr,
    input  logic                     i_ext_rd_mapped,
    input  logic [  AXIL_DATA_W-1:0] i_ext_rd_data,
    input  logic [ NUM_EXT_INTS-1:0] i_ext_int_set,

    // Output held by the receiver, from the egress
    input logic i_stat_out_held
);

  // Control outputs
  group_desc_t group_desc[NUM_VSLOTS][NUM_GROUPS];
  profile_t profile[NUM_VSLOTS][NUM_PROFILES];
  logic active_valid;
  logic active_slot;
  logic [FLOW_BYTES_W-1:0] byte_limit;
  logic [5:0] warp_threshold;
  logic [15:0] oldest_bound;
  addr_t ctx_base;
  logic [4:0] ctx_flows;
  logic input_open;
  logic ctx_clear_start;
  logic ctx_clear_done;
  logic class_wr_valid;
  class_wr_t class_wr;
  logic hot_wr_valid;
  hot_wr_t hot_wr;
  logic l1_clear;
  logic l1_clear_slot;
  logic l2_sweep;
  logic l2_sweep_slot;
  logic l2_sweep_done;
  vcount_t vcount;
  err_pulse_t err;
  err_pulse_t fcm_err;
  cluster_stats_t cluster_stats[NUM_CLUSTERS];
  logic [7:0] cluster_hot_hits[NUM_CLUSTERS];
  logic [NUM_CLUSTERS-1:0] cluster_no_warp;

  // Table memory parity
  par_inject_t par_inject;
  logic [NUM_CLUSTERS-1:0] par_cluster_injected;
  logic par_l2_injected;
  par_report_t par_l1_report[NUM_CLUSTERS];
  par_report_t par_hot_report[NUM_CLUSTERS];
  par_report_t par_class_report[NUM_CLUSTERS];
  par_report_t par_tag_report[L2_BANKS];
  par_report_t par_data_report[L2_BANKS];
  logic [NUM_CLUSTERS-1:0] reload_valid;
  par_reload_t reload[NUM_CLUSTERS];
  logic [NUM_CLUSTERS-1:0] reload_ready;

  // Init
  logic ingress_init_done;
  logic fcm_init_done;
  logic l2_init_done;
  logic units_init_done;
  logic block_ready;
  logic master_rready;
  logic master_bready;

  // Ingress to payload buffer
  logic pb_wr_valid;
  logic pb_wr_ready;
  pb_wr_t pb_wr;
  logic pb_link_wr_valid;
  pb_link_wr_t pb_link_wr;
  logic err_malformed;
  logic err_oversize;
  logic err_zero_len;

  // Ingress and context manager
  logic start_valid;
  logic start_ready;
  seg_desc_t start;
  logic finish_valid;
  logic finish_ready;
  seg_finish_t finish;

  // Context manager, clusters and match unit
  logic seg_start_valid;
  logic seg_start_ready;
  logic open_ready;
  seg_start_t seg_start;
  logic [NUM_CLUSTERS-1:0] create_valid;
  logic [NUM_CLUSTERS-1:0] create_ready;
  thread_create_t create[NUM_CLUSTERS];
  logic [NUM_LANES-1:0] credit_return[NUM_CLUSTERS];
  logic done_valid;
  logic done_ready;
  thread_done_t done;
  logic seg_drained_valid;
  ctx_idx_t seg_drained;
  logic [NUM_CLUSTERS-1:0] accept_valid;
  logic [NUM_CLUSTERS-1:0] accept_ready;
  accept_t accept[NUM_CLUSTERS];
  logic release_valid;
  pool_release_t pool_release;
  logic stat_ctx_miss;
  logic stat_ctx_writeback;
  logic stat_rebind;

  // Windows
  logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] win_req_valid;
  logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] win_req_ready;
  win_req_t win_req[NUM_CLUSTERS][WIN_PORTS];
  logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] win_resp_valid;
  win_resp_t win_resp[NUM_CLUSTERS][WIN_PORTS];

  // L2 ports
  logic [L2_PORTS-1:0] l2_req_valid;
  logic [L2_PORTS-1:0] l2_req_open;
  logic [L2_BANKS-1:0] l2_req_credit[L2_PORTS];
  l2_req_t l2_req[L2_PORTS];
  logic [L2_PORTS-1:0] l2_resp_valid;
  logic [L2_PORTS-1:0] l2_resp_ready;
  l2_resp_t l2_resp[L2_PORTS];

  // DRAM requests
  logic [L2_BANKS-1:0] mem_rd_valid;
  logic [L2_BANKS-1:0] mem_rd_ready;
  mem_rd_req_t mem_rd[L2_BANKS];
  logic [L2_BANKS-1:0] mem_rd_resp_valid;
  logic [L2_BANKS-1:0] mem_rd_resp_ready;
  mem_rd_resp_t mem_rd_resp[L2_BANKS];
  logic ctx_rd_valid;
  logic ctx_rd_ready;
  mem_rd_req_t ctx_rd;
  logic ctx_rd_resp_valid;
  logic ctx_rd_resp_ready;
  mem_rd_resp_t ctx_rd_resp;
  logic ctx_wr_valid;
  logic ctx_wr_ready;
  mem_wr_req_t ctx_wr;
  logic ctx_wr_resp_valid;
  logic ctx_wr_resp_ready;
  mem_wr_resp_t ctx_wr_resp;

  // Statistics
  logic stat_seg_in;
  logic [6:0] stat_bytes_in;
  logic stat_event;
  logic stat_in_stall;
  logic [L2_BANKS-1:0] stat_l2_miss;
  logic [L2_BANKS-1:0] stat_l2_mshr_full;
  logic stat_tags_full;

  // Frees into the ingress
  logic ing_page_free_valid;
  logic ing_page_free_ready;
  page_t ing_page_free;
  logic ing_seg_free_valid;
  logic ing_seg_free_ready;
  seg_id_t ing_seg_free;
  logic [NUM_CLUSTERS-1:0] report_ready;

  // Arrivals and position reports serve only the early free
  /* verilator lint_off UNUSEDSIGNAL */
  offset_t seg_new_len;
  page_t seg_new_first_page;
  logic [NUM_CLUSTERS-1:0] report_valid;
  logic [NUM_CLUSTERS-1:0] report_end;
  seg_id_t report_seg[NUM_CLUSTERS];
  gidx_t report_gidx[NUM_CLUSTERS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign units_init_done = ingress_init_done && fcm_init_done && l2_init_done;

  // Ingress
  txd_ingress u_ingress (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_s_axis_tvalid     (i_s_axis_tvalid),
      .o_s_axis_tready     (o_s_axis_tready),
      .i_s_axis_tdata      (i_s_axis_tdata),
      .i_s_axis_tkeep      (i_s_axis_tkeep),
      .i_s_axis_tlast      (i_s_axis_tlast),
      .i_s_axis_tuser      (i_s_axis_tuser),
      .i_s_axis_noscan     (i_s_axis_noscan),
      .o_pb_wr_valid       (pb_wr_valid),
      .i_pb_wr_ready       (pb_wr_ready),
      .o_pb_wr             (pb_wr),
      .o_pb_link_wr_valid  (pb_link_wr_valid),
      .o_pb_link_wr        (pb_link_wr),
      .o_start_valid       (start_valid),
      .i_start_ready       (start_ready),
      .o_start             (start),
      .i_finish_valid      (finish_valid),
      .o_finish_ready      (finish_ready),
      .i_finish            (finish),
      .i_seg_free_valid    (ing_seg_free_valid),
      .o_seg_free_ready    (ing_seg_free_ready),
      .i_seg_free          (ing_seg_free),
      .i_page_free_valid   (ing_page_free_valid),
      .o_page_free_ready   (ing_page_free_ready),
      .i_page_free         (ing_page_free),
      .i_desc_rd_valid     (i_desc_rd_valid),
      .o_desc_rd_ready     (o_desc_rd_ready),
      .i_desc_rd           (i_desc_rd),
      .o_desc_rd_resp_valid(o_desc_rd_resp_valid),
      .i_desc_rd_resp_ready(i_desc_rd_resp_ready),
      .o_desc_rd_resp      (o_desc_rd_resp),
      .i_input_open        (input_open),
      .o_init_done         (ingress_init_done),
      .o_err_malformed     (err_malformed),
      .o_err_oversize      (err_oversize),
      .o_err_zero_len      (err_zero_len),
      .o_seg_new_valid     (o_seg_new_valid),
      .o_seg_new_id        (o_seg_new_id),
      .o_seg_new_len       (seg_new_len),
      .o_seg_new_first_page(seg_new_first_page),
      .o_pages_free        (o_pages_free)
  );

  assign o_input_open = input_open;

  // Page and descriptor frees
  if (EARLY_FREE) begin : g_early_free
    txd_page_free u_page_free (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_arrival_valid     (o_seg_new_valid),
        .i_arrival_seg       (o_seg_new_id),
        .i_arrival_len       (seg_new_len),
        .i_arrival_first_page(seg_new_first_page),
        .i_link_wr_valid     (pb_link_wr_valid),
        .i_link_wr           (pb_link_wr),
        .i_open_valid        (seg_start_valid && seg_start_ready),
        .o_open_ready        (open_ready),
        .i_open_seg          (seg_start.seg_id),
        .i_open_mask         (seg_start.group_mask),
        .i_report_valid      (report_valid),
        .o_report_ready      (report_ready),
        .i_report_end        (report_end),
        .i_report_seg        (report_seg),
        .i_report_gidx       (report_gidx),
        .i_release_valid     (i_seg_free_valid),
        .o_release_ready     (o_seg_free_ready),
        .i_release_seg       (i_seg_free),
        .o_page_free_valid   (ing_page_free_valid),
        .i_page_free_ready   (ing_page_free_ready),
        .o_page_free         (ing_page_free),
        .o_seg_free_valid    (ing_seg_free_valid),
        .i_seg_free_ready    (ing_seg_free_ready),
        .o_seg_free          (ing_seg_free)
    );

    assign o_page_free_ready = 1'b0;
  end else begin : g_release_free
    assign open_ready          = 1'b1;
    assign report_ready        = '0;
    assign ing_page_free_valid = i_page_free_valid;
    assign o_page_free_ready   = ing_page_free_ready;
    assign ing_page_free       = i_page_free;
    assign ing_seg_free_valid  = i_seg_free_valid;
    assign o_seg_free_ready    = ing_seg_free_ready;
    assign ing_seg_free        = i_seg_free;
  end

  // Payload buffer
  txd_payload_buf u_payload_buf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pb_wr_valid     (pb_wr_valid),
      .o_pb_wr_ready     (pb_wr_ready),
      .i_pb_wr           (pb_wr),
      .i_pb_link_wr_valid(pb_link_wr_valid),
      .i_pb_link_wr      (pb_link_wr),
      .i_rd_req_valid    (i_rd_req_valid),
      .o_rd_req_ready    (o_rd_req_ready),
      .i_rd_req          (i_rd_req),
      .o_rd_resp_valid   (o_rd_resp_valid),
      .o_rd_resp         (o_rd_resp),
      .i_win_req_valid   (win_req_valid),
      .o_win_req_ready   (win_req_ready),
      .i_win_req         (win_req),
      .o_win_resp_valid  (win_resp_valid),
      .o_win_resp        (win_resp)
  );

  // Flow context manager
  txd_fcm u_fcm (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .o_init_done         (fcm_init_done),
      .i_start_valid       (start_valid),
      .o_start_ready       (start_ready),
      .i_start             (start),
      .o_finish_valid      (finish_valid),
      .i_finish_ready      (finish_ready),
      .o_finish            (finish),
      .o_seg_start_valid   (seg_start_valid),
      .i_seg_start_ready   (seg_start_ready && open_ready),
      .o_seg_start         (seg_start),
      .o_create_valid      (create_valid),
      .i_create_ready      (create_ready),
      .o_create            (create),
      .i_credit_return     (credit_return),
      .i_done_valid        (done_valid),
      .o_done_ready        (done_ready),
      .i_done              (done),
      .i_seg_drained_valid (seg_drained_valid),
      .i_seg_drained       (seg_drained),
      .o_ctx_rd_valid      (ctx_rd_valid),
      .i_ctx_rd_ready      (ctx_rd_ready),
      .o_ctx_rd            (ctx_rd),
      .i_ctx_rd_resp_valid (ctx_rd_resp_valid),
      .o_ctx_rd_resp_ready (ctx_rd_resp_ready),
      .i_ctx_rd_resp       (ctx_rd_resp),
      .o_ctx_wr_valid      (ctx_wr_valid),
      .i_ctx_wr_ready      (ctx_wr_ready),
      .o_ctx_wr            (ctx_wr),
      .i_ctx_wr_resp_valid (ctx_wr_resp_valid),
      .o_ctx_wr_resp_ready (ctx_wr_resp_ready),
      .i_ctx_wr_resp       (ctx_wr_resp),
      .i_group_desc        (group_desc),
      .i_profile           (profile),
      .i_active_valid      (active_valid),
      .i_active_slot       (active_slot),
      .i_byte_limit        (byte_limit),
      .i_ctx_base          (ctx_base),
      .i_ctx_flows         (ctx_flows),
      .i_ctx_clear_start   (ctx_clear_start),
      .o_ctx_clear_done    (ctx_clear_done),
      .i_input_open        (input_open),
      .o_vcount            (vcount),
      .o_err               (fcm_err),
      .o_stat_ctx_miss     (stat_ctx_miss),
      .o_stat_ctx_writeback(stat_ctx_writeback),
      .o_stat_rebind       (stat_rebind)
  );

  // Clusters
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    logic cluster_win_req_valid [WIN_PORTS];
    logic cluster_win_req_ready [WIN_PORTS];
    logic cluster_win_resp_valid[WIN_PORTS];
    logic cluster_credit_return [NUM_LANES];

    for (genvar p = 0; p < WIN_PORTS; p++) begin : g_port
      assign win_req_valid[c][p] = cluster_win_req_valid[p];
      assign cluster_win_req_ready[p] = win_req_ready[c][p];
      assign cluster_win_resp_valid[p] = win_resp_valid[c][p];
    end

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      assign credit_return[c][l] = cluster_credit_return[l];
    end

    // Register the L1 clear once per cluster, where it fans out to every tag of the L1. A retiring
    // slot has no thread left, so the clear may land a cycle late.
    logic l1_clear_r;
    logic l1_clear_slot_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        l1_clear_r      <= 1'b0;
        l1_clear_slot_r <= 1'b0;
      end else begin
        l1_clear_r      <= l1_clear;
        l1_clear_slot_r <= l1_clear_slot;
      end
    end

    txd_cluster #(
        .CLUSTER_ID  (c),
        .PAGE_REPORTS(EARLY_FREE)
    ) u_cluster (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_create_valid  (create_valid[c]),
        .o_create_ready  (create_ready[c]),
        .i_create        (create[c]),
        .o_credit_return (cluster_credit_return),
        .o_accept_valid  (accept_valid[c]),
        .i_accept_ready  (accept_ready[c]),
        .o_accept        (accept[c]),
        .i_release_valid (release_valid),
        .i_release       (pool_release),
        .o_win_req_valid (cluster_win_req_valid),
        .i_win_req_ready (cluster_win_req_ready),
        .o_win_req       (win_req[c]),
        .i_win_resp_valid(cluster_win_resp_valid),
        .i_win_resp      (win_resp[c]),
        .o_l2_req_valid  (l2_req_valid[c]),
        .o_l2_req        (l2_req[c]),
        .i_l2_req_open   (l2_req_open[c]),
        .i_l2_req_credit (l2_req_credit[c]),
        .i_l2_resp_valid (l2_resp_valid[c]),
        .o_l2_resp_ready (l2_resp_ready[c]),
        .i_l2_resp       (l2_resp[c]),
        .i_class_wr_valid(class_wr_valid),
        .i_class_wr      (class_wr),
        .i_hot_wr_valid  (hot_wr_valid),
        .i_hot_wr        (hot_wr),
        .i_group_desc    (group_desc),
        .i_l1_clear      (l1_clear_r),
        .i_l1_clear_slot (l1_clear_slot_r),
        .i_warp_threshold(warp_threshold),
        .i_oldest_bound  (oldest_bound),
        .o_stats         (cluster_stats[c]),
        .o_stat_hot_hits (cluster_hot_hits[c]),
        .o_stat_no_warp  (cluster_no_warp[c]),
        .o_report_valid  (report_valid[c]),
        .i_report_ready  (report_ready[c]),
        .o_report_end    (report_end[c]),
        .o_report_seg    (report_seg[c]),
        .o_report_gidx   (report_gidx[c]),
        .i_par_inject      (par_inject),
        .o_par_injected    (par_cluster_injected[c]),
        .o_par_l1_report   (par_l1_report[c]),
        .o_par_hot_report  (par_hot_report[c]),
        .o_par_class_report(par_class_report[c]),
        .o_reload_valid    (reload_valid[c]),
        .o_reload          (reload[c]),
        .i_reload_ready    (reload_ready[c])
    );
  end

  // Match unit
  txd_match u_match (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_accept_valid     (accept_valid),
      .o_accept_ready     (accept_ready),
      .i_accept           (accept),
      .i_seg_start_valid  (seg_start_valid && open_ready),
      .o_seg_start_ready  (seg_start_ready),
      .i_seg_start        (seg_start),
      .o_done_valid       (done_valid),
      .i_done_ready       (done_ready),
      .o_done             (done),
      .o_seg_drained_valid(seg_drained_valid),
      .o_seg_drained      (seg_drained),
      .o_release_valid    (release_valid),
      .o_release          (pool_release),
      .o_out_valid        (o_out_valid),
      .i_out_ready        (i_out_ready),
      .o_out              (o_out),
      .o_l2_req_valid     (l2_req_valid[L2_PORT_MATCH]),
      .o_l2_req           (l2_req[L2_PORT_MATCH]),
      .i_l2_req_open      (l2_req_open[L2_PORT_MATCH]),
      .i_l2_req_credit    (l2_req_credit[L2_PORT_MATCH]),
      .i_l2_resp_valid    (l2_resp_valid[L2_PORT_MATCH]),
      .o_l2_resp_ready    (l2_resp_ready[L2_PORT_MATCH]),
      .i_l2_resp          (l2_resp[L2_PORT_MATCH]),
      .i_group_desc       (group_desc)
  );

  // L2
  txd_l2 u_l2 (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_req_valid        (l2_req_valid),
      .i_req              (l2_req),
      .o_req_open         (l2_req_open),
      .o_req_credit       (l2_req_credit),
      .o_resp_valid       (l2_resp_valid),
      .i_resp_ready       (l2_resp_ready),
      .o_resp             (l2_resp),
      .o_mem_rd_valid     (mem_rd_valid),
      .i_mem_rd_ready     (mem_rd_ready),
      .o_mem_rd           (mem_rd),
      .i_mem_rd_resp_valid(mem_rd_resp_valid),
      .o_mem_rd_resp_ready(mem_rd_resp_ready),
      .i_mem_rd_resp      (mem_rd_resp),
      .i_sweep            (l2_sweep),
      .i_sweep_slot       (l2_sweep_slot),
      .o_sweep_done       (l2_sweep_done),
      .o_init_done        (l2_init_done),
      .o_stat_miss        (stat_l2_miss),
      .o_stat_mshr_full   (stat_l2_mshr_full),
      .i_par_inject       (par_inject),
      .o_par_injected     (par_l2_injected),
      .o_par_tag_report   (par_tag_report),
      .o_par_data_report  (par_data_report)
  );

  // DRAM master
  txd_axi_master u_axi_master (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_l2_rd_valid      (mem_rd_valid),
      .o_l2_rd_ready      (mem_rd_ready),
      .i_l2_rd            (mem_rd),
      .o_l2_rd_resp_valid (mem_rd_resp_valid),
      .i_l2_rd_resp_ready (mem_rd_resp_ready),
      .o_l2_rd_resp       (mem_rd_resp),
      .i_ctx_rd_valid     (ctx_rd_valid),
      .o_ctx_rd_ready     (ctx_rd_ready),
      .i_ctx_rd           (ctx_rd),
      .o_ctx_rd_resp_valid(ctx_rd_resp_valid),
      .i_ctx_rd_resp_ready(ctx_rd_resp_ready),
      .o_ctx_rd_resp      (ctx_rd_resp),
      .i_ctx_wr_valid     (ctx_wr_valid),
      .o_ctx_wr_ready     (ctx_wr_ready),
      .i_ctx_wr           (ctx_wr),
      .o_ctx_wr_resp_valid(ctx_wr_resp_valid),
      .i_ctx_wr_resp_ready(ctx_wr_resp_ready),
      .o_ctx_wr_resp      (ctx_wr_resp),
      .o_m_axi_awid       (o_m_axi_awid),
      .o_m_axi_awaddr     (o_m_axi_awaddr),
      .o_m_axi_awlen      (o_m_axi_awlen),
      .o_m_axi_awsize     (o_m_axi_awsize),
      .o_m_axi_awburst    (o_m_axi_awburst),
      .o_m_axi_awvalid    (o_m_axi_awvalid),
      .i_m_axi_awready    (i_m_axi_awready),
      .o_m_axi_wdata      (o_m_axi_wdata),
      .o_m_axi_wstrb      (o_m_axi_wstrb),
      .o_m_axi_wlast      (o_m_axi_wlast),
      .o_m_axi_wvalid     (o_m_axi_wvalid),
      .i_m_axi_wready     (i_m_axi_wready),
      .i_m_axi_bid        (i_m_axi_bid),
      .i_m_axi_bresp      (i_m_axi_bresp),
      .i_m_axi_bvalid     (i_m_axi_bvalid),
      .o_m_axi_bready     (master_bready),
      .o_m_axi_arid       (o_m_axi_arid),
      .o_m_axi_araddr     (o_m_axi_araddr),
      .o_m_axi_arlen      (o_m_axi_arlen),
      .o_m_axi_arsize     (o_m_axi_arsize),
      .o_m_axi_arburst    (o_m_axi_arburst),
      .o_m_axi_arvalid    (o_m_axi_arvalid),
      .i_m_axi_arready    (i_m_axi_arready),
      .i_m_axi_rid        (i_m_axi_rid),
      .i_m_axi_rdata      (i_m_axi_rdata),
      .i_m_axi_rresp      (i_m_axi_rresp),
      .i_m_axi_rlast      (i_m_axi_rlast),
      .i_m_axi_rvalid     (i_m_axi_rvalid),
      .o_m_axi_rready     (master_rready),
      .o_stat_tags_full   (stat_tags_full)
  );

  // Close the response channels until the block is ready. No request is issued
  // before then, so no response can be waiting.
  assign o_m_axi_rready = master_rready && block_ready;
  assign o_m_axi_bready = master_bready && block_ready;

  // Merge error pulses of the units
  always_comb begin
    err = fcm_err;
    err.malformed = err_malformed;
    err.oversize = err_oversize;
    err.zero_len = err_zero_len;
    err.table_read_err = o_out_valid && i_out_ready && !o_out.done && (o_out.rule == RULE_READ_ERR);
    err.table_err = 1'b0;
  end

  // Count input and output traffic
  assign stat_seg_in = i_s_axis_tvalid && o_s_axis_tready && i_s_axis_tlast;
  assign stat_in_stall = i_s_axis_tvalid && !o_s_axis_tready;
  assign stat_event = o_out_valid && i_out_ready && !o_out.done;

  // Count bytes up to the highest kept byte, as the ingress stores them
  always_comb begin
    stat_bytes_in = '0;
    if (i_s_axis_tvalid && o_s_axis_tready) begin
      for (int i = 0; i < KEEP_W; i++) begin
        if (i_s_axis_tkeep[i]) stat_bytes_in = 7'(i + 1);
      end
    end
  end

  // Control
  txd_ctrl u_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_units_init_done   (units_init_done),
      .o_ready             (block_ready),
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
      .o_ext_wr_valid      (o_ext_wr_valid),
      .o_ext_wr_addr       (o_ext_wr_addr),
      .o_ext_wr_data       (o_ext_wr_data),
      .o_ext_wr_strb       (o_ext_wr_strb),
      .i_ext_wr_ok         (i_ext_wr_ok),
      .o_ext_rd_valid      (o_ext_rd_valid),
      .o_ext_rd_addr       (o_ext_rd_addr),
      .i_ext_rd_mapped     (i_ext_rd_mapped),
      .i_ext_rd_data       (i_ext_rd_data),
      .i_ext_int_set       (i_ext_int_set),
      .o_irq               (o_irq),
      .o_group_desc        (group_desc),
      .o_profile           (profile),
      .o_active_valid      (active_valid),
      .o_active_slot       (active_slot),
      .o_slot_epoch        (o_slot_epoch),
      .o_byte_limit        (byte_limit),
      .o_warp_threshold    (warp_threshold),
      .o_oldest_bound      (oldest_bound),
      .o_ctx_base          (ctx_base),
      .o_ctx_flows         (ctx_flows),
      .o_input_open        (input_open),
      .o_ctx_clear_start   (ctx_clear_start),
      .i_ctx_clear_done    (ctx_clear_done),
      .o_l2_req_valid      (l2_req_valid[L2_PORT_CTRL]),
      .o_l2_req            (l2_req[L2_PORT_CTRL]),
      .i_l2_req_open       (l2_req_open[L2_PORT_CTRL]),
      .i_l2_req_credit     (l2_req_credit[L2_PORT_CTRL]),
      .i_l2_resp_valid     (l2_resp_valid[L2_PORT_CTRL]),
      .o_l2_resp_ready     (l2_resp_ready[L2_PORT_CTRL]),
      .i_l2_resp           (l2_resp[L2_PORT_CTRL]),
      .o_class_wr_valid    (class_wr_valid),
      .o_class_wr          (class_wr),
      .o_hot_wr_valid      (hot_wr_valid),
      .o_hot_wr            (hot_wr),
      .i_vcount            (vcount),
      .i_seg_released      (i_seg_released),
      .i_seg_released_slot (i_seg_released_slot),
      .o_l1_clear          (l1_clear),
      .o_l1_clear_slot     (l1_clear_slot),
      .o_l2_sweep          (l2_sweep),
      .o_l2_sweep_slot     (l2_sweep_slot),
      .i_l2_sweep_done     (l2_sweep_done),
      .i_err               (err),
      .i_cluster_stats     (cluster_stats),
      .i_stat_seg_in       (stat_seg_in),
      .i_stat_bytes_in     (stat_bytes_in),
      .i_stat_event        (stat_event),
      .i_stat_in_stall     (stat_in_stall),
      .i_stat_l2_miss      (stat_l2_miss),
      .i_stat_ctx_miss     (stat_ctx_miss),
      .i_stat_ctx_writeback(stat_ctx_writeback),
      .i_stat_rebind       (stat_rebind),
      .i_cluster_hot_hits  (cluster_hot_hits),
      .i_cluster_no_warp   (cluster_no_warp),
      .i_stat_out_held     (i_stat_out_held),
      .i_stat_l2_mshr_full (stat_l2_mshr_full),
      .i_stat_tags_full    (stat_tags_full),
      .o_par_inject          (par_inject),
      .i_par_cluster_injected(par_cluster_injected),
      .i_par_l2_injected     (par_l2_injected),
      .i_par_l1_report       (par_l1_report),
      .i_par_hot_report      (par_hot_report),
      .i_par_class_report    (par_class_report),
      .i_par_tag_report      (par_tag_report),
      .i_par_data_report     (par_data_report),
      .i_reload_valid        (reload_valid),
      .i_reload              (reload),
      .o_reload_ready        (reload_ready)
  );

`ifndef SYNTHESIS
  a_no_early_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !block_ready |-> !o_m_axi_arvalid && !i_m_axi_rvalid)
  else $error("txd_core: DRAM read before the block was ready");
  a_no_early_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !block_ready |-> !o_m_axi_awvalid && !i_m_axi_bvalid)
  else $error("txd_core: DRAM write before the block was ready");
`endif

endmodule
