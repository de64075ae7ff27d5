// Page position reports of a cluster

module txd_page_report
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Thread creation
    input logic    i_create_valid,
    input lane_t   i_create_lane,
    input entry_t  i_create_entry,
    input seg_id_t i_create_seg,
    input gidx_t   i_create_gidx,

    // Windows that finish a page
    output logic [WIN_PORTS-1:0] o_cross_credit,
    input  logic [WIN_PORTS-1:0] i_cross_sent,
    input  logic [WIN_PORTS-1:0] i_cross_valid,
    input  logic [WIN_TAG_W-1:0] i_cross_tag   [WIN_PORTS],

    // Completion markers
    output logic    o_marker_ok,
    input  logic    i_marker_load,
    input  logic    i_marker_sent,
    input  seg_id_t i_marker_seg,
    input  gidx_t   i_marker_gidx,

    // Reports to the page free unit
    output logic    o_report_valid,
    input  logic    i_report_ready,
    output logic    o_report_end,
    output seg_id_t o_report_seg,
    output gidx_t   o_report_gidx
);

  localparam int TAG_DEPTH = 4;
  localparam int TAG_LEVEL_W = $clog2(TAG_DEPTH + 1);
  localparam int PASS_DEPTH = 4;
  localparam int PASS_LEVEL_W = $clog2(PASS_DEPTH + 1);
  localparam int END_DEPTH = 2;
  localparam int END_LEVEL_W = $clog2(END_DEPTH + 1);
  localparam int INFO_DEPTH = NUM_LANES * LANE_THREADS;

  typedef struct packed {
    seg_id_t seg;
    gidx_t   gidx;
  } thread_pos_t;

  logic        [   WIN_PORTS-1:0] tag_valid;
  logic        [   WIN_PORTS-1:0] tag_in_ready;
  logic        [   WIN_PORTS-1:0] tag_pop;
  logic        [   WIN_TAG_W-1:0] tag_head       [WIN_PORTS];
  logic        [ TAG_LEVEL_W-1:0] pending_r      [WIN_PORTS];
  logic        [ TAG_LEVEL_W-1:0] tag_level      [WIN_PORTS];
  logic                           prefer_r;
  logic                           pick_port;
  logic                           read_fire;
  logic                           read_r;
  logic                           tags_idle;

  thread_pos_t                    info_wdata;
  thread_pos_t                    info_rdata;

  logic                           pass_in_ready;
  logic                           pass_valid;
  thread_pos_t                    pass_head;
  logic        [PASS_LEVEL_W-1:0] pass_level;
  logic                           end_in_ready;
  logic                           end_valid;
  thread_pos_t                    end_in;
  thread_pos_t                    end_head;
  logic        [ END_LEVEL_W-1:0] end_level;
  logic        [ END_LEVEL_W-1:0] end_reserved_r;

  // Segment and group of every thread entry
  assign info_wdata.seg  = i_create_seg;
  assign info_wdata.gidx = i_create_gidx;

  txd_ram_1r1w #(
      .WIDTH($bits(thread_pos_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info_ram (
      .i_clk  (i_clk),
      .i_we   (i_create_valid),
      .i_waddr({i_create_lane, i_create_entry}),
      .i_wdata(info_wdata),
      .i_re   (read_fire),
      .i_raddr(tag_head[pick_port]),
      .o_rdata(info_rdata)
  );

  // Queue the thread of each window that finished a page, per port
  for (genvar p = 0; p < WIN_PORTS; p++) begin : g_port
    txd_fifo #(
        .WIDTH(WIN_TAG_W),
        .DEPTH(TAG_DEPTH)
    ) u_tag_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (i_cross_valid[p]),
        .o_in_ready (tag_in_ready[p]),
        .i_in_data  (i_cross_tag[p]),
        .o_out_valid(tag_valid[p]),
        .i_out_ready(tag_pop[p]),
        .o_out_data (tag_head[p]),
        .o_level    (tag_level[p])
    );

    // Credit a window only while its tag has a place waiting
    assign o_cross_credit[p] = 32'(pending_r[p]) < TAG_DEPTH;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r[p] <= '0;
      end else begin
        pending_r[p] <= pending_r[p] + TAG_LEVEL_W'(i_cross_sent[p]) - TAG_LEVEL_W'(tag_pop[p]);
      end
    end
  end

  // Look up one tag a cycle, alternating the ports
  assign pick_port = (tag_valid[prefer_r]) ? prefer_r : !prefer_r;
  assign read_fire = (tag_valid != '0) && (32'(pass_level) + 32'(read_r) < PASS_DEPTH);

  always_comb begin
    tag_pop = '0;
    tag_pop[pick_port] = read_fire;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_r <= 1'b0;
      read_r   <= 1'b0;
    end else begin
      read_r <= read_fire;
      if (read_fire) prefer_r <= !pick_port;
    end
  end

  txd_fifo #(
      .WIDTH($bits(thread_pos_t)),
      .DEPTH(PASS_DEPTH)
  ) u_pass_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (read_r),
      .o_in_ready (pass_in_ready),
      .i_in_data  (info_rdata),
      .o_out_valid(pass_valid),
      .i_out_ready(i_report_ready),
      .o_out_data (pass_head),
      .o_level    (pass_level)
  );

  // A marker may enter the output of the accept records only when every
  // page its thread finished is already queued, and room is held for its end
  assign tags_idle   = (tag_valid == '0) && !read_r;
  assign o_marker_ok = tags_idle && (32'(end_level) + 32'(end_reserved_r) < END_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_reserved_r <= '0;
    end else begin
      end_reserved_r <= end_reserved_r + END_LEVEL_W'(i_marker_load) - END_LEVEL_W'(i_marker_sent);
    end
  end

  assign end_in.seg  = i_marker_seg;
  assign end_in.gidx = i_marker_gidx;

  txd_fifo #(
      .WIDTH($bits(thread_pos_t)),
      .DEPTH(END_DEPTH)
  ) u_end_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_marker_sent),
      .o_in_ready (end_in_ready),
      .i_in_data  (end_in),
      .o_out_valid(end_valid),
      .i_out_ready(i_report_ready && !pass_valid),
      .o_out_data (end_head),
      .o_level    (end_level)
  );

  // Send pages passed ahead of thread ends
  assign o_report_valid = pass_valid || end_valid;
  assign o_report_end   = !pass_valid;
  assign o_report_seg   = pass_valid ? pass_head.seg : end_head.seg;
  assign o_report_gidx  = pass_valid ? pass_head.gidx : end_head.gidx;

`ifndef SYNTHESIS
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cross_valid & ~tag_in_ready) == '0)
  else $error("txd_page_report: page tag queue overflow");
  a_pass_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> pass_in_ready)
  else $error("txd_page_report: page report queue overflow");
  a_end_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_sent |-> end_in_ready)
  else $error("txd_page_report: thread end queue overflow");
  a_end_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_sent |-> end_reserved_r != '0)
  else $error("txd_page_report: marker sent without a reserved end");
  a_marker_load_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_load |-> o_marker_ok)
  else $error("txd_page_report: marker loaded without room for its end");
  a_report_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid && !i_report_ready |=> o_report_valid)
  else $error("txd_page_report: report withdrawn");
  for (genvar p = 0; p < WIN_PORTS; p++) begin : g_check
    a_pending_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(pending_r[p]) <= TAG_DEPTH && tag_level[p] <= pending_r[p])
    else $error("txd_page_report: more page windows in flight than credits");
  end
`endif

endmodule
