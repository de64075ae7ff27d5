// Payload read issue

module txd_dma_read
  import txd_pkg::*;
  import txd_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Descriptors from the fetch
    input  logic      i_desc_valid,
    output logic      o_desc_ready,
    input  sq_entry_t i_desc,

    // Jobs to the player, in ring order
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output play_job_t o_job,

    // Payload read requests
    output logic                o_ar_valid,
    input  logic                i_ar_ready,
    output addr_t               o_ar_addr,
    output logic  [BURST_W-1:0] o_ar_beats,

    // Staging room and returning bursts
    input logic i_r_last,
    input logic i_stage_pop,

    output logic o_len_err
);

  localparam int STAGE_W = $clog2(STAGE_BEATS + 1);
  localparam int BURSTS_W = $clog2(PAYLOAD_BURSTS + 1);
  localparam int SPAN_W = OFFSET_W + 1;

  logic                    active_r;
  logic [ LINE_ADDR_W-1:0] line_r;
  logic [LINE_COUNT_W-1:0] left_r;
  logic [     STAGE_W-1:0] reserved_r;
  logic [    BURSTS_W-1:0] bursts_r;

  logic                    len_err;
  logic                    empty;
  // verilator lint_off UNUSEDSIGNAL
  logic [      SPAN_W-1:0] span;
  // verilator lint_on UNUSEDSIGNAL
  logic [LINE_COUNT_W-1:0] lines;
  logic [     BURST_W-1:0] beats;
  logic                    last_burst;
  logic                    issue;
  logic                    take;

  // Lines covered by the payload
  assign len_err = (i_desc.len[DESC_LEN_W-1:OFFSET_W] != '0);
  assign empty = len_err || (i_desc.len == '0);
  assign span = SPAN_W'(i_desc.addr[LINE_OFFSET_W-1:0]) + SPAN_W'(i_desc.len[OFFSET_W-1:0]) - 1'b1;
  assign lines = empty ? '0 : LINE_COUNT_W'(span[SPAN_W-1:LINE_OFFSET_W]) + 1'b1;

  // Burst to the end of the 256-byte block or of the payload
  always_comb begin
    beats = BURST_W'(BURST_BEATS) - BURST_W'(line_r[BLOCK_LINES_W-1:0]);
    if (32'(left_r) < 32'(beats)) beats = BURST_W'(left_r);
  end

  assign last_burst = (32'(left_r) == 32'(beats));
  assign o_ar_valid = active_r && (bursts_r < BURSTS_W'(PAYLOAD_BURSTS)) &&
      (32'(reserved_r) + 32'(beats) <= STAGE_BEATS);
  assign o_ar_addr = {line_r, LINE_OFFSET_W'(0)};
  assign o_ar_beats = beats;
  assign issue = o_ar_valid && i_ar_ready;

  // Take the next descriptor once the last burst of this one goes out
  assign o_desc_ready = i_job_ready && (!active_r || (issue && last_burst));
  assign take = i_desc_valid && o_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      line_r   <= '0;
      left_r   <= '0;
    end else if (take) begin
      active_r <= !empty;
      line_r   <= i_desc.addr[ADDR_W-1:LINE_OFFSET_W];
      left_r   <= lines;
    end else if (issue) begin
      active_r <= !last_burst;
      line_r   <= line_r + LINE_ADDR_W'(beats);
      left_r   <= left_r - LINE_COUNT_W'(beats);
    end
  end

  // Job for the player
  assign o_job_valid = take;
  always_comb begin
    o_job.cookie = i_desc.cookie;
    o_job.user.flow_end = i_desc.flow_end;
    o_job.user.flow_start = i_desc.flow_start;
    o_job.user.svc = i_desc.svc;
    o_job.user.flow_id = i_desc.flow_id;
    o_job.len_err = len_err;
    o_job.len = len_err ? '0 : i_desc.len[OFFSET_W-1:0];
    o_job.start = i_desc.addr[LINE_OFFSET_W-1:0];
    o_job.lines = lines;
  end

  assign o_len_err = take && len_err;

  // Staging room and bursts in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      bursts_r   <= '0;
    end else begin
      reserved_r <= reserved_r + (issue ? STAGE_W'(beats) : '0) - STAGE_W'(i_stage_pop);
      bursts_r   <= bursts_r + BURSTS_W'(issue) - BURSTS_W'(i_r_last);
    end
  end

`ifndef SYNTHESIS
  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reserved_r) <= STAGE_BEATS)
  else $error("txd_dma_read: staging reserved past its depth");
  a_pop_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stage_pop |-> (reserved_r != '0))
  else $error("txd_dma_read: staging pop without a reservation");
  a_burst_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (beats != '0) && (32'(line_r[BLOCK_LINES_W-1:0]) + 32'(beats) <= BURST_BEATS))
  else $error("txd_dma_read: burst crosses a 256-byte block");
  a_burst_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_last |-> (bursts_r != '0))
  else $error("txd_dma_read: payload burst returned with none outstanding");
  a_job_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> i_job_ready)
  else $error("txd_dma_read: job pushed without room");
`endif

endmodule
