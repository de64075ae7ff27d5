// Payload player into the ingress stream

module txd_dma_play
  import txd_pkg::*;
  import txd_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs in ring order
    input  logic      i_job_valid,
    output logic      o_job_pop,
    input  play_job_t i_job,

    // Staged payload lines
    input  logic              i_line_valid,
    output logic              o_line_pop,
    input  logic [LINE_W-1:0] i_line_data,
    input  logic              i_line_err,

    // Stream into the core
    output logic                  o_s_axis_tvalid,
    input  logic                  i_s_axis_tready,
    output logic [  STREAM_W-1:0] o_s_axis_tdata,
    output logic [    KEEP_W-1:0] o_s_axis_tkeep,
    output logic                  o_s_axis_tlast,
    output logic [IN_TUSER_W-1:0] o_s_axis_tuser,
    output logic                  o_s_axis_noscan,

    // Segment IDs from the ingress, and the tags they index
    input  logic        i_seg_new_valid,
    input  seg_id_t     i_seg_new_id,
    output logic        o_tag_wr_valid,
    output seg_tag_wr_t o_tag_wr,

    output logic o_payload_err
);

  localparam int TAG_DEPTH = 8;
  localparam int BEAT_COUNT_W = LINE_COUNT_W;
  localparam int OUT_W = STREAM_W + KEEP_W + 1 + IN_TUSER_W + 1;

  typedef struct packed {
    logic [STREAM_W-1:0] data;
    logic [KEEP_W-1:0]   keep;
    logic                last;
    in_tuser_t           user;
    logic                noscan;
  } out_beat_t;

  logic                         primed_r;
  logic      [      LINE_W-1:0] held_r;
  logic      [BEAT_COUNT_W-1:0] beat_r;
  logic                         err_r;

  logic                         shifted;
  logic      [BEAT_COUNT_W-1:0] beats;
  logic                         need_prime;
  logic                         need_line;
  logic                         last;
  logic                         err_now;
  logic      [      LINE_W-1:0] next_line;
  // verilator lint_off UNUSEDSIGNAL
  logic      [    2*LINE_W-1:0] joined;
  // verilator lint_on UNUSEDSIGNAL
  logic      [      KEEP_W-1:0] last_keep;
  logic                         prime;
  logic                         fire;
  logic                         out_in_ready;
  out_beat_t                    out_in;
  out_beat_t                    out_head;
  logic                         tag_in_ready;
  seg_tag_t                     tag_in;
  logic                         tag_valid;
  seg_tag_t                     tag_head;

  // Beats of the segment, one for an empty one
  assign beats = (i_job.len == '0) ? BEAT_COUNT_W'(1) :
      BEAT_COUNT_W'(i_job.len[OFFSET_W-1:LINE_OFFSET_W]) +
      BEAT_COUNT_W'(i_job.len[LINE_OFFSET_W-1:0] != '0);

  // An unaligned payload first loads its opening line
  assign shifted = (i_job.start != '0);
  assign need_prime = (i_job.lines != '0) && shifted && !primed_r;
  assign need_line = (i_job.lines != '0) && (!shifted || (32'(beat_r) + 1 < 32'(i_job.lines)));
  assign last = (beat_r == beats - 1'b1);
  assign err_now = err_r || (need_line && i_line_err);

  assign prime = i_job_valid && need_prime && i_line_valid;
  assign fire = i_job_valid && !need_prime && (!need_line || i_line_valid) && out_in_ready &&
      (!last || tag_in_ready);

  // Realign to the payload start
  assign next_line = need_line ? i_line_data : '0;
  assign joined = {next_line, held_r} >> {i_job.start, 3'b000};
  assign last_keep = (i_job.len[LINE_OFFSET_W-1:0] == '0) ? {KEEP_W{i_job.len != '0}} :
      ((KEEP_W'(1) << i_job.len[LINE_OFFSET_W-1:0]) - 1'b1);

  always_comb begin
    out_in.data = '0;
    if (i_job.lines != '0) out_in.data = shifted ? joined[LINE_W-1:0] : next_line;
    out_in.keep   = last ? last_keep : '1;
    out_in.last   = last;
    out_in.user   = i_job.user;
    out_in.noscan = last && (i_job.len_err || err_now);
  end

  assign o_line_pop = prime || (fire && need_line);
  assign o_job_pop = fire && last;
  assign o_payload_err = fire && last && err_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= 1'b0;
      beat_r <= '0;
      err_r <= 1'b0;
    end else if (prime) begin
      primed_r <= 1'b1;
      err_r <= i_line_err;
    end else if (fire) begin
      if (last) begin
        primed_r <= 1'b0;
        beat_r <= '0;
        err_r <= 1'b0;
      end else begin
        beat_r <= beat_r + 1'b1;
        err_r  <= err_now;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_line_pop) begin
      held_r <= i_line_data;
    end
  end

  // Output register toward the ingress
  txd_pipe_reg #(
      .WIDTH(OUT_W)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (fire),
      .o_in_ready (out_in_ready),
      .i_in_data  (out_in),
      .o_out_valid(o_s_axis_tvalid),
      .i_out_ready(i_s_axis_tready),
      .o_out_data (out_head)
  );

  // The output register is not reset, so the sideband is held at zero
  // between beats to keep unknown values out of the ingress byte count.
  assign o_s_axis_tdata  = out_head.data;
  assign o_s_axis_tkeep  = o_s_axis_tvalid ? out_head.keep : '0;
  assign o_s_axis_tlast  = o_s_axis_tvalid && out_head.last;
  assign o_s_axis_tuser  = o_s_axis_tvalid ? out_head.user : '0;
  assign o_s_axis_noscan = o_s_axis_tvalid && out_head.noscan;

  // Tags wait for the segment ID the ingress gives them
  assign tag_in.cookie   = i_job.cookie;
  assign tag_in.len_err  = i_job.len_err;
  assign tag_in.dma_err  = err_now && !i_job.len_err;

  // verilator lint_off PINCONNECTEMPTY
  txd_fifo #(
      .WIDTH($bits(seg_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (fire && last),
      .o_in_ready (tag_in_ready),
      .i_in_data  (tag_in),
      .o_out_valid(tag_valid),
      .i_out_ready(i_seg_new_valid),
      .o_out_data (tag_head),
      .o_level    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_tag_wr_valid = i_seg_new_valid;
  assign o_tag_wr.seg_id = i_seg_new_id;
  assign o_tag_wr.tag = tag_head;

`ifndef SYNTHESIS
  a_seg_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_new_valid |-> tag_valid)
  else $error("txd_dma_play: segment from the ingress without a tag");
  a_line_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_line_pop |-> i_line_valid)
  else $error("txd_dma_play: staging popped while empty");
  a_job_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_pop |-> i_job_valid)
  else $error("txd_dma_play: job popped while empty");
  a_lines_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && last && (i_job.lines != '0) |->
      (32'(beat_r) + 32'(shifted) + 32'(need_line) == 32'(i_job.lines)))
  else $error("txd_dma_play: segment ended with lines left over");
  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axis_tvalid && !i_s_axis_tready |=> o_s_axis_tvalid && $stable(
      {o_s_axis_tdata, o_s_axis_tkeep, o_s_axis_tlast, o_s_axis_tuser, o_s_axis_noscan}
  ))
  else $error("txd_dma_play: stream beat changed while stalled");
`endif

endmodule
