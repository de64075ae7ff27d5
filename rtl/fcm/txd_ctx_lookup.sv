// Context tag lookup and way state

module txd_ctx_lookup
  import txd_pkg::*;
  import txd_fcm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_run,
    input  logic                           i_sweep,
    input  logic         [SWEEP_ROW_W-1:0] i_sweep_row,
    input  logic                           i_start_valid,
    output logic                           o_start_ready,
    input  seg_desc_t                      i_start,
    input  logic                           i_hit_room,
    input  logic                           i_hold,
    input  logic                           i_wb_resp_valid,
    output logic                           o_wb_resp_take,
    input  wb_resp_t                       i_wb_resp,
    input  logic                           i_wb_free_any,
    input  logic                           i_drained_valid,
    input  ctx_idx_t                       i_drained,
    input  freed_row_t                     i_look_freed,
    input  cleared_row_t                   i_look_cleared,
    output logic                           o_look_re,
    output set_t                           o_look_set,
    output logic                           o_s1_valid,
    output logic                           o_found,
    output logic                           o_found_read,
    output seg_desc_t                      o_found_desc,
    output ctx_idx_t                       o_found_idx,
    output logic                           o_found_read_err,
    output logic                           o_found_write_err,
    output logic                           o_found_failed,
    output logic                           o_install,
    output miss_id_t                       o_install_id,
    output logic                           o_writeback,
    output ctx_idx_t                       o_writeback_idx,
    output flow_id_t                       o_writeback_flow,
    input  logic                           i_fill,
    input  miss_id_t                       i_fill_id,
    input  logic                           i_fill_err,
    output ctx_idx_t                       o_fill_idx,
    output flow_id_t                       o_fill_flow,
    output logic                           o_misses_busy
);

  localparam int RETRY_DEPTH = 8;
  localparam int RETRY_LEVEL_W = $clog2(RETRY_DEPTH + 1);
  localparam int SET_ROW_W = $bits(set_row_t);

  // Sweep value: every way free, ages in way order
  function automatic set_row_t init_row();
    set_row_t row;
    row = '0;
    for (int w = 0; w < CTX_WAYS; w++) begin
      row[w].age = way_t'(w);
    end
    return row;
  endfunction

  localparam set_row_t INIT_ROW = init_row();

  // Miss table
  logic [CTX_MISSES-1:0] miss_valid_r;
  logic [CTX_MISSES-1:0] miss_filled_r;
  logic [CTX_MISSES-1:0] miss_err_r;
  seg_desc_t miss_desc_r[CTX_MISSES];
  ctx_idx_t miss_idx_r[CTX_MISSES];
  logic [CTX_MISSES-1:0] miss_free;
  logic miss_free_any;
  miss_id_t miss_alloc_id;

  // Contexts lent to refused segments
  logic [BORROWS-1:0] borrow_valid_r;
  flow_id_t borrow_flow_r[BORROWS];
  ctx_idx_t borrow_idx_r[BORROWS];
  pin_t borrow_count_r[BORROWS];
  logic [BORROWS-1:0] borrow_free;
  logic [BORROWS-1:0] borrow_mine;
  logic [BORROWS-1:0] borrow_drain;
  logic borrow_free_any;
  logic borrow_mine_any;
  logic [BORROW_W-1:0] borrow_alloc_id;
  logic [BORROW_W-1:0] borrow_mine_id;

  // Selection
  logic [CTX_MISSES-1:0] replay_mask;
  logic replay_any;
  miss_id_t replay_id;
  logic retry_out_valid;
  logic retry_in_ready;
  lookup_t retry_out;
  logic [RETRY_LEVEL_W-1:0] retry_level;
  logic retry_room;
  logic prefer_retry_r;
  logic s0_open;
  logic sel_wb;
  logic sel_replay;
  logic sel_retry;
  logic sel_new;
  logic sel_any;
  lookup_t sel_rec;
  set_t sel_set;

  // Tag stage
  logic s1_valid_r;
  lookup_t s1_rec_r;
  set_t s1_set;
  tag_t s1_tag;
  logic s1_look;
  set_row_t row_rdata;
  set_row_t row;
  set_row_t row_new;
  pin_t [CTX_WAYS-1:0] way_pin;
  logic [CTX_WAYS-1:0] way_pinned;
  logic [CTX_WAYS-1:0] way_full;
  logic [CTX_WAYS-1:0] way_scan;
  logic [CTX_WAYS-1:0] way_borrowed;
  logic [CTX_WAYS-1:0] way_match;
  logic [CTX_WAYS-1:0] way_cand;
  logic [CTX_WAYS-1:0] way_held;
  logic [CTX_WAYS-1:0] way_idle_held;
  logic hit;
  way_t hit_way;
  logic victim_any;
  way_t victim_way;
  way_t idle_way;
  way_t fail_way;
  ctx_idx_t hit_idx;
  ctx_idx_t victim_idx;
  ctx_idx_t fail_idx;
  logic hit_path;
  logic fail_path;
  logic fail_new;
  logic install;
  logic writeback;
  logic retry;

  // Row write and forwarding of the last two writes
  logic [1:0] fwd_valid_r;
  set_t fwd_set_r[2];
  set_row_t fwd_row_r[2];

  // Pick a write-back response, a replay, a retry or a new segment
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
  assign sel_wb = i_run && !i_hold && i_wb_resp_valid;
  assign s0_open = i_run && !i_hold && i_hit_room && !i_wb_resp_valid;
  assign sel_replay = s0_open && replay_any;
  assign sel_retry = s0_open && !replay_any && retry_out_valid &&
      (prefer_retry_r || !i_start_valid || !retry_room);
  assign o_start_ready = s0_open && !replay_any && retry_room &&
      !(retry_out_valid && prefer_retry_r);
  assign sel_new = o_start_ready && i_start_valid;
  assign sel_any = sel_wb || sel_replay || sel_retry || sel_new;
  assign o_wb_resp_take = sel_wb;

  always_comb begin
    sel_rec = retry_out;
    sel_set = retry_out.desc.flow_id[SET_W-1:0];
    if (sel_wb) begin
      sel_rec = '0;
      sel_rec.wb_done = 1'b1;
      sel_rec.wb = i_wb_resp;
      sel_set = idx_set(i_wb_resp.idx);
    end else if (sel_replay) begin
      sel_rec = '0;
      sel_rec.desc = miss_desc_r[replay_id];
      sel_rec.pinned = 1'b1;
      sel_rec.read_err = miss_err_r[replay_id];
      sel_rec.miss_id = replay_id;
      sel_set = miss_desc_r[replay_id].flow_id[SET_W-1:0];
    end else if (sel_new) begin
      sel_rec = '0;
      sel_rec.desc = i_start;
      sel_set = i_start.flow_id[SET_W-1:0];
    end
  end

  assign o_look_re  = sel_any;
  assign o_look_set = sel_set;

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

  // Read the way state and tags of the set
  txd_ctx_sweep_ram #(
      .WIDTH(SET_ROW_W),
      .INIT (INIT_ROW)
  ) u_set_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sweep    (i_sweep),
      .i_sweep_row(i_sweep_row),
      .i_we       (fwd_valid_r[0]),
      .i_waddr    (fwd_set_r[0]),
      .i_wdata    (fwd_row_r[0]),
      .i_re       (sel_any),
      .i_raddr    (sel_set),
      .o_rdata    (row_rdata)
  );

  // Forward the rows written in this cycle and the last one, which the RAM read missed
  assign s1_set  = s1_rec_r.wb_done ? idx_set(s1_rec_r.wb.idx) : s1_rec_r.desc.flow_id[SET_W-1:0];
  assign s1_tag  = s1_rec_r.desc.flow_id[FLOW_ID_W-1:SET_W];
  assign s1_look = s1_valid_r && !s1_rec_r.wb_done;

  always_comb begin
    row = row_rdata;
    if (fwd_valid_r[1] && fwd_set_r[1] == s1_set) begin
      row = fwd_row_r[1];
    end
    if (fwd_valid_r[0] && fwd_set_r[0] == s1_set) begin
      row = fwd_row_r[0];
    end
  end

  // Judge each way. The release counts may lag by a cycle or two, which
  // only makes a way look held for longer.
  always_comb begin
    for (int w = 0; w < CTX_WAYS; w++) begin
      way_pin[w] = row[w].taken - i_look_freed[w];
      way_pinned[w] = way_pin[w] != '0;
      way_full[w] = way_pin[w] >= pin_t'(PIN_MAX - 1);
      way_scan[w] = row[w].scan_set != i_look_cleared[w];
      way_borrowed[w] = 1'b0;
      for (int b = 0; b < BORROWS; b++) begin
        if (borrow_valid_r[b] && borrow_idx_r[b] == {s1_set, way_t'(w)}) way_borrowed[w] = 1'b1;
      end
      way_match[w] = row[w].res && row[w].tag == s1_tag;
      way_held[w] = row[w].res && row[w].werr;
      way_cand[w] = !row[w].busy && !way_pinned[w] && !row[w].werr && !way_scan[w];
      way_idle_held[w] = way_held[w] && !row[w].busy && !way_pinned[w] && !way_scan[w] &&
          !way_borrowed[w];
    end
  end

  always_comb begin
    hit_way  = '0;
    idle_way = '0;
    for (int w = CTX_WAYS - 1; w >= 0; w--) begin
      if (way_match[w]) hit_way = way_t'(w);
      if (way_idle_held[w]) idle_way = way_t'(w);
    end
  end

  // Choose a free way first, else the oldest unpinned way
  always_comb begin
    logic found_free;
    found_free = 1'b0;
    victim_any = 1'b0;
    victim_way = '0;
    for (int w = 0; w < CTX_WAYS; w++) begin
      if (way_cand[w] && !row[w].res && !found_free) begin
        found_free = 1'b1;
        victim_any = 1'b1;
        victim_way = way_t'(w);
      end
    end
    if (!found_free) begin
      for (int w = 0; w < CTX_WAYS; w++) begin
        if (way_cand[w] && (!victim_any || row[w].age > row[victim_way].age)) begin
          victim_any = 1'b1;
          victim_way = way_t'(w);
        end
      end
    end
  end

  assign hit = |way_match;
  assign hit_idx = {s1_set, hit_way};
  assign victim_idx = {s1_set, victim_way};

  // Lend a held way whose flow is idle to a refused segment. A flow keeps the
  // way it was lent, and takes no other, while its earlier refused segments
  // drain, so that its done tokens stay in order in one list of the match unit.
  always_comb begin
    borrow_alloc_id = '0;
    borrow_mine_id  = '0;
    for (int b = BORROWS - 1; b >= 0; b--) begin
      if (borrow_free[b]) borrow_alloc_id = BORROW_W'(b);
      if (borrow_mine[b]) borrow_mine_id = BORROW_W'(b);
    end
  end

  always_comb begin
    for (int b = 0; b < BORROWS; b++) begin
      borrow_free[b]  = !borrow_valid_r[b];
      borrow_mine[b]  = borrow_valid_r[b] && borrow_flow_r[b] == s1_rec_r.desc.flow_id;
      borrow_drain[b] = borrow_valid_r[b] && i_drained_valid && borrow_idx_r[b] == i_drained;
    end
  end

  assign borrow_free_any = |borrow_free;
  assign borrow_mine_any = |borrow_mine;
  assign fail_way = borrow_mine_any ? idx_way(borrow_idx_r[borrow_mine_id]) : idle_way;
  assign fail_idx = {s1_set, fail_way};
  assign fail_new = !borrow_mine_any && borrow_free_any && (way_idle_held != '0);

  // Free miss entries
  assign miss_free = ~miss_valid_r;
  assign miss_free_any = |miss_free;

  always_comb begin
    miss_alloc_id = '0;
    for (int i = CTX_MISSES - 1; i >= 0; i--) begin
      if (miss_free[i]) miss_alloc_id = miss_id_t'(i);
    end
  end

  // Decide the outcome. A flow whose write-back is still in flight hits a busy
  // way, so it retries until the response and then fetches again. A replay
  // finds its own way busy and ends the fetch.
  assign hit_path = s1_look && hit && (s1_rec_r.pinned || !row[hit_way].busy) &&
      (s1_rec_r.pinned || !way_full[hit_way]) && !way_borrowed[hit_way];
  assign fail_path = s1_look && !hit && !victim_any && (&way_held) &&
      (fail_new || (borrow_mine_any && !way_full[fail_way]));
  assign install = s1_look && !hit && victim_any && !row[victim_way].res && miss_free_any &&
      !borrow_mine_any;
  assign writeback = s1_look && !hit && victim_any && row[victim_way].res && i_wb_free_any &&
      !borrow_mine_any;
  assign retry = s1_look && !hit_path && !fail_path && !install && !writeback;

  // Work out the new row
  always_comb begin
    way_t touched;
    logic touch;
    row_new = row;
    touch   = 1'b0;
    touched = hit_way;
    if (s1_valid_r && s1_rec_r.wb_done) begin
      row_new[idx_way(s1_rec_r.wb.idx)].busy = 1'b0;
      if (s1_rec_r.wb.err) begin
        row_new[idx_way(s1_rec_r.wb.idx)].werr = s1_rec_r.wb.live;
      end else begin
        row_new[idx_way(s1_rec_r.wb.idx)].res = 1'b0;
      end
    end
    if (hit_path) begin
      touch = 1'b1;
      if (s1_rec_r.pinned) begin
        row_new[hit_way].busy = 1'b0;
      end else begin
        row_new[hit_way].taken = row[hit_way].taken + 1'b1;
        row_new[hit_way].scan_set = !row[hit_way].scan_set;
      end
      // The flow end releases a write-error hold; the scan keeps the way until then
      if (s1_rec_r.desc.flow_end) begin
        row_new[hit_way].werr = 1'b0;
      end
    end
    if (install) begin
      touch = 1'b1;
      touched = victim_way;
      row_new[victim_way].tag = s1_tag;
      row_new[victim_way].res = 1'b1;
      row_new[victim_way].busy = 1'b1;
      row_new[victim_way].werr = 1'b0;
      row_new[victim_way].taken = row[victim_way].taken + 1'b1;
      row_new[victim_way].scan_set = !row[victim_way].scan_set;
    end
    if (writeback) begin
      row_new[victim_way].busy = 1'b1;
    end
    if (fail_path) begin
      row_new[fail_way].taken = row[fail_way].taken + 1'b1;
    end

    // Age the ways of the set, touched way youngest
    if (touch) begin
      for (int w = 0; w < CTX_WAYS; w++) begin
        if (way_t'(w) == touched) begin
          row_new[w].age = '0;
        end else if (row[w].age < row[touched].age) begin
          row_new[w].age = row[w].age + 1'b1;
        end
      end
    end
  end

  // Register the stage and the row write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      prefer_retry_r <= 1'b0;
      fwd_valid_r <= '0;
    end else begin
      s1_valid_r <= sel_any;
      if (sel_retry) begin
        prefer_retry_r <= 1'b0;
      end else if (sel_new) begin
        prefer_retry_r <= 1'b1;
      end
      fwd_valid_r <= {fwd_valid_r[0], s1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_any) begin
      s1_rec_r <= sel_rec;
    end
    if (s1_valid_r) begin
      fwd_set_r[0] <= s1_set;
      fwd_row_r[0] <= row_new;
    end
    fwd_set_r[1] <= fwd_set_r[0];
    fwd_row_r[1] <= fwd_row_r[0];
  end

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
      if (i_fill) begin
        miss_filled_r[i_fill_id] <= 1'b1;
        miss_err_r[i_fill_id] <= i_fill_err;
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

  assign o_fill_idx = miss_idx_r[i_fill_id];
  assign o_fill_flow = miss_desc_r[i_fill_id].flow_id;
  assign o_misses_busy = miss_valid_r != '0;

  // Count the refused segments of each lent way until their tokens drain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      borrow_valid_r <= '0;
      for (int b = 0; b < BORROWS; b++) begin
        borrow_count_r[b] <= '0;
      end
    end else begin
      for (int b = 0; b < BORROWS; b++) begin
        logic take;
        take = fail_path && (fail_new ? borrow_alloc_id == BORROW_W'(b) : borrow_mine[b]);
        if (take && !borrow_drain[b]) begin
          borrow_count_r[b] <= borrow_count_r[b] + 1'b1;
        end else if (!take && borrow_drain[b]) begin
          borrow_count_r[b] <= borrow_count_r[b] - 1'b1;
          if (borrow_count_r[b] == pin_t'(1)) begin
            borrow_valid_r[b] <= 1'b0;
          end
        end
        if (take) begin
          borrow_valid_r[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fail_path && fail_new) begin
      borrow_flow_r[borrow_alloc_id] <= s1_rec_r.desc.flow_id;
      borrow_idx_r[borrow_alloc_id]  <= fail_idx;
    end
  end

  // Outcome of the tag stage
  assign o_s1_valid = s1_valid_r;
  assign o_found = hit_path || fail_path;
  assign o_found_read = hit_path;
  assign o_found_desc = s1_rec_r.desc;
  assign o_found_idx = fail_path ? fail_idx : hit_idx;
  assign o_found_read_err = s1_rec_r.read_err;
  assign o_found_write_err = row[hit_way].werr;
  assign o_found_failed = fail_path;
  assign o_install = install;
  assign o_install_id = miss_alloc_id;
  assign o_writeback = writeback;
  assign o_writeback_idx = victim_idx;
  assign o_writeback_flow = {row[victim_way].tag, s1_set};

`ifndef SYNTHESIS
  a_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_look |-> $onehot0(way_match))
  else $error("txd_ctx_lookup: two ways hold the same flow");
  a_replay_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_look && s1_rec_r.pinned |-> hit_path && row[hit_way].busy)
  else $error("txd_ctx_lookup: refetched context not resident");
  a_wb_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_rec_r.wb_done |->
      row[idx_way(
      s1_rec_r.wb.idx
  )].busy && row[idx_way(
      s1_rec_r.wb.idx
  )].res)
  else $error("txd_ctx_lookup: write-back done on an idle way");
  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill |-> miss_valid_r[i_fill_id] && !miss_filled_r[i_fill_id])
  else $error("txd_ctx_lookup: fill without a pending miss");
  a_retry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry || writeback |-> retry_in_ready)
  else $error("txd_ctx_lookup: retry queue overflow");
  a_pin_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hit_path && !s1_rec_r.pinned) || install |->
      way_pin[install ? victim_way : hit_way] != pin_t'(PIN_MAX))
  else $error("txd_ctx_lookup: pin count overflow");
  a_borrow_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(borrow_mine))
  else $error("txd_ctx_lookup: one flow lent two ways");
  a_run_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |-> !sel_any && !s1_valid_r)
  else $error("txd_ctx_lookup: lookup during the sweep");

  logic miss_dup;
  always_comb begin
    miss_dup = 1'b0;
    for (int i = 0; i < CTX_MISSES; i++) begin
      if (miss_valid_r[i] && miss_desc_r[i].flow_id == s1_rec_r.desc.flow_id) miss_dup = 1'b1;
    end
  end

  a_miss_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install |-> !miss_dup)
  else $error("txd_ctx_lookup: second fetch of one flow");
`endif

endmodule
