// Control unit

module txd_ctrl
  import txd_pkg::*;
  import txd_regs_pkg::*;
  import txd_ctrl_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_units_init_done,
    output logic o_ready,

    // AXI4-Lite registers
    input  logic [  AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic                     i_s_axil_awvalid,
    output logic                     o_s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
    input  logic                     i_s_axil_wvalid,
    output logic                     o_s_axil_wready,
    output logic [              1:0] o_s_axil_bresp,
    output logic                     o_s_axil_bvalid,
    input  logic                     i_s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic                     i_s_axil_arvalid,
    output logic                     o_s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [              1:0] o_s_axil_rresp,
    output logic                     o_s_axil_rvalid,
    input  logic                     i_s_axil_rready,
    output logic                     o_irq,

    // Variant register window and interrupt causes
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

    // Configuration
    output group_desc_t                   o_group_desc    [NUM_VSLOTS][  NUM_GROUPS],
    output profile_t                      o_profile       [NUM_VSLOTS][NUM_PROFILES],
    output logic                          o_active_valid,
    output logic                          o_active_slot,
    output epoch_t                        o_slot_epoch    [NUM_VSLOTS],
    output logic        [           31:0] o_byte_limit,
    output logic        [            5:0] o_warp_threshold,
    output logic        [           15:0] o_oldest_bound,
    output addr_t                         o_ctx_base,
    output logic        [CTX_FLOWS_W-1:0] o_ctx_flows,
    output logic                          o_input_open,

    // Context array clear
    output logic o_ctx_clear_start,
    input  logic i_ctx_clear_done,

    // Class map reads through the L2
    output logic                    o_l2_req_valid,
    output l2_req_t                 o_l2_req,
    input  logic                    i_l2_req_open,
    input  logic     [L2_BANKS-1:0] i_l2_req_credit,
    input  logic                    i_l2_resp_valid,
    output logic                    o_l2_resp_ready,
    input  l2_resp_t                i_l2_resp,

    // Class RAM rows
    output logic      o_class_wr_valid,
    output class_wr_t o_class_wr,

    // Hot-row lines
    output logic    o_hot_wr_valid,
    output hot_wr_t o_hot_wr,

    // Version counts and retirement
    input  vcount_t i_vcount,
    input  logic    i_seg_released,
    input  logic    i_seg_released_slot,
    output logic    o_l1_clear,
    output logic    o_l1_clear_slot,
    output logic    o_l2_sweep,
    output logic    o_l2_sweep_slot,
    input  logic    i_l2_sweep_done,

    // Errors and statistics
    input err_pulse_t                        i_err,
    input cluster_stats_t                    i_cluster_stats     [NUM_CLUSTERS],
    input logic                              i_stat_seg_in,
    input logic           [             6:0] i_stat_bytes_in,
    input logic                              i_stat_event,
    input logic                              i_stat_in_stall,
    input logic           [    L2_BANKS-1:0] i_stat_l2_miss,
    input logic                              i_stat_ctx_miss,
    input logic                              i_stat_ctx_writeback,
    input logic                              i_stat_rebind,
    input logic           [             7:0] i_cluster_hot_hits  [NUM_CLUSTERS],
    input logic           [NUM_CLUSTERS-1:0] i_cluster_no_warp,
    input logic                              i_stat_out_held,
    input logic           [    L2_BANKS-1:0] i_stat_l2_mshr_full,
    input logic                              i_stat_tags_full,

    // Table memory parity
    output par_inject_t                    o_par_inject,
    input  logic        [NUM_CLUSTERS-1:0] i_par_cluster_injected,
    input  logic                           i_par_l2_injected,
    input  par_report_t                    i_par_l1_report       [NUM_CLUSTERS],
    input  par_report_t                    i_par_hot_report      [NUM_CLUSTERS],
    input  par_report_t                    i_par_class_report    [NUM_CLUSTERS],
    input  par_report_t                    i_par_tag_report      [    L2_BANKS],
    input  par_report_t                    i_par_data_report     [    L2_BANKS],
    input  logic        [NUM_CLUSTERS-1:0] i_reload_valid,
    input  par_reload_t                    i_reload              [NUM_CLUSTERS],
    output logic        [NUM_CLUSTERS-1:0] o_reload_ready
);

  localparam int CLUSTER_PAIRS = (NUM_CLUSTERS + 1) / 2;
  localparam int BANK_GROUPS = 2;
  localparam int GROUP_BANKS = L2_BANKS / BANK_GROUPS;

  logic                            ready_r;
  logic                            input_open_r;

  logic                            wr_valid;
  logic        [  AXIL_ADDR_W-1:0] wr_addr;
  logic        [  AXIL_DATA_W-1:0] wr_data;
  logic        [AXIL_DATA_W/8-1:0] wr_strb;
  logic                            wr_err;
  logic                            rd_valid;
  logic        [  AXIL_ADDR_W-1:0] rd_addr;
  logic                            rd_resp_valid;
  logic        [  AXIL_DATA_W-1:0] rd_data;
  logic                            rd_err;

  logic                            commit_start;
  logic                            commit_slot;
  logic                            commit_busy;
  logic                            commit_done;
  logic                            commit_fail;
  logic                            ctx_clear_busy;
  logic                            flow_adj;
  logic                            flow_adj_slot;
  logic                            retire;

  slot_state_e                     slot_state        [      NUM_VSLOTS];
  epoch_t                          epoch;
  flow_cnt_t                       slot_flows        [      NUM_VSLOTS];
  seg_cnt_t                        slot_segs         [      NUM_VSLOTS];
  logic        [     NUM_INTS-1:0] int_set;

  cnt_inc_t                        cnt_inc           [    NUM_COUNTERS];
  cnt_t                            counters          [    NUM_COUNTERS];
  cnt_inc_t                        steps;
  cnt_inc_t                        issue_lanes;
  cnt_inc_t                        l1_misses;
  cnt_inc_t                        conflicts;
  cnt_inc_t                        mshr_full;
  cnt_inc_t                        window_fetch;
  cnt_inc_t                        table_read_errs;
  cnt_inc_t                        table_errs;
  cnt_inc_t                        l2_misses;
  cnt_inc_t                        hot_hits;
  cnt_inc_t                        no_warp;
  cnt_inc_t                        l2_mshr_full;

  // Increment transport registers
  cnt_inc_t                        cluster_inc_r     [    NUM_CLUSTERS] [NUM_CLUSTER_COUNTERS];
  cnt_inc_t                        pair_inc_r        [   CLUSTER_PAIRS] [NUM_CLUSTER_COUNTERS];
  logic        [     L2_BANKS-1:0] l2_miss_r;
  logic        [     L2_BANKS-1:0] l2_mshr_full_r;
  cnt_inc_t                        l2_miss_part_r    [     BANK_GROUPS];
  cnt_inc_t                        l2_full_part_r    [     BANK_GROUPS];
  cnt_t                            cluster_counters  [    NUM_CLUSTERS] [NUM_CLUSTER_COUNTERS];

  // Parity log and reloads
  cnt_t                            par_counters      [NUM_PAR_COUNTERS];
  logic                            par_capture_valid;
  par_word_t                       par_capture;
  logic                            par_inject_done;
  logic                            par_capture_clear;
  logic                            par_inject_wr;
  logic        [  AXIL_DATA_W-1:0] par_inject_data;
  logic                            par_error;
  logic                            reload_head_valid;
  par_reload_t                     reload_head;
  logic                            reload_pop;
  logic        [   NUM_VSLOTS-1:0] reload_queued;
  logic        [   NUM_VSLOTS-1:0] reload_pending;
  logic        [   NUM_VSLOTS-1:0] reload_slot_ok;
  logic                            reload_busy;
  logic                            reload_slot;
  logic                            sweeping;
  logic                            sweep_slot;

  // Open the register port once every unit is initialized
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      input_open_r <= 1'b0;
    end else begin
      ready_r <= i_units_init_done;
      if (commit_done) input_open_r <= 1'b1;
    end
  end

  assign o_input_open = input_open_r;

  txd_ctrl_axil u_axil (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_open          (ready_r),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_wr_valid      (wr_valid),
      .o_wr_addr       (wr_addr),
      .o_wr_data       (wr_data),
      .o_wr_strb       (wr_strb),
      .i_wr_err        (wr_err),
      .o_rd_valid      (rd_valid),
      .o_rd_addr       (rd_addr),
      .i_rd_valid      (rd_resp_valid),
      .i_rd_data       (rd_data),
      .i_rd_err        (rd_err)
  );

  // Variant window addresses and data
  assign o_ext_wr_addr = wr_addr;
  assign o_ext_wr_data = wr_data;
  assign o_ext_wr_strb = wr_strb;
  assign o_ext_rd_addr = rd_addr;

  // Collect interrupt sources
  always_comb begin
    int_set = '0;
    int_set[INT_COMMIT_DONE] = commit_done;
    int_set[INT_COMMIT_FAIL] = commit_fail;
    int_set[INT_RETIRE] = retire;
    int_set[INT_TABLE_READ_ERR] = (table_read_errs != '0);
    int_set[INT_TABLE_ERR] = (table_errs != '0);
    int_set[INT_CTX_READ_ERR] = i_err.ctx_read_err;
    int_set[INT_CTX_WRITE_ERR] = i_err.ctx_write_err;
    int_set[INT_MALFORMED] = i_err.malformed;
    int_set[INT_RING] = i_ext_int_set[0];
    int_set[INT_RING_ERR] = i_ext_int_set[1];
    int_set[INT_INVALID_CTX] = i_err.invalid_ctx_start;
    int_set[INT_PARITY] = par_error;
  end

  txd_ctrl_regs u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_valid         (wr_valid),
      .i_wr_addr          (wr_addr),
      .i_wr_data          (wr_data),
      .i_wr_strb          (wr_strb),
      .o_wr_err           (wr_err),
      .i_rd_valid         (rd_valid),
      .i_rd_addr          (rd_addr),
      .o_rd_valid         (rd_resp_valid),
      .o_rd_data          (rd_data),
      .o_rd_err           (rd_err),
      .o_ext_wr_valid     (o_ext_wr_valid),
      .i_ext_wr_ok        (i_ext_wr_ok),
      .o_ext_rd_valid     (o_ext_rd_valid),
      .i_ext_rd_mapped    (i_ext_rd_mapped),
      .i_ext_rd_data      (i_ext_rd_data),
      .i_ready            (ready_r),
      .i_slot_state       (slot_state),
      .i_active_valid     (o_active_valid),
      .i_active_slot      (o_active_slot),
      .i_commit_busy      (commit_busy),
      .i_ctx_clear_busy   (ctx_clear_busy),
      .i_input_open       (input_open_r),
      .i_epoch            (epoch),
      .i_slot_epoch       (o_slot_epoch),
      .i_slot_flows       (slot_flows),
      .i_slot_segs        (slot_segs),
      .i_counters         (counters),
      .i_cluster_counters (cluster_counters),
      .i_reload_busy      (reload_pending != '0),
      .i_par_counters     (par_counters),
      .i_par_capture_valid(par_capture_valid),
      .i_par_capture      (par_capture),
      .i_par_inject       (o_par_inject),
      .i_par_inject_done  (par_inject_done),
      .o_par_capture_clear(par_capture_clear),
      .o_par_inject_wr    (par_inject_wr),
      .o_par_inject_data  (par_inject_data),
      .i_int_set          (int_set),
      .i_err_flow_valid   (i_err.ctx_read_err),
      .i_err_flow         (i_err.ctx_read_err_flow),
      .o_commit_start     (commit_start),
      .o_commit_slot      (commit_slot),
      .o_flow_adj         (flow_adj),
      .o_flow_adj_slot    (flow_adj_slot),
      .o_group_desc       (o_group_desc),
      .o_profile          (o_profile),
      .o_byte_limit       (o_byte_limit),
      .o_warp_threshold   (o_warp_threshold),
      .o_oldest_bound     (o_oldest_bound),
      .o_ctx_base         (o_ctx_base),
      .o_ctx_flows        (o_ctx_flows),
      .o_irq              (o_irq)
  );

  // Class map and hot-row line requests
  logic    seq_req_valid;
  logic    seq_req_ready;
  l2_req_t seq_req;

  txd_commit_seq u_commit_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (commit_start),
      .i_slot           (commit_slot),
      .i_group_desc     (o_group_desc),
      .o_busy           (commit_busy),
      .o_done           (commit_done),
      .o_fail           (commit_fail),
      .i_reload_valid   (reload_head_valid),
      .i_reload         (reload_head),
      .o_reload_pop     (reload_pop),
      .i_reload_slot_ok (reload_slot_ok),
      .o_reload_busy    (reload_busy),
      .o_reload_slot    (reload_slot),
      .o_ctx_clear_start(o_ctx_clear_start),
      .i_ctx_clear_done (i_ctx_clear_done),
      .o_ctx_clear_busy (ctx_clear_busy),
      .o_l2_req_valid   (seq_req_valid),
      .i_l2_req_ready   (seq_req_ready),
      .o_l2_req         (seq_req),
      .i_l2_resp_valid  (i_l2_resp_valid),
      .o_l2_resp_ready  (o_l2_resp_ready),
      .i_l2_resp        (i_l2_resp),
      .o_class_wr_valid (o_class_wr_valid),
      .o_class_wr       (o_class_wr),
      .o_hot_wr_valid   (o_hot_wr_valid),
      .o_hot_wr         (o_hot_wr)
  );

  txd_l2_req_port u_l2_req (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (seq_req_valid),
      .o_in_ready  (seq_req_ready),
      .i_in        (seq_req),
      .o_req_valid (o_l2_req_valid),
      .o_req       (o_l2_req),
      .i_req_open  (i_l2_req_open),
      .i_req_credit(i_l2_req_credit)
  );

  txd_version_mgr u_version_mgr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_commit_start     (commit_start),
      .i_commit_slot      (commit_slot),
      .i_commit_done      (commit_done),
      .i_commit_fail      (commit_fail),
      .i_vcount           (i_vcount),
      .i_seg_released     (i_seg_released),
      .i_seg_released_slot(i_seg_released_slot),
      .i_flow_adj         (flow_adj),
      .i_flow_adj_slot    (flow_adj_slot),
      .o_l1_clear         (o_l1_clear),
      .o_l1_clear_slot    (o_l1_clear_slot),
      .o_l2_sweep         (o_l2_sweep),
      .o_l2_sweep_slot    (o_l2_sweep_slot),
      .i_l2_sweep_done    (i_l2_sweep_done),
      .o_retire           (retire),
      .i_reload_pending   (reload_pending),
      .o_sweeping         (sweeping),
      .o_sweep_slot       (sweep_slot),
      .o_slot_state       (slot_state),
      .o_active_valid     (o_active_valid),
      .o_active_slot      (o_active_slot),
      .o_epoch            (epoch),
      .o_slot_epoch       (o_slot_epoch),
      .o_slot_flows       (slot_flows),
      .o_slot_segs        (slot_segs)
  );

  assign o_ready = ready_r;

  // Parity reload requests of the clusters
  txd_reload_queue u_reload_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_reload_valid),
      .i_reload    (i_reload),
      .o_ready     (o_reload_ready),
      .o_head_valid(reload_head_valid),
      .o_head      (reload_head),
      .i_pop       (reload_pop),
      .o_queued    (reload_queued)
  );

  // A reload runs only for a slot in use whose retirement has not begun
  always_comb begin
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      reload_pending[s] = reload_queued[s] || (reload_busy && reload_slot == 1'(s));
      reload_slot_ok[s] = slot_state[s] == SLOT_ACTIVE ||
          (slot_state[s] == SLOT_RETIRING && !(sweeping && sweep_slot == 1'(s)));
    end
  end

  // Parity counters, capture and injection
  txd_parity_log u_parity_log (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_l1_report       (i_par_l1_report),
      .i_hot_report      (i_par_hot_report),
      .i_class_report    (i_par_class_report),
      .i_tag_report      (i_par_tag_report),
      .i_data_report     (i_par_data_report),
      .i_cluster_injected(i_par_cluster_injected),
      .i_l2_injected     (i_par_l2_injected),
      .i_capture_clear   (par_capture_clear),
      .i_inject_wr       (par_inject_wr),
      .i_inject_data     (par_inject_data),
      .o_inject          (o_par_inject),
      .o_inject_done     (par_inject_done),
      .o_capture_valid   (par_capture_valid),
      .o_capture         (par_capture),
      .o_counters        (par_counters),
      .o_error           (par_error)
  );

  // Register the increments of every cluster and L2 bank on arrival
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int k = 0; k < NUM_CLUSTER_COUNTERS; k++) begin
          cluster_inc_r[c][k] <= '0;
        end
      end
      l2_miss_r      <= '0;
      l2_mshr_full_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        cluster_inc_r[c][CCNT_STEPS]        <= cnt_inc_t'(i_cluster_stats[c].useful_steps);
        cluster_inc_r[c][CCNT_ISSUE_LANES]  <= cnt_inc_t'(i_cluster_stats[c].issue_lanes);
        cluster_inc_r[c][CCNT_L1_MISSES]    <= cnt_inc_t'(i_cluster_stats[c].misses);
        cluster_inc_r[c][CCNT_CONFLICTS]    <= cnt_inc_t'(i_cluster_stats[c].losers);
        cluster_inc_r[c][CCNT_MSHR_FULL]    <= cnt_inc_t'(i_cluster_stats[c].mshr_full);
        cluster_inc_r[c][CCNT_HOT_HITS]     <= cnt_inc_t'(i_cluster_hot_hits[c]);
        cluster_inc_r[c][CCNT_NO_WARP]      <= cnt_inc_t'(i_cluster_no_warp[c]);
        cluster_inc_r[c][CCNT_WINDOW_FETCH] <= cnt_inc_t'(i_cluster_stats[c].window_fetch);
      end
      l2_miss_r      <= i_stat_l2_miss;
      l2_mshr_full_r <= i_stat_l2_mshr_full;
    end
  end

  // Add clusters in pairs and banks in fours
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < CLUSTER_PAIRS; p++) begin
        for (int k = 0; k < NUM_CLUSTER_COUNTERS; k++) begin
          pair_inc_r[p][k] <= '0;
        end
      end
      for (int g = 0; g < BANK_GROUPS; g++) begin
        l2_miss_part_r[g] <= '0;
        l2_full_part_r[g] <= '0;
      end
    end else begin
      for (int p = 0; p < CLUSTER_PAIRS; p++) begin
        for (int k = 0; k < NUM_CLUSTER_COUNTERS; k++) begin
          if (2 * p + 1 < NUM_CLUSTERS) begin
            pair_inc_r[p][k] <= cluster_inc_r[2*p][k] + cluster_inc_r[2*p+1][k];
          end else begin
            pair_inc_r[p][k] <= cluster_inc_r[2*p][k];
          end
        end
      end
      for (int g = 0; g < BANK_GROUPS; g++) begin
        l2_miss_part_r[g] <= cnt_inc_t'($countones(l2_miss_r[g*GROUP_BANKS+:GROUP_BANKS]));
        l2_full_part_r[g] <= cnt_inc_t'($countones(l2_mshr_full_r[g*GROUP_BANKS+:GROUP_BANKS]));
      end
    end
  end

  // Sum the cluster statistics
  // Table error counts also raise interrupts, so they skip the transport registers.
  always_comb begin
    steps           = '0;
    issue_lanes     = '0;
    l1_misses       = '0;
    conflicts       = '0;
    mshr_full       = '0;
    window_fetch    = '0;
    hot_hits        = '0;
    no_warp         = '0;
    table_read_errs = cnt_inc_t'(i_err.table_read_err);
    table_errs      = cnt_inc_t'(i_err.table_err);
    for (int p = 0; p < CLUSTER_PAIRS; p++) begin
      steps        = steps + pair_inc_r[p][CCNT_STEPS];
      issue_lanes  = issue_lanes + pair_inc_r[p][CCNT_ISSUE_LANES];
      l1_misses    = l1_misses + pair_inc_r[p][CCNT_L1_MISSES];
      conflicts    = conflicts + pair_inc_r[p][CCNT_CONFLICTS];
      mshr_full    = mshr_full + pair_inc_r[p][CCNT_MSHR_FULL];
      window_fetch = window_fetch + pair_inc_r[p][CCNT_WINDOW_FETCH];
      hot_hits     = hot_hits + pair_inc_r[p][CCNT_HOT_HITS];
      no_warp      = no_warp + pair_inc_r[p][CCNT_NO_WARP];
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      table_read_errs = table_read_errs + cnt_inc_t'(i_cluster_stats[c].table_read_errs);
      table_errs      = table_errs + cnt_inc_t'(i_cluster_stats[c].table_errs);
    end
    l2_misses    = '0;
    l2_mshr_full = '0;
    for (int g = 0; g < BANK_GROUPS; g++) begin
      l2_misses    = l2_misses + l2_miss_part_r[g];
      l2_mshr_full = l2_mshr_full + l2_full_part_r[g];
    end
  end

  // Map the sources to counters
  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      cnt_inc[i] = '0;
    end
    cnt_inc[CNT_SEG_IN]         = cnt_inc_t'(i_stat_seg_in);
    cnt_inc[CNT_BYTES_IN]       = cnt_inc_t'(i_stat_bytes_in);
    cnt_inc[CNT_SEG_OUT]        = cnt_inc_t'(i_seg_released);
    cnt_inc[CNT_EVENTS]         = cnt_inc_t'(i_stat_event);
    cnt_inc[CNT_STEPS]          = steps;
    cnt_inc[CNT_ISSUE_LANES]    = issue_lanes;
    cnt_inc[CNT_L1_MISSES]      = l1_misses;
    cnt_inc[CNT_CONFLICTS]      = conflicts;
    cnt_inc[CNT_MSHR_FULL]      = mshr_full;
    cnt_inc[CNT_L2_MISSES]      = l2_misses;
    cnt_inc[CNT_IN_STALLS]      = cnt_inc_t'(i_stat_in_stall);
    cnt_inc[CNT_TABLE_READ_ERR] = table_read_errs;
    cnt_inc[CNT_TABLE_ERR]      = table_errs;
    cnt_inc[CNT_CTX_READ_ERR]   = cnt_inc_t'(i_err.ctx_read_err);
    cnt_inc[CNT_CTX_WRITE_ERR]  = cnt_inc_t'(i_err.ctx_write_err);
    cnt_inc[CNT_MALFORMED]      = cnt_inc_t'(i_err.malformed);
    cnt_inc[CNT_OVERSIZE]       = cnt_inc_t'(i_err.oversize);
    cnt_inc[CNT_ZERO_LEN]       = cnt_inc_t'(i_err.zero_len);
    cnt_inc[CNT_INVALID_CTX]    = cnt_inc_t'(i_err.invalid_ctx_start);
    cnt_inc[CNT_WINDOW_FETCH]   = window_fetch;
    cnt_inc[CNT_CTX_MISSES]     = cnt_inc_t'(i_stat_ctx_miss);
    cnt_inc[CNT_CTX_WRITEBACKS] = cnt_inc_t'(i_stat_ctx_writeback);
    cnt_inc[CNT_REBINDS]        = cnt_inc_t'(i_stat_rebind);
    cnt_inc[CNT_OUT_HELD]       = cnt_inc_t'(i_stat_out_held);
    cnt_inc[CNT_NO_WARP]        = no_warp;
    cnt_inc[CNT_L2_MSHR_FULL]   = l2_mshr_full;
    cnt_inc[CNT_READ_TAGS_FULL] = cnt_inc_t'(i_stat_tags_full);
    cnt_inc[CNT_HOT_HITS]       = hot_hits;
    cnt_inc[CNT_CYCLES]         = cnt_inc_t'(1);
  end

  txd_counters u_counters (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_inc             (cnt_inc),
      .o_counters        (counters),
      .i_cluster_inc     (cluster_inc_r),
      .o_cluster_counters(cluster_counters)
  );

`ifndef SYNTHESIS
  // Outputs quiet in reset
  logic ports_closed;
  assign ports_closed = !o_s_axil_awready && !o_s_axil_wready && !o_s_axil_arready &&
      !o_s_axil_bvalid && !o_s_axil_rvalid && !o_l2_req_valid && !o_l2_resp_ready &&
      !o_class_wr_valid && !o_hot_wr_valid && !o_ctx_clear_start && !o_l1_clear && !o_l2_sweep && !o_irq &&
      !o_input_open && !o_active_valid && !o_par_inject.armed;
  a_reset_closed :
  assert property (@(posedge i_clk) (!i_rst_n) [* 2] |-> ports_closed)
  else $error("txd_ctrl: output active in reset");

  // Register port closed until ready
  a_closed_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ready_r |-> !o_s_axil_awready && !o_s_axil_arready && !o_s_axil_wready)
  else $error("txd_ctrl: register port open before the block is ready");

  // Data inputs open only with an active slot
  a_open_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_input_open |-> o_active_valid)
  else $error("txd_ctrl: input open with no active slot");

  // One class RAM row per cycle, only while a slot loads
  a_class_wr_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_class_wr_valid && !o_class_wr.reload |->
      (o_class_wr.slot ? slot_state[1] : slot_state[0]) == SLOT_LOADING)
  else $error("txd_ctrl: class RAM written for a slot that is not loading");

  a_hot_wr_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hot_wr_valid && !o_hot_wr.reload |->
      (o_hot_wr.slot ? slot_state[1] : slot_state[0]) == SLOT_LOADING)
  else $error("txd_ctrl: hot rows written for a slot that is not loading");

  // Reloads write only a slot in use, and never one whose retirement has begun
  a_reload_wr_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_class_wr_valid && o_class_wr.reload) || (o_hot_wr_valid && o_hot_wr.reload) |->
      !(sweeping && sweep_slot == reload_slot) &&
      (reload_slot ? slot_state[1] : slot_state[0]) inside {SLOT_ACTIVE, SLOT_RETIRING})
  else $error("txd_ctrl: reload written for a slot that is not in use");
`endif

endmodule
