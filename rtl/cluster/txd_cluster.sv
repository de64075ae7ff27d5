// Scan cluster

module txd_cluster
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    parameter int CLUSTER_ID   = 0,
    parameter bit PAGE_REPORTS = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_create_valid,
    output logic           o_create_ready,
    input  thread_create_t i_create,
    output logic           o_credit_return[NUM_LANES],

    output logic    o_accept_valid,
    input  logic    i_accept_ready,
    output accept_t o_accept,

    input logic          i_release_valid,
    input pool_release_t i_release,

    output logic      o_win_req_valid [WIN_PORTS],
    input  logic      i_win_req_ready [WIN_PORTS],
    output win_req_t  o_win_req       [WIN_PORTS],
    input  logic      i_win_resp_valid[WIN_PORTS],
    input  win_resp_t i_win_resp      [WIN_PORTS],

    output logic                    o_l2_req_valid,
    output l2_req_t                 o_l2_req,
    input  logic                    i_l2_req_open,
    input  logic     [L2_BANKS-1:0] i_l2_req_credit,
    input  logic                    i_l2_resp_valid,
    output logic                    o_l2_resp_ready,
    input  l2_resp_t                i_l2_resp,

    input logic      i_class_wr_valid,
    input class_wr_t i_class_wr,

    input logic        i_hot_wr_valid,
    input hot_wr_t     i_hot_wr,
    // Only the hot fields of the descriptors are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input group_desc_t i_group_desc  [NUM_VSLOTS][NUM_GROUPS],
    /* verilator lint_on UNUSEDSIGNAL */

    input logic i_l1_clear,
    input logic i_l1_clear_slot,

    input logic [ 5:0] i_warp_threshold,
    input logic [15:0] i_oldest_bound,

    output cluster_stats_t       o_stats,
    output logic           [7:0] o_stat_hot_hits,
    output logic                 o_stat_no_warp,

    // Page position reports
    output logic    o_report_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    i_report_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    o_report_end,
    output seg_id_t o_report_seg,
    output gidx_t   o_report_gidx,

    // Table memory parity
    input  par_inject_t i_par_inject,
    output logic        o_par_injected,
    output par_report_t o_par_l1_report,
    output par_report_t o_par_hot_report,
    output par_report_t o_par_class_report,
    output logic        o_reload_valid,
    output par_reload_t o_reload,
    input  logic        i_reload_ready
);

  // Open the inputs one cycle after reset
  logic enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
    end else begin
      enable_r <= 1'b1;
    end
  end

  // Lane signals
  logic      [   NUM_LANES-1:0] free_valid;
  entry_t                       free_entry        [ NUM_LANES];
  logic      [   NUM_LANES-1:0] create_fire;
  logic      [   NUM_LANES-1:0] ready_valid;
  logic      [   NUM_LANES-1:0] ready_more;
  entry_t                       ready_entry       [ NUM_LANES];
  logic      [   NUM_LANES-1:0] pop;
  logic      [   NUM_LANES-1:0] pick_valid;
  logic      [   NUM_LANES-1:0] pick_again;
  logic      [   NUM_LANES-1:0] s6_stay;
  entry_t                       pick_entry        [ NUM_LANES];
  logic      [   NUM_LANES-1:0] credit_return;

  logic      [   NUM_LANES-1:0] s0_valid;
  issue_t                       s0_issue          [ NUM_LANES];
  class_t                       issue_cls         [ NUM_LANES];
  logic      [   NUM_LANES-1:0] issue_valid;
  entry_t                       issue_entry       [ NUM_LANES];
  logic      [   NUM_LANES-1:0] issue_window_end;
  logic      [   NUM_LANES-1:0] issue_more;
  logic      [   NUM_LANES-1:0] issue_ahead;
  logic      [LANE_THREADS-1:0] page_end          [ NUM_LANES];
  logic      [   NUM_LANES-1:0] issue_last_byte;
  logic      [   NUM_LANES-1:0] issue_window_last;
  logic      [STATE_BITS_W-1:0] issue_state_bits  [ NUM_LANES];

  logic      [   NUM_LANES-1:0] s4_result_valid;
  result_t                      s4_result         [ NUM_LANES];
  logic      [   NUM_LANES-1:0] result_valid;
  result_t                      result            [ NUM_LANES];
  logic      [   NUM_LANES-1:0] wake_valid;
  logic      [   NUM_LANES-1:0] wake_ready;
  wake_t                        wake              [ NUM_LANES];
  logic      [   NUM_LANES-1:0] wake_load;
  entry_t                       wake_load_entry   [ NUM_LANES];
  wake_t                        wake_load_wake    [ NUM_LANES];

  svec_t                        s5_svec           [ NUM_LANES];
  svec_t                        wake_svec         [ NUM_LANES];
  logic      [   NUM_LANES-1:0] wake_last_byte;
  logic      [   NUM_LANES-1:0] wake_window_last;
  logic      [STATE_BITS_W-1:0] wake_state_bits   [ NUM_LANES];

  logic      [   NUM_LANES-1:0] stay;
  logic      [   NUM_LANES-1:0] s6_valid;
  entry_t                       s6_entry          [ NUM_LANES];
  logic      [   NUM_LANES-1:0] s5_mask;
  logic                         switch_out;
  logic      [   NUM_LANES-1:0] fold;

  logic      [   NUM_LANES-1:0] s5_lane_valid;
  logic      [   NUM_LANES-1:0] s5_we;
  svec_t                        s5_wsvec          [ NUM_LANES];
  logic      [   NUM_LANES-1:0] s5_to_ready;
  logic      [   NUM_LANES-1:0] s5_to_parked;
  logic      [   NUM_LANES-1:0] s5_to_fetch;
  logic      [   NUM_LANES-1:0] s5_to_ending;
  logic      [   NUM_LANES-1:0] s5_to_held;
  logic      [   NUM_LANES-1:0] s4_result_held;
  logic                         mshr_avail;
  logic      [   NUM_LANES-1:0] s5_reserve_set;
  logic      [   NUM_LANES-1:0] s5_marker;
  logic      [   NUM_LANES-1:0] s5_push;
  accept_t                      s5_rec            [ NUM_LANES];
  logic      [   NUM_LANES-1:0] s5_shared_use;
  logic      [   NUM_LANES-1:0] s5_credit_lost;

  logic      [   NUM_LANES-1:0] wake_fire;
  logic      [   NUM_LANES-1:0] wake_lost;
  svec_t                        wake_wsvec        [ NUM_LANES];
  logic      [   NUM_LANES-1:0] wake_to_fetch;
  logic      [   NUM_LANES-1:0] wake_to_ending;
  logic      [   NUM_LANES-1:0] wake_reserve_set;
  logic      [   NUM_LANES-1:0] wake_marker;
  logic      [   NUM_LANES-1:0] wake_push;
  accept_t                      wake_rec          [ NUM_LANES];
  logic      [   NUM_LANES-1:0] wake_shared_use;

  logic      [LANE_THREADS-1:0] reserve_busy      [ NUM_LANES];
  logic      [LANE_THREADS-1:0] parked            [ NUM_LANES];
  logic                         shared_ok;
  logic      [             2:0] queue_free        [ NUM_LANES];
  logic      [   NUM_LANES-1:0] release_valid;
  entry_t                       release_entry;
  logic      [   NUM_LANES-1:0] marker_sent;
  entry_t                       marker_entry;
  logic                         marker_ok;
  logic      [   WIN_PORTS-1:0] cross_credit;
  // Read only when the cluster reports page positions
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         marker_load;
  logic      [   WIN_PORTS-1:0] cross_sent;
  logic      [   WIN_PORTS-1:0] cross_valid;
  logic      [   WIN_TAG_W-1:0] cross_tag         [ WIN_PORTS];
  /* verilator lint_on UNUSEDSIGNAL */

  logic      [   NUM_LANES-1:0] fetch_valid;
  entry_t                       fetch_entry       [ NUM_LANES];
  logic      [   NUM_LANES-1:0] fetch_load;
  entry_t                       fetch_pick        [ NUM_LANES];
  page_t                        fetch_cur_page    [ NUM_LANES];
  page_t                        fetch_next_page   [ NUM_LANES];
  logic      [             7:0] fetch_offset      [ NUM_LANES];
  logic      [   NUM_LANES-1:0] fetch_taken;
  logic      [   NUM_LANES-1:0] win_valid;
  entry_t                       win_entry         [ NUM_LANES];
  logic      [    WINDOW_W-1:0] win_data          [ NUM_LANES];
  page_t                        win_next_link     [ NUM_LANES];
  logic      [             1:0] fetch_stat;

  logic      [   WIN_PORTS-1:0] win_req_valid;
  logic      [   WIN_PORTS-1:0] win_req_ready;
  logic      [   WIN_PORTS-1:0] win_resp_valid;

  hot_desc_t                    hot_desc          [NUM_VSLOTS] [NUM_GROUPS];
  logic      [   NUM_LANES-1:0] hot_req_valid;
  class_t                       hot_req_bank      [ NUM_LANES];
  hot_addr_t                    hot_req_addr      [ NUM_LANES];
  logic      [   NUM_LANES-1:0] hot_served;
  logic      [   NUM_LANES-1:0] hot_served_nxt;
  logic      [   NUM_LANES-1:0] holds_thread;
  logic      [   NUM_LANES-1:0] hot_served_s4_r;
  logic      [   NUM_LANES-1:0] hot_served_r;
  word_t                        hot_word          [ NUM_LANES];

  // Table memory parity
  logic                         inject_done_r;
  logic                         inject_here;
  logic                         l1_inject;
  logic                         l1_injected;
  logic                         hot_inject;
  logic                         hot_injected;
  logic      [  NUM_GROUPS-1:0] class_flip        [ NUM_LANES];
  logic                         class_flip_any;
  logic      [   NUM_LANES-1:0] class_take;
  logic      [   NUM_LANES-1:0] issue_cls_hold;
  logic      [   NUM_LANES-1:0] issue_cls_fail;
  logic      [   NUM_LANES-1:0] class_err;
  logic      [   NUM_LANES-1:0] class_fail;
  logic      [ PAR_INDEX_W-1:0] class_index       [ NUM_LANES];
  logic      [   NUM_LANES-1:0] class_wait;
  logic      [   NUM_LANES-1:0] class_reload_valid;
  logic      [ PAR_INDEX_W-1:0] class_reload_index[ NUM_LANES];
  logic      [   NUM_LANES-1:0] class_reload_take;
  logic      [   NUM_LANES-1:0] hot_err;
  logic      [   HOT_DEPTH-1:0] hot_invalid;
  logic      [   HOT_DEPTH-1:0] hot_reload_req;
  logic                         hot_reload_take;
  hot_addr_t                    hot_reload_addr;
  par_report_t                  l1_report;
  par_report_t                  hot_report;
  par_report_t                  class_report;
  logic                         reload_valid_r;
  par_reload_t                  reload_r;
  logic                         reload_load;
  logic                         reload_hot_any;
  logic                         reload_class_any;
  lane_t                        reload_lane;

  logic      [             7:0] stat_losers;
  logic      [             7:0] stat_misses;
  logic                         stat_mshr_full;

  // Accept a creation when its lane has a free entry
  assign o_create_ready = enable_r && free_valid[i_create.lane];

  always_comb begin
    create_fire = '0;
    create_fire[i_create.lane] = i_create_valid && o_create_ready;
  end

  // Lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    txd_lane_queue #(
        .PREFETCH_PAGE_END(!PAGE_REPORTS)
    ) u_queue (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .o_free_valid      (free_valid[l]),
        .o_free_entry      (free_entry[l]),
        .i_create_valid    (create_fire[l]),
        .o_ready_valid     (ready_valid[l]),
        .o_ready_more      (ready_more[l]),
        .o_ready_entry     (ready_entry[l]),
        .i_pop             (pop[l]),
        .i_s5_valid        (s5_lane_valid[l]),
        .i_s5_entry        (result[l].entry),
        .i_s5_to_ready     (s5_to_ready[l]),
        .i_s5_to_parked    (s5_to_parked[l]),
        .i_s5_to_fetch     (s5_to_fetch[l]),
        .i_s5_to_ending    (s5_to_ending[l]),
        .i_s5_to_held      (s5_to_held[l]),
        .i_hold_release    (mshr_avail && !class_wait[l]),
        .i_s5_reserve_set  (s5_reserve_set[l]),
        .i_s5_marker       (s5_marker[l]),
        .i_s6_valid        (s6_valid[l] && !fold[l]),
        .i_s6_entry        (s6_entry[l]),
        .i_issue_valid     (issue_valid[l]),
        .i_issue_entry     (issue_entry[l]),
        .i_issue_window_end(issue_window_end[l]),
        .i_issue_more      (issue_more[l]),
        .o_issue_ahead     (issue_ahead[l]),
        .i_wake_fire       (wake_fire[l]),
        .i_wake_lost       (wake_lost[l]),
        .i_wake_entry      (wake[l].entry),
        .i_wake_to_fetch   (wake_to_fetch[l]),
        .i_wake_to_ending  (wake_to_ending[l]),
        .i_wake_reserve_set(wake_reserve_set[l]),
        .i_wake_marker     (wake_marker[l]),
        .o_fetch_valid     (fetch_valid[l]),
        .o_fetch_entry     (fetch_entry[l]),
        .o_fetch_load      (fetch_load[l]),
        .o_fetch_pick      (fetch_pick[l]),
        .i_fetch_taken     (fetch_taken[l]),
        .i_win_valid       (win_valid[l]),
        .i_win_entry       (win_entry[l]),
        .i_page_end        (page_end[l]),
        .i_release_valid   (release_valid[l]),
        .i_release_entry   (release_entry),
        .i_marker_sent     (marker_sent[l]),
        .i_marker_entry    (marker_entry),
        .o_reserve_busy    (reserve_busy[l]),
        .o_parked          (parked[l]),
        .o_credit_return   (credit_return[l]),
        .o_holds_thread    (holds_thread[l])
    );

    txd_opcoll u_opcoll (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_create_valid     (create_fire[l]),
        .i_create_entry     (free_entry[l]),
        .i_create           (i_create),
        .i_class_wr_valid   (i_class_wr_valid && class_take[l]),
        .i_class_wr         (i_class_wr),
        .i_class_flip       (class_flip[l]),
        .o_class_err        (class_err[l]),
        .o_class_fail       (class_fail[l]),
        .o_class_index      (class_index[l]),
        .o_class_wait       (class_wait[l]),
        .o_class_reload_valid(class_reload_valid[l]),
        .o_class_reload_index(class_reload_index[l]),
        .i_class_reload_take(class_reload_take[l]),
        .i_pick_valid       (pick_valid[l] && !pick_again[l]),
        .i_pick_again       (pick_again[l]),
        .i_pick_entry       (pick_entry[l]),
        .i_s0_stay          (s6_stay[l]),
        .o_s0_valid         (s0_valid[l]),
        .o_s0_issue         (s0_issue[l]),
        .o_issue_cls        (issue_cls[l]),
        .o_issue_cls_hold   (issue_cls_hold[l]),
        .o_issue_cls_fail   (issue_cls_fail[l]),
        .o_issue_valid      (issue_valid[l]),
        .o_issue_entry      (issue_entry[l]),
        .o_issue_window_end (issue_window_end[l]),
        .o_issue_more       (issue_more[l]),
        .i_issue_ahead      (issue_ahead[l]),
        .o_issue_last_byte  (issue_last_byte[l]),
        .o_issue_window_last(issue_window_last[l]),
        .o_issue_state_bits (issue_state_bits[l]),
        .i_s5_entry         (result[l].entry),
        .o_s5_svec          (s5_svec[l]),
        .i_s5_we            (s5_we[l]),
        .i_s5_wsvec         (s5_wsvec[l]),
        .i_wake_load        (wake_load[l]),
        .i_wake_pick        (wake_load_entry[l]),
        .i_wake_entry       (wake[l].entry),
        .o_wake_svec        (wake_svec[l]),
        .o_wake_last_byte   (wake_last_byte[l]),
        .o_wake_window_last (wake_window_last[l]),
        .o_wake_state_bits  (wake_state_bits[l]),
        .i_wake_we          (wake_fire[l]),
        .i_wake_wsvec       (wake_wsvec[l]),
        .i_fetch_load       (fetch_load[l]),
        .i_fetch_pick       (fetch_pick[l]),
        .i_fetch_valid      (fetch_valid[l]),
        .i_fetch_entry      (fetch_entry[l]),
        .o_fetch_cur_page   (fetch_cur_page[l]),
        .o_fetch_next_page  (fetch_next_page[l]),
        .o_fetch_offset     (fetch_offset[l]),
        .o_page_end         (page_end[l]),
        .i_win_valid        (win_valid[l]),
        .i_win_entry        (win_entry[l]),
        .i_win_data         (win_data[l]),
        .i_win_next_link    (win_next_link[l])
    );

    txd_writeback u_writeback (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_enable           (enable_r),
        .i_issue_valid      (issue_valid[l]),
        .i_issue_last_byte  (issue_last_byte[l]),
        .i_issue_window_last(issue_window_last[l]),
        .i_issue_state_bits (issue_state_bits[l]),
        .i_result_valid     (s4_result_valid[l]),
        .i_result           (s4_result[l]),
        .o_result_valid     (result_valid[l]),
        .o_result           (result[l]),
        .i_result_held      (s4_result_held[l]),
        .i_s5_svec          (s5_svec[l]),
        .o_stay             (stay[l]),
        .i_switch_out       (switch_out),
        .o_s6_valid         (s6_valid[l]),
        .o_s6_entry         (s6_entry[l]),
        .o_s6_stay          (s6_stay[l]),
        .i_wake_load        (wake_load[l]),
        .i_wake_load_wake   (wake_load_wake[l]),
        .o_wake_ready       (wake_ready[l]),
        .o_wake_valid       (wake_valid[l]),
        .o_wake             (wake[l]),
        .i_wake_svec        (wake_svec[l]),
        .i_wake_last_byte   (wake_last_byte[l]),
        .i_wake_window_last (wake_window_last[l]),
        .i_wake_state_bits  (wake_state_bits[l]),
        .i_reserve_busy     (reserve_busy[l]),
        .i_shared_ok        (shared_ok),
        .i_queue_free       (queue_free[l]),
        .o_s5_valid         (s5_lane_valid[l]),
        .o_s5_we            (s5_we[l]),
        .o_s5_wsvec         (s5_wsvec[l]),
        .o_s5_to_ready      (s5_to_ready[l]),
        .o_s5_to_parked     (s5_to_parked[l]),
        .o_s5_to_fetch      (s5_to_fetch[l]),
        .o_s5_to_ending     (s5_to_ending[l]),
        .o_s5_to_held       (s5_to_held[l]),
        .o_s5_reserve_set   (s5_reserve_set[l]),
        .o_s5_marker        (s5_marker[l]),
        .o_s5_push          (s5_push[l]),
        .o_s5_rec           (s5_rec[l]),
        .o_s5_shared_use    (s5_shared_use[l]),
        .o_s5_credit_lost   (s5_credit_lost[l]),
        .o_wake_fire        (wake_fire[l]),
        .o_wake_lost        (wake_lost[l]),
        .o_wake_wsvec       (wake_wsvec[l]),
        .o_wake_to_fetch    (wake_to_fetch[l]),
        .o_wake_to_ending   (wake_to_ending[l]),
        .o_wake_reserve_set (wake_reserve_set[l]),
        .o_wake_marker      (wake_marker[l]),
        .o_wake_push        (wake_push[l]),
        .o_wake_rec         (wake_rec[l]),
        .o_wake_shared_use  (wake_shared_use[l])
    );

    assign o_credit_return[l] = credit_return[l];
  end

  // Warp slots
  txd_warp_sched u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_warp_threshold  (i_warp_threshold),
      .i_oldest_bound    (i_oldest_bound),
      .i_lane_ready      (ready_valid),
      .i_lane_ready_more (ready_more),
      .i_lane_ready_entry(ready_entry),
      .o_pop             (pop),
      .o_pick_valid      (pick_valid),
      .o_pick_again      (pick_again),
      .o_pick_entry      (pick_entry),
      .i_stay            (stay),
      .o_s5_mask         (s5_mask),
      .o_switch_out      (switch_out),
      .o_fold            (fold)
  );

  // Gather the hot states and keys of every group
  // The transition pipeline registers them on its own side, one cycle behind
  // the descriptors, which change only while their slot is free.
  always_comb begin
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        hot_desc[s][g].state[0] = i_group_desc[s][g].start_state;
        hot_desc[s][g].valid[0] = 1'b1;
        hot_desc[s][g].key[0]   = i_group_desc[s][g].hot_key[0];
        for (int r = 1; r < HOT_ROWS; r++) begin
          hot_desc[s][g].state[r] = i_group_desc[s][g].hot_state[r];
          hot_desc[s][g].valid[r] = i_group_desc[s][g].hot_valid[r];
          hot_desc[s][g].key[r]   = i_group_desc[s][g].hot_key[r];
        end
      end
    end
  end

  // Hot-row table
  txd_hot_table #(
      .CLUSTER_ID(CLUSTER_ID)
  ) u_hot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (hot_req_valid),
      .i_bank    (hot_req_bank),
      .i_addr    (hot_req_addr),
      .o_served  (hot_served),
      .o_served_nxt(hot_served_nxt),
      .o_word    (hot_word),
      .i_wr_valid(i_hot_wr_valid),
      .i_wr      (i_hot_wr),
      .i_inject  (hot_inject),
      .i_inject_index(i_par_inject.word.index),
      .o_injected(hot_injected),
      .o_err     (hot_err),
      .o_invalid (hot_invalid),
      .o_reload_req(hot_reload_req),
      .i_reload_take(hot_reload_take),
      .i_reload_addr(hot_reload_addr),
      .o_par_report(hot_report)
  );

  // Transition pipeline, L1 and miss handling
  txd_xpipe #(
      .CLUSTER_ID(CLUSTER_ID)
  ) u_xpipe (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s0_valid       (s0_valid),
      .i_s0_issue       (s0_issue),
      .i_issue_cls      (issue_cls),
      .i_issue_cls_hold (issue_cls_hold),
      .i_issue_cls_fail (issue_cls_fail),
      .i_hot_desc       (hot_desc),
      .i_hot_invalid    (hot_invalid),
      .o_hot_valid      (hot_req_valid),
      .o_hot_bank       (hot_req_bank),
      .o_hot_addr       (hot_req_addr),
      .i_hot_served     (hot_served_nxt),
      .i_hot_word       (hot_word),
      .i_hot_err        (hot_err),
      .o_result_valid   (s4_result_valid),
      .o_result         (s4_result),
      .o_result_held    (s4_result_held),
      .o_mshr_avail     (mshr_avail),
      .i_wake_ready     (wake_ready),
      .o_wake_load      (wake_load),
      .o_wake_load_entry(wake_load_entry),
      .o_wake_load_wake (wake_load_wake),
      .o_l2_req_valid   (o_l2_req_valid),
      .o_l2_req         (o_l2_req),
      .i_l2_req_open    (i_l2_req_open),
      .i_l2_req_credit  (i_l2_req_credit),
      .i_l2_resp_valid  (i_l2_resp_valid),
      .o_l2_resp_ready  (o_l2_resp_ready),
      .i_l2_resp        (i_l2_resp),
      .i_l1_clear       (i_l1_clear),
      .i_l1_clear_slot  (i_l1_clear_slot),
      .i_l1_inject      (l1_inject),
      .i_l1_inject_index(i_par_inject.word.index),
      .o_l1_injected    (l1_injected),
      .o_par_l1_report  (l1_report),
      .o_stat_losers    (stat_losers),
      .o_stat_misses    (stat_misses),
      .o_stat_mshr_full (stat_mshr_full)
  );

  // Window fetch
  for (genvar p = 0; p < WIN_PORTS; p++) begin : g_win_port
    assign o_win_req_valid[p] = win_req_valid[p];
    assign win_req_ready[p]   = i_win_req_ready[p];
    assign win_resp_valid[p]  = i_win_resp_valid[p];
  end

  txd_win_fetch #(
      .PAGE_REPORTS(PAGE_REPORTS)
  ) u_win_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_fetch_valid    (fetch_valid),
      .i_fetch_entry    (fetch_entry),
      .i_fetch_cur_page (fetch_cur_page),
      .i_fetch_next_page(fetch_next_page),
      .i_fetch_offset   (fetch_offset),
      .o_fetch_taken    (fetch_taken),
      .o_win_req_valid  (win_req_valid),
      .i_win_req_ready  (win_req_ready),
      .o_win_req        (o_win_req),
      .i_win_resp_valid (win_resp_valid),
      .i_win_resp       (i_win_resp),
      .o_win_valid      (win_valid),
      .o_win_entry      (win_entry),
      .o_win_data       (win_data),
      .o_win_next_link  (win_next_link),
      .i_cross_credit   (cross_credit),
      .o_cross_sent     (cross_sent),
      .o_cross_valid    (cross_valid),
      .o_cross_tag      (cross_tag),
      .o_fetch_stat     (fetch_stat)
  );

  // Accept records
  txd_accept_out #(
      .CLUSTER_ID(CLUSTER_ID)
  ) u_accept_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_create_valid   (i_create_valid && o_create_ready),
      .i_create_lane    (i_create.lane),
      .i_create_entry   (free_entry[i_create.lane]),
      .i_create         (i_create),
      .i_s5_push        (s5_push),
      .i_s5_rec         (s5_rec),
      .i_s5_shared_use  (s5_shared_use),
      .i_wake_push      (wake_push),
      .i_wake_rec       (wake_rec),
      .i_wake_shared_use(wake_shared_use),
      .o_queue_free     (queue_free),
      .o_shared_ok      (shared_ok),
      .i_release_valid  (i_release_valid),
      .i_release        (i_release),
      .o_release_valid  (release_valid),
      .o_release_entry  (release_entry),
      .o_marker_sent    (marker_sent),
      .o_marker_entry   (marker_entry),
      .i_marker_ok      (marker_ok),
      .o_marker_load    (marker_load),
      .o_accept_valid   (o_accept_valid),
      .i_accept_ready   (i_accept_ready),
      .o_accept         (o_accept)
  );

  // Page position reports
  if (PAGE_REPORTS) begin : g_report
    txd_page_report u_page_report (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_create_valid(i_create_valid && o_create_ready),
        .i_create_lane (i_create.lane),
        .i_create_entry(free_entry[i_create.lane]),
        .i_create_seg  (i_create.seg_id),
        .i_create_gidx (i_create.svec.gidx),
        .o_cross_credit(cross_credit),
        .i_cross_sent  (cross_sent),
        .i_cross_valid (cross_valid),
        .i_cross_tag   (cross_tag),
        .o_marker_ok   (marker_ok),
        .i_marker_load (marker_load),
        .i_marker_sent (o_accept_valid && i_accept_ready && o_accept.last),
        .i_marker_seg  (o_accept.seg_id),
        .i_marker_gidx (o_accept.gidx),
        .o_report_valid(o_report_valid),
        .i_report_ready(i_report_ready),
        .o_report_end  (o_report_end),
        .o_report_seg  (o_report_seg),
        .o_report_gidx (o_report_gidx)
    );
  end else begin : g_no_report
    assign cross_credit   = '1;
    assign marker_ok      = 1'b1;
    assign o_report_valid = 1'b0;
    assign o_report_end   = 1'b0;
    assign o_report_seg   = '0;
    assign o_report_gidx  = '0;
  end

  // Statistics
  logic [7:0] losers_sum;
  logic [NUM_LANES-1:0] s5_good;
  logic [NUM_LANES-1:0] wake_good;
  logic [NUM_LANES-1:0] read_err;
  logic [NUM_LANES-1:0] s5_width_err;
  logic [NUM_LANES-1:0] wake_width_err;

  assign losers_sum = stat_losers + 8'($countones(s5_credit_lost)) + 8'($countones(wake_lost));

  // Classify each completed step
  // A lane can end one step at S5 and another at its wake in one cycle, so
  // the two are counted apart.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      s5_good[l] = s5_we[l] && !s5_wsvec[l].err;
      wake_good[l] = wake_fire[l] && !wake_wsvec[l].err;
      read_err[l] = wake_fire[l] && wake[l].err;
      s5_width_err[l] = s5_we[l] && s5_wsvec[l].err;
      wake_width_err[l] = wake_fire[l] && wake_wsvec[l].err && !wake[l].err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stats <= '0;
    end else begin
      o_stats.issue_lanes     <= 8'($countones(issue_valid));
      o_stats.useful_steps    <= 8'($countones(s5_good)) + 8'($countones(wake_good));
      o_stats.losers          <= losers_sum;
      o_stats.misses          <= stat_misses;
      o_stats.mshr_full       <= stat_mshr_full;
      o_stats.window_fetch    <= fetch_stat;
      o_stats.table_read_errs <= 8'($countones(read_err));
      o_stats.table_errs      <= 8'($countones(s5_width_err)) + 8'($countones(wake_width_err));
    end
  end

  // Count hot-row hits, and cycles with threads held and no warp issued
  // A served step can still be taken back in S5 for want of a pool entry or
  // queue place, so a hit is counted only when its step is taken. The table
  // answers in S3.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hot_served_s4_r <= '0;
      hot_served_r    <= '0;
      o_stat_hot_hits <= '0;
      o_stat_no_warp  <= 1'b0;
    end else begin
      hot_served_s4_r <= hot_served;
      hot_served_r    <= hot_served_s4_r & ~hot_err;
      o_stat_hot_hits <= 8'($countones(hot_served_r & s5_we));
      o_stat_no_warp  <= (holds_thread != '0) && (issue_valid == '0);
    end
  end

  // Decode an armed injection for this cluster
  // The control unit clears the armed bit a few cycles after the pulse, so the
  // cluster remembers that it has injected until then.
  assign inject_here = i_par_inject.armed && !inject_done_r
      && (i_par_inject.word.unit == PAR_UNIT_W'(CLUSTER_ID));
  assign l1_inject = inject_here && (i_par_inject.word.kind == PAR_L1_DATA);
  assign hot_inject = inject_here && (i_par_inject.word.kind == PAR_HOT_ROW);

  // Take a class reload in the lane and cluster it names alone
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      class_take[l] = !i_class_wr.reload
          || (i_class_wr.cluster == cluster_t'(CLUSTER_ID) && i_class_wr.lane == lane_t'(l));
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      class_flip[l] = '0;
      if (inject_here && i_par_inject.word.kind == PAR_CLASS
          && i_par_inject.word.lane == PAR_LANE_W'(l) && i_class_wr_valid && class_take[l]
          && !i_class_wr.err
          && {i_class_wr.slot, i_class_wr.row} == {i_par_inject.word.index[GROUP_W+8], i_par_inject.word.index[7:0]}) begin
        class_flip[l][i_par_inject.word.index[8+:GROUP_W]] = 1'b1;
      end
    end
    class_flip_any = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      class_flip_any |= class_flip[l] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_done_r <= 1'b0;
    end else begin
      if (!i_par_inject.armed) begin
        inject_done_r <= 1'b0;
      end else if (l1_injected || hot_injected || class_flip_any) begin
        inject_done_r <= 1'b1;
      end
    end
  end

  assign o_par_injected = l1_injected || hot_injected || class_flip_any;

  // Report the class checks, one per lane
  always_comb begin
    int held;
    int failed;
    held = 0;
    failed = 0;
    class_report = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      held += int'(class_err[l] && !class_fail[l]);
      failed += int'(class_fail[l]);
      if (class_err[l]) begin
        class_report.first_valid = 1'b1;
        class_report.first.kind = PAR_CLASS;
        class_report.first.unit = PAR_UNIT_W'(CLUSTER_ID);
        class_report.first.lane = PAR_LANE_W'(l);
        class_report.first.index = class_index[l];
      end
    end
    class_report.corrected = PAR_COUNT_W'(held);
    class_report.uncorrected = PAR_COUNT_W'(failed);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_par_l1_report    <= '0;
      o_par_hot_report   <= '0;
      o_par_class_report <= '0;
    end else begin
      o_par_l1_report    <= l1_report;
      o_par_hot_report   <= hot_report;
      o_par_class_report <= class_report;
    end
  end

  // Send reload requests, hot rows first, then the lowest lane
  always_comb begin
    reload_hot_any = hot_reload_req != '0;
    hot_reload_addr = '0;
    for (int r = HOT_DEPTH - 1; r >= 0; r--) begin
      if (hot_reload_req[r]) hot_reload_addr = HOT_ADDR_W'(r);
    end
    reload_class_any = class_reload_valid != '0;
    reload_lane = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (class_reload_valid[l]) reload_lane = lane_t'(l);
    end
  end

  assign reload_load = (!reload_valid_r || i_reload_ready) && (reload_hot_any || reload_class_any);
  assign hot_reload_take = reload_load && reload_hot_any;

  always_comb begin
    class_reload_take = '0;
    class_reload_take[reload_lane] = reload_load && !reload_hot_any && reload_class_any;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reload_valid_r <= 1'b0;
    end else if (reload_load) begin
      reload_valid_r <= 1'b1;
    end else if (i_reload_ready) begin
      reload_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reload_load) begin
      reload_r         <= '0;
      reload_r.cluster <= cluster_t'(CLUSTER_ID);
      if (reload_hot_any) begin
        reload_r.slot  <= hot_reload_addr[HOT_ADDR_W-1];
        reload_r.group <= hot_reload_addr[HOT_ROW_W+:GROUP_W];
        reload_r.row   <= hot_reload_addr[HOT_ROW_W-1:0];
      end else begin
        reload_r.is_class   <= 1'b1;
        reload_r.lane       <= reload_lane;
        reload_r.slot       <= class_reload_index[reload_lane][GROUP_W+8];
        reload_r.group      <= class_reload_index[reload_lane][8+:GROUP_W];
        reload_r.byte_value <= class_reload_index[reload_lane][7:0];
      end
    end
  end

  assign o_reload_valid = reload_valid_r;
  assign o_reload = reload_r;

