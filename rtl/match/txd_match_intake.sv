// Match intake operation select

module txd_match_intake
  import txd_pkg::*;
  import txd_match_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start_valid,
    output logic                          o_start_ready,
    input  seg_start_t                    i_start,
    input  logic       [NUM_CLUSTERS-1:0] i_accept_valid,
    output logic       [NUM_CLUSTERS-1:0] o_accept_ready,
    input  accept_t                       i_accept       [NUM_CLUSTERS],
    input  logic                          i_done_room,
    input  logic       [  FLOW_BANKS-1:0] i_follow_first,
    input  logic                          i_alloc_valid,
    input  pool_idx_t                     i_alloc_idx,
    output logic                          o_alloc,
    output item_t                         o_alloc_item,
    output logic       [  FLOW_BANKS-1:0] o_new_go,
    output op_t                           o_new_op       [  FLOW_BANKS],
    output logic       [  FLOW_BANKS-1:0] o_fresh,
    output bank_row_t                     o_fresh_row,
    output logic                          o_seg_err_valid,
    output seg_id_t                       o_seg_err_id,
    output logic                          o_seg_err
);

  localparam int CLUSTER_IDX_W = (NUM_CLUSTERS > 1) ? $clog2(NUM_CLUSTERS) : 1;
  localparam int START_WAIT = 4;
  localparam int START_WAIT_W = $clog2(START_WAIT + 1);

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
  op_t start_op;
  op_t accept_op;
  item_t start_item;
  item_t accept_item;

  // Choose the operations of this cycle. Each bank takes one: an accept
  // record, then its own follow-up. A start record with groups only marks
  // its flow row, and the first record of the segment applies it, so it
  // takes no bank cycle. The start of an empty segment appends its token
  // instead. It lets the records of its bank go first for up to START_WAIT
  // cycles. Records of a flow wait behind its start record, and only one
  // operation a cycle may allocate a pool entry.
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

  assign start_go = i_start_valid && (!start_alloc || !i_follow_first[start_bank] &&
      (!record_waiting[start_bank] || 32'(start_wait_r) >= START_WAIT));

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
      bank_open[b] = !i_follow_first[b] && !(start_go && start_alloc && start_bank == bank_t'(b));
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

  assign o_start_ready  = start_go;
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

  // Write the new item into the pool entry it allocates
  assign o_alloc = (start_go && start_alloc) || accept_go;
  assign o_alloc_item = accept_go ? accept_item : start_item;

  always_comb begin
    start_op = '0;
    start_op.kind = OP_START;
    start_op.ctx_idx = i_start.ctx_idx;
    start_op.item = start_item;
    start_op.idx = i_alloc_idx;
    accept_op = '0;
    accept_op.kind = OP_ENTER;
    accept_op.ctx_idx = accept_item.ctx_idx;
    accept_op.item = accept_item;
    accept_op.idx = i_alloc_idx;
    for (int b = 0; b < FLOW_BANKS; b++) begin
      o_new_go[b] = (start_go && start_alloc && start_bank == bank_t'(b)) ||
          (accept_go && accept_bank == bank_t'(b));
      o_new_op[b] = (start_go && start_alloc && start_bank == bank_t'(b)) ? start_op : accept_op;
      o_fresh[b] = start_go && !start_alloc && start_bank == bank_t'(b);
    end
  end

  assign o_fresh_row = ctx_row(i_start.ctx_idx);

  // Record the start error of every segment for its token
  assign o_seg_err_valid = start_go;
  assign o_seg_err_id = i_start.seg_id;
  assign o_seg_err = i_start.err;

`ifndef SYNTHESIS
  a_accept_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_any |-> accept_grant == (NUM_CLUSTERS'(1) << accept_idx))
  else $error("txd_match_intake: accept grant and index disagree");
  a_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> i_alloc_valid)
  else $error("txd_match_intake: pool entry needed with none free");
`endif

endmodule
