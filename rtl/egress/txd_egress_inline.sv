// Inline egress: match events and packet release

module txd_egress_inline
  import txd_pkg::*;
#(
    parameter int PB_RD_LATENCY = 3
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Ordered events and done tokens from the match unit
    input  logic                          i_in_valid,
    output logic                          o_in_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  match_out_t                    i_in,
    // verilator lint_on UNUSEDSIGNAL
    // Event stream
    output logic                          o_ev_axis_tvalid,
    input  logic                          i_ev_axis_tready,
    output logic        [    EVENT_W-1:0] o_ev_axis_tdata,
    output logic                          o_ev_axis_tlast,
    // Packets out
    output logic                          o_m_axis_tvalid,
    input  logic                          i_m_axis_tready,
    output logic        [   STREAM_W-1:0] o_m_axis_tdata,
    output logic        [     KEEP_W-1:0] o_m_axis_tkeep,
    output logic                          o_m_axis_tlast,
    output logic        [OUT_TUSER_W-1:0] o_m_axis_tuser,
    // Descriptor read from the ingress
    output logic                          o_desc_rd_valid,
    input  logic                          i_desc_rd_ready,
    output seg_id_t                       o_desc_rd,
    input  logic                          i_desc_rd_resp_valid,
    output logic                          o_desc_rd_resp_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  seg_desc_t                     i_desc_rd_resp,
    // verilator lint_on UNUSEDSIGNAL
    // Payload buffer row reads
    output logic                          o_rd_req_valid,
    input  logic                          i_rd_req_ready,
    output pb_rd_req_t                    o_rd_req,
    input  logic                          i_rd_resp_valid,
    input  pb_rd_resp_t                   i_rd_resp,
    // Frees back to the ingress
    output logic                          o_page_free_valid,
    input  logic                          i_page_free_ready,
    output page_t                         o_page_free,
    output logic                          o_seg_free_valid,
    input  logic                          i_seg_free_ready,
    output seg_id_t                       o_seg_free,
    // Version accounting
    output logic                          o_seg_released,
    output logic                          o_seg_released_slot,
    input  epoch_t                        i_slot_epoch        [NUM_VSLOTS],
    // Statistics
    output logic                          o_stat_out_held
);

  localparam int EVENT_DEPTH = 4;
  localparam int TOKEN_DEPTH = NUM_SEGS;
  localparam int LOOKUP_DEPTH = 4;
  localparam int JOB_DEPTH = 2;
  localparam int OUT_DEPTH = 8;
  localparam int FREE_DEPTH = 4;
  localparam int ROWS_W = OFFSET_W - LINE_OFFSET_W + 1;
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int EVENT_LEVEL_W = $clog2(EVENT_DEPTH + 1);

  typedef struct packed {
    seg_id_t     seg_id;
    flow_id_t    flow_id;
    logic        slot;
    logic        rescan;
    logic        err;
    logic [15:0] match_count;
  } token_t;

  typedef struct packed {
    out_tuser_t user;
    seg_id_t    seg_id;
    offset_t    len;
    page_t      first_page;
    page_t      second_page;
  } job_t;

  typedef struct packed {
    logic              valid;
    logic              empty;
    logic              first_row;
    logic              page_last;
    logic              last;
    page_t             page;
    logic [KEEP_W-1:0] keep;
    out_tuser_t        user;
    seg_id_t           seg_id;
  } beat_meta_t;

  typedef struct packed {
    logic [STREAM_W-1:0] data;
    logic [KEEP_W-1:0]   keep;
    logic                last;
    out_tuser_t          user;
    logic                page_last;
    logic                empty;
    page_t               page;
    seg_id_t             seg_id;
  } out_beat_t;

  // FIFO levels are left open where credits are not needed
  // verilator lint_off PINCONNECTEMPTY

  // Split of the input stream
  logic                           ready_r;
  event_t                         event_in;
  token_t                         token_in;
  logic                           event_in_ready;
  logic                           token_in_ready;
  logic                           event_valid;
  event_t                         event_out;
  logic       [EVENT_LEVEL_W-1:0] event_level;
  logic                           events_drained;

  // Descriptor lookup
  logic                           token_valid;
  token_t                         token_head;
  logic                           lookup_in_ready;
  logic                           lookup_valid;
  token_t                         lookup_head;
  logic                           job_in_ready;
  job_t                           job_in;
  logic                           job_valid;
  logic                           job_pop;
  job_t                           job_head;

  // Row issue
  logic                           act_valid_r;
  logic                           act_empty_r;
  out_tuser_t                     act_user_r;
  seg_id_t                        act_seg_r;
  logic       [       ROWS_W-1:0] act_rows_left_r;
  logic       [        ROW_W-1:0] act_row_r;
  page_t                          act_page_r;
  page_t                          act_second_r;
  logic                           act_on_first_r;
  logic       [       KEEP_W-1:0] act_last_keep_r;
  page_t                          link_r;
  page_t                          next_link;
  logic                           credit_ok;
  logic                           issue;
  logic                           issue_last;
  beat_meta_t                     issue_meta;
  beat_meta_t                     meta_r             [PB_RD_LATENCY];
  logic       [              2:0] inflight;
  logic       [       ROWS_W-1:0] job_rows;
  logic       [LINE_OFFSET_W-1:0] job_rem;
  logic       [       KEEP_W-1:0] job_last_keep;

  // Output
  out_beat_t                      out_in;
  logic                           out_in_ready;
  logic                           out_valid;
  out_beat_t                      out_head;
  logic       [  OUT_LEVEL_W-1:0] out_level;
  logic                           out_fire;
  logic                           page_free_in_ready;
  logic                           seg_free_in_ready;

  // Events and tokens take separate queues. A token waits until every
  // event ahead of it has left, so its packet never overtakes them.
  assign events_drained = (event_level == '0);
  assign o_in_ready = ready_r && (i_in.done ? (token_in_ready && events_drained) : event_in_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  always_comb begin
    event_in = '0;
    event_in.rule = i_in.rule;
    event_in.group = i_in.group;
    event_in.seg_offset = i_in.seg_offset;
    event_in.flow_id = i_in.flow_id;
    event_in.flow_offset = i_in.flow_offset;
    event_in.epoch = i_slot_epoch[i_in.slot];
    event_in.rescan = i_in.rescan;
    event_in.slot = i_in.slot;
  end

  always_comb begin
    token_in.seg_id = i_in.seg_id;
    token_in.flow_id = i_in.flow_id;
    token_in.slot = i_in.slot;
    token_in.rescan = i_in.rescan;
    token_in.err = i_in.err;
    token_in.match_count = i_in.match_count;
  end

  txd_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_in_valid && ready_r && !i_in.done),
      .o_in_ready (event_in_ready),
      .i_in_data  (event_in),
      .o_out_valid(event_valid),
      .i_out_ready(i_ev_axis_tready),
      .o_out_data (event_out),
      .o_level    (event_level)
  );

  assign o_ev_axis_tvalid = event_valid;
  assign o_ev_axis_tdata  = event_out;
  assign o_ev_axis_tlast  = 1'b1;

  // Hold a token for every descriptor, so a stalled packet output never
  // backs up into the event stream.
  txd_ingress_queue #(
      .WIDTH($bits(token_t)),
      .DEPTH(TOKEN_DEPTH),
      .INIT_FILL(1'b0)
  ) u_token_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_in_valid && ready_r && i_in.done && events_drained),
      .o_in_ready (token_in_ready),
      .i_in_data  (token_in),
      .o_out_valid(token_valid),
      .i_out_ready(o_desc_rd_valid && i_desc_rd_ready),
      .o_out_data (token_head),
      .o_init_done()
  );

  // Read the descriptor of each token, several in flight
  assign o_desc_rd_valid = token_valid && lookup_in_ready;
  assign o_desc_rd = token_head.seg_id;

  txd_fifo #(
      .WIDTH($bits(token_t)),
      .DEPTH(LOOKUP_DEPTH)
  ) u_lookup_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (o_desc_rd_valid && i_desc_rd_ready),
      .o_in_ready (lookup_in_ready),
      .i_in_data  (token_head),
      .o_out_valid(lookup_valid),
      .i_out_ready(i_desc_rd_resp_valid && o_desc_rd_resp_ready),
      .o_out_data (lookup_head),
      .o_level    ()
  );

  assign o_desc_rd_resp_ready = job_in_ready && lookup_valid;

  // Packet job from descriptor and token
  always_comb begin
    job_in = '0;
    job_in.user.flow_id = i_desc_rd_resp.flow_id;
    job_in.user.match_count = lookup_head.match_count;
    job_in.user.err = lookup_head.err;
    job_in.user.rescan = lookup_head.rescan;
    job_in.user.truncated = i_desc_rd_resp.truncated;
    job_in.user.malformed = i_desc_rd_resp.malformed;
    job_in.user.epoch = i_slot_epoch[lookup_head.slot];
    job_in.user.slot = lookup_head.slot;
    job_in.seg_id = i_desc_rd_resp.seg_id;
    job_in.len = i_desc_rd_resp.len;
    job_in.first_page = i_desc_rd_resp.first_page;
    job_in.second_page = i_desc_rd_resp.second_page;
  end

  txd_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_desc_rd_resp_valid && o_desc_rd_resp_ready),
      .o_in_ready (job_in_ready),
      .i_in_data  (job_in),
      .o_out_valid(job_valid),
      .i_out_ready(job_pop),
      .o_out_data (job_head),
      .o_level    ()
  );

  // Row count and keep of the last beat
  assign job_rows = ROWS_W'(job_head.len[OFFSET_W-1:LINE_OFFSET_W]) +
      ROWS_W'(job_head.len[LINE_OFFSET_W-1:0] != '0);
  assign job_rem = job_head.len[LINE_OFFSET_W-1:0];
  assign job_last_keep = (job_rem == '0) ? '1 : ((KEEP_W'(1) << job_rem) - 1'b1);

  // Issue rows while the output has room for every beat in flight
  always_comb begin
    inflight = '0;
    for (int i = 0; i < PB_RD_LATENCY; i++) begin
      inflight = inflight + 3'(meta_r[i].valid);
    end
  end
  assign credit_ok = (32'(out_level) + 32'(inflight)) < OUT_DEPTH;

  assign o_rd_req_valid = act_valid_r && !act_empty_r && credit_ok;
  assign o_rd_req.page = act_page_r;
  assign o_rd_req.row = act_row_r;
  assign issue = act_valid_r && credit_ok && (act_empty_r || i_rd_req_ready);
  assign issue_last = act_empty_r || (act_rows_left_r == ROWS_W'(1));
  assign job_pop = job_valid && (!act_valid_r || (issue && issue_last));

  always_comb begin
    issue_meta.valid = issue;
    issue_meta.empty = act_empty_r;
    issue_meta.first_row = (act_row_r == '0);
    issue_meta.page_last = (act_row_r == '1) || issue_last;
    issue_meta.last = issue_last;
    issue_meta.page = act_page_r;
    issue_meta.keep = act_empty_r ? '0 : (issue_last ? act_last_keep_r : '1);
    issue_meta.user = act_user_r;
    issue_meta.seg_id = act_seg_r;
  end

  // The link of a page arrives with its row 0, which can be in the same
  // cycle as the issue of its row 3, so it is bypassed around link_r.
  assign next_link = (i_rd_resp_valid && meta_r[PB_RD_LATENCY-1].first_row) ?
      i_rd_resp.link : link_r;

  // Packet walk: pages 0 and 1 from the descriptor, later pages by link
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_valid_r <= 1'b0;
      act_empty_r <= 1'b0;
      act_user_r <= '0;
      act_seg_r <= '0;
      act_rows_left_r <= '0;
      act_row_r <= '0;
      act_page_r <= '0;
      act_second_r <= '0;
      act_on_first_r <= 1'b0;
      act_last_keep_r <= '0;
    end else if (job_pop) begin
      act_valid_r <= 1'b1;
      act_empty_r <= (job_head.len == '0);
      act_user_r <= job_head.user;
      act_seg_r <= job_head.seg_id;
      act_rows_left_r <= job_rows;
      act_row_r <= '0;
      act_page_r <= job_head.first_page;
      act_second_r <= job_head.second_page;
      act_on_first_r <= 1'b1;
      act_last_keep_r <= job_last_keep;
    end else if (issue) begin
      act_valid_r <= !issue_last;
      act_rows_left_r <= act_rows_left_r - 1'b1;
      act_row_r <= act_row_r + 1'b1;
      if (act_row_r == '1) begin
        act_page_r <= act_on_first_r ? act_second_r : next_link;
        act_on_first_r <= 1'b0;
      end
    end
  end

  // Beat metadata alongside the payload read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < PB_RD_LATENCY; i++) begin
        meta_r[i] <= '0;
      end
      link_r <= '0;
    end else begin
      meta_r[0] <= issue_meta;
      for (int i = 1; i < PB_RD_LATENCY; i++) begin
        meta_r[i] <= meta_r[i-1];
      end
      if (i_rd_resp_valid && meta_r[PB_RD_LATENCY-1].first_row) begin
        link_r <= i_rd_resp.link;
      end
    end
  end

  // Output beats
  always_comb begin
    out_in.data = meta_r[PB_RD_LATENCY-1].empty ? '0 : i_rd_resp.data;
    out_in.keep = meta_r[PB_RD_LATENCY-1].keep;
    out_in.last = meta_r[PB_RD_LATENCY-1].last;
    out_in.user = meta_r[PB_RD_LATENCY-1].user;
    out_in.page_last = meta_r[PB_RD_LATENCY-1].page_last;
    out_in.empty = meta_r[PB_RD_LATENCY-1].empty;
    out_in.page = meta_r[PB_RD_LATENCY-1].page;
    out_in.seg_id = meta_r[PB_RD_LATENCY-1].seg_id;
  end

  txd_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (meta_r[PB_RD_LATENCY-1].valid),
      .o_in_ready (out_in_ready),
      .i_in_data  (out_in),
      .o_out_valid(out_valid),
      .i_out_ready(out_fire),
      .o_out_data (out_head),
      .o_level    (out_level)
  );

  // Hold a beat until its frees have room
  assign o_m_axis_tvalid = out_valid && page_free_in_ready && seg_free_in_ready;
  assign out_fire = o_m_axis_tvalid && i_m_axis_tready;
  assign o_m_axis_tdata = out_head.data;
  assign o_m_axis_tkeep = out_head.keep;
  assign o_m_axis_tlast = out_head.last;
  assign o_m_axis_tuser = out_head.user;

  txd_fifo #(
      .WIDTH(PAGE_W),
      .DEPTH(FREE_DEPTH)
  ) u_page_free_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (out_fire && out_head.page_last && !out_head.empty),
      .o_in_ready (page_free_in_ready),
      .i_in_data  (out_head.page),
      .o_out_valid(o_page_free_valid),
      .i_out_ready(i_page_free_ready),
      .o_out_data (o_page_free),
      .o_level    ()
  );

  txd_fifo #(
      .WIDTH(SEG_ID_W),
      .DEPTH(FREE_DEPTH)
  ) u_seg_free_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (out_fire && out_head.last),
      .o_in_ready (seg_free_in_ready),
      .i_in_data  (out_head.seg_id),
      .o_out_valid(o_seg_free_valid),
      .i_out_ready(i_seg_free_ready),
      .o_out_data (o_seg_free),
      .o_level    ()
  );

  // Release pulse for the version counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_seg_released <= 1'b0;
      o_seg_released_slot <= 1'b0;
    end else begin
      o_seg_released <= out_fire && out_head.last;
      o_seg_released_slot <= out_head.user.slot;
    end
  end

  // Count cycles in which the receiver holds either output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_out_held <= 1'b0;
    end else begin
      o_stat_out_held <= (o_m_axis_tvalid && !i_m_axis_tready) ||
          (o_ev_axis_tvalid && !i_ev_axis_tready);
    end
  end

  // verilator lint_on PINCONNECTEMPTY

`ifndef SYNTHESIS
  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ev_axis_tvalid && !i_ev_axis_tready |=> o_ev_axis_tvalid && $stable(
      o_ev_axis_tdata
  ))
  else $error("txd_egress_inline: event changed while stalled");
  a_pkt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid &&
      $stable(
      {o_m_axis_tdata, o_m_axis_tkeep, o_m_axis_tlast, o_m_axis_tuser}
  ))
  else $error("txd_egress_inline: packet beat changed while stalled");
  a_desc_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_rd_valid && !i_desc_rd_ready |=> o_desc_rd_valid && $stable(
      o_desc_rd
  ))
  else $error("txd_egress_inline: descriptor read changed while stalled");
  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("txd_egress_inline: row read changed while stalled");
  a_page_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_page_free_valid && !i_page_free_ready |=> o_page_free_valid && $stable(
      o_page_free
  ))
  else $error("txd_egress_inline: page free changed while stalled");
  a_seg_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_free_valid && !i_seg_free_ready |=> o_seg_free_valid && $stable(
      o_seg_free
  ))
  else $error("txd_egress_inline: descriptor free changed while stalled");
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_resp_valid == (meta_r[PB_RD_LATENCY-1].valid && !meta_r[PB_RD_LATENCY-1].empty))
  else $error("txd_egress_inline: row response out of step with its read");
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meta_r[PB_RD_LATENCY-1].valid |-> out_in_ready)
  else $error("txd_egress_inline: output FIFO overflow");
  a_desc_pairs_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_rd_resp_valid && o_desc_rd_resp_ready |->
      (i_desc_rd_resp.seg_id == lookup_head.seg_id) && (i_desc_rd_resp.flow_id == lookup_head.flow_id))
  else $error("txd_egress_inline: descriptor does not match its token");
  a_token_after_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid && o_in_ready && i_in.done |-> !event_valid)
  else $error("txd_egress_inline: token taken with events still queued");
  a_token_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid && ready_r && i_in.done && events_drained |-> token_in_ready)
  else $error("txd_egress_inline: more done tokens than descriptors");
  a_resp_has_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_rd_resp_valid |-> lookup_valid)
  else $error("txd_egress_inline: descriptor response without a token");
`endif

endmodule
