// Lookaside egress: completion records and segment release

module txd_egress_lookaside
  import txd_pkg::*;
  import txd_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,

    // Ordered events and done tokens from the match unit
    input  logic       i_in_valid,
    output logic       o_in_ready,
    input  match_out_t i_in,

    // Segment tags from the DMA
    input logic        i_tag_wr_valid,
    input seg_tag_wr_t i_tag_wr,

    // Completion ring
    // verilator lint_off UNUSEDSIGNAL
    input  ring_cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      i_cq_reset,
    output ring_idx_t o_cq_tail,
    output logic      o_cq_phase,
    output logic      o_cq_full,

    // DMA master, write channels
    output logic [  DMA_ID_W-1:0] o_m_dma_awid,
    output logic [    ADDR_W-1:0] o_m_dma_awaddr,
    output logic [           7:0] o_m_dma_awlen,
    output logic [           2:0] o_m_dma_awsize,
    output logic [           1:0] o_m_dma_awburst,
    output logic                  o_m_dma_awvalid,
    input  logic                  i_m_dma_awready,
    output logic [    LINE_W-1:0] o_m_dma_wdata,
    output logic [LINE_BYTES-1:0] o_m_dma_wstrb,
    output logic                  o_m_dma_wlast,
    output logic                  o_m_dma_wvalid,
    input  logic                  i_m_dma_wready,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  DMA_ID_W-1:0] i_m_dma_bid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [           1:0] i_m_dma_bresp,
    input  logic                  i_m_dma_bvalid,
    output logic                  o_m_dma_bready,

    // Record write results
    output logic o_record_done,
    output logic o_record_err,
    output logic o_seg_done,
    output logic o_stat_out_held,

    // Segment releases, once the segment record is written
    output logic    o_seg_free_valid,
    input  logic    i_seg_free_ready,
    output seg_id_t o_seg_free,

    // Version accounting
    output logic   o_seg_released,
    output logic   o_seg_released_slot,
    input  epoch_t i_slot_epoch       [NUM_VSLOTS]
);

  localparam int REC_DEPTH = 8;
  localparam int REC_LEVEL_W = $clog2(REC_DEPTH + 1);
  localparam int FREE_DEPTH = 8;
  localparam int FREE_LEVEL_W = $clog2(FREE_DEPTH + 1);
  localparam int WRITES_W = $clog2(RECORD_WRITES + 1);

  typedef struct packed {
    record_t rec;
    logic    segment;
    seg_id_t seg_id;
    logic    slot;
  } rec_item_t;

  // Intake and tag lookup
  logic                          ready_r;
  logic                          take;
  logic                          stage_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  match_out_t                    stage_r;
  // verilator lint_on UNUSEDSIGNAL
  seg_tag_t                      tag_rdata;
  logic                          rec_in_ready;
  rec_item_t                     rec_in;
  logic                          rec_valid;
  logic                          rec_pop;
  rec_item_t                     rec_head;
  logic       [ REC_LEVEL_W-1:0] rec_level;
  seg_body_t                     seg_body;
  event_t                        event_body;

  // Ring writer
  ring_idx_t                     tail_r;
  logic                          phase_r;
  ring_idx_t                     cq_mask;
  ring_idx_t                     tail_next;
  logic                          room;
  logic       [    WRITES_W-1:0] writes_r;
  logic                          aw_valid_r;
  logic       [ LINE_ADDR_W-1:0] aw_line_r;
  logic                          w_valid_r;
  line_t                         w_data_r;
  logic       [  LINE_BYTES-1:0] w_strb_r;
  logic                          w_segment_r;
  seg_id_t                       w_seg_id_r;
  logic                          w_slot_r;
  record_t                       rec_out;
  logic                          seg_credit;
  logic                          issue;
  logic                          w_fire;
  logic                          b_fire;
  logic                          b_fifo_ready;
  logic                          b_segment;
  logic                          bready_r;

  // Release
  logic                          free_in_ready;
  logic       [FREE_LEVEL_W-1:0] free_level;

  // Take one item a cycle while the record FIFO has room for it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_in_ready = ready_r && (32'(rec_level) + 32'(stage_valid_r) < REC_DEPTH);
  assign take = i_in_valid && o_in_ready;

  txd_ram_1r1w #(
      .WIDTH($bits(seg_tag_t)),
      .DEPTH(NUM_SEGS)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_we   (i_tag_wr_valid),
      .i_waddr(i_tag_wr.seg_id),
      .i_wdata(i_tag_wr.tag),
      .i_re   (take),
      .i_raddr(i_in.seg_id),
      .o_rdata(tag_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      stage_r <= i_in;
    end
  end

  // Build the record
  always_comb begin
    event_body = '0;
    event_body.rule = stage_r.rule;
    event_body.group = stage_r.group;
    event_body.seg_offset = stage_r.seg_offset;
    event_body.flow_id = stage_r.flow_id;
    event_body.flow_offset = stage_r.flow_offset;
    event_body.epoch = i_slot_epoch[stage_r.slot];
    event_body.rescan = stage_r.rescan;
    event_body.slot = stage_r.slot;

    seg_body = '0;
    seg_body.flow_id = stage_r.flow_id;
    seg_body.match_count = stage_r.match_count;
    seg_body.err = stage_r.err;
    seg_body.rescan = stage_r.rescan;
    seg_body.len_err = tag_rdata.len_err;
    seg_body.dma_err = tag_rdata.dma_err;
    seg_body.epoch = i_slot_epoch[stage_r.slot];
    seg_body.slot = stage_r.slot;

    rec_in = '0;
    rec_in.rec.body = stage_r.done ? seg_body : event_body;
    rec_in.rec.cookie = tag_rdata.cookie;
    rec_in.rec.segment = stage_r.done;
    rec_in.segment = stage_r.done;
    rec_in.seg_id = stage_r.seg_id;
    rec_in.slot = stage_r.slot;
  end

  txd_fifo #(
      .WIDTH($bits(rec_item_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (stage_valid_r),
      .o_in_ready (rec_in_ready),
      .i_in_data  (rec_in),
      .o_out_valid(rec_valid),
      .i_out_ready(rec_pop),
      .o_out_data (rec_head),
      .o_level    (rec_level)
  );

  // Ring room: one entry always stays empty
  assign cq_mask = ring_mask(i_cfg.cq_size);
  assign tail_next = (tail_r + 1'b1) & cq_mask;
  assign room = (tail_next != i_cfg.cq_head);
  assign o_cq_full = rec_valid && !room;

  // A segment record needs room to queue its release
  assign seg_credit = !rec_head.segment ||
      (32'(free_level) + 32'(w_valid_r && w_segment_r) < FREE_DEPTH);

  assign issue = rec_valid && room && seg_credit && b_fifo_ready &&
      (writes_r < WRITES_W'(RECORD_WRITES)) && (!aw_valid_r || i_m_dma_awready) &&
      (!w_valid_r || i_m_dma_wready);
  assign rec_pop = issue;

  always_comb begin
    rec_out = rec_head.rec;
    rec_out.phase = phase_r;
  end

  // Tail and phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r  <= '0;
      phase_r <= 1'b1;
    end else if (i_cq_reset) begin
      tail_r  <= '0;
      phase_r <= 1'b1;
    end else if (issue) begin
      tail_r <= tail_next;
      if (tail_next == '0) phase_r <= !phase_r;
    end
  end

  assign o_cq_tail  = tail_r;
  assign o_cq_phase = phase_r;

  // Address and data registers of the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else begin
      if (issue) begin
        aw_valid_r <= 1'b1;
      end else if (i_m_dma_awready) begin
        aw_valid_r <= 1'b0;
      end
      if (issue) begin
        w_valid_r <= 1'b1;
      end else if (i_m_dma_wready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_line_r <= i_cfg.cq_base + LINE_ADDR_W'(tail_r[RING_IDX_W-1:1]);
      w_data_r <= tail_r[0] ? {rec_out, RECORD_W'(0)} : {RECORD_W'(0), rec_out};
      w_strb_r <= tail_r[0] ? {{RECORD_BYTES{1'b1}}, RECORD_BYTES'(0)} :
          {RECORD_BYTES'(0), {RECORD_BYTES{1'b1}}};
      w_segment_r <= rec_head.segment;
      w_seg_id_r <= rec_head.seg_id;
      w_slot_r <= rec_head.slot;
    end
  end

  assign o_m_dma_awid = DMA_ID_RECORD;
  assign o_m_dma_awaddr = {aw_line_r, LINE_OFFSET_W'(0)};
  assign o_m_dma_awlen = 8'd0;
  assign o_m_dma_awsize = AXI_SIZE_LINE;
  assign o_m_dma_awburst = AXI_BURST_INCR;
  assign o_m_dma_awvalid = aw_valid_r;
  assign o_m_dma_wdata = w_data_r;
  assign o_m_dma_wstrb = w_strb_r;
  assign o_m_dma_wlast = 1'b1;
  assign o_m_dma_wvalid = w_valid_r;
  assign w_fire = w_valid_r && i_m_dma_wready;

  // Responses return in order on the one write ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
    end else begin
      bready_r <= i_open;
    end
  end

  assign o_m_dma_bready = bready_r;
  assign b_fire = i_m_dma_bvalid && bready_r;

  // verilator lint_off PINCONNECTEMPTY
  txd_fifo #(
      .WIDTH(1),
      .DEPTH(RECORD_WRITES)
  ) u_b_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (issue),
      .o_in_ready (b_fifo_ready),
      .i_in_data  (rec_head.segment),
      .o_out_valid(),
      .i_out_ready(b_fire),
      .o_out_data (b_segment),
      .o_level    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_r <= '0;
    end else begin
      writes_r <= writes_r + WRITES_W'(issue) - WRITES_W'(b_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_record_done <= 1'b0;
      o_record_err <= 1'b0;
      o_seg_done <= 1'b0;
    end else begin
      o_record_done <= b_fire;
      o_record_err <= b_fire && (i_m_dma_bresp != AXI_RESP_OKAY);
      o_seg_done <= b_fire && b_segment;
    end
  end

  // Count cycles in which a record waits for the ring or the write channels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_out_held <= 1'b0;
    end else begin
      o_stat_out_held <= (rec_valid && !room) || (aw_valid_r && !i_m_dma_awready) ||
          (w_valid_r && !i_m_dma_wready);
    end
  end

  // Release once the segment record is on the W channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_seg_released <= 1'b0;
      o_seg_released_slot <= 1'b0;
    end else begin
      o_seg_released <= w_fire && w_segment_r;
      o_seg_released_slot <= w_slot_r;
    end
  end

  // Pages are freed as the threads pass them, so only the descriptor is
  // released here
  txd_fifo #(
      .WIDTH(SEG_ID_W),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (w_fire && w_segment_r),
      .o_in_ready (free_in_ready),
      .i_in_data  (w_seg_id_r),
      .o_out_valid(o_seg_free_valid),
      .i_out_ready(i_seg_free_ready),
      .o_out_data (o_seg_free),
      .o_level    (free_level)
  );

`ifndef SYNTHESIS
  logic [NUM_SEGS-1:0] tag_live_r;

  // Shadow map of segments whose tag is written and not yet freed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_live_r <= '0;
    end else begin
      if (o_seg_free_valid && i_seg_free_ready) tag_live_r[o_seg_free] <= 1'b0;
      if (i_tag_wr_valid) tag_live_r[i_tag_wr.seg_id] <= 1'b1;
    end
  end

  a_tag_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> tag_live_r[i_in.seg_id])
  else $error("txd_egress_lookaside: record for a segment without a tag");
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r |-> rec_in_ready)
  else $error("txd_egress_lookaside: record FIFO overflow");
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire && w_segment_r |-> free_in_ready)
  else $error("txd_egress_lookaside: release FIFO overflow");
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> (writes_r != '0))
  else $error("txd_egress_lookaside: write response with no write outstanding");
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> (i_m_dma_bid == DMA_ID_RECORD))
  else $error("txd_egress_lookaside: write response with a foreign ID");
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_dma_awvalid && !i_m_dma_awready |=> o_m_dma_awvalid && $stable(
      o_m_dma_awaddr
  ))
  else $error("txd_egress_lookaside: write address changed while stalled");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_dma_wvalid && !i_m_dma_wready |=> o_m_dma_wvalid && $stable(
      {o_m_dma_wdata, o_m_dma_wstrb}
  ))
  else $error("txd_egress_lookaside: write data changed while stalled");
  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_free_valid && !i_seg_free_ready |=> o_seg_free_valid && $stable(
      o_seg_free
  ))
  else $error("txd_egress_lookaside: release changed while stalled");
  a_ring_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (tail_next != i_cfg.cq_head))
  else $error("txd_egress_lookaside: record written into a full ring");
  a_no_write_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_dma_awvalid && !o_m_dma_wvalid &&
      !o_m_dma_bready)
  else $error("txd_egress_lookaside: write channel active after reset");
`endif

endmodule
