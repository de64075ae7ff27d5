// Submission ring descriptor fetch

module txd_dma_fetch
  import txd_pkg::*;
  import txd_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,

    // Ring setup and state
    // verilator lint_off UNUSEDSIGNAL
    input  ring_cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      i_sq_reset,
    input  logic      i_stop_clear,
    output ring_idx_t o_sq_head,
    output logic      o_sq_stopped,
    output logic      o_busy,
    output logic      o_desc_err,

    // Descriptor read requests
    output logic                o_ar_valid,
    input  logic                i_ar_ready,
    output addr_t               o_ar_addr,
    output logic  [BURST_W-1:0] o_ar_beats,

    // Descriptor read beats, always taken
    input logic              i_r_valid,
    input logic [LINE_W-1:0] i_r_data,
    input logic              i_r_err,
    input logic              i_r_last,

    // Descriptors out, one at a time
    output logic            o_desc_valid,
    input  logic            i_desc_ready,
    output sq_entry_t       o_desc,
    output logic      [1:0] o_desc_taken
);

  localparam int QUEUE_BEATS = 32;
  localparam int QUEUE_LEVEL_W = $clog2(QUEUE_BEATS + 1);
  localparam int BURSTS_W = $clog2(DESC_BURSTS + 1);
  localparam int DESCS_W = 4;
  localparam int BEAT_DESCS = LINE_BYTES / DESC_BYTES;
  localparam int DESC_SLOT_W = 3;

  // One fetched beat, with the descriptors it carries
  typedef struct packed {
    logic [1:0] keep;
    sq_entry_t  high;
    sq_entry_t  low;
  } desc_beat_t;

  typedef struct packed {
    logic               odd;
    logic [DESCS_W-1:0] count;
  } burst_t;

  ring_idx_t                      fetch_idx_r;
  ring_idx_t                      head_r;
  logic                           stopped_r;
  logic                           dropping_r;
  logic       [     BURSTS_W-1:0] bursts_r;
  logic       [QUEUE_LEVEL_W-1:0] reserved_r;
  logic                           first_beat_r;
  logic       [      DESCS_W-1:0] left_r;
  logic                           half_r;

  ring_idx_t                      mask;
  ring_idx_t                      avail;
  logic       [     RING_IDX_W:0] to_end;
  // verilator lint_off UNUSEDSIGNAL
  addr_t                          desc_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic       [    DESC_SLOT_W:0] to_block;
  logic       [  DESC_SLOT_W-1:0] block_slot;
  logic       [      DESCS_W-1:0] count;
  logic       [      BURST_W-1:0] beats;
  logic                           can_issue;
  logic                           issue;

  burst_t                         burst_in;
  logic                           burst_in_ready;
  logic                           burst_valid;
  burst_t                         burst_head;
  logic       [      DESCS_W-1:0] burst_left;
  logic                           beat_odd;
  logic       [              1:0] beat_keep;
  logic       [              1:0] beat_taken;
  desc_t                          beat_low;
  desc_t                          beat_high;
  logic                           error_now;
  logic                           bursts_done;

  desc_beat_t                     queue_in;
  logic                           queue_in_ready;
  logic                           queue_valid;
  desc_beat_t                     queue_head;
  logic                           queue_pop;
  logic       [QUEUE_LEVEL_W-1:0] queue_level;
  logic                           take_high;

  // Entries posted and not yet asked for
  assign mask = ring_mask(i_cfg.sq_size);
  assign avail = (i_cfg.sq_tail - fetch_idx_r) & mask;
  assign to_end = ((RING_IDX_W + 1)'(mask) + 1'b1) - (RING_IDX_W + 1)'(fetch_idx_r);
  assign desc_addr = {i_cfg.sq_base, LINE_OFFSET_W'(0)} + ADDR_W'({fetch_idx_r, 5'd0});

  // A burst stays inside its 256-byte block and inside the ring
  // The base is line aligned, so the slot in the block needs only low bits
  assign block_slot = {i_cfg.sq_base[BLOCK_LINES_W-1:0], 1'b0} + fetch_idx_r[DESC_SLOT_W-1:0];
  assign to_block = (DESC_SLOT_W + 1)'(BURST_BEATS * BEAT_DESCS) - (DESC_SLOT_W + 1)'(block_slot);

  always_comb begin
    count = DESCS_W'(to_block);
    if (32'(avail) < 32'(count)) count = DESCS_W'(avail);
    if (32'(to_end) < 32'(count)) count = DESCS_W'(to_end);
  end

  assign beats = BURST_W'((32'(fetch_idx_r[0]) + 32'(count) + 1) >> 1);

  // Reserve queue room for every beat before the read goes out
  assign can_issue = i_open && !stopped_r && !dropping_r && (avail != '0) &&
      (bursts_r < BURSTS_W'(DESC_BURSTS)) && burst_in_ready &&
      (32'(reserved_r) + BURST_BEATS <= QUEUE_BEATS);
  assign o_ar_valid = can_issue;
  assign o_ar_addr = {desc_addr[ADDR_W-1:LINE_OFFSET_W], LINE_OFFSET_W'(0)};
  assign o_ar_beats = beats;
  assign issue = o_ar_valid && i_ar_ready;

  assign burst_in.odd = fetch_idx_r[0];
  assign burst_in.count = count;

  // verilator lint_off PINCONNECTEMPTY
  txd_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(DESC_BURSTS)
  ) u_burst_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (issue),
      .o_in_ready (burst_in_ready),
      .i_in_data  (burst_in),
      .o_out_valid(burst_valid),
      .i_out_ready(i_r_valid && i_r_last),
      .o_out_data (burst_head),
      .o_level    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Descriptors of each returning beat
  assign burst_left = first_beat_r ? burst_head.count : left_r;
  assign beat_odd   = first_beat_r && burst_head.odd;

  always_comb begin
    beat_keep = 2'b00;
    if (beat_odd) begin
      beat_keep = 2'b10;
    end else if (burst_left >= DESCS_W'(2)) begin
      beat_keep = 2'b11;
    end else if (burst_left == DESCS_W'(1)) begin
      beat_keep = 2'b01;
    end
  end

  // The failing beat and every later one are dropped until the reads drain
  assign error_now  = i_r_valid && i_r_err;
  assign beat_taken = (i_r_valid && !i_r_err && !dropping_r) ? beat_keep : 2'b00;
  assign beat_low   = desc_t'(i_r_data[DESC_W-1:0]);
  assign beat_high  = desc_t'(i_r_data[LINE_W-1:DESC_W]);

  // verilator lint_off UNUSEDSIGNAL
  function automatic sq_entry_t entry(desc_t d);
    sq_entry_t e;
    e.cookie = d.cookie;
    e.flow_end = d.flow_end;
    e.flow_start = d.flow_start;
    e.svc = d.svc;
    e.flow_id = d.flow_id;
    e.len = d.len;
    e.addr = d.addr;
    return e;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign queue_in.keep = beat_taken;
  assign queue_in.low  = entry(beat_low);
  assign queue_in.high = entry(beat_high);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_beat_r <= 1'b1;
      left_r <= '0;
    end else if (i_r_valid) begin
      first_beat_r <= i_r_last;
      left_r <= burst_left - DESCS_W'(beat_keep[0]) - DESCS_W'(beat_keep[1]);
    end
  end

  // Fetch position, head and the stop on a read error
  assign bursts_done = (bursts_r == BURSTS_W'(1)) && i_r_valid && i_r_last && !issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_idx_r <= '0;
      head_r <= '0;
      stopped_r <= 1'b0;
      dropping_r <= 1'b0;
      bursts_r <= '0;
    end else begin
      bursts_r <= bursts_r + BURSTS_W'(issue) - BURSTS_W'(i_r_valid && i_r_last);
      head_r   <= (head_r + RING_IDX_W'(beat_taken[0]) + RING_IDX_W'(beat_taken[1])) & mask;
      if (issue) begin
        fetch_idx_r <= (fetch_idx_r + RING_IDX_W'(count)) & mask;
      end
      if (error_now && !dropping_r) begin
        stopped_r  <= 1'b1;
        dropping_r <= 1'b1;
      end
      if (i_stop_clear) begin
        stopped_r <= 1'b0;
      end
      if ((dropping_r || error_now) && bursts_done) begin
        dropping_r  <= 1'b0;
        fetch_idx_r <= (head_r + RING_IDX_W'(beat_taken[0]) + RING_IDX_W'(beat_taken[1])) & mask;
      end
      if (i_sq_reset) begin
        fetch_idx_r <= '0;
        head_r <= '0;
        stopped_r <= 1'b0;
      end
    end
  end

  assign o_sq_head = head_r;
  assign o_sq_stopped = stopped_r;
  assign o_busy = (bursts_r != '0) || dropping_r;
  assign o_desc_err = error_now && !dropping_r;
  assign o_desc_taken = {beat_taken[1] & beat_taken[0], beat_taken[1] ^ beat_taken[0]};

  // Fetched beats wait here, with room reserved at issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + (issue ? QUEUE_LEVEL_W'(beats) : '0) -
          QUEUE_LEVEL_W'(i_r_valid && (beat_taken == '0)) - QUEUE_LEVEL_W'(queue_pop);
    end
  end

  txd_fifo #(
      .WIDTH($bits(desc_beat_t)),
      .DEPTH(QUEUE_BEATS)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (beat_taken != '0),
      .o_in_ready (queue_in_ready),
      .i_in_data  (queue_in),
      .o_out_valid(queue_valid),
      .i_out_ready(queue_pop),
      .o_out_data (queue_head),
      .o_level    (queue_level)
  );

  // Hand the descriptors of a beat out one at a time
  assign take_high = !queue_head.keep[0] || half_r;
  assign o_desc_valid = queue_valid;
  assign o_desc = take_high ? queue_head.high : queue_head.low;
  assign queue_pop = o_desc_valid && i_desc_ready && (take_high || !queue_head.keep[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
    end else if (o_desc_valid && i_desc_ready) begin
      half_r <= !queue_pop;
    end
  end

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (beat_taken != '0) |-> queue_in_ready)
  else $error("txd_dma_fetch: descriptor queue overflow");
  a_reserved_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_level) <= 32'(reserved_r))
  else $error("txd_dma_fetch: queue holds more than it reserved");
  a_beat_has_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> burst_valid)
  else $error("txd_dma_fetch: descriptor beat without a burst");
  a_burst_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (count != '0) && (beats != '0))
  else $error("txd_dma_fetch: empty burst");
  a_last_beat_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid && i_r_last |-> (burst_left - DESCS_W'(beat_keep[0]) - DESCS_W'(beat_keep[1])) == '0)
  else $error("txd_dma_fetch: burst length and descriptor count disagree");
  a_no_fetch_when_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_open |-> !o_ar_valid)
  else $error("txd_dma_fetch: fetch before the input opened");
`endif

endmodule
