// AXI4 DRAM master

module txd_axi_master
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // L2 bank reads
    input  logic         [L2_BANKS-1:0] i_l2_rd_valid,
    output logic         [L2_BANKS-1:0] o_l2_rd_ready,
    input  mem_rd_req_t                 i_l2_rd           [L2_BANKS],
    output logic         [L2_BANKS-1:0] o_l2_rd_resp_valid,
    input  logic         [L2_BANKS-1:0] i_l2_rd_resp_ready,
    output mem_rd_resp_t                o_l2_rd_resp      [L2_BANKS],

    // Context reads and writes
    input  logic         i_ctx_rd_valid,
    output logic         o_ctx_rd_ready,
    input  mem_rd_req_t  i_ctx_rd,
    output logic         o_ctx_rd_resp_valid,
    input  logic         i_ctx_rd_resp_ready,
    output mem_rd_resp_t o_ctx_rd_resp,
    input  logic         i_ctx_wr_valid,
    output logic         o_ctx_wr_ready,
    input  mem_wr_req_t  i_ctx_wr,
    output logic         o_ctx_wr_resp_valid,
    input  logic         i_ctx_wr_resp_ready,
    output mem_wr_resp_t o_ctx_wr_resp,

    // AXI4 write address
    output logic [AXI_ID_W-1:0] o_m_axi_awid,
    output logic [  ADDR_W-1:0] o_m_axi_awaddr,
    output logic [         7:0] o_m_axi_awlen,
    output logic [         2:0] o_m_axi_awsize,
    output logic [         1:0] o_m_axi_awburst,
    output logic                o_m_axi_awvalid,
    input  logic                i_m_axi_awready,

    // AXI4 write data
    output logic [    LINE_W-1:0] o_m_axi_wdata,
    output logic [LINE_BYTES-1:0] o_m_axi_wstrb,
    output logic                  o_m_axi_wlast,
    output logic                  o_m_axi_wvalid,
    input  logic                  i_m_axi_wready,

    // AXI4 write response
    input  logic [AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [         1:0] i_m_axi_bresp,
    input  logic                i_m_axi_bvalid,
    output logic                o_m_axi_bready,

    // AXI4 read address
    output logic [AXI_ID_W-1:0] o_m_axi_arid,
    output logic [  ADDR_W-1:0] o_m_axi_araddr,
    output logic [         7:0] o_m_axi_arlen,
    output logic [         2:0] o_m_axi_arsize,
    output logic [         1:0] o_m_axi_arburst,
    output logic                o_m_axi_arvalid,
    input  logic                i_m_axi_arready,

    // AXI4 read data
    input  logic [AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [  LINE_W-1:0] i_m_axi_rdata,
    input  logic [         1:0] i_m_axi_rresp,
    input  logic                i_m_axi_rlast,
    input  logic                i_m_axi_rvalid,
    output logic                o_m_axi_rready,

    // Statistics
    output logic o_stat_tags_full
);

  localparam int RD_REQS = L2_BANKS + 1;
  localparam int RD_REQ_W = $clog2(RD_REQS);
  localparam int CTX_REQ = L2_BANKS;
  localparam int SHARED_TAGS = AXI_READ_TAGS - AXI_CTX_TAGS;
  localparam int WR_ID_W = $clog2(AXI_WRITES);
  localparam int TAG_CNT_W = $clog2(AXI_READ_TAGS + 1);
  localparam int WR_CNT_W = $clog2(AXI_WRITES + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_LINE = 3'd6;

  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [WR_ID_W-1:0] wr_id_t;

  typedef struct packed {
    logic [RD_REQ_W-1:0] req;
    req_tag_t            tag;
  } rd_info_t;

  typedef struct packed {
    axi_id_t    id;
    line_addr_t line;
  } addr_req_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
    line_t      data;
  } rd_beat_t;

  typedef struct packed {
    logic [LINE_BYTES-1:0] strb;
    line_t                 data;
  } wr_beat_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } wr_ack_t;

  // Lowest set bit of a flop vector
  function automatic axi_id_t first_read_id(input logic [AXI_READ_TAGS-1:0] vec, input int lo,
                                            input int hi);
    axi_id_t idx;
    idx = '0;
    for (int i = hi; i >= lo; i--) begin
      if (vec[i]) idx = axi_id_t'(i);
    end
    return idx;
  endfunction

  function automatic wr_id_t first_write_id(input logic [AXI_WRITES-1:0] vec);
    wr_id_t idx;
    idx = '0;
    for (int i = AXI_WRITES - 1; i >= 0; i--) begin
      if (vec[i]) idx = wr_id_t'(i);
    end
    return idx;
  endfunction

  logic                             running_r;

  // Read tag pool
  logic         [AXI_READ_TAGS-1:0] rd_free_r;
  logic         [AXI_READ_TAGS-1:0] rd_free_nxt;
  rd_info_t                         rd_info_r      [AXI_READ_TAGS];
  logic         [    TAG_CNT_W-1:0] rd_busy_r;
  logic                             shared_any;
  logic                             reserved_any;
  axi_id_t                          shared_pick;
  axi_id_t                          reserved_pick;
  axi_id_t                          alloc_id;

  // Read arbitration
  logic         [      RD_REQS-1:0] rd_valid;
  logic         [      RD_REQS-1:0] rd_eligible;
  line_addr_t                       rd_line        [      RD_REQS];
  req_tag_t                         rd_tag         [      RD_REQS];
  logic         [      RD_REQS-1:0] rd_grant;
  logic         [     RD_REQ_W-1:0] rd_grant_idx;
  logic                             rd_grant_valid;
  logic                             rd_issue;
  line_addr_t                       grant_line;
  req_tag_t                         grant_tag;
  logic                             ar_in_ready;
  addr_req_t                        ar_out;

  // Read responses
  logic                             r_in_ready;
  logic                             r_head_valid;
  logic                             r_head_ready;
  rd_beat_t                         r_head;
  rd_info_t                         r_head_info;
  logic                             r_pop;
  logic         [      RD_REQS-1:0] resp_ready;
  logic         [      RD_REQS-1:0] r_dest;
  logic         [      RD_REQS-1:0] resp_valid_r;
  mem_rd_resp_t                     resp_r         [      RD_REQS];

  // Writes
  logic         [   AXI_WRITES-1:0] wr_free_r;
  req_tag_t                         wr_tag_r       [   AXI_WRITES];
  logic         [     WR_CNT_W-1:0] wr_busy_r;
  wr_id_t                           wr_pick;
  logic                             wr_any;
  logic                             aw_in_ready;
  logic                             w_in_ready;
  logic                             wr_accept;
  addr_req_t                        aw_out;
  wr_beat_t                         w_out;
  logic                             b_in_ready;
  logic                             b_head_valid;
  wr_ack_t                          b_head;
  logic                             b_pop;
  wr_id_t                           b_head_id;

  // Open the ports one cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // Gather read requesters
  always_comb begin
    for (int k = 0; k < L2_BANKS; k++) begin
      rd_valid[k] = i_l2_rd_valid[k];
      rd_line[k]  = i_l2_rd[k].line;
      rd_tag[k]   = i_l2_rd[k].tag;
    end
    rd_valid[CTX_REQ] = i_ctx_rd_valid;
    rd_line[CTX_REQ]  = i_ctx_rd.line;
    rd_tag[CTX_REQ]   = i_ctx_rd.tag;
  end

  // Pick free tags
  assign shared_any = |rd_free_r[SHARED_TAGS-1:0];
  assign reserved_any = |rd_free_r[AXI_READ_TAGS-1:SHARED_TAGS];
  assign shared_pick = first_read_id(rd_free_r, 0, SHARED_TAGS - 1);
  assign reserved_pick = first_read_id(rd_free_r, SHARED_TAGS, AXI_READ_TAGS - 1);

  // Banks draw on the shared tags, contexts on their own tags first
  always_comb begin
    rd_eligible = rd_valid & {RD_REQS{shared_any}};
    rd_eligible[CTX_REQ] = rd_valid[CTX_REQ] && (shared_any || reserved_any);
  end

  txd_rr_arb #(
      .N(RD_REQS)
  ) u_rd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rd_eligible),
      .i_advance  (rd_issue),
      .o_grant    (rd_grant),
      .o_grant_idx(rd_grant_idx),
      .o_valid    (rd_grant_valid)
  );

  assign rd_issue = running_r && ar_in_ready && rd_grant_valid;

  // Count cycles in which a read waits for a tag it may use
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_tags_full <= 1'b0;
    end else begin
      o_stat_tags_full <= running_r && ((rd_valid & ~rd_eligible) != '0);
    end
  end

  // Select the granted request
  always_comb begin
    grant_line = '0;
    grant_tag  = '0;
    for (int k = 0; k < RD_REQS; k++) begin
      grant_line |= rd_grant[k] ? rd_line[k] : '0;
      grant_tag |= rd_grant[k] ? rd_tag[k] : '0;
    end
  end

  assign alloc_id = (rd_grant[CTX_REQ] && reserved_any) ? reserved_pick : shared_pick;
  assign o_l2_rd_ready = (running_r && ar_in_ready) ? rd_grant[L2_BANKS-1:0] : '0;
  assign o_ctx_rd_ready = running_r && ar_in_ready && rd_grant[CTX_REQ];

  // Address channel register
  txd_pipe_reg #(
      .WIDTH($bits(addr_req_t))
  ) u_ar_reg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (rd_issue),
      .o_in_ready (ar_in_ready),
      .i_in_data  ({alloc_id, grant_line}),
      .o_out_valid(o_m_axi_arvalid),
      .i_out_ready(i_m_axi_arready),
      .o_out_data (ar_out)
  );

  assign o_m_axi_arid = ar_out.id;
  assign o_m_axi_araddr = {ar_out.line, {LINE_OFFSET_W{1'b0}}};
  assign o_m_axi_arlen = '0;
  assign o_m_axi_arsize = SIZE_LINE;
  assign o_m_axi_arburst = BURST_INCR;

  // Register read beats
  txd_pipe_reg #(
      .WIDTH($bits(rd_beat_t))
  ) u_r_reg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (running_r && i_m_axi_rvalid),
      .o_in_ready (r_in_ready),
      .i_in_data  ({i_m_axi_rid, i_m_axi_rresp, i_m_axi_rdata}),
      .o_out_valid(r_head_valid),
      .i_out_ready(r_head_ready),
      .o_out_data (r_head)
  );

  assign o_m_axi_rready = running_r && r_in_ready;

  // Route a beat to its requester
  always_comb begin
    for (int k = 0; k < L2_BANKS; k++) begin
      resp_ready[k] = i_l2_rd_resp_ready[k];
    end
    resp_ready[CTX_REQ] = i_ctx_rd_resp_ready;
  end

  assign r_head_info = rd_info_r[r_head.id];
  always_comb begin
    for (int k = 0; k < RD_REQS; k++) begin
      r_dest[k] = (r_head_info.req == RD_REQ_W'(k));
    end
  end

  assign r_head_ready = |(r_dest & (~resp_valid_r | resp_ready));
  assign r_pop = r_head_valid && r_head_ready;

  // Hold one response per requester. A requester that leaves a response waiting
  // stalls R only when its next beat reaches the head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_valid_r <= '0;
    end else begin
      for (int k = 0; k < RD_REQS; k++) begin
        if (r_pop && r_dest[k]) begin
          resp_valid_r[k] <= 1'b1;
        end else if (resp_ready[k]) begin
          resp_valid_r[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RD_REQS; k++) begin
      if (r_pop && r_dest[k]) begin
        resp_r[k].tag  <= r_head_info.tag;
        resp_r[k].err  <= (r_head.resp != RESP_OKAY);
        resp_r[k].data <= r_head.data;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < L2_BANKS; k++) begin
      o_l2_rd_resp_valid[k] = resp_valid_r[k];
      o_l2_rd_resp[k] = resp_r[k];
    end
    o_ctx_rd_resp_valid = resp_valid_r[CTX_REQ];
    o_ctx_rd_resp = resp_r[CTX_REQ];
  end

  // Allocate and release read tags
  always_comb begin
    rd_free_nxt = rd_free_r;
    if (r_pop) begin
      rd_free_nxt[r_head.id] = 1'b1;
    end
    if (rd_issue) begin
      rd_free_nxt[alloc_id] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_free_r <= '1;
      rd_busy_r <= '0;
    end else begin
      rd_free_r <= rd_free_nxt;
      rd_busy_r <= rd_busy_r + TAG_CNT_W'(rd_issue) - TAG_CNT_W'(r_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_info_r[alloc_id].req <= rd_grant_idx;
      rd_info_r[alloc_id].tag <= grant_tag;
    end
  end

  // Accept a write when an ID and both channels are free
  assign wr_any = |wr_free_r;
  assign wr_pick = first_write_id(wr_free_r);
  assign o_ctx_wr_ready = running_r && wr_any && aw_in_ready && w_in_ready;
  assign wr_accept = o_ctx_wr_ready && i_ctx_wr_valid;

  txd_pipe_reg #(
      .WIDTH($bits(addr_req_t))
  ) u_aw_reg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (wr_accept),
      .o_in_ready (aw_in_ready),
      .i_in_data  ({axi_id_t'(wr_pick), i_ctx_wr.line}),
      .o_out_valid(o_m_axi_awvalid),
      .i_out_ready(i_m_axi_awready),
      .o_out_data (aw_out)
  );

  txd_pipe_reg #(
      .WIDTH($bits(wr_beat_t))
  ) u_w_reg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (wr_accept),
      .o_in_ready (w_in_ready),
      .i_in_data  ({i_ctx_wr.strb, i_ctx_wr.data}),
      .o_out_valid(o_m_axi_wvalid),
      .i_out_ready(i_m_axi_wready),
      .o_out_data (w_out)
  );

  assign o_m_axi_awid = aw_out.id;
  assign o_m_axi_awaddr = {aw_out.line, {LINE_OFFSET_W{1'b0}}};
  assign o_m_axi_awlen = '0;
  assign o_m_axi_awsize = SIZE_LINE;
  assign o_m_axi_awburst = BURST_INCR;
  assign o_m_axi_wdata = w_out.data;
  assign o_m_axi_wstrb = w_out.strb;
  assign o_m_axi_wlast = 1'b1;

  // Register write responses
  txd_pipe_reg #(
      .WIDTH($bits(wr_ack_t))
  ) u_b_reg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (running_r && i_m_axi_bvalid),
      .o_in_ready (b_in_ready),
      .i_in_data  ({i_m_axi_bid, i_m_axi_bresp}),
      .o_out_valid(b_head_valid),
      .i_out_ready(i_ctx_wr_resp_ready),
      .o_out_data (b_head)
  );

  assign o_m_axi_bready = running_r && b_in_ready;
  assign b_head_id = b_head.id[WR_ID_W-1:0];
  assign b_pop = b_head_valid && i_ctx_wr_resp_ready;

  // The tag of an outstanding write cannot change, so the response is stable
  assign o_ctx_wr_resp_valid = b_head_valid;
  assign o_ctx_wr_resp.tag = wr_tag_r[b_head_id];
  assign o_ctx_wr_resp.err = (b_head.resp != RESP_OKAY);

  // Allocate and release write IDs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_free_r <= '1;
      wr_busy_r <= '0;
    end else begin
      for (int i = 0; i < AXI_WRITES; i++) begin
        if (wr_accept && wr_pick == wr_id_t'(i)) begin
          wr_free_r[i] <= 1'b0;
        end else if (b_pop && b_head_id == wr_id_t'(i)) begin
          wr_free_r[i] <= 1'b1;
        end
      end
      wr_busy_r <= wr_busy_r + WR_CNT_W'(wr_accept) - WR_CNT_W'(b_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_accept) begin
      wr_tag_r[wr_pick] <= i_ctx_wr.tag;
    end
  end

`ifndef SYNTHESIS
  // AXI channels hold until taken
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid && $stable(
      {o_m_axi_arid, o_m_axi_araddr}
  ))
  else $error("txd_axi_master: AR changed before ARREADY");
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      {o_m_axi_awid, o_m_axi_awaddr}
  ))
  else $error("txd_axi_master: AW changed before AWREADY");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
      {o_m_axi_wdata, o_m_axi_wstrb}
  ))
  else $error("txd_axi_master: W changed before WREADY");

  // Keep the last read responses by hand, because Verilator 5.052 loads the
  // $stable history of every response from response 0
  mem_rd_resp_t past_resp[RD_REQS];
  always_ff @(posedge i_clk) begin
    past_resp <= resp_r;
  end

  // Requester responses hold until taken
  for (genvar k = 0; k < RD_REQS; k++) begin : g_resp_check
    a_rd_resp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        resp_valid_r[k] && !resp_ready[k] |=> resp_valid_r[k] && resp_r[k] === past_resp[k])
    else $error("txd_axi_master: read response %0d changed while stalled", k);
  end
  a_wr_resp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_wr_resp_valid && !i_ctx_wr_resp_ready |=> o_ctx_wr_resp_valid && $stable(
      o_ctx_wr_resp
  ))
  else $error("txd_axi_master: write response changed while stalled");

  // Closed in reset
  logic ports_closed;
  assign ports_closed = !o_m_axi_rready && !o_m_axi_bready && !o_m_axi_arvalid &&
      !o_m_axi_awvalid && !o_m_axi_wvalid && !o_ctx_wr_ready && !o_ctx_rd_ready &&
      (o_l2_rd_ready == '0);
  a_reset_closed :
  assert property (@(posedge i_clk) (!i_rst_n) [* 2] |-> ports_closed)
  else $error("txd_axi_master: port open in reset");

  // No read ID reused while outstanding
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> rd_free_r[alloc_id])
  else $error("txd_axi_master: read ID %0d reused while outstanding", alloc_id);
  a_rid_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_pop |-> !rd_free_r[r_head.id])
  else $error("txd_axi_master: read data for idle ID %0d", r_head.id);
  a_reserved_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_issue && alloc_id >= axi_id_t'(SHARED_TAGS) |-> rd_grant_idx == RD_REQ_W'(CTX_REQ))
  else $error("txd_axi_master: context tag given to a bank");
  a_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_axi_rvalid |-> i_m_axi_rlast)
  else $error("txd_axi_master: read burst longer than one beat");

  // Tag pool counts
  a_rd_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_busy_r == TAG_CNT_W'($countones(
      ~rd_free_r
  )) && rd_busy_r <= TAG_CNT_W'(AXI_READ_TAGS))
  else $error("txd_axi_master: read tag count %0d disagrees with pool", rd_busy_r);
  a_wr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_busy_r == WR_CNT_W'($countones(
      ~wr_free_r
  )) && wr_busy_r <= WR_CNT_W'(AXI_WRITES))
  else $error("txd_axi_master: write count %0d disagrees with pool", wr_busy_r);

  // No write ID reused while outstanding
  a_bid_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_pop |-> !wr_free_r[b_head_id] && b_head.id < axi_id_t'(AXI_WRITES))
  else $error("txd_axi_master: write response for idle ID %0d", b_head.id);
`endif

endmodule
