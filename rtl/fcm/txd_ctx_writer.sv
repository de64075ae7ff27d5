// Context write-back and array clear

module txd_ctx_writer
  import txd_pkg::*;
  import txd_fcm_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_ready,
    input  logic               i_alloc,
    input  ctx_idx_t           i_alloc_idx,
    input  flow_id_t           i_alloc_flow,
    output logic               o_free_any,
    output logic               o_rd_req,
    input  logic               i_rd_gnt,
    output ctx_idx_t           o_rd_idx,
    input  ctx_body_t          i_body,
    input  state_list_t        i_states,
    output logic               o_resp_valid,
    input  logic               i_resp_take,
    output wb_resp_t           o_resp,
    output logic               o_write_err,
    output logic               o_ctx_wr_valid,
    input  logic               i_ctx_wr_ready,
    output mem_wr_req_t        o_ctx_wr,
    input  logic               i_ctx_wr_resp_valid,
    output logic               o_ctx_wr_resp_ready,
    input  mem_wr_resp_t       i_ctx_wr_resp,
    input  line_addr_t         i_base_line,
    input  logic         [4:0] i_ctx_flows,
    input  logic               i_ctx_clear_start,
    output logic               o_ctx_clear_done
);

  localparam int WR_DEPTH = 2;
  localparam int WR_LEVEL_W = $clog2(WR_DEPTH + 1);
  localparam int WBQ_LEVEL_W = $clog2(CTX_WBS + 1);
  localparam int RESPQ_LEVEL_W = $clog2(CTX_WBS + 1);
  localparam int CLEAR_COUNT_W = FLOW_ID_W;
  localparam int HALF_BYTES = LINE_BYTES / 2;
  localparam int MAX_CTX_FLOWS = FLOW_ID_W;

  // Write-back table
  logic [CTX_WBS-1:0] wb_valid_r;
  ctx_idx_t wb_idx_r[CTX_WBS];
  flow_id_t wb_flow_r[CTX_WBS];
  logic [CTX_WBS-1:0] wb_live_r;
  logic [CTX_WBS-1:0] wb_free;
  wb_id_t wb_alloc_id;

  // Queued write-backs and the line being built
  logic wbq_valid;
  logic wbq_in_ready;
  wb_id_t wbq_id;
  logic [WBQ_LEVEL_W-1:0] wbq_level;
  logic data_valid_r;
  wb_id_t data_id_r;
  flow_id_t data_flow;
  ctx_t data_ctx;

  // Write queue
  logic wr_in_valid;
  logic wr_in_ready;
  mem_wr_req_t wr_in;
  logic [WR_LEVEL_W-1:0] wr_level;
  logic wr_room;

  // Context array clear
  logic clear_active_r;
  logic [CLEAR_COUNT_W-1:0] clear_left_r;
  line_addr_t clear_line_r;
  logic [WB_W:0] clear_out_r;
  logic clear_done_r;
  logic clear_push;

  // Responses
  logic resp;
  logic resp_clear;
  wb_id_t resp_id;
  logic respq_in_ready;
  logic [RESPQ_LEVEL_W-1:0] respq_level;
  wb_resp_t respq_in;
  wb_id_t respq_id;
  wb_resp_t respq_out;

  // Allocate a write-back entry
  assign wb_free = ~wb_valid_r;
  assign o_free_any = |wb_free;

  always_comb begin
    wb_alloc_id = '0;
    for (int i = CTX_WBS - 1; i >= 0; i--) begin
      if (wb_free[i]) wb_alloc_id = wb_id_t'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= '0;
    end else begin
      if (i_resp_take) begin
        wb_valid_r[respq_id] <= 1'b0;
      end
      if (i_alloc) begin
        wb_valid_r[wb_alloc_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      wb_idx_r[wb_alloc_id]  <= i_alloc_idx;
      wb_flow_r[wb_alloc_id] <= i_alloc_flow;
    end
  end

  txd_fifo #(
      .WIDTH(WB_W),
      .DEPTH(CTX_WBS)
  ) u_wb_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_alloc),
      .o_in_ready (wbq_in_ready),
      .i_in_data  (wb_alloc_id),
      .o_out_valid(wbq_valid),
      .i_out_ready(i_rd_gnt),
      .o_out_data (wbq_id),
      .o_level    (wbq_level)
  );

  // Ask for the context RAMs while the write queue has room
  assign wr_room  = (32'(wr_level) + 32'(data_valid_r)) < WR_DEPTH;
  assign o_rd_req = wbq_valid && !clear_active_r && wr_room;
  assign o_rd_idx = wb_idx_r[wbq_id];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
    end else begin
      data_valid_r <= i_rd_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_gnt) begin
      data_id_r <= wbq_id;
    end
    if (data_valid_r) begin
      wb_live_r[data_id_r] <= i_body.live;
    end
  end

  // Build the line from the RAM outputs, writing only the flow's half
  assign data_flow = wb_flow_r[data_id_r];

  always_comb begin
    data_ctx = '0;
    data_ctx.groups = i_body.groups;
    data_ctx.states = i_states;
    data_ctx.flow_offset = i_body.flow_offset;
    data_ctx.bound_bytes = i_body.bound_bytes;
    data_ctx.seq = i_body.seq;
    data_ctx.group_count = i_body.group_count;
    data_ctx.svc = i_body.svc;
    data_ctx.err = i_body.err;
    data_ctx.rescan = i_body.rescan;
    data_ctx.slot = i_body.slot;
    data_ctx.valid = i_body.live;
  end

  assign clear_push = clear_active_r && clear_left_r != '0 &&
      32'(clear_out_r) < CTX_WBS && wr_level < WR_LEVEL_W'(WR_DEPTH);
  assign wr_in_valid = clear_push || data_valid_r;

  always_comb begin
    wr_in.line = ctx_line(i_base_line, data_flow[FLOW_ID_W-1:1]);
    wr_in.tag = req_tag_t'(data_id_r);
    wr_in.strb = data_flow[0] ? {{HALF_BYTES{1'b1}}, {HALF_BYTES{1'b0}}} :
        {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}};
    wr_in.data = {data_ctx, data_ctx};
    if (clear_push) begin
      wr_in.line = clear_line_r;
      wr_in.tag  = req_tag_t'(1) << CLEAR_TAG_BIT;
      wr_in.strb = '1;
      wr_in.data = '0;
    end
  end

  txd_fifo #(
      .WIDTH($bits(mem_wr_req_t)),
      .DEPTH(WR_DEPTH)
  ) u_wr_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (wr_in_valid),
      .o_in_ready (wr_in_ready),
      .i_in_data  (wr_in),
      .o_out_valid(o_ctx_wr_valid),
      .i_out_ready(i_ctx_wr_ready),
      .o_out_data (o_ctx_wr),
      .o_level    (wr_level)
  );

  // Take write responses and queue them for the lookup, which frees the entry
  assign o_ctx_wr_resp_ready = i_ready;
  assign resp = i_ctx_wr_resp_valid && i_ready;
  assign resp_clear = i_ctx_wr_resp.tag[CLEAR_TAG_BIT];
  assign resp_id = wb_id_t'(i_ctx_wr_resp.tag);
  assign o_write_err = resp && i_ctx_wr_resp.err;
  assign respq_in.idx = wb_idx_r[resp_id];
  assign respq_in.live = wb_live_r[resp_id];
  assign respq_in.err = i_ctx_wr_resp.err;

  txd_fifo #(
      .WIDTH($bits(wb_resp_t) + WB_W),
      .DEPTH(CTX_WBS)
  ) u_resp_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (resp && !resp_clear),
      .o_in_ready (respq_in_ready),
      .i_in_data  ({respq_in, resp_id}),
      .o_out_valid(o_resp_valid),
      .i_out_ready(i_resp_take),
      .o_out_data ({respq_out, respq_id}),
      .o_level    (respq_level)
  );

  assign o_resp = respq_out;

  // Clear the context array, many lines in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_active_r <= 1'b0;
      clear_left_r <= '0;
      clear_line_r <= '0;
      clear_out_r <= '0;
      clear_done_r <= 1'b0;
    end else begin
      clear_done_r <= 1'b0;
      if (i_ctx_clear_start && !clear_active_r) begin
        clear_active_r <= 1'b1;
        clear_line_r   <= i_base_line;
        if (i_ctx_flows == '0) begin
          clear_left_r <= CLEAR_COUNT_W'(1);
        end else if (32'(i_ctx_flows) > MAX_CTX_FLOWS) begin
          clear_left_r <= CLEAR_COUNT_W'(1) << (MAX_CTX_FLOWS - 1);
        end else begin
          clear_left_r <= CLEAR_COUNT_W'(1) << (i_ctx_flows - 5'd1);
        end
      end else if (clear_active_r && clear_left_r == '0 && clear_out_r == '0) begin
        clear_active_r <= 1'b0;
        clear_done_r   <= 1'b1;
      end
      if (clear_push) begin
        clear_left_r <= clear_left_r - 1'b1;
        clear_line_r <= clear_line_r + 1'b1;
      end
      clear_out_r <= clear_out_r + (WB_W + 1)'(clear_push) - (WB_W + 1)'(resp && resp_clear);
    end
  end

  assign o_ctx_clear_done = clear_done_r;

`ifndef SYNTHESIS
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_wr_valid && !i_ctx_wr_ready |=> o_ctx_wr_valid && $stable(
      o_ctx_wr
  ))
  else $error("txd_ctx_writer: context write changed while stalled");
  a_resp_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp && !resp_clear |-> wb_valid_r[resp_id])
  else $error("txd_ctx_writer: write response without a write-back");
  a_clear_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp && resp_clear |-> clear_out_r != '0)
  else $error("txd_ctx_writer: clear response without a clear write");
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_any && wbq_in_ready)
  else $error("txd_ctx_writer: write-back without a free entry");
  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_gnt |-> o_rd_req)
  else $error("txd_ctx_writer: RAM grant without a request");
  a_write_sources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(clear_push && data_valid_r) && (wr_in_valid -> wr_in_ready))
  else $error("txd_ctx_writer: write queue overflow");
  a_resp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp && !resp_clear |-> respq_in_ready)
  else $error("txd_ctx_writer: response queue overflow");
  a_resps_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(respq_level) <= $countones(
      wb_valid_r
  ))
  else $error("txd_ctx_writer: queued response without an entry");
  a_writes_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wbq_level) <= $countones(wb_valid_r))
  else $error("txd_ctx_writer: queued write-back without an entry");
`endif

endmodule
