// Lookaside DMA: descriptor fetch, payload reads and the ingress stream

module txd_dma
  import txd_pkg::*;
  import txd_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,

    // Ring setup and state
    input  ring_cfg_t       i_cfg,
    input  logic            i_sq_reset,
    input  logic            i_stop_clear,
    output ring_idx_t       o_sq_head,
    output logic            o_sq_stopped,
    output logic            o_fetch_busy,
    output logic      [1:0] o_desc_taken,
    output logic            o_desc_err,
    output logic            o_payload_err,
    output logic            o_len_err,

    // DMA master, read channels
    output logic [DMA_ID_W-1:0] o_m_dma_arid,
    output logic [  ADDR_W-1:0] o_m_dma_araddr,
    output logic [         7:0] o_m_dma_arlen,
    output logic [         2:0] o_m_dma_arsize,
    output logic [         1:0] o_m_dma_arburst,
    output logic                o_m_dma_arvalid,
    input  logic                i_m_dma_arready,
    input  logic [DMA_ID_W-1:0] i_m_dma_rid,
    input  logic [  LINE_W-1:0] i_m_dma_rdata,
    input  logic [         1:0] i_m_dma_rresp,
    input  logic                i_m_dma_rlast,
    input  logic                i_m_dma_rvalid,
    output logic                o_m_dma_rready,

    // Stream into the core
    output logic                  o_s_axis_tvalid,
    input  logic                  i_s_axis_tready,
    output logic [  STREAM_W-1:0] o_s_axis_tdata,
    output logic [    KEEP_W-1:0] o_s_axis_tkeep,
    output logic                  o_s_axis_tlast,
    output logic [IN_TUSER_W-1:0] o_s_axis_tuser,
    output logic                  o_s_axis_noscan,

    // Segment IDs and their tags
    input  logic        i_seg_new_valid,
    input  seg_id_t     i_seg_new_id,
    output logic        o_tag_wr_valid,
    output seg_tag_wr_t o_tag_wr
);

  localparam int JOB_DEPTH = PAYLOAD_BURSTS;

  typedef struct packed {
    logic [DMA_ID_W-1:0] id;
    addr_t               addr;
    logic [BURST_W-1:0]  beats;
  } ar_t;

  typedef struct packed {
    logic              err;
    logic [LINE_W-1:0] data;
  } stage_t;

  logic                    rready_r;

  logic                    fetch_ar_valid;
  logic                    fetch_ar_ready;
  addr_t                   fetch_ar_addr;
  logic      [BURST_W-1:0] fetch_ar_beats;
  logic                    read_ar_valid;
  logic                    read_ar_ready;
  addr_t                   read_ar_addr;
  logic      [BURST_W-1:0] read_ar_beats;
  logic                    ar_in_valid;
  logic                    ar_in_ready;
  ar_t                     ar_in;
  ar_t                     ar_out;

  logic                    r_fire;
  logic                    r_err;
  logic                    r_desc;
  logic                    r_payload;

  logic                    desc_valid;
  logic                    desc_ready;
  sq_entry_t               desc;

  logic                    job_in_valid;
  logic                    job_in_ready;
  play_job_t               job_in;
  logic                    job_valid;
  logic                    job_pop;
  play_job_t               job_head;

  logic                    stage_in_ready;
  stage_t                  stage_in;
  logic                    stage_valid;
  logic                    stage_pop;
  stage_t                  stage_head;

  // Responses are taken once the input is open
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
    end else begin
      rready_r <= i_open;
    end
  end

  assign o_m_dma_rready = rready_r;
  assign r_fire = i_m_dma_rvalid && rready_r;
  assign r_err = (i_m_dma_rresp != AXI_RESP_OKAY);
  assign r_desc = r_fire && (i_m_dma_rid == DMA_ID_DESC);
  assign r_payload = r_fire && (i_m_dma_rid == DMA_ID_PAYLOAD);

  // Descriptor fetch
  txd_dma_fetch u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_open      (i_open && rready_r),
      .i_cfg       (i_cfg),
      .i_sq_reset  (i_sq_reset),
      .i_stop_clear(i_stop_clear),
      .o_sq_head   (o_sq_head),
      .o_sq_stopped(o_sq_stopped),
      .o_busy      (o_fetch_busy),
      .o_desc_err  (o_desc_err),
      .o_ar_valid  (fetch_ar_valid),
      .i_ar_ready  (fetch_ar_ready),
      .o_ar_addr   (fetch_ar_addr),
      .o_ar_beats  (fetch_ar_beats),
      .i_r_valid   (r_desc),
      .i_r_data    (i_m_dma_rdata),
      .i_r_err     (r_err),
      .i_r_last    (i_m_dma_rlast),
      .o_desc_valid(desc_valid),
      .i_desc_ready(desc_ready),
      .o_desc      (desc),
      .o_desc_taken(o_desc_taken)
  );

  // Payload read issue
  txd_dma_read u_read (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc_valid(desc_valid),
      .o_desc_ready(desc_ready),
      .i_desc      (desc),
      .o_job_valid (job_in_valid),
      .i_job_ready (job_in_ready),
      .o_job       (job_in),
      .o_ar_valid  (read_ar_valid),
      .i_ar_ready  (read_ar_ready),
      .o_ar_addr   (read_ar_addr),
      .o_ar_beats  (read_ar_beats),
      .i_r_last    (r_payload && i_m_dma_rlast),
      .i_stage_pop (stage_pop),
      .o_len_err   (o_len_err)
  );

  // Read address channel, descriptors first
  assign ar_in_valid = fetch_ar_valid || read_ar_valid;
  assign fetch_ar_ready = ar_in_ready;
  assign read_ar_ready = ar_in_ready && !fetch_ar_valid;

  always_comb begin
    if (fetch_ar_valid) begin
      ar_in.id = DMA_ID_DESC;
      ar_in.addr = fetch_ar_addr;
      ar_in.beats = fetch_ar_beats;
    end else begin
      ar_in.id = DMA_ID_PAYLOAD;
      ar_in.addr = read_ar_addr;
      ar_in.beats = read_ar_beats;
    end
  end

  txd_pipe_reg #(
      .WIDTH($bits(ar_t))
  ) u_ar (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (ar_in_valid),
      .o_in_ready (ar_in_ready),
      .i_in_data  (ar_in),
      .o_out_valid(o_m_dma_arvalid),
      .i_out_ready(i_m_dma_arready),
      .o_out_data (ar_out)
  );

  assign o_m_dma_arid = ar_out.id;
  assign o_m_dma_araddr = ar_out.addr;
  assign o_m_dma_arlen = 8'(ar_out.beats) - 8'd1;
  assign o_m_dma_arsize = AXI_SIZE_LINE;
  assign o_m_dma_arburst = AXI_BURST_INCR;

  // Jobs and staged lines, both in issue order
  // verilator lint_off PINCONNECTEMPTY
  txd_ingress_queue #(
      .WIDTH($bits(play_job_t)),
      .DEPTH(JOB_DEPTH),
      .INIT_FILL(1'b0)
  ) u_jobs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (job_in_valid),
      .o_in_ready (job_in_ready),
      .i_in_data  (job_in),
      .o_out_valid(job_valid),
      .i_out_ready(job_pop),
      .o_out_data (job_head),
      .o_init_done()
  );

  assign stage_in.err  = r_err;
  assign stage_in.data = i_m_dma_rdata;

  txd_ingress_queue #(
      .WIDTH($bits(stage_t)),
      .DEPTH(STAGE_BEATS),
      .INIT_FILL(1'b0)
  ) u_stage (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (r_payload),
      .o_in_ready (stage_in_ready),
      .i_in_data  (stage_in),
      .o_out_valid(stage_valid),
      .i_out_ready(stage_pop),
      .o_out_data (stage_head),
      .o_init_done()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Player
  txd_dma_play u_play (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (job_valid),
      .o_job_pop      (job_pop),
      .i_job          (job_head),
      .i_line_valid   (stage_valid),
      .o_line_pop     (stage_pop),
      .i_line_data    (stage_head.data),
      .i_line_err     (stage_head.err),
      .o_s_axis_tvalid(o_s_axis_tvalid),
      .i_s_axis_tready(i_s_axis_tready),
      .o_s_axis_tdata (o_s_axis_tdata),
      .o_s_axis_tkeep (o_s_axis_tkeep),
      .o_s_axis_tlast (o_s_axis_tlast),
      .o_s_axis_tuser (o_s_axis_tuser),
      .o_s_axis_noscan(o_s_axis_noscan),
      .i_seg_new_valid(i_seg_new_valid),
      .i_seg_new_id   (i_seg_new_id),
      .o_tag_wr_valid (o_tag_wr_valid),
      .o_tag_wr       (o_tag_wr),
      .o_payload_err  (o_payload_err)
  );

`ifndef SYNTHESIS
  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_payload |-> stage_in_ready)
  else $error("txd_dma: payload beat without staging room");
  a_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> r_desc || r_payload)
  else $error("txd_dma: read response with an unknown ID");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_dma_arvalid && !i_m_dma_arready |=> o_m_dma_arvalid && $stable(
      {o_m_dma_arid, o_m_dma_araddr, o_m_dma_arlen}
  ))
  else $error("txd_dma: read address changed while stalled");
  a_no_read_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_dma_arvalid && !o_m_dma_rready)
  else $error("txd_dma: read channel active after reset");
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_dma_arvalid |-> (o_m_dma_arlen < 8'(BURST_BEATS)))
  else $error("txd_dma: read burst longer than a block");
`endif

endmodule
