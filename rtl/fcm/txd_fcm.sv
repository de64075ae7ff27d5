// Flow context manager

module txd_fcm
  import txd_pkg::*;
  import txd_fcm_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    output logic                              o_init_done,
    input  logic                              i_start_valid,
    output logic                              o_start_ready,
    input  seg_desc_t                         i_start,
    output logic                              o_finish_valid,
    input  logic                              i_finish_ready,
    output seg_finish_t                       o_finish,
    output logic                              o_seg_start_valid,
    input  logic                              i_seg_start_ready,
    output seg_start_t                        o_seg_start,
    output logic           [NUM_CLUSTERS-1:0] o_create_valid,
    input  logic           [NUM_CLUSTERS-1:0] i_create_ready,
    output thread_create_t                    o_create            [NUM_CLUSTERS],
    input  logic           [   NUM_LANES-1:0] i_credit_return     [NUM_CLUSTERS],
    input  logic                              i_done_valid,
    output logic                              o_done_ready,
    input  thread_done_t                      i_done,
    input  logic                              i_seg_drained_valid,
    input  ctx_idx_t                          i_seg_drained,
    output logic                              o_ctx_rd_valid,
    input  logic                              i_ctx_rd_ready,
    output mem_rd_req_t                       o_ctx_rd,
    input  logic                              i_ctx_rd_resp_valid,
    output logic                              o_ctx_rd_resp_ready,
    input  mem_rd_resp_t                      i_ctx_rd_resp,
    output logic                              o_ctx_wr_valid,
    input  logic                              i_ctx_wr_ready,
    output mem_wr_req_t                       o_ctx_wr,
    input  logic                              i_ctx_wr_resp_valid,
    output logic                              o_ctx_wr_resp_ready,
    input  mem_wr_resp_t                      i_ctx_wr_resp,
    input  group_desc_t                       i_group_desc        [  NUM_VSLOTS][  NUM_GROUPS],
    input  profile_t                          i_profile           [  NUM_VSLOTS][NUM_PROFILES],
    input  logic                              i_active_valid,
    input  logic                              i_active_slot,
    input  flow_bytes_t                       i_byte_limit,
    input  addr_t                             i_ctx_base,
    input  logic           [             4:0] i_ctx_flows,
    input  logic                              i_ctx_clear_start,
    output logic                              o_ctx_clear_done,
    input  logic                              i_input_open,
    output vcount_t                           o_vcount,
    output err_pulse_t                        o_err,
    output logic                              o_stat_ctx_miss,
    output logic                              o_stat_ctx_writeback,
    output logic                              o_stat_rebind
);

  logic init_done_r;
  logic sweep_r;
  logic [SWEEP_ROW_W-1:0] sweep_row_r;
  logic open;
  logic cache_start_ready;
  logic drained_valid_r;
  ctx_idx_t drained_r;

  // Cache to start stages
  logic hit_valid;
  logic hit_ready;
  ctx_hit_t hit;
  logic commit_req;
  logic commit_gnt;
  ctx_commit_t commit;

  // Start stages to completion path
  logic info_valid;
  ctx_idx_t info_idx;
  seg_info_t info;
  logic fin_valid;
  logic fin_ready;
  fin_t fin;

  // Completion path to cache
  logic save_valid;
  ctx_idx_t save_idx;
  gidx_t save_gidx;
  state_t save_state;
  ctx_idx_t close_idx;
  logic idle_valid;

  // Version and error pulses
  logic bind_valid;
  logic bind_slot;
  logic start_unbind_valid;
  logic start_unbind_slot;
  logic finish_unbind_valid;
  logic finish_unbind_slot;
  logic seg_started;
  logic seg_started_slot;
  logic invalid_ctx_start;
  logic rebind;
  logic miss;
  logic writeback;
  logic read_err;
  flow_id_t read_err_flow;
  logic write_err;
  vcount_t vcount_r;
  err_pulse_t err_r;
  logic stat_miss_r;
  logic stat_writeback_r;
  logic stat_rebind_r;

  // Sweep the way state, one row of every bank a cycle, then open
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      sweep_r <= 1'b0;
      sweep_row_r <= '0;
    end else if (!init_done_r) begin
      sweep_r <= 1'b1;
      if (sweep_r) begin
        sweep_row_r <= sweep_row_r + 1'b1;
        if (32'(sweep_row_r) == SWEEP_ROWS - 1) begin
          sweep_r <= 1'b0;
          init_done_r <= 1'b1;
        end
      end
    end
  end

  // Register the drained segments before their counts are read
  // The match unit derives a drain from the egress's ready in the same cycle,
  // so the flop breaks that path before the RAM read enable and address. A
  // drain needs a started segment, and none starts before the sweep is over.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_valid_r <= 1'b0;
    end else begin
      drained_valid_r <= i_seg_drained_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_seg_drained_valid) begin
      drained_r <= i_seg_drained;
    end
  end

  assign o_init_done = init_done_r;
  assign open = init_done_r && i_input_open;
  assign o_start_ready = open && cache_start_ready;

  txd_ctx_cache u_cache (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ready            (init_done_r),
      .i_sweep            (sweep_r),
      .i_sweep_row        (sweep_row_r),
      .i_start_valid      (open && i_start_valid),
      .o_start_ready      (cache_start_ready),
      .i_start            (i_start),
      .o_hit_valid        (hit_valid),
      .i_hit_ready        (hit_ready),
      .o_hit              (hit),
      .i_commit_req       (commit_req),
      .o_commit_gnt       (commit_gnt),
      .i_commit           (commit),
      .i_save_valid       (save_valid),
      .i_save_idx         (save_idx),
      .i_save_gidx        (save_gidx),
      .i_save_state       (save_state),
      .i_close_idx        (close_idx),
      .i_idle_valid       (idle_valid),
      .i_seg_drained_valid(drained_valid_r),
      .i_seg_drained      (drained_r),
      .o_ctx_rd_valid     (o_ctx_rd_valid),
      .i_ctx_rd_ready     (i_ctx_rd_ready),
      .o_ctx_rd           (o_ctx_rd),
      .i_ctx_rd_resp_valid(i_ctx_rd_resp_valid),
      .o_ctx_rd_resp_ready(o_ctx_rd_resp_ready),
      .i_ctx_rd_resp      (i_ctx_rd_resp),
      .o_ctx_wr_valid     (o_ctx_wr_valid),
      .i_ctx_wr_ready     (i_ctx_wr_ready),
      .o_ctx_wr           (o_ctx_wr),
      .i_ctx_wr_resp_valid(i_ctx_wr_resp_valid),
      .o_ctx_wr_resp_ready(o_ctx_wr_resp_ready),
      .i_ctx_wr_resp      (i_ctx_wr_resp),
      .i_ctx_base         (i_ctx_base),
      .i_ctx_flows        (i_ctx_flows),
      .i_ctx_clear_start  (i_ctx_clear_start),
      .o_ctx_clear_done   (o_ctx_clear_done),
      .o_miss             (miss),
      .o_writeback        (writeback),
      .o_read_err         (read_err),
      .o_read_err_flow    (read_err_flow),
      .o_write_err        (write_err)
  );

  txd_fcm_start u_start (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_hit_valid        (hit_valid),
      .o_hit_ready        (hit_ready),
      .i_hit              (hit),
      .o_commit_req       (commit_req),
      .i_commit_gnt       (commit_gnt),
      .o_commit           (commit),
      .o_seg_start_valid  (o_seg_start_valid),
      .i_seg_start_ready  (i_seg_start_ready),
      .o_seg_start        (o_seg_start),
      .o_create_valid     (o_create_valid),
      .i_create_ready     (i_create_ready),
      .o_create           (o_create),
      .i_credit_return    (i_credit_return),
      .o_info_valid       (info_valid),
      .o_info_idx         (info_idx),
      .o_info             (info),
      .o_fin_valid        (fin_valid),
      .i_fin_ready        (fin_ready),
      .o_fin              (fin),
      .i_unbind_busy      (finish_unbind_valid),
      .o_bind_valid       (bind_valid),
      .o_bind_slot        (bind_slot),
      .o_unbind_valid     (start_unbind_valid),
      .o_unbind_slot      (start_unbind_slot),
      .o_seg_started      (seg_started),
      .o_seg_started_slot (seg_started_slot),
      .o_invalid_ctx_start(invalid_ctx_start),
      .o_rebind           (rebind),
      .i_group_desc       (i_group_desc),
      .i_profile          (i_profile),
      .i_active_valid     (i_active_valid),
      .i_active_slot      (i_active_slot),
      .i_byte_limit       (i_byte_limit)
  );

  txd_fcm_finish u_finish (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ready       (init_done_r),
      .i_sweep       (sweep_r),
      .i_sweep_row   (sweep_row_r),
      .i_done_valid  (i_done_valid),
      .o_done_ready  (o_done_ready),
      .i_done        (i_done),
      .i_info_valid  (info_valid),
      .i_info_idx    (info_idx),
      .i_info        (info),
      .i_fin_valid   (fin_valid),
      .o_fin_ready   (fin_ready),
      .i_fin         (fin),
      .o_save_valid  (save_valid),
      .o_save_idx    (save_idx),
      .o_save_gidx   (save_gidx),
      .o_save_state  (save_state),
      .o_close_idx   (close_idx),
      .o_idle_valid  (idle_valid),
      .o_unbind_valid(finish_unbind_valid),
      .o_unbind_slot (finish_unbind_slot),
      .o_finish_valid(o_finish_valid),
      .i_finish_ready(i_finish_ready),
      .o_finish      (o_finish),
      .i_group_desc  (i_group_desc)
  );

  // Register the version, error and statistics pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vcount_r <= '0;
      err_r <= '0;
      stat_miss_r <= 1'b0;
      stat_writeback_r <= 1'b0;
      stat_rebind_r <= 1'b0;
    end else begin
      vcount_r.bind_valid <= bind_valid;
      vcount_r.bind_slot <= bind_slot;
      vcount_r.unbind_valid <= finish_unbind_valid || start_unbind_valid;
      vcount_r.unbind_slot <= finish_unbind_valid ? finish_unbind_slot : start_unbind_slot;
      vcount_r.seg_start_valid <= seg_started;
      vcount_r.seg_start_slot <= seg_started_slot;
      err_r.ctx_read_err <= read_err;
      err_r.ctx_read_err_flow <= read_err ? read_err_flow : '0;
      err_r.ctx_write_err <= write_err;
      err_r.invalid_ctx_start <= invalid_ctx_start;
      stat_miss_r <= miss;
      stat_writeback_r <= writeback;
      stat_rebind_r <= rebind;
    end
  end

  assign o_vcount = vcount_r;
  assign o_err = err_r;
  assign o_stat_ctx_miss = stat_miss_r;
  assign o_stat_ctx_writeback = stat_writeback_r;
  assign o_stat_rebind = stat_rebind_r;

`ifndef SYNTHESIS
  a_drain_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_drained_valid |-> init_done_r)
  else $error("txd_fcm: segment drained before the sweep ended");
  a_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      i_start
  ))
  else $error("txd_fcm: start changed while stalled");
  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_start_ready && !o_done_ready)
  else $error("txd_fcm: ready during reset");
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |->
      !o_finish_valid && !o_seg_start_valid && o_create_valid == '0 && !o_ctx_rd_valid &&
      !o_ctx_wr_valid)
  else $error("txd_fcm: output valid after reset");
`endif

endmodule
