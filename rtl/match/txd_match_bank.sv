// Flow state bank of the match merge

module txd_match_bank
  import txd_pkg::*;
  import txd_match_pkg::*;
#(
    parameter int BANK        = 0,
    parameter int POP_DEPTH   = 8,
    parameter int FOLLOW_WAIT = 16
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_new_go,
    input  op_t       i_new_op,
    input  logic      i_fresh,
    input  bank_row_t i_fresh_row,
    output logic      o_follow_first,
    output logic      o_link_we,
    output pool_idx_t o_link_waddr,
    output link_t     o_link_wdata,
    output logic      o_link_re,
    output pool_idx_t o_link_raddr,
    input  link_t     i_link_rdata,
    output logic      o_pop_valid,
    input  logic      i_pop_take,
    output pop_t      o_pop_head,
    output logic      o_enter,
    output item_t     o_item
);

  localparam int POP_LEVEL_W = $clog2(POP_DEPTH + 1);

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

  logic [BANK_ROWS-1:0] ctx_init_r;
  logic [BANK_ROWS-1:0] fresh_r;
  logic s1_fresh;
  logic [1:0] pending;
  logic room_pop;
  logic op_valid;
  op_t op;

  // Follow-up queue
  logic follow_push;
  logic follow_valid;
  logic follow_go;
  logic follow_waited;
  bank_row_t follow_row;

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
  assign o_follow_first = follow_valid && room_pop && follow_waited;
  assign follow_go = follow_valid && room_pop && !i_new_go;
  assign op_valid = follow_go || i_new_go;

  always_comb begin
    op = i_new_op;
    if (follow_go) begin
      op = '0;
      op.kind = OP_RETRY;
      op.ctx_idx = bank_ctx(bank_t'(BANK), follow_row);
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

  assign s1_fresh = s1_r.kind == OP_ENTER && fresh_r[ctx_row(s1_r.ctx_idx)];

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
    if ((s1_r.kind == OP_START || s1_fresh) && !ctx_init_r[ctx_row(s1_r.ctx_idx)]) begin
      flow_cur = '0;
    end

    // Apply a marked segment start with the first record of the segment
    if (s1_fresh) begin
      flow_cur.seq = s1_r.item.seq;
      for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
        flow_cur.pos[g] = s1_r.item.group_mask[g] ? '0 : KEY_END;
      end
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
    o_link_we = 1'b0;
    o_link_waddr = f.tail_idx[append_gidx];
    o_link_wdata.next = s1_r.idx;
    o_link_wdata.head = append_head;
    if (s1_valid_r && append) begin
      if (!f.nonempty[append_gidx]) begin
        f.nonempty[append_gidx] = 1'b1;
        f.head[append_gidx] = append_head;
        f.head_idx[append_gidx] = s1_r.idx;
      end else begin
        o_link_we = 1'b1;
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
    o_link_re = 1'b0;
    o_link_raddr = pop_idx;

    // Pop the head and find the next one
    if (pop) begin
      s2_nxt.pop = 1'b1;
      s2_nxt.pop_gidx = pop_gidx;
      s2_nxt.pop_idx = pop_idx;
      s2_nxt.pop_accept = leave_head.accept;
      if (f.head_idx[pop_gidx] == f.tail_idx[pop_gidx]) begin
        f.nonempty[pop_gidx] = 1'b0;
      end else if (o_link_we && o_link_waddr == pop_idx) begin
        // The link of this head is written in this cycle, and the RAM would
        // return the old word, so take the appended item directly.
        f.head[pop_gidx] = append_head;
        f.head_idx[pop_gidx] = s1_r.idx;
      end else begin
        o_link_re = 1'b1;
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
      f.head[s2_r.pop_gidx] = i_link_rdata.head;
      f.head_idx[s2_r.pop_gidx] = i_link_rdata.next;
    end
    follow_push = s2_r.valid && !f.retry_queued &&
        (s2_r.pop_held || (s2_r.pop && heads_ready(f) != '0));
    if (follow_push) f.retry_queued = 1'b1;
    flow_new = f;
  end

  assign o_enter = s1_valid_r && s1_r.kind == OP_ENTER;
  assign o_item = s1_r.item;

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
      .o_out_valid(o_pop_valid),
      .i_out_ready(i_pop_take),
      .o_out_data (o_pop_head),
      .o_level    (pop_level)
  );

  txd_match_follow #(
      .FOLLOW_WAIT(FOLLOW_WAIT)
  ) u_follow (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (follow_push),
      .i_push_row(ctx_row(s2_r.ctx_idx)),
      .o_valid   (follow_valid),
      .i_take    (follow_go),
      .o_row     (follow_row),
      .o_waited  (follow_waited)
  );

  // Stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_r.valid <= 1'b0;
      s3_valid_r <= 1'b0;
      ctx_init_r <= '0;
      fresh_r <= '0;
    end else begin
      s1_valid_r <= op_valid;
      s2_r.valid <= s2_nxt.valid;
      s3_valid_r <= s2_r.valid;
      if (s1_valid_r && (s1_r.kind == OP_START || s1_fresh)) begin
        ctx_init_r[ctx_row(s1_r.ctx_idx)] <= 1'b1;
        fresh_r[ctx_row(s1_r.ctx_idx)] <= 1'b0;
      end
      if (i_fresh) fresh_r[i_fresh_row] <= 1'b1;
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

`ifndef SYNTHESIS
  a_fresh_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fresh |-> !fresh_r[i_fresh_row])
  else $error("txd_match_bank: segment start before the previous start was applied");
  a_fresh_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fresh && s1_valid_r && s1_r.kind == OP_ENTER |-> ctx_row(
      s1_r.ctx_idx
  ) != i_fresh_row)
  else $error("txd_match_bank: segment start meets a record of its own flow");
  a_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> ctx_bank(
      s1_r.ctx_idx
  ) == bank_t'(BANK))
  else $error("txd_match_bank: operation in the wrong bank");
  a_pop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_push |-> pop_ready)
  else $error("txd_match_bank: pop queue overflow");
  a_one_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> $onehot0(head_ok))
  else $error("txd_match_bank: two heads of one flow may leave");
  a_enter_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_r.kind == OP_ENTER |-> s1_r.item.seq == flow_cur.seq)
  else $error("txd_match_bank: record for a segment that has not started");
  a_enter_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_r.kind == OP_ENTER |-> s1_fresh || ctx_init_r[ctx_row(
      s1_r.ctx_idx
  )])
  else $error("txd_match_bank: record for a flow with no start record");
`endif

endmodule
