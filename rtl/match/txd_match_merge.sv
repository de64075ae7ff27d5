// Per-flow list merge

module txd_match_merge
  import txd_pkg::*;
  import txd_match_pkg::*;
#(
    parameter int POP_DEPTH   = 8,
    parameter int FOLLOW_WAIT = 16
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
  localparam int FOLLOW_BUF = 4;
  localparam int FOLLOW_BUF_W = $clog2(FOLLOW_BUF + 1);
  localparam int FOLLOW_WAIT_W = $clog2(FOLLOW_WAIT + 1);
  localparam int POP_LEVEL_W = $clog2(POP_DEPTH + 1);
  localparam int START_WAIT = 4;
  localparam int START_WAIT_W = $clog2(START_WAIT + 1);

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
    logic        pop_held;
    logic        token;
    logic        token_err;
  } stage2_t;

  // Operation select
  logic [NUM_CLUSTERS-1:0] accept_grant;
  logic [CLUSTER_IDX_W-1:0] accept_idx;
  logic accept_any;
  logic [NUM_CLUSTERS-1:0] accept_req;
  bank_t accept_bank;
  bank_t cluster_bank[NUM_CLUSTERS];
  bank_t start_bank;
  logic start_alloc;
  logic start_go;
  logic [START_WAIT_W-1:0] start_wait_r;
  logic [FLOW_BANKS-1:0] record_waiting;
  logic accept_go;
  logic [FLOW_BANKS-1:0] bank_open;
  logic [FLOW_BANKS-1:0] follow_first;
  logic [FLOW_BANKS-1:0] follow_go;
  logic [FLOW_BANKS-1:0] new_go;
  op_t new_op[FLOW_BANKS];
  op_t start_op;
  op_t accept_op;
  item_t start_item;
  item_t accept_item;

  // Pool
  logic alloc_valid;
  pool_idx_t alloc_idx;
  logic alloc;
  item_t item_rdata;
  logic [FLOW_BANKS-1:0] link_we;
  pool_idx_t link_waddr[FLOW_BANKS];
  link_t link_wdata[FLOW_BANKS];
  logic pool_link_we;
  pool_idx_t pool_link_waddr;
  link_t pool_link_wdata;
  logic [FLOW_BANKS-1:0] link_re;
  pool_idx_t link_raddr[FLOW_BANKS];
  link_t link_rdata[FLOW_BANKS];
  logic [POOL_W:0] pool_used;

  // Per-bank results
  logic [FLOW_BANKS-1:0] enter_s1;
  logic [FLOW_BANKS-1:0] start_s1;
  // Only the start and completion fields of the records are used here
  // verilator lint_off UNUSEDSIGNAL
  op_t s1_op[FLOW_BANKS];
  item_t start_rec;
  item_t done_rec;
  // verilator lint_on UNUSEDSIGNAL

  // Pops, one pool read per cycle
  logic [FLOW_BANKS-1:0] pop_valid;
  logic [FLOW_BANKS-1:0] pop_take;
  pop_t pop_head[FLOW_BANKS];
  logic [FLOW_BANKS-1:0] pop_req;
  logic [FLOW_BANKS-1:0] pop_grant;
  logic [BANK_W-1:0] pop_grant_idx;
  logic pop_any;
  logic exec_room;
  logic exec_valid_r;
  pop_t exec_r;

  // Choose the operations of this cycle. Each bank takes one: an accept
  // record, then its own follow-up. A start record lets the records of its
  // bank go first for up to START_WAIT cycles, and the records of its own
  // flow wait behind it. Only one operation a cycle may allocate a pool entry.
  assign start_bank  = ctx_bank(i_start.ctx_idx);
  assign start_alloc = i_start.group_mask == '0;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) cluster_bank[c] = ctx_bank(i_accept[c].ctx_idx);
  end

  always_comb begin
    record_waiting = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (i_accept_valid[c] && i_done_room &&
          !(i_start_valid && i_accept[c].ctx_idx == i_start.ctx_idx)) begin
        record_waiting[cluster_bank[c]] = 1'b1;
      end
    end
  end

  assign start_go = i_start_valid && !follow_first[start_bank] &&
      (!record_waiting[start_bank] || 32'(start_wait_r) >= START_WAIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_wait_r <= '0;
    end else if (!i_start_valid || start_go) begin
      start_wait_r <= '0;
    end else if (32'(start_wait_r) < START_WAIT) begin
      start_wait_r <= start_wait_r + 1'b1;
    end
  end

  always_comb begin
    for (int b = 0; b < FLOW_BANKS; b++) begin
      bank_open[b] = !follow_first[b] && !(start_go && start_bank == bank_t'(b));
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      accept_req[c] = i_accept_valid[c] && bank_open[cluster_bank[c]] &&
          !(i_start_valid && i_accept[c].ctx_idx == i_start.ctx_idx) && i_done_room &&
          !(start_go && start_alloc);
    end
  end

  txd_rr_arb #(
      .N(NUM_CLUSTERS)
  ) u_accept_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (accept_req),
      .i_advance  (accept_go),
      .o_grant    (accept_grant),
      .o_grant_idx(accept_idx),
      .o_valid    (accept_any)
  );

  assign accept_go = accept_any;
  always_comb begin
    accept_bank = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (accept_grant[c]) accept_bank = cluster_bank[c];
    end
  end
  assign alloc = (start_go && start_alloc) || accept_go;

  assign o_start_ready = start_go;
  assign o_accept_ready = accept_go ? accept_grant : '0;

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
    start_op = '0;
    start_op.kind = OP_START;
    start_op.ctx_idx = i_start.ctx_idx;
    start_op.item = start_item;
    start_op.idx = alloc_idx;
    accept_op = '0;
    accept_op.kind = OP_ENTER;
    accept_op.ctx_idx = accept_item.ctx_idx;
    accept_op.item = accept_item;
    accept_op.idx = alloc_idx;
    for (int b = 0; b < FLOW_BANKS; b++) begin
      new_go[b] = (start_go && start_bank == bank_t'(b)) ||
          (accept_go && accept_bank == bank_t'(b));
      new_op[b] = (start_go && start_bank == bank_t'(b)) ? start_op : accept_op;
    end
  end

  // Pool storage
  always_comb begin
    pool_link_we = 1'b0;
    pool_link_waddr = link_waddr[0];
    pool_link_wdata = link_wdata[0];
    for (int b = 0; b < FLOW_BANKS; b++) begin
      if (link_we[b]) begin
        pool_link_we = 1'b1;
        pool_link_waddr = link_waddr[b];
        pool_link_wdata = link_wdata[b];
      end
    end
  end

  txd_match_pool u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_idx  (alloc_idx),
      .i_alloc      (alloc),
      .i_free       (exec_valid_r),
      .i_free_idx   (exec_r.idx),
      .i_item_we    (alloc),
      .i_item_waddr (alloc_idx),
      .i_item_wdata (accept_go ? accept_item : start_item),
      .i_item_re    (pop_any),
      .i_item_raddr (pop_head[pop_grant_idx].idx),
      .o_item_rdata (item_rdata),
      .i_link_we    (pool_link_we),
      .i_link_waddr (pool_link_waddr),
      .i_link_wdata (pool_link_wdata),
      .i_link_re    (link_re),
      .i_link_raddr (link_raddr),
      .o_link_rdata (link_rdata),
      .o_used       (pool_used)
  );

  // Flow banks
  for (genvar b = 0; b < FLOW_BANKS; b++) begin : g_bank
    logic [BANK_ROWS-1:0] ctx_init_r;
    logic [1:0] pending;
    logic room_pop;
    logic op_valid;
    op_t op;

    // Follow-up queue
    logic follow_push;
    logic follow_valid;
    bank_row_t follow_row;
    ctx_idx_t follow_head;
    logic follow_direct;
    logic [FOLLOW_WAIT_W-1:0] follow_wait_r;
    logic spill_we;
    logic spill_re;
    logic spill_re_r;
    bank_row_t spill_rdata;
    bank_row_t spill_wptr_r;
    bank_row_t spill_rptr_r;
    logic [BANK_ROW_W:0] spill_count_r;
    logic buf_in_valid;
    bank_row_t buf_in;
    logic buf_ready;
    logic [FOLLOW_BUF_W-1:0] buf_level;

    // Pop queue
    logic pop_push;
    logic pop_ready;
    pop_t pop_in;
    logic [POP_LEVEL_W-1:0] pop_level;

    // Flow state
    flow_t flow_rdata;
    flow_t flow_cur;
    flow_t flow_new;
    logic s3_valid_r;
    ctx_idx_t s3_ctx_r;
    flow_t s3_flow_r;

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
    logic pop_room;
    logic pop;
    gidx_t pop_gidx;
    // The key of a leaving head is not needed
    // verilator lint_off UNUSEDSIGNAL
    head_t leave_head;
    // verilator lint_on UNUSEDSIGNAL
    pool_idx_t pop_idx;
    gmask_t seen_next;

    // Issue a follow-up only with room for the pops of every operation in
    // flight. It goes ahead of new records once it has waited FOLLOW_WAIT
    // cycles, so a bank busy with records cannot starve it.
    assign pending = 2'(s1_valid_r) + 2'(s2_r.valid);
    assign room_pop = 32'(pop_level) + 32'(pending) < POP_DEPTH;
    assign follow_first[b] = follow_valid && room_pop && 32'(follow_wait_r) >= FOLLOW_WAIT;
    assign follow_go[b] = follow_valid && room_pop && !new_go[b];
    assign op_valid = follow_go[b] || new_go[b];

    always_comb begin
      op = new_op[b];
      if (follow_go[b]) begin
        op = '0;
        op.kind = OP_RETRY;
        op.ctx_idx = follow_head;
      end
    end

    // Read the flow state while the operation is chosen, write it back once
    // the next head of a popped list has been read
    txd_ram_1r1w #(
        .WIDTH($bits(flow_t)),
        .DEPTH(BANK_ROWS)
    ) u_flow_ram (
        .i_clk  (i_clk),
        .i_we   (s2_r.valid),
        .i_waddr(ctx_row(s2_r.ctx_idx)),
        .i_wdata(flow_new),
        .i_re   (op_valid),
        .i_raddr(ctx_row(op.ctx_idx)),
        .o_rdata(flow_rdata)
    );

    // Forward the state being written and the one written a cycle ago, which
    // the RAM missed
    always_comb begin
      if (s2_r.valid && s2_r.ctx_idx == s1_r.ctx_idx) begin
        flow_cur = flow_new;
      end else if (s3_valid_r && s3_ctx_r == s1_r.ctx_idx) begin
        flow_cur = s3_flow_r;
      end else begin
        flow_cur = flow_rdata;
      end
      if (s1_r.kind == OP_START && !ctx_init_r[ctx_row(s1_r.ctx_idx)]) begin
        flow_cur = '0;
      end
    end

    // Apply the operation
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
        default: begin
          f.retry_queued = 1'b0;
        end
      endcase

      // Append to the tail of the list
      link_we[b] = 1'b0;
      link_waddr[b] = f.tail_idx[append_gidx];
      link_wdata[b].next = s1_r.idx;
      link_wdata[b].head = append_head;
      if (s1_valid_r && append) begin
        if (!f.nonempty[append_gidx]) begin
          f.nonempty[append_gidx] = 1'b1;
          f.head[append_gidx] = append_head;
          f.head_idx[append_gidx] = s1_r.idx;
        end else begin
          link_we[b] = 1'b1;
        end
        f.tail_idx[append_gidx] = s1_r.idx;
      end

      // Pop at most one head that may leave
      head_ok  = heads_ready(f);

      pop_gidx = '0;
      for (int g = MAX_FLOW_GROUPS - 1; g >= 0; g--) begin
        if (head_ok[g]) pop_gidx = gidx_t'(g);
      end
      // A full pop queue holds the pop back, and a follow-up brings the flow
      // again, so records keep entering while the walkers are busy.
      pop_room = 32'(pop_level) + 32'(s2_r.valid && s2_r.pop) < POP_DEPTH;
      pop = s1_valid_r && pop_room && (head_ok != '0);
      s2_nxt.pop_held = s1_valid_r && !pop_room && (head_ok != '0);
      leave_head = f.head[pop_gidx];
      pop_idx = f.head_idx[pop_gidx];
      link_re[b] = 1'b0;
      link_raddr[b] = pop_idx;

      // Pop the head and find the next one
      if (pop) begin
        s2_nxt.pop = 1'b1;
        s2_nxt.pop_gidx = pop_gidx;
        s2_nxt.pop_idx = pop_idx;
        s2_nxt.pop_accept = leave_head.accept;
        if (f.head_idx[pop_gidx] == f.tail_idx[pop_gidx]) begin
          f.nonempty[pop_gidx] = 1'b0;
        end else if (link_we[b] && link_waddr[b] == pop_idx) begin
          // The link of this head is written in this cycle, and the RAM would
          // return the old word, so take the appended item directly.
          f.head[pop_gidx] = append_head;
          f.head_idx[pop_gidx] = s1_r.idx;
        end else begin
          link_re[b] = 1'b1;
          s2_nxt.refill = 1'b1;
        end

        // The last marker of a segment makes its done token
        if (leave_head.token) begin
          s2_nxt.token = 1'b1;
          s2_nxt.token_err = f.err | leave_head.err;
          f.seen = '0;
          f.err = 1'b0;
        end else if (leave_head.last) begin
          seen_next = f.seen | gmask_t'(1 << pop_gidx);
          if (seen_next == leave_head.group_mask) begin
            s2_nxt.token = 1'b1;
            s2_nxt.token_err = f.err | leave_head.err;
            f.seen = '0;
            f.err = 1'b0;
          end else begin
            f.seen = seen_next;
            f.err  = f.err | leave_head.err;
          end
        end
      end

      s2_nxt.flow = f;
    end

    // Stage 2: take the next head of a popped list from its link, and look
    // at the flow again if another head may leave. A flow has at most one
    // follow-up queued.
    always_comb begin
      flow_t f;
      f = s2_r.flow;
      if (s2_r.refill) begin
        f.head[s2_r.pop_gidx] = link_rdata[b].head;
        f.head_idx[s2_r.pop_gidx] = link_rdata[b].next;
      end
      follow_push = s2_r.valid && !f.retry_queued &&
          (s2_r.pop_held || (s2_r.pop && heads_ready(f) != '0));
      if (follow_push) f.retry_queued = 1'b1;
      flow_new = f;
    end

    assign enter_s1[b] = s1_valid_r && s1_r.kind == OP_ENTER;
    assign start_s1[b] = s1_valid_r && s1_r.kind == OP_START;
    assign s1_op[b] = s1_r;

    // Queue the item that left for its pool read
    assign pop_push = s2_r.valid && s2_r.pop;
    assign pop_in.idx = s2_r.pop_idx;
    assign pop_in.walk = s2_r.pop_accept;
    assign pop_in.token = s2_r.token;
    assign pop_in.token_err = s2_r.token_err;

    txd_fifo #(
        .WIDTH($bits(pop_t)),
        .DEPTH(POP_DEPTH)
    ) u_pop_q (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (pop_push),
        .o_in_ready (pop_ready),
        .i_in_data  (pop_in),
        .o_out_valid(pop_valid[b]),
        .i_out_ready(pop_take[b]),
        .o_out_data (pop_head[b]),
        .o_level    (pop_level)
    );

    // Follow-up queue. A flow waits in it at most once, so it holds every
    // row of the bank and never fills. Flows pass straight into a small
    // buffer while nothing has spilled to the RAM behind it.
    assign follow_direct = follow_push && spill_count_r == '0 && !spill_re_r &&
        32'(buf_level) < FOLLOW_BUF;
    assign spill_we = follow_push && !follow_direct;
    assign spill_re = spill_count_r != '0 && 32'(buf_level) + 32'(spill_re_r) < FOLLOW_BUF;
    assign buf_in_valid = follow_direct || spill_re_r;
    assign buf_in = follow_direct ? ctx_row(s2_r.ctx_idx) : spill_rdata;

    txd_ram_1r1w #(
        .WIDTH(BANK_ROW_W),
        .DEPTH(BANK_ROWS)
    ) u_spill_ram (
        .i_clk  (i_clk),
        .i_we   (spill_we),
        .i_waddr(spill_wptr_r),
        .i_wdata(ctx_row(s2_r.ctx_idx)),
        .i_re   (spill_re),
        .i_raddr(spill_rptr_r),
        .o_rdata(spill_rdata)
    );

    txd_fifo #(
        .WIDTH(BANK_ROW_W),
        .DEPTH(FOLLOW_BUF)
    ) u_follow_q (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (buf_in_valid),
        .o_in_ready (buf_ready),
        .i_in_data  (buf_in),
        .o_out_valid(follow_valid),
        .i_out_ready(follow_go[b]),
        .o_out_data (follow_row),
        .o_level    (buf_level)
    );

    assign follow_head = bank_ctx(bank_t'(b), follow_row);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        spill_wptr_r <= '0;
        spill_rptr_r <= '0;
        spill_count_r <= '0;
        spill_re_r <= 1'b0;
        follow_wait_r <= '0;
      end else begin
        if (spill_we) spill_wptr_r <= spill_wptr_r + 1'b1;
        if (spill_re) spill_rptr_r <= spill_rptr_r + 1'b1;
        spill_count_r <= spill_count_r + (BANK_ROW_W + 1)'(spill_we) - (BANK_ROW_W + 1)'(spill_re);
        spill_re_r <= spill_re;
        if (!follow_valid || follow_go[b]) begin
          follow_wait_r <= '0;
        end else if (32'(follow_wait_r) < FOLLOW_WAIT) begin
          follow_wait_r <= follow_wait_r + 1'b1;
        end
      end
    end

    // Stage registers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_valid_r <= 1'b0;
        s2_r.valid <= 1'b0;
        s3_valid_r <= 1'b0;
        ctx_init_r <= '0;
      end else begin
        s1_valid_r <= op_valid;
        s2_r.valid <= s2_nxt.valid;
        s3_valid_r <= s2_r.valid;
        if (s1_valid_r && s1_r.kind == OP_START) ctx_init_r[ctx_row(s1_r.ctx_idx)] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (op_valid) s1_r <= op;
      s2_r.ctx_idx <= s2_nxt.ctx_idx;
      s2_r.flow <= s2_nxt.flow;
      s2_r.pop <= s2_nxt.pop;
      s2_r.pop_gidx <= s2_nxt.pop_gidx;
      s2_r.pop_idx <= s2_nxt.pop_idx;
      s2_r.pop_accept <= s2_nxt.pop_accept;
      s2_r.refill <= s2_nxt.refill;
      s2_r.pop_held <= s2_nxt.pop_held;
      s2_r.token <= s2_nxt.token;
      s2_r.token_err <= s2_nxt.token_err;
      s3_ctx_r <= s2_r.ctx_idx;
      s3_flow_r <= flow_new;
    end
  end

  // Completions and start errors come from at most one bank a cycle
  assign o_pending = 2'(enter_s1 != '0);
  assign o_seg_err_valid = start_s1 != '0;
  assign o_done_valid = (enter_s1 != '0) && done_rec.last;

  always_comb begin
    start_rec = s1_op[0].item;
    done_rec  = s1_op[0].item;
    for (int b = 0; b < FLOW_BANKS; b++) begin
      if (start_s1[b]) start_rec = s1_op[b].item;
      if (enter_s1[b]) done_rec = s1_op[b].item;
    end
    o_seg_err_id = start_rec.seg_id;
    o_seg_err = start_rec.err;
    o_done = '0;
    o_done.ctx_idx = done_rec.ctx_idx;
    o_done.flow_id = done_rec.flow_id;
    o_done.seq = done_rec.seq;
    o_done.seg_id = done_rec.seg_id;
    o_done.gidx = done_rec.gidx;
    o_done.state = done_rec.state;
    o_done.offset = done_rec.seg_offset;
    o_done.err = done_rec.err;
  end

  // Read the pool entry of one popped item a cycle, while a walker is free
  // for it when it arrives
  assign exec_room = 32'(i_walkers_free) > 32'(exec_valid_r);
  assign pop_req   = exec_room ? pop_valid : '0;

  txd_rr_arb #(
      .N(FLOW_BANKS)
  ) u_pop_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pop_req),
      .i_advance  (pop_any),
      .o_grant    (pop_grant),
      .o_grant_idx(pop_grant_idx),
      .o_valid    (pop_any)
  );

  assign pop_take = pop_any ? pop_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r <= 1'b0;
    end else begin
      exec_valid_r <= pop_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop_any) exec_r <= pop_head[pop_grant_idx];
  end

  // Start walks and release entries
  assign o_walk_valid = exec_valid_r && (exec_r.walk || exec_r.token);
  assign o_walk.item = item_rdata;
  assign o_walk.walk = exec_r.walk;
  assign o_walk.token = exec_r.token;
  assign o_walk.token_err = exec_r.token_err;
  assign o_release_valid = exec_valid_r && !item_rdata.token;
  assign o_release.tid = item_rdata.tid;
  assign o_release.reserve = item_rdata.reserve;
  assign o_release.last = item_rdata.last;

`ifndef SYNTHESIS
  a_accept_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_any |-> accept_grant == (NUM_CLUSTERS'(1) << accept_idx))
  else $error("txd_match_merge: accept grant and index disagree");
  a_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> alloc_valid)
  else $error("txd_match_merge: pool entry needed with none free");
  a_pool_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pool_used) <= POOL_ENTRIES)
  else $error("txd_match_merge: pool over-allocated");
  a_one_link_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(link_we))
  else $error("txd_match_merge: two list appends in one cycle");
  a_one_enter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(enter_s1) && $onehot0(start_s1))
  else $error("txd_match_merge: two records entered in one cycle");
  a_walker_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_valid |-> i_walkers_free != '0)
  else $error("txd_match_merge: walk started with every walker busy");

  for (genvar b = 0; b < FLOW_BANKS; b++) begin : g_bank_check
    a_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_bank[b].s1_valid_r |-> ctx_bank(
        g_bank[b].s1_r.ctx_idx
    ) == bank_t'(b))
    else $error("txd_match_merge: operation in the wrong bank");
    a_follow_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_bank[b].buf_in_valid |-> g_bank[b].buf_ready)
    else $error("txd_match_merge: follow-up buffer overflow");
    a_spill_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_bank[b].spill_we |-> 32'(g_bank[b].spill_count_r) < BANK_ROWS)
    else $error("txd_match_merge: follow-up queue holds a flow twice");
    a_pop_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_bank[b].pop_push |-> g_bank[b].pop_ready)
    else $error("txd_match_merge: pop queue overflow");
    a_one_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_bank[b].s1_valid_r |-> $onehot0(
        g_bank[b].head_ok
    ))
    else $error("txd_match_merge: two heads of one flow may leave");
    a_enter_seq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_bank[b].s1_valid_r && g_bank[b].s1_r.kind == OP_ENTER |->
        g_bank[b].s1_r.item.seq == g_bank[b].flow_cur.seq)
    else $error("txd_match_merge: record for a segment that has not started");
    a_enter_started :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_bank[b].s1_valid_r && g_bank[b].s1_r.kind == OP_ENTER |->
        g_bank[b].ctx_init_r[ctx_row(
        g_bank[b].s1_r.ctx_idx
    )])
    else $error("txd_match_merge: record for a flow with no start record");
  end
`endif

endmodule
