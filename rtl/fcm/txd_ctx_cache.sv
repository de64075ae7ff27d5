// Flow context cache

module txd_ctx_cache
  import txd_pkg::*;
  import txd_fcm_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start_valid,
    output logic               o_start_ready,
    input  seg_desc_t          i_start,
    output logic               o_hit_valid,
    input  logic               i_hit_ready,
    output ctx_hit_t           o_hit,
    input  logic               i_commit_req,
    output logic               o_commit_gnt,
    input  ctx_commit_t        i_commit,
    input  logic               i_save_valid,
    input  ctx_idx_t           i_save_idx,
    input  gidx_t              i_save_gidx,
    input  state_t             i_save_state,
    input  logic               i_end_valid,
    input  ctx_idx_t           i_close_idx,
    input  logic               i_idle_valid,
    input  logic               i_seg_drained_valid,
    input  ctx_idx_t           i_seg_drained,
    output logic               o_ctx_rd_valid,
    input  logic               i_ctx_rd_ready,
    output mem_rd_req_t        o_ctx_rd,
    input  logic               i_ctx_rd_resp_valid,
    output logic               o_ctx_rd_resp_ready,
    input  mem_rd_resp_t       i_ctx_rd_resp,
    output logic               o_ctx_wr_valid,
    input  logic               i_ctx_wr_ready,
    output mem_wr_req_t        o_ctx_wr,
    input  logic               i_ctx_wr_resp_valid,
    output logic               o_ctx_wr_resp_ready,
    input  mem_wr_resp_t       i_ctx_wr_resp,
    input  addr_t              i_ctx_base,
    input  logic         [4:0] i_ctx_flows,
    input  logic               i_ctx_clear_start,
    output logic               o_ctx_clear_done,
    output logic               o_miss,
    output logic               o_writeback,
    output logic               o_read_err,
    output flow_id_t           o_read_err_flow,
    output logic               o_write_err
);

  localparam int RETRY_DEPTH = 8;
  localparam int RETRY_LEVEL_W = $clog2(RETRY_DEPTH + 1);
  localparam int HIT_DEPTH = 8;
  localparam int HIT_LEVEL_W = $clog2(HIT_DEPTH + 1);
  localparam int RDQ_LEVEL_W = $clog2(CTX_MISSES + 1);
  localparam int BODY_W = $bits(ctx_body_t);
  localparam int TAG_ROW_W = CTX_WAYS * TAG_W;

  typedef logic [CTX_WAYS-1:0][TAG_W-1:0] tag_row_t;

  // Entry state, kept in flops so that reset clears it
  logic [CTX_ENTRIES-1:0] res_r;
  logic [CTX_ENTRIES-1:0] busy_r;
  logic [CTX_ENTRIES-1:0] live_r;
  logic [CTX_ENTRIES-1:0] dirty_r;
  logic [CTX_ENTRIES-1:0] werr_r;
  logic [CTX_ENTRIES-1:0] scan_r;
  pin_t [CTX_ENTRIES-1:0] pin_r;
  way_t [CTX_SETS-1:0][CTX_WAYS-1:0] age_r;

  // Miss table
  logic [CTX_MISSES-1:0] miss_valid_r;
  logic [CTX_MISSES-1:0] miss_filled_r;
  logic [CTX_MISSES-1:0] miss_err_r;
  seg_desc_t miss_desc_r[CTX_MISSES];
  ctx_idx_t miss_idx_r[CTX_MISSES];

  // Lookup stages
  logic s1_valid_r;
  lookup_t s1_rec_r;
  line_addr_t s1_line_r;
  logic s2_valid_r;
  logic s2_read_r;
  seg_desc_t s2_desc_r;
  logic s2_read_err_r;
  ctx_idx_t s2_idx_r;
  logic s2_failed_r;
  logic s3_valid_r;
  seg_desc_t s3_desc_r;
  logic s3_read_err_r;
  ctx_idx_t s3_idx_r;
  logic s3_failed_r;
  logic prefer_retry_r;

  // Tag forwarding
  logic [1:0] tag_fwd_valid_r;
  set_t tag_fwd_set_r[2];
  tag_row_t tag_fwd_row_r[2];

  // Write-back side
  logic wb_free_any;
  logic wb_req;
  logic wb_rd;
  ctx_idx_t wb_rd_idx;
  ctx_idx_t wb_data_idx;
  logic wb_done;
  ctx_idx_t wb_done_idx;
  logic wb_done_err;

  // Selection
  logic [CTX_MISSES-1:0] replay_mask;
  logic replay_any;
  miss_id_t replay_id;
  logic retry_out_valid;
  logic retry_in_ready;
  logic run_r;
  logic tag_write_r;
  line_addr_t base_line;
  logic wb_starved_r;
  lookup_t retry_out;
  logic [RETRY_LEVEL_W-1:0] retry_level;
  logic retry_room;
  logic s0_open;
  logic sel_replay;
  logic sel_retry;
  logic sel_new;
  logic sel_any;
  lookup_t sel_rec;

  // Lookup decision
  set_t s1_set;
  tag_t s1_tag;
  tag_row_t tag_rdata;
  tag_row_t s1_row;
  tag_row_t install_row;
  logic [CTX_WAYS-1:0] way_res;
  logic [CTX_WAYS-1:0] way_busy;
  logic [CTX_WAYS-1:0] way_dirty;
  logic [CTX_WAYS-1:0] way_werr;
  logic [CTX_WAYS-1:0] way_pinned;
  logic [CTX_WAYS-1:0] way_effect;
  pin_t [CTX_WAYS-1:0] way_pin;
  logic [CTX_WAYS-1:0] way_full;
  logic [CTX_WAYS-1:0] way_match;
  logic [CTX_WAYS-1:0] way_cand;
  logic hit;
  way_t hit_way;
  logic victim_any;
  way_t victim_way;
  ctx_idx_t hit_idx;
  ctx_idx_t victim_idx;
  ctx_idx_t fail_idx;
  logic hit_path;
  logic fail_path;
  logic install;
  logic writeback;
  logic retry;
  logic touch;
  logic pin_inc;
  ctx_idx_t effect_idx;
  logic effect_install_r;
  logic effect_writeback_r;
  logic effect_pin_r;
  logic effect_touch_r;
  logic effect_scan_r;
  ctx_idx_t effect_idx_r;
  set_t effect_set;
  way_t effect_way;
  logic [CTX_MISSES-1:0] miss_free;
  logic miss_free_any;
  miss_id_t miss_alloc_id;

  // RAM ports
  logic ram_re;
  ctx_idx_t ram_raddr;
  ctx_body_t body_rdata;
  state_list_t states_rdata;
  logic body_we;
  ctx_idx_t body_waddr;
  ctx_body_t body_wdata;
  logic [MAX_FLOW_GROUPS-1:0] state_we;
  ctx_idx_t state_waddr[MAX_FLOW_GROUPS];
  state_list_t state_wdata;

  // Queues
  logic hit_in_ready;
  logic [HIT_LEVEL_W-1:0] hit_level;
  logic hit_room;
  ctx_hit_t hit_in;
  logic rdq_in_ready;
  logic [RDQ_LEVEL_W-1:0] rdq_level;
  mem_rd_req_t rdq_in;

  // Fill and write responses
  logic fill;
  miss_id_t fill_id;
  ctx_idx_t fill_idx;
  // The reserved fields of the DRAM format are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t fill_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign base_line = i_ctx_base[ADDR_W-1:LINE_OFFSET_W];

  // Pick a replay, a retry or a new segment
  always_comb begin
    replay_id = '0;
    for (int i = CTX_MISSES - 1; i >= 0; i--) begin
      if (replay_mask[i]) replay_id = miss_id_t'(i);
    end
  end

  assign replay_mask = miss_valid_r & miss_filled_r;
  assign replay_any = |replay_mask;
  // A retried segment frees its own place, so only new segments need room
  assign retry_room = (32'(retry_level) + 32'(s1_valid_r)) < RETRY_DEPTH;
  // The lookup never stalls, so selection waits for room at the far end instead
  assign hit_room = (32'(hit_level) + 32'(s1_valid_r) + 32'(s2_valid_r) + 32'(s3_valid_r)) <
      HIT_DEPTH;
  assign s0_open = run_r && hit_room && !wb_starved_r;
  assign sel_replay = s0_open && replay_any;
  assign sel_retry = s0_open && !replay_any && retry_out_valid &&
      (prefer_retry_r || !i_start_valid || !retry_room);
  assign o_start_ready = s0_open && !replay_any && retry_room &&
      !(retry_out_valid && prefer_retry_r);
  assign sel_new = o_start_ready && i_start_valid;
  assign sel_any = sel_replay || sel_retry || sel_new;

  always_comb begin
    sel_rec = retry_out;
    if (sel_replay) begin
      sel_rec.desc = miss_desc_r[replay_id];
      sel_rec.pinned = 1'b1;
      sel_rec.read_err = miss_err_r[replay_id];
      sel_rec.miss_id = replay_id;
    end else if (sel_new) begin
      sel_rec.desc = i_start;
      sel_rec.pinned = 1'b0;
      sel_rec.read_err = 1'b0;
      sel_rec.miss_id = '0;
    end
  end

  // Hold segments that must look up again
  txd_fifo #(
      .WIDTH($bits(lookup_t)),
      .DEPTH(RETRY_DEPTH)
  ) u_retry_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (retry || writeback),
      .o_in_ready (retry_in_ready),
      .i_in_data  (s1_rec_r),
      .o_out_valid(retry_out_valid),
      .i_out_ready(sel_retry),
      .o_out_data (retry_out),
      .o_level    (retry_level)
  );

  // Read the tags of the set
  txd_ram_1r1w #(
      .WIDTH(TAG_ROW_W),
      .DEPTH(CTX_SETS)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_we   (tag_fwd_valid_r[0] && tag_write_r),
      .i_waddr(tag_fwd_set_r[0]),
      .i_wdata(tag_fwd_row_r[0]),
      .i_re   (sel_any),
      .i_raddr(sel_rec.desc.flow_id[SET_W-1:0]),
      .o_rdata(tag_rdata)
  );

  // Compare the tags of the set
  assign s1_set = s1_rec_r.desc.flow_id[SET_W-1:0];
  assign s1_tag = s1_rec_r.desc.flow_id[FLOW_ID_W-1:SET_W];
  // Forward the last two installs. The tag write lands a cycle after the install,
  // so a read in that cycle still returns the old row.
  always_comb begin
    s1_row = tag_rdata;
    if (tag_fwd_valid_r[1] && tag_fwd_set_r[1] == s1_set) begin
      s1_row = tag_fwd_row_r[1];
    end
    if (tag_fwd_valid_r[0] && tag_fwd_set_r[0] == s1_set) begin
      s1_row = tag_fwd_row_r[0];
    end
  end

  always_comb begin
    install_row = s1_row;
    install_row[victim_way] = s1_tag;
  end

  always_comb begin
    for (int w = 0; w < CTX_WAYS; w++) begin
      way_effect[w] = effect_idx_r == {s1_set, way_t'(w)};
      way_res[w] = res_r[{s1_set, way_t'(w)}] || (way_effect[w] && effect_install_r);
      way_busy[w] = busy_r[{s1_set, way_t'(w)}] ||
          (way_effect[w] && (effect_install_r || effect_writeback_r));
      way_dirty[w] = dirty_r[{s1_set, way_t'(w)}];
      way_werr[w] = werr_r[{s1_set, way_t'(w)}];
      way_pin[w] = pin_r[{s1_set, way_t'(w)}];
      way_pinned[w] = way_pin[w] != '0 || (way_effect[w] && effect_pin_r);
      // Stop one short of the top, because an increment may still be on its way
      way_full[w] = way_pin[w] >= pin_t'(PIN_MAX - 1);
      way_match[w] = way_res[w] && s1_row[w] == s1_tag;
      way_cand[w] = !way_busy[w] && !way_pinned[w] && !way_werr[w] && !scan_r[{s1_set, way_t'(w)}];
    end
  end

  always_comb begin
    hit_way = '0;
    for (int w = CTX_WAYS - 1; w >= 0; w--) begin
      if (way_match[w]) hit_way = way_t'(w);
    end
  end

  // Choose a free way first, else the oldest unpinned way
  always_comb begin
    logic found_free;
    found_free = 1'b0;
    victim_any = 1'b0;
    victim_way = '0;
    for (int w = 0; w < CTX_WAYS; w++) begin
      if (way_cand[w] && !way_res[w] && !found_free) begin
        found_free = 1'b1;
        victim_any = 1'b1;
        victim_way = way_t'(w);
      end
    end
    if (!found_free) begin
      for (int w = 0; w < CTX_WAYS; w++) begin
        if (way_cand[w] && (!victim_any || age_r[s1_set][w] > age_r[s1_set][victim_way])) begin
          victim_any = 1'b1;
          victim_way = way_t'(w);
        end
      end
    end
  end

  assign hit = |way_match;
  assign hit_idx = {s1_set, hit_way};
  assign victim_idx = {s1_set, victim_way};
  assign fail_idx = {s1_set, way_t'(0)};

  // Free miss and write-back entries
  assign miss_free = ~miss_valid_r;
  assign miss_free_any = |miss_free;

  always_comb begin
    miss_alloc_id = '0;
    for (int i = CTX_MISSES - 1; i >= 0; i--) begin
      if (miss_free[i]) miss_alloc_id = miss_id_t'(i);
    end
  end

  // Decide the outcome of the lookup. A flow whose write-back is still in flight
  // hits a busy way, so it retries until the response and then fetches again.
  assign hit_path = s1_valid_r && hit && !way_busy[hit_way] &&
      (s1_rec_r.pinned || !way_full[hit_way]);
  assign fail_path = s1_valid_r && !hit && !victim_any && (&way_werr) && !way_full[0];
  assign install = s1_valid_r && !hit && victim_any && !(way_res[victim_way] &&
      way_dirty[victim_way]) && miss_free_any;
  assign writeback = s1_valid_r && !hit && victim_any && way_res[victim_way] &&
      way_dirty[victim_way] && wb_free_any;
  assign retry = s1_valid_r && !hit_path && !fail_path && !install && !writeback;
  assign touch = hit_path || install;
  assign pin_inc = (hit_path && !s1_rec_r.pinned) || fail_path || install;
  assign effect_idx = hit_path ? hit_idx : fail_path ? fail_idx : victim_idx;

  // Apply the lookup's effects on the entry flags a cycle later to keep the
  // flag decode off the tag compare. The next lookup sees them through a bypass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      effect_install_r <= 1'b0;
      effect_writeback_r <= 1'b0;
      effect_pin_r <= 1'b0;
      effect_touch_r <= 1'b0;
      effect_scan_r <= 1'b0;
    end else begin
      effect_install_r <= install;
      effect_writeback_r <= writeback;
      effect_pin_r <= pin_inc;
      effect_touch_r <= touch;
      effect_scan_r <= pin_inc && !fail_path;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      effect_idx_r <= effect_idx;
    end
  end

  assign effect_set = effect_idx_r[CTX_IDX_W-1:WAY_W];
  assign effect_way = effect_idx_r[WAY_W-1:0];

  // Register the lookup stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      wb_starved_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s2_read_r <= 1'b0;
      s3_valid_r <= 1'b0;
      prefer_retry_r <= 1'b0;
      tag_fwd_valid_r <= '0;
      tag_write_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
      s1_valid_r <= sel_any;
      wb_starved_r <= wb_req && !wb_rd && !wb_starved_r;
      s2_valid_r <= hit_path || fail_path;
      s2_read_r <= hit_path;
      s3_valid_r <= s2_valid_r;
      if (sel_retry) begin
        prefer_retry_r <= 1'b0;
      end else if (sel_new) begin
        prefer_retry_r <= 1'b1;
      end
      tag_write_r <= install;
      if (install) begin
        tag_fwd_valid_r <= {tag_fwd_valid_r[0], 1'b1};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_any) begin
      s1_rec_r  <= sel_rec;
      s1_line_r <= ctx_line(base_line, sel_rec.desc.flow_id[FLOW_ID_W-1:1]);
    end
    if (s1_valid_r) begin
      s2_desc_r <= s1_rec_r.desc;
      s2_read_err_r <= s1_rec_r.read_err;
      s2_idx_r <= fail_path ? fail_idx : hit_idx;
      s2_failed_r <= fail_path;
    end
    if (s2_valid_r) begin
      s3_desc_r <= s2_desc_r;
      s3_read_err_r <= s2_read_err_r;
      s3_idx_r <= s2_idx_r;
      s3_failed_r <= s2_failed_r;
    end
    if (install) begin
      tag_fwd_set_r[0] <= s1_set;
      tag_fwd_row_r[0] <= install_row;
      tag_fwd_set_r[1] <= tag_fwd_set_r[0];
      tag_fwd_row_r[1] <= tag_fwd_row_r[0];
    end
  end

  // Read the context RAMs a cycle after the lookup, which keeps the tag compare
  // off the RAM address. Write-backs take the port when the lookup leaves it idle.
  assign wb_rd = wb_req && !s2_read_r;
  assign ram_re = wb_rd || s2_read_r;
  assign ram_raddr = s2_read_r ? s2_idx_r : wb_rd_idx;

  txd_ram_1r1w #(
      .WIDTH(BODY_W),
      .DEPTH(CTX_ENTRIES)
  ) u_body_ram (
      .i_clk  (i_clk),
      .i_we   (body_we),
      .i_waddr(body_waddr),
      .i_wdata(body_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(body_rdata)
  );

  for (genvar g = 0; g < MAX_FLOW_GROUPS; g++) begin : g_state_ram
    txd_ram_1r1w #(
        .WIDTH(STATE_W),
        .DEPTH(CTX_ENTRIES)
    ) u_state_ram (
        .i_clk  (i_clk),
        .i_we   (state_we[g]),
        .i_waddr(state_waddr[g]),
        .i_wdata(state_wdata[g]),
        .i_re   (ram_re),
        .i_raddr(ram_raddr),
        .o_rdata(states_rdata[g])
    );
  end

  // Fill from DRAM, taking the half of the line that holds the flow
  assign fill_id = miss_id_t'(i_ctx_rd_resp.tag);
  assign fill_idx = miss_idx_r[fill_id];
  assign o_ctx_rd_resp_ready = run_r && !i_save_valid;
  assign fill = i_ctx_rd_resp_valid && o_ctx_rd_resp_ready;

  always_comb begin
    fill_ctx = miss_desc_r[fill_id].flow_id[0] ? i_ctx_rd_resp.data[LINE_W-1:CTX_W] :
        i_ctx_rd_resp.data[CTX_W-1:0];
    if (i_ctx_rd_resp.err) begin
      fill_ctx = '0;
    end
  end

  // Arbitrate the write ports: saves, then fills, then commits
  assign o_commit_gnt = !fill && !(i_commit.write_states && i_save_valid);
  assign body_we = fill || (i_commit_req && o_commit_gnt);
  assign body_waddr = fill ? fill_idx : i_commit.ctx_idx;

  always_comb begin
    body_wdata = i_commit.body;
    if (fill) begin
      body_wdata.groups = fill_ctx.groups;
      body_wdata.flow_offset = fill_ctx.flow_offset;
      body_wdata.bound_bytes = fill_ctx.bound_bytes;
      body_wdata.seq = fill_ctx.seq;
      body_wdata.group_count = fill_ctx.group_count;
      body_wdata.svc = fill_ctx.svc;
      body_wdata.err = fill_ctx.err;
      body_wdata.rescan = fill_ctx.rescan;
      body_wdata.slot = fill_ctx.slot;
    end
  end

  always_comb begin
    for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
      if (i_save_valid && i_save_gidx == gidx_t'(g)) begin
        state_we[g] = 1'b1;
        state_waddr[g] = i_save_idx;
        state_wdata[g] = i_save_state;
      end else if (fill) begin
        state_we[g] = 1'b1;
        state_waddr[g] = fill_idx;
        state_wdata[g] = fill_ctx.states[g];
      end else begin
        state_we[g] = i_commit_req && o_commit_gnt && i_commit.write_states;
        state_waddr[g] = i_commit.ctx_idx;
        state_wdata[g] = i_commit.states[g];
      end
    end
  end

  // Pass the looked-up context on
  always_comb begin
    hit_in.desc = s3_desc_r;
    hit_in.ctx_idx = s3_idx_r;
    hit_in.live = live_r[s3_idx_r] && !s3_failed_r;
    hit_in.read_err = s3_read_err_r;
    hit_in.write_err = werr_r[s3_idx_r];
    hit_in.set_failed = s3_failed_r;
    hit_in.body = body_rdata;
    hit_in.states = states_rdata;
  end

  txd_fifo #(
      .WIDTH($bits(ctx_hit_t)),
      .DEPTH(HIT_DEPTH)
  ) u_hit_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (s3_valid_r),
      .o_in_ready (hit_in_ready),
      .i_in_data  (hit_in),
      .o_out_valid(o_hit_valid),
      .i_out_ready(i_hit_ready),
      .o_out_data (o_hit),
      .o_level    (hit_level)
  );

  // Queue context reads
  assign rdq_in.line = s1_line_r;
  assign rdq_in.tag  = req_tag_t'(miss_alloc_id);

  txd_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(CTX_MISSES)
  ) u_rd_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (install),
      .o_in_ready (rdq_in_ready),
      .i_in_data  (rdq_in),
      .o_out_valid(o_ctx_rd_valid),
      .i_out_ready(i_ctx_rd_ready),
      .o_out_data (o_ctx_rd),
      .o_level    (rdq_level)
  );

  // Write back victims and clear the context array
  txd_ctx_writer u_writer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc            (writeback),
      .i_alloc_idx        (victim_idx),
      .i_alloc_flow       ({s1_row[victim_way], s1_set}),
      .o_free_any         (wb_free_any),
      .o_rd_req           (wb_req),
      .i_rd_gnt           (wb_rd),
      .o_rd_idx           (wb_rd_idx),
      .i_body             (body_rdata),
      .i_states           (states_rdata),
      .o_data_idx         (wb_data_idx),
      .i_data_live        (live_r[wb_data_idx]),
      .o_done_valid       (wb_done),
      .o_done_idx         (wb_done_idx),
      .o_done_err         (wb_done_err),
      .o_write_err        (o_write_err),
      .o_ctx_wr_valid     (o_ctx_wr_valid),
      .i_ctx_wr_ready     (i_ctx_wr_ready),
      .o_ctx_wr           (o_ctx_wr),
      .i_ctx_wr_resp_valid(i_ctx_wr_resp_valid),
      .o_ctx_wr_resp_ready(o_ctx_wr_resp_ready),
      .i_ctx_wr_resp      (i_ctx_wr_resp),
      .i_base_line        (base_line),
      .i_ctx_flows        (i_ctx_flows),
      .i_ctx_clear_start  (i_ctx_clear_start),
      .o_ctx_clear_done   (o_ctx_clear_done)
  );

  // Miss table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_valid_r <= '0;
      miss_filled_r <= '0;
      miss_err_r <= '0;
    end else begin
      if (sel_replay) begin
        miss_filled_r[replay_id] <= 1'b0;
      end
      if (hit_path && s1_rec_r.pinned) begin
        miss_valid_r[s1_rec_r.miss_id] <= 1'b0;
      end
      if (fill) begin
        miss_filled_r[fill_id] <= 1'b1;
        miss_err_r[fill_id] <= i_ctx_rd_resp.err;
      end
      if (install) begin
        miss_valid_r[miss_alloc_id]  <= 1'b1;
        miss_filled_r[miss_alloc_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (install) begin
      miss_desc_r[miss_alloc_id] <= s1_rec_r.desc;
      miss_idx_r[miss_alloc_id]  <= victim_idx;
    end
  end

  // Update the entry flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r   <= '0;
      busy_r  <= '0;
      live_r  <= '0;
      dirty_r <= '0;
      werr_r  <= '0;
      scan_r  <= '0;
    end else begin
      if (effect_install_r) begin
        res_r[effect_idx_r]   <= 1'b1;
        busy_r[effect_idx_r]  <= 1'b1;
        live_r[effect_idx_r]  <= 1'b0;
        dirty_r[effect_idx_r] <= 1'b0;
        werr_r[effect_idx_r]  <= 1'b0;
      end
      if (effect_writeback_r) begin
        busy_r[effect_idx_r] <= 1'b1;
      end

      // Hold the context from segment start to finish as well, because a done
      // token may leave the match unit before the last completion is taken
      if (effect_scan_r) begin
        scan_r[effect_idx_r] <= 1'b1;
      end
      if (i_idle_valid) begin
        scan_r[i_close_idx] <= 1'b0;
      end
      if (fill) begin
        busy_r[fill_idx] <= 1'b0;
        live_r[fill_idx] <= fill_ctx.valid;
      end
      if (wb_done) begin
        busy_r[wb_done_idx] <= 1'b0;
        if (wb_done_err) begin
          werr_r[wb_done_idx] <= live_r[wb_done_idx];
        end else begin
          res_r[wb_done_idx]   <= 1'b0;
          live_r[wb_done_idx]  <= 1'b0;
          dirty_r[wb_done_idx] <= 1'b0;
        end
      end
      if (i_commit_req && o_commit_gnt) begin
        live_r[i_commit.ctx_idx]  <= 1'b1;
        dirty_r[i_commit.ctx_idx] <= 1'b1;
      end
      if (i_save_valid) begin
        dirty_r[i_save_idx] <= 1'b1;
      end
      if (i_end_valid) begin
        live_r[i_close_idx]  <= 1'b0;
        dirty_r[i_close_idx] <= 1'b1;
        werr_r[i_close_idx]  <= 1'b0;
      end
    end
  end

  // Count one pin per started segment until its done token drains
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < CTX_ENTRIES; i++) begin
        pin_r[i] <= '0;
      end
    end else if (!(effect_pin_r && i_seg_drained_valid && effect_idx_r == i_seg_drained)) begin
      if (effect_pin_r) begin
        pin_r[effect_idx_r] <= pin_r[effect_idx_r] + 1'b1;
      end
      if (i_seg_drained_valid) begin
        pin_r[i_seg_drained] <= pin_r[i_seg_drained] - 1'b1;
      end
    end
  end

  // Age the ways of the set, touched way youngest
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < CTX_SETS; s++) begin
        for (int w = 0; w < CTX_WAYS; w++) begin
          age_r[s][w] <= way_t'(w);
        end
      end
    end else if (effect_touch_r) begin
      for (int w = 0; w < CTX_WAYS; w++) begin
        if (way_t'(w) == effect_way) begin
          age_r[effect_set][w] <= '0;
        end else if (age_r[effect_set][w] < age_r[effect_set][effect_way]) begin
          age_r[effect_set][w] <= age_r[effect_set][w] + 1'b1;
        end
      end
    end
  end

  // Pulse statistics and errors
  assign o_miss = install;
  assign o_writeback = writeback;
  assign o_read_err = fill && i_ctx_rd_resp.err;
  assign o_read_err_flow = miss_desc_r[fill_id].flow_id;

`ifndef SYNTHESIS
  a_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      i_start
  ))
  else $error("txd_ctx_cache: start changed while stalled");
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_rd_valid && !i_ctx_rd_ready |=> o_ctx_rd_valid && $stable(
      o_ctx_rd
  ))
  else $error("txd_ctx_cache: context read changed while stalled");
  a_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> $onehot0(way_match))
  else $error("txd_ctx_cache: two ways hold the same flow");
  a_replay_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_rec_r.pinned |-> hit_path)
  else $error("txd_ctx_cache: refetched context not resident");
  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill |-> miss_valid_r[fill_id] && !miss_filled_r[fill_id] && busy_r[fill_idx])
  else $error("txd_ctx_cache: fill without a pending miss");
  a_wb_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_done |-> busy_r[wb_done_idx])
  else $error("txd_ctx_cache: write-back done on an idle way");
  a_pin_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_drained_valid |-> pin_r[i_seg_drained] != '0 ||
      (effect_pin_r && effect_idx_r == i_seg_drained))
  else $error("txd_ctx_cache: drain of an unpinned context");
  a_pin_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      effect_pin_r |-> pin_r[effect_idx_r] != pin_t'(PIN_MAX) ||
      (i_seg_drained_valid && i_seg_drained == effect_idx_r))
  else $error("txd_ctx_cache: pin count overflow");
  a_queues_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (retry || writeback -> retry_in_ready) && (s3_valid_r -> hit_in_ready) &&
      (install -> rdq_in_ready))
  else $error("txd_ctx_cache: internal queue overflow");
  a_base_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_base[LINE_OFFSET_W-1:0] == '0)
  else $error("txd_ctx_cache: context base not line aligned");
  a_reads_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rdq_level) <= $countones(
      miss_valid_r & ~miss_filled_r
  ))
  else $error("txd_ctx_cache: queued read without a miss entry");
  a_idle_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_idle_valid |-> scan_r[i_close_idx])
  else $error("txd_ctx_cache: finish of a segment that holds no context");
  a_save_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_save_valid |-> res_r[i_save_idx] && scan_r[i_save_idx] && !busy_r[i_save_idx])
  else $error("txd_ctx_cache: state saved to an unpinned context");

  logic miss_dup;
  always_comb begin
    miss_dup = 1'b0;
    for (int i = 0; i < CTX_MISSES; i++) begin
      if (miss_valid_r[i] && miss_desc_r[i].flow_id == s1_rec_r.desc.flow_id) miss_dup = 1'b1;
    end
  end

  a_miss_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install |-> !miss_dup)
  else $error("txd_ctx_cache: second fetch of one flow");
`endif

endmodule
