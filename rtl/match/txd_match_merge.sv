// Per-flow list merge

module txd_match_merge
  import txd_pkg::*;
  import txd_match_pkg::*;
#(
    parameter int FOLLOW_DEPTH = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start_valid,
    output logic                             o_start_ready,
    input  seg_start_t                       i_start,
    input  logic          [NUM_CLUSTERS-1:0] i_accept_valid,
    output logic          [NUM_CLUSTERS-1:0] o_accept_ready,
    input  accept_t                          i_accept       [NUM_CLUSTERS],
    input  logic                             i_done_room,
    input  logic          [      WALKER_W:0] i_walkers_free,
    output logic          [             1:0] o_pending,
    output logic                             o_walk_valid,
    output walk_start_t                      o_walk,
    output logic                             o_seg_err_valid,
    output seg_id_t                          o_seg_err_id,
    output logic                             o_seg_err,
    output logic                             o_done_valid,
    output thread_done_t                     o_done,
    output logic                             o_release_valid,
    output pool_release_t                    o_release
);

  localparam int CLUSTER_IDX_W = (NUM_CLUSTERS > 1) ? $clog2(NUM_CLUSTERS) : 1;
  localparam int FOLLOW_LEVEL_W = $clog2(FOLLOW_DEPTH + 1);

  typedef struct packed {
    op_kind_e  kind;
    ctx_idx_t  ctx_idx;
    item_t     item;
    gidx_t     gidx;
    logic      refill;
    link_t     link;
    logic      alloc;
    pool_idx_t idx;
  } op_t;

  // Outcome of stage 1 for stage 2
  typedef struct packed {
    logic        valid;
    ctx_idx_t    ctx_idx;
    flow_t flow;
    logic        pop;
    gidx_t       pop_gidx;
    pool_idx_t   pop_idx;
    logic        pop_accept;
    logic        refill;
    logic        token;
    logic        token_err;
  } stage2_t;

  // Operation select
  op_t q_op;
  logic q_valid;
  logic q_from_follow;
  logic q_from_start;
  logic q_from_accept;
  logic [NUM_CLUSTERS-1:0] accept_grant;
  logic [CLUSTER_IDX_W-1:0] accept_idx;
  logic accept_any;
  logic room_common;
  logic room_new;
  logic room_follow;
  item_t start_item;
  item_t accept_item;

  // Follow-up queue
  logic follow_push;
  logic follow_retry;
  follow_t follow_in;
  logic follow_valid;
  logic follow_ready;
  follow_t follow_head;
  logic [FOLLOW_LEVEL_W-1:0] follow_level;

  // Pool
  logic alloc_valid;
  pool_idx_t alloc_idx;
  logic pool_free;
  item_t item_rdata;
  link_t link_rdata;
  logic link_we;
  pool_idx_t link_waddr;
  link_t link_wdata;
  logic link_re;
  logic item_re;
  pool_idx_t pop_idx;
  logic [POOL_W:0] pool_used;

  // Flow state
  logic [CTX_ENTRIES-1:0] ctx_init_r;
  flow_t flow_rdata;
  flow_t flow_cur;
  flow_t flow_new;

  // Stage registers
  logic s1_valid_r;
  // Each operation kind uses only some fields of the record
  // verilator lint_off UNUSEDSIGNAL
  op_t s1_r;
  // verilator lint_on UNUSEDSIGNAL
  stage2_t s2_nxt;
  stage2_t s2_r;

  // Stage 1 merge signals
  logic [MAX_FLOW_GROUPS-1:0] head_ok;
  logic append;
  gidx_t append_gidx;
  head_t append_head;
  logic can_pop;
  logic pop;
  gidx_t pop_gidx;
  // The key of a leaving head is not needed
  // verilator lint_off UNUSEDSIGNAL
  head_t pop_head;
  // verilator lint_on UNUSEDSIGNAL
  gmask_t seen_next;

  // Pick the next operation: follow-ups, then starts, then accepts
  txd_rr_arb #(
      .N(NUM_CLUSTERS)
  ) u_accept_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_accept_valid),
      .i_advance  (q_from_accept),
      .o_grant    (accept_grant),
      .o_grant_idx(accept_idx),
      .o_valid    (accept_any)
  );

  assign o_pending = 2'(s1_valid_r) + 2'(s2_r.valid);
  assign room_common = 32'(i_walkers_free) > 32'(o_pending);
  assign room_follow = room_common && (32'(follow_level) + 32'(o_pending) <= FOLLOW_DEPTH);
  assign room_new = room_common && (32'(follow_level) + 32'(o_pending) < FOLLOW_DEPTH);

  assign q_from_follow = follow_valid && room_follow;
  assign q_from_start = !q_from_follow && i_start_valid && room_new;
  assign q_from_accept = !q_from_follow && !i_start_valid && accept_any && room_new && i_done_room;
  assign q_valid = q_from_follow || q_from_start || q_from_accept;

  assign o_start_ready = q_from_start;
  assign o_accept_ready = q_from_accept ? accept_grant : '0;

  // Turn a start record into the token item of an empty segment
  always_comb begin
    start_item = '0;
    start_item.token = 1'b1;
    start_item.ctx_idx = i_start.ctx_idx;
    start_item.flow_id = i_start.flow_id;
    start_item.flow_base = i_start.flow_base;
    start_item.seq = i_start.seq;
    start_item.seg_id = i_start.seg_id;
    start_item.group_mask = i_start.group_mask;
    start_item.slot = i_start.slot;
    start_item.rescan = i_start.rescan;
    start_item.err = i_start.err;
  end

  always_comb begin
    accept_t a;
    a = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (accept_grant[c]) a = i_accept[c];
    end
    accept_item = '0;
    accept_item.tid = a.tid;
    accept_item.reserve = a.reserve;
    accept_item.accept = a.accept;
    accept_item.last = a.last;
    accept_item.ctx_idx = a.ctx_idx;
    accept_item.flow_id = a.flow_id;
    accept_item.flow_base = a.flow_base;
    accept_item.seq = a.seq;
    accept_item.seg_id = a.seg_id;
    accept_item.seg_offset = a.seg_offset;
    accept_item.group = a.group;
    accept_item.gidx = a.gidx;
    accept_item.group_mask = a.group_mask;
    accept_item.slot = a.slot;
    accept_item.rescan = a.rescan;
    accept_item.err = a.err;
    accept_item.state = a.state;
    accept_item.list = a.list;
  end

  always_comb begin
    q_op = '0;
    if (q_from_follow) begin
      q_op.kind = follow_head.refill ? OP_REFILL : OP_RETRY;
      q_op.ctx_idx = follow_head.ctx_idx;
      q_op.gidx = follow_head.gidx;
      q_op.refill = follow_head.refill;
      q_op.link = follow_head.link;
    end else if (q_from_start) begin
      q_op.kind = OP_START;
      q_op.ctx_idx = i_start.ctx_idx;
      q_op.item = start_item;
      q_op.alloc = i_start.group_mask == '0;
    end else begin
      q_op.kind = OP_ENTER;
      q_op.ctx_idx = accept_item.ctx_idx;
      q_op.item = accept_item;
      q_op.alloc = 1'b1;
    end
    q_op.idx = alloc_idx;
  end

  // Pool storage
  txd_match_pool u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_idx  (alloc_idx),
      .i_alloc      (q_valid && q_op.alloc),
      .i_free       (pool_free),
      .i_free_idx   (s2_r.pop_idx),
      .i_item_we    (q_valid && q_op.alloc),
      .i_item_waddr (alloc_idx),
      .i_item_wdata (q_op.item),
      .i_item_re    (item_re),
      .i_item_raddr (pop_idx),
      .o_item_rdata (item_rdata),
      .i_link_we    (link_we),
      .i_link_waddr (link_waddr),
      .i_link_wdata (link_wdata),
      .i_link_re    (link_re),
      .i_link_raddr (pop_idx),
      .o_link_rdata (link_rdata),
      .o_used       (pool_used)
  );

  // Flow state RAM, read while the operation is chosen
  txd_ram_1r1w #(
      .WIDTH($bits(flow_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_flow_ram (
      .i_clk  (i_clk),
      .i_we   (s1_valid_r),
      .i_waddr(s1_r.ctx_idx),
      .i_wdata(flow_new),
      .i_re   (q_valid),
      .i_raddr(q_op.ctx_idx),
      .o_rdata(flow_rdata)
  );

  // Start error of each segment, kept by the output stage
  assign o_seg_err_valid = s1_valid_r && s1_r.kind == OP_START;
  assign o_seg_err_id = s1_r.item.seg_id;
  assign o_seg_err = s1_r.item.err;

  // Stage 1: forward the state written one cycle ago, which the RAM missed
  always_comb begin
    if (s2_r.valid && s2_r.ctx_idx == s1_r.ctx_idx) begin
      flow_cur = s2_r.flow;
    end else begin
      flow_cur = flow_rdata;
    end
    if (s1_r.kind == OP_START && !ctx_init_r[s1_r.ctx_idx]) begin
      flow_cur = '0;
    end
  end

  // Stage 1: apply the operation
  always_comb begin
    flow_t f;
    f = flow_cur;
    append = 1'b0;
    append_gidx = '0;
    append_head = '0;
    seen_next = '0;
    s2_nxt = '0;
    s2_nxt.valid = s1_valid_r;
    s2_nxt.ctx_idx = s1_r.ctx_idx;

    unique case (s1_r.kind)
      OP_START: begin
        f.seq = s1_r.item.seq;
        for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
          f.pos[g] = s1_r.item.group_mask[g] ? '0 : KEY_END;
        end
        if (s1_r.item.group_mask == '0) begin
          append = 1'b1;
          append_head.seq = s1_r.item.seq;
          append_head.off = KEY_END;
          append_head.token = 1'b1;
          append_head.err = s1_r.item.err;
        end
      end
      OP_ENTER: begin
        append = 1'b1;
        append_gidx = s1_r.item.gidx;
        append_head.seq = s1_r.item.seq;
        append_head.off = s1_r.item.accept ? key_off_t'(s1_r.item.seg_offset) : KEY_END;
        append_head.accept = s1_r.item.accept;
        append_head.last = s1_r.item.last;
        append_head.group_mask = s1_r.item.group_mask;
        append_head.err = s1_r.item.err;
        f.pos[s1_r.item.gidx] = s1_r.item.last ? KEY_END : key_off_t'(s1_r.item.seg_offset);
      end
      OP_REFILL: begin
        f.refill_busy = 1'b0;
        f.head[s1_r.gidx] = s1_r.link.head;
        f.head_idx[s1_r.gidx] = s1_r.link.next;
      end
      default: begin
      end
    endcase

    // Append to the tail of the list
    link_we = 1'b0;
    link_waddr = f.tail_idx[append_gidx];
    link_wdata.next = s1_r.idx;
    link_wdata.head = append_head;
    if (s1_valid_r && append) begin
      if (!f.nonempty[append_gidx]) begin
        f.nonempty[append_gidx] = 1'b1;
        f.head[append_gidx] = append_head;
        f.head_idx[append_gidx] = s1_r.idx;
      end else begin
        link_we = 1'b1;
      end
      f.tail_idx[append_gidx] = s1_r.idx;
    end

    // Pop at most one head that may leave
    head_ok  = heads_ready(f);

    pop_gidx = '0;
    for (int g = MAX_FLOW_GROUPS - 1; g >= 0; g--) begin
      if (head_ok[g]) pop_gidx = gidx_t'(g);
    end
    can_pop = !f.refill_busy;
    pop = s1_valid_r && can_pop && (head_ok != '0);
    pop_head = f.head[pop_gidx];
    pop_idx = f.head_idx[pop_gidx];
    item_re = pop;
    link_re = 1'b0;

    // Pop the head and find the next one
    if (pop) begin
      s2_nxt.pop = 1'b1;
      s2_nxt.pop_gidx = pop_gidx;
      s2_nxt.pop_idx = pop_idx;
      s2_nxt.pop_accept = pop_head.accept;
      if (f.head_idx[pop_gidx] == f.tail_idx[pop_gidx]) begin
        f.nonempty[pop_gidx] = 1'b0;
      end else if (link_we && link_waddr == pop_idx) begin
        // The link of this head is written in this cycle, and the RAM would
        // return the old word, so take the appended item directly.
        f.head[pop_gidx] = append_head;
        f.head_idx[pop_gidx] = s1_r.idx;
      end else begin
        f.refill_busy = 1'b1;
        link_re = 1'b1;
        s2_nxt.refill = 1'b1;
      end

      // The last marker of a segment makes its done token
      if (pop_head.token) begin
        s2_nxt.token = 1'b1;
        s2_nxt.token_err = f.err | pop_head.err;
        f.seen = '0;
        f.err = 1'b0;
      end else if (pop_head.last) begin
        seen_next = f.seen | gmask_t'(1 << pop_gidx);
        if (seen_next == pop_head.group_mask) begin
          s2_nxt.token = 1'b1;
          s2_nxt.token_err = f.err | pop_head.err;
          f.seen = '0;
          f.err = 1'b0;
        end else begin
          f.seen = seen_next;
          f.err  = f.err | pop_head.err;
        end
      end
    end

    s2_nxt.flow = f;
    flow_new = f;
  end

  // Thread completions go to the context manager once entered
  assign o_done_valid = s1_valid_r && s1_r.kind == OP_ENTER && s1_r.item.last;
  always_comb begin
    o_done = '0;
    o_done.ctx_idx = s1_r.item.ctx_idx;
    o_done.flow_id = s1_r.item.flow_id;
    o_done.seq = s1_r.item.seq;
    o_done.seg_id = s1_r.item.seg_id;
    o_done.gidx = s1_r.item.gidx;
    o_done.state = s1_r.item.state;
    o_done.offset = s1_r.item.seg_offset;
    o_done.err = s1_r.item.err;
  end

  // Stage 2: start walks, release entries and queue follow-ups
  assign o_walk_valid = s2_r.valid && s2_r.pop && (s2_r.pop_accept || s2_r.token);
  assign o_walk.item = item_rdata;
  assign o_walk.walk = s2_r.pop_accept;
  assign o_walk.token = s2_r.token;
  assign o_walk.token_err = s2_r.token_err;
  assign pool_free = s2_r.valid && s2_r.pop;
  assign o_release_valid = pool_free && !item_rdata.token;
  assign o_release.tid = item_rdata.tid;
  assign o_release.reserve = item_rdata.reserve;
  assign o_release.last = item_rdata.last;

  // Look again after a pop that emptied its list, because another head may
  // have been waiting on it.
  assign follow_retry = s2_r.pop && !s2_r.refill && (heads_ready(s2_r.flow) != '0);
  assign follow_push = s2_r.valid && (s2_r.refill || follow_retry);
  assign follow_in.ctx_idx = s2_r.ctx_idx;
  assign follow_in.gidx = s2_r.pop_gidx;
  assign follow_in.refill = s2_r.refill;
  assign follow_in.link = link_rdata;

  txd_fifo #(
      .WIDTH($bits(follow_t)),
      .DEPTH(FOLLOW_DEPTH)
  ) u_follow_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (follow_push),
      .o_in_ready (follow_ready),
      .i_in_data  (follow_in),
      .o_out_valid(follow_valid),
      .i_out_ready(q_from_follow),
      .o_out_data (follow_head),
      .o_level    (follow_level)
  );

  // Stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_r.valid <= 1'b0;
      ctx_init_r <= '0;
    end else begin
      s1_valid_r <= q_valid;
      s2_r.valid <= s2_nxt.valid;
      if (s1_valid_r && s1_r.kind == OP_START) ctx_init_r[s1_r.ctx_idx] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_valid) s1_r <= q_op;
    s2_r.ctx_idx <= s2_nxt.ctx_idx;
    s2_r.flow <= s2_nxt.flow;
    s2_r.pop <= s2_nxt.pop;
    s2_r.pop_gidx <= s2_nxt.pop_gidx;
    s2_r.pop_idx <= s2_nxt.pop_idx;
    s2_r.pop_accept <= s2_nxt.pop_accept;
    s2_r.refill <= s2_nxt.refill;
    s2_r.token <= s2_nxt.token;
    s2_r.token_err <= s2_nxt.token_err;
  end

`ifndef SYNTHESIS
  a_accept_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_any |-> accept_grant == (NUM_CLUSTERS'(1) << accept_idx))
  else $error("txd_match_merge: accept grant and index disagree");
  a_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_valid && q_op.alloc |-> alloc_valid)
  else $error("txd_match_merge: pool entry needed with none free");
  a_pool_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pool_used) <= POOL_ENTRIES)
  else $error("txd_match_merge: pool over-allocated");
  a_follow_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) follow_push |-> follow_ready)
  else $error("txd_match_merge: follow-up queue overflow");
  a_one_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && can_pop |-> $onehot0(
      head_ok
  ))
  else $error("txd_match_merge: two heads of one flow may leave");
  a_enter_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_r.kind == OP_ENTER |-> s1_r.item.seq == flow_cur.seq)
  else $error("txd_match_merge: record for a segment that has not started");
  a_enter_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_r.kind == OP_ENTER |-> ctx_init_r[s1_r.ctx_idx])
  else $error("txd_match_merge: record for a flow with no start record");
  a_refill_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_r.kind == OP_REFILL |-> flow_cur.refill_busy)
  else $error("txd_match_merge: list refill for a flow that was not waiting");
  a_walker_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_valid |-> i_walkers_free != '0)
  else $error("txd_match_merge: walk popped with every walker busy");
`endif

endmodule