`ifndef SYNTHESIS
  a_reload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reload_valid && !i_reload_ready |=> o_reload_valid && $stable(o_reload))
  else $error("txd_cluster: reload request changed while waiting");

  a_injected_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({l1_injected, hot_injected, class_flip_any}))
  else $error("txd_cluster: one injection stored wrong parity twice");

  // Hot-row answers reach S5 one cycle after S4
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_hot_check
    a_hot_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hot_served_r[l] |-> result_valid[l] && result[l].outcome == STEP_HIT)
    else $error("txd_cluster: lane %0d hot-row answer out of step with its result", l);
  end

  a_create_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_create_valid && enable_r |-> free_valid[i_create.lane])
  else $error("txd_cluster: creation for a lane without a free entry");
  a_create_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_create_valid && !o_create_ready |=> i_create_valid && $stable(
      i_create
  ))
  else $error("txd_cluster: creation changed while waiting");
  a_create_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_create_valid |-> i_create.len != '0)
  else $error("txd_cluster: thread created for an empty segment");
  a_result_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid == s5_mask)
  else $error("txd_cluster: results differ from the issued warp");
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_check
    a_wake_for_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wake_valid[l] |-> parked[l][wake[l].entry])
    else $error("txd_cluster: lane %0d wake for an entry that is not parked", l);
    a_result_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        result_valid[l] && wake_valid[l] |-> result[l].entry != wake[l].entry)
    else $error("txd_cluster: lane %0d result and wake for one entry", l);
  end
`endif

endmodule
