// Match record and rule list walkers

module txd_match_walk
  import txd_pkg::*;
  import txd_match_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  group_desc_t              i_group_desc   [NUM_VSLOTS][NUM_GROUPS],
    input  logic                     i_start_valid,
    input  walk_start_t              i_start,
    output logic        [WALKER_W:0] o_free_count,
    output logic                     o_l2_req_valid,
    input  logic                     i_l2_req_ready,
    output l2_req_t                  o_l2_req,
    input  logic                     i_l2_resp_valid,
    output logic                     o_l2_resp_ready,
    input  l2_resp_t                 i_l2_resp,
    input  logic                     i_event_allow,
    output logic                     o_event_valid,
    output match_out_t               o_event
);

  localparam int HALF_W = 16;
  localparam int HALF_SEL_W = $clog2(LINE_W / HALF_W);

  typedef enum logic [2:0] {
    WALK_IDLE      = 3'd0,
    WALK_REC_REQ   = 3'd1,
    WALK_REC_WAIT  = 3'd2,
    WALK_LIST_REQ  = 3'd3,
    WALK_LIST_WAIT = 3'd4,
    WALK_EMIT_ONE  = 3'd5,
    WALK_EMIT_LIST = 3'd6,
    WALK_END       = 3'd7
  } walk_state_e;

  // Walker registers
  walk_state_e state_r[WALKERS];
  item_t item_r[WALKERS];
  addr_t base_r[WALKERS];
  addr_t addr_r[WALKERS];
  logic [7:0] remain_r[WALKERS];
  rule_t rule_r[WALKERS];
  logic [WALKERS-1:0] err_r;
  logic [WALKERS-1:0] token_r;
  logic [WALKERS-1:0] token_err_r;
  logic [WALKERS-1:0] wait_r;
  walker_idx_t pred_r[WALKERS];
  logic [WALKERS-1:0] succ_r;

  // Chain order: a walker emits only after the walker started before it for
  // the same flow has finished, so walks of one flow overlap their reads.
  logic [WALKERS-1:0] finish;
  logic [WALKERS-1:0] chain_tail;
  walker_idx_t chain_idx;
  logic chain_any;

  // Start, request and emit selection
  logic [WALKERS-1:0] idle;
  walker_idx_t start_idx;
  logic [WALKERS-1:0] req_want;
  logic [WALKERS-1:0] req_grant;
  walker_idx_t req_idx;
  logic req_any;
  logic req_in_ready;
  logic req_take;
  l2_req_t req_data;
  logic [WALKERS-1:0] emit_want;
  logic [WALKERS-1:0] emit_grant;
  walker_idx_t emit_idx;
  logic emit_any;
  logic emit_take;
  walker_idx_t resp_idx;
  word_t resp_word;
  // The upper half of a single-rule record is reserved
  // verilator lint_off UNUSEDSIGNAL
  match_single_t resp_single;
  // verilator lint_on UNUSEDSIGNAL
  match_list_t resp_list;

  // Event stage
  logic ev_valid_r;
  logic ev_token_r;
  logic ev_list_r;
  logic [HALF_SEL_W-1:0] ev_sel_r;
  rule_t ev_rule_r;
  logic ev_err_r;
  logic ev_token_err_r;
  // An event needs only some of the item's fields
  // verilator lint_off UNUSEDSIGNAL
  item_t ev_item_r;
  // verilator lint_on UNUSEDSIGNAL
  line_t line_rdata;

  always_comb begin
    for (int w = 0; w < WALKERS; w++) begin
      idle[w] = state_r[w] == WALK_IDLE;
      req_want[w] = state_r[w] == WALK_REC_REQ || state_r[w] == WALK_LIST_REQ;
      emit_want[w] = (state_r[w] == WALK_EMIT_ONE || state_r[w] == WALK_EMIT_LIST ||
                      (state_r[w] == WALK_END && token_r[w])) && !wait_r[w] && i_event_allow;
    end
  end

  // Find when each walker finishes and the tail of the new walk's chain
  always_comb begin
    for (int w = 0; w < WALKERS; w++) begin
      unique case (state_r[w])
        WALK_EMIT_ONE: finish[w] = emit_take && emit_grant[w] && !token_r[w];
        WALK_EMIT_LIST:
        finish[w] = emit_take && emit_grant[w] && remain_r[w] == 8'd1 && !token_r[w];
        WALK_END: finish[w] = token_r[w] ? (emit_take && emit_grant[w]) : !wait_r[w];
        default: finish[w] = 1'b0;
      endcase
      chain_tail[w] = !idle[w] && !finish[w] && !succ_r[w] &&
          item_r[w].ctx_idx == i_start.item.ctx_idx;
    end
    chain_idx = '0;
    for (int w = WALKERS - 1; w >= 0; w--) begin
      if (chain_tail[w]) chain_idx = walker_idx_t'(w);
    end
    chain_any = chain_tail != '0;
  end

  // Take the lowest idle walker
  always_comb begin
    start_idx = '0;
    o_free_count = '0;
    for (int w = WALKERS - 1; w >= 0; w--) begin
      if (idle[w]) start_idx = walker_idx_t'(w);
    end
    for (int w = 0; w < WALKERS; w++) begin
      o_free_count += (WALKER_W + 1)'(idle[w]);
    end
  end

  // Line reads into the L2 port
  txd_rr_arb #(
      .N(WALKERS)
  ) u_req_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req_want),
      .i_advance  (req_in_ready),
      .o_grant    (req_grant),
      .o_grant_idx(req_idx),
      .o_valid    (req_any)
  );

  assign req_take = req_any && req_in_ready;
  assign req_data.line = addr_r[req_idx][ADDR_W-1:LINE_OFFSET_W];
  assign req_data.slot = item_r[req_idx].slot;
  assign req_data.tag = req_tag_t'(req_idx);

  txd_pipe_reg #(
      .WIDTH($bits(l2_req_t))
  ) u_req_reg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (req_any),
      .o_in_ready (req_in_ready),
      .i_in_data  (req_data),
      .o_out_valid(o_l2_req_valid),
      .i_out_ready(i_l2_req_ready),
      .o_out_data (o_l2_req)
  );

  // Read responses: every walker waits for its own
  assign o_l2_resp_ready = i_rst_n;
  assign resp_idx = walker_idx_t'(i_l2_resp.tag);
  assign resp_word = i_l2_resp.data[addr_r[resp_idx][LINE_OFFSET_W-1:2]*WORD_W+:WORD_W];
  assign resp_single = resp_word;
  assign resp_list = resp_word;

  // Emit one event a cycle, round robin
  txd_rr_arb #(
      .N(WALKERS)
  ) u_emit_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (emit_want),
      .i_advance  (1'b1),
      .o_grant    (emit_grant),
      .o_grant_idx(emit_idx),
      .o_valid    (emit_any)
  );

  assign emit_take = emit_any;

  // Walker state machines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < WALKERS; w++) state_r[w] <= WALK_IDLE;
    end else begin
      for (int w = 0; w < WALKERS; w++) begin
        unique case (state_r[w])
          WALK_IDLE: begin
            if (i_start_valid && start_idx == walker_idx_t'(w)) begin
              state_r[w] <= i_start.walk ? WALK_REC_REQ : WALK_END;
            end
          end
          WALK_REC_REQ: begin
            if (req_take && req_grant[w]) state_r[w] <= WALK_REC_WAIT;
          end
          WALK_LIST_REQ: begin
            if (req_take && req_grant[w]) state_r[w] <= WALK_LIST_WAIT;
          end
          WALK_REC_WAIT: begin
            if (i_l2_resp_valid && resp_idx == walker_idx_t'(w)) begin
              if (i_l2_resp.err || !item_r[w].list) state_r[w] <= WALK_EMIT_ONE;
              else if (resp_list.count != '0) state_r[w] <= WALK_LIST_REQ;
              else state_r[w] <= WALK_END;
            end
          end
          // A failed list line ends the list with one 0xFFFF event
          WALK_LIST_WAIT: begin
            if (i_l2_resp_valid && resp_idx == walker_idx_t'(w)) begin
              state_r[w] <= i_l2_resp.err ? WALK_EMIT_ONE : WALK_EMIT_LIST;
            end
          end
          WALK_EMIT_ONE: begin
            if (emit_take && emit_grant[w]) state_r[w] <= token_r[w] ? WALK_END : WALK_IDLE;
          end
          WALK_EMIT_LIST: begin
            if (emit_take && emit_grant[w]) begin
              if (remain_r[w] == 8'd1) state_r[w] <= token_r[w] ? WALK_END : WALK_IDLE;
              else if (addr_r[w][LINE_OFFSET_W-1:1] == '1) state_r[w] <= WALK_LIST_REQ;
            end
          end
          WALK_END: begin
            if (finish[w]) state_r[w] <= WALK_IDLE;
          end
          default: state_r[w] <= WALK_IDLE;
        endcase
      end
    end
  end

  // Walker data
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WALKERS; w++) begin
      if (state_r[w] == WALK_IDLE && i_start_valid && start_idx == walker_idx_t'(w)) begin
        item_r[w] <= i_start.item;
        base_r[w] <= i_group_desc[i_start.item.slot][i_start.item.group].match_base;
        addr_r[w] <= i_group_desc[i_start.item.slot][i_start.item.group].match_base +
            addr_t'({i_start.item.state, 2'b00});
        err_r[w] <= 1'b0;
        token_r[w] <= i_start.token;
        token_err_r[w] <= i_start.token_err;
        pred_r[w] <= chain_idx;
      end
      if (i_l2_resp_valid && resp_idx == walker_idx_t'(w)) begin
        if (i_l2_resp.err) begin
          rule_r[w] <= '1;
          err_r[w]  <= 1'b1;
        end else if (state_r[w] == WALK_REC_WAIT) begin
          rule_r[w]   <= resp_single.rule;
          remain_r[w] <= resp_list.count;
          addr_r[w]   <= base_r[w] + addr_t'(resp_list.list_offset);
        end
      end
      if (emit_take && emit_grant[w]) begin
        if (state_r[w] == WALK_EMIT_LIST) begin
          addr_r[w]   <= addr_r[w] + addr_t'(2);
          remain_r[w] <= remain_r[w] - 1'b1;
        end
      end
    end
  end

  // Chain links, reset with the walkers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      succ_r <= '0;
    end else begin
      for (int w = 0; w < WALKERS; w++) begin
        if (wait_r[w] && finish[pred_r[w]]) wait_r[w] <= 1'b0;
        if (finish[w]) succ_r[w] <= 1'b0;
        if (i_start_valid && chain_any && chain_idx == walker_idx_t'(w)) succ_r[w] <= 1'b1;
        if (state_r[w] == WALK_IDLE && i_start_valid && start_idx == walker_idx_t'(w)) begin
          wait_r[w] <= chain_any;
          succ_r[w] <= 1'b0;
        end
      end
    end
  end

  // Line buffer of each walker
  txd_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(WALKERS)
  ) u_line_ram (
      .i_clk  (i_clk),
      .i_we   (i_l2_resp_valid && state_r[resp_idx] == WALK_LIST_WAIT),
      .i_waddr(resp_idx),
      .i_wdata(i_l2_resp.data),
      .i_re   (emit_take),
      .i_raddr(emit_idx),
      .o_rdata(line_rdata)
  );

  // Event stage: the line word arrives one cycle after the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
    end else begin
      ev_valid_r <= emit_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_take) begin
      ev_token_r <= state_r[emit_idx] == WALK_END;
      ev_list_r <= state_r[emit_idx] == WALK_EMIT_LIST;
      ev_sel_r <= addr_r[emit_idx][LINE_OFFSET_W-1:1];
      ev_rule_r <= rule_r[emit_idx];
      ev_err_r <= err_r[emit_idx];
      ev_token_err_r <= token_err_r[emit_idx];
      ev_item_r <= item_r[emit_idx];
    end
  end

  always_comb begin
    o_event_valid = ev_valid_r;
    o_event = '0;
    o_event.done = ev_token_r;
    o_event.ctx_idx = ev_item_r.ctx_idx;
    o_event.flow_id = ev_item_r.flow_id;
    o_event.seg_id = ev_item_r.seg_id;
    o_event.rule = ev_token_r ? '0 : ev_list_r ? line_rdata[ev_sel_r*HALF_W+:HALF_W] : ev_rule_r;
    o_event.group = ev_item_r.group;
    o_event.seg_offset = ev_token_r ? '0 : ev_item_r.seg_offset;
    o_event.flow_offset = ev_token_r ? ev_item_r.flow_base :
        ev_item_r.flow_base + FLOW_BYTES_W'(ev_item_r.seg_offset);
    o_event.slot = ev_item_r.slot;
    o_event.rescan = ev_item_r.rescan;
    o_event.err = ev_token_r ? ev_token_err_r : ev_err_r;
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> idle != '0)
  else $error("txd_match_walk: walk started with every walker busy");
  a_resp_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_l2_resp_valid |-> (state_r[resp_idx] == WALK_REC_WAIT ||
                           state_r[resp_idx] == WALK_LIST_WAIT))
  else $error("txd_match_walk: read response for a walker that is not waiting");
  a_start_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> (i_start.walk == i_start.item.accept) && (i_start.walk || i_start.token))
  else $error("txd_match_walk: walk started with no work");
  a_chain_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> $onehot0(chain_tail))
  else $error("txd_match_walk: flow has two chain tails");
  a_emit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_take |-> !wait_r[emit_idx])
  else $error("txd_match_walk: walker emitted ahead of its predecessor");
`endif

endmodule
