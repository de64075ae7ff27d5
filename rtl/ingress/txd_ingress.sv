// Ingress: segments, pages, descriptors and pending flows

module txd_ingress
  import txd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Packets in
    input  logic                         i_s_axis_tvalid,
    output logic                         o_s_axis_tready,
    input  logic        [  STREAM_W-1:0] i_s_axis_tdata,
    input  logic        [    KEEP_W-1:0] i_s_axis_tkeep,
    input  logic                         i_s_axis_tlast,
    input  logic        [IN_TUSER_W-1:0] i_s_axis_tuser,
    input  logic                         i_s_axis_noscan,
    // Payload buffer rows and links
    output logic                         o_pb_wr_valid,
    input  logic                         i_pb_wr_ready,
    output pb_wr_t                       o_pb_wr,
    output logic                         o_pb_link_wr_valid,
    output pb_link_wr_t                  o_pb_link_wr,
    // Start queue to the context manager
    output logic                         o_start_valid,
    input  logic                         i_start_ready,
    output seg_desc_t                    o_start,
    // Segment finish from the context manager
    input  logic                         i_finish_valid,
    output logic                         o_finish_ready,
    input  seg_finish_t                  i_finish,
    // Release side from the egress
    input  logic                         i_seg_free_valid,
    output logic                         o_seg_free_ready,
    input  seg_id_t                      i_seg_free,
    input  logic                         i_page_free_valid,
    output logic                         o_page_free_ready,
    input  page_t                        i_page_free,
    input  logic                         i_desc_rd_valid,
    output logic                         o_desc_rd_ready,
    input  seg_id_t                      i_desc_rd,
    output logic                         o_desc_rd_resp_valid,
    input  logic                         i_desc_rd_resp_ready,
    output seg_desc_t                    o_desc_rd_resp,
    // Control
    input  logic                         i_input_open,
    output logic                         o_init_done,
    output logic                         o_err_malformed,
    output logic                         o_err_oversize,
    output logic                         o_err_zero_len,
    // Descriptor of each new segment, in arrival order
    output logic                         o_seg_new_valid,
    output seg_id_t                      o_seg_new_id,
    output offset_t                      o_seg_new_len,
    output page_t                        o_seg_new_first_page,
    // Pages on the free list
    output logic        [      PAGE_W:0] o_pages_free
);

  localparam int BEAT_W = STREAM_W + KEEP_W + 2 + IN_TUSER_W;
  localparam int DESC_FIFO_DEPTH = 4;
  localparam int DESC_LEVEL_W = $clog2(DESC_FIFO_DEPTH + 1);

  typedef struct packed {
    logic [STREAM_W-1:0] data;
    logic [KEEP_W-1:0]   keep;
    logic                last;
    logic                noscan;
    in_tuser_t           user;
  } beat_t;

  logic                         open_r;
  logic                         init_done;
  logic                         page_list_done;
  logic                         seg_list_done;
  logic                         pft_done;

  beat_t                        beat_in;
  beat_t                        beat;
  logic                         beat_valid;
  logic                         beat_ready;
  logic                         skid_in_ready;

  logic                         page_valid;
  logic                         page_pop;
  page_t                        page_head;
  logic                         seg_valid;
  logic                         seg_pop;
  seg_id_t                      seg_head;

  logic                         desc_we;
  seg_desc_t                    desc_wdata;
  logic                         arrival_valid;
  logic                         arrival_ready;

  logic                         start_enable;
  logic                         pft_desc_re;
  seg_id_t                      pft_desc_seg;
  logic                         start_pending;
  logic                         start_push;

  logic                         egress_read_r;
  seg_desc_t                    start_rdata;
  seg_desc_t                    resp_rdata;

  logic                         start_in_ready;
  logic      [DESC_LEVEL_W-1:0] start_level;
  logic                         resp_in_ready;
  logic      [DESC_LEVEL_W-1:0] resp_level;
  logic                         start_credit;
  logic                         resp_credit;
  logic      [        PAGE_W:0] pages_out_r;

  // Open the input after init and the first commit
  assign init_done = page_list_done && seg_list_done && pft_done;
  assign o_init_done = init_done;
  assign o_s_axis_tready = skid_in_ready && open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= init_done && i_input_open;
    end
  end

  // Input skid register keeps TREADY a flop
  always_comb begin
    beat_in.data   = i_s_axis_tdata;
    beat_in.keep   = i_s_axis_tkeep;
    beat_in.last   = i_s_axis_tlast;
    beat_in.noscan = i_s_axis_noscan;
    beat_in.user   = in_tuser_t'(i_s_axis_tuser);
  end

  txd_pipe_reg #(
      .WIDTH(BEAT_W)
  ) u_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_s_axis_tvalid && open_r),
      .o_in_ready (skid_in_ready),
      .i_in_data  (beat_in),
      .o_out_valid(beat_valid),
      .i_out_ready(beat_ready),
      .o_out_data (beat)
  );

  // Free lists
  txd_ingress_queue #(
      .WIDTH(PAGE_W),
      .DEPTH(NUM_PAGES),
      .INIT_FILL(1'b1)
  ) u_page_list (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_page_free_valid),
      .o_in_ready (o_page_free_ready),
      .i_in_data  (i_page_free),
      .o_out_valid(page_valid),
      .i_out_ready(page_pop),
      .o_out_data (page_head),
      .o_init_done(page_list_done)
  );

  txd_ingress_queue #(
      .WIDTH(SEG_ID_W),
      .DEPTH(NUM_SEGS),
      .INIT_FILL(1'b1)
  ) u_seg_list (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_seg_free_valid),
      .o_in_ready (o_seg_free_ready),
      .i_in_data  (i_seg_free),
      .o_out_valid(seg_valid),
      .i_out_ready(seg_pop),
      .o_out_data (seg_head),
      .o_init_done(seg_list_done)
  );

  // Segment builder
  txd_ingress_seg u_seg (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_valid      (beat_valid),
      .o_beat_ready      (beat_ready),
      .i_beat_data       (beat.data),
      .i_beat_keep       (beat.keep),
      .i_beat_last       (beat.last),
      .i_beat_noscan     (beat.noscan),
      .i_beat_user       (beat.user),
      .i_page_valid      (page_valid),
      .o_page_pop        (page_pop),
      .i_page            (page_head),
      .i_seg_valid       (seg_valid),
      .o_seg_pop         (seg_pop),
      .i_seg_id          (seg_head),
      .o_pb_wr_valid     (o_pb_wr_valid),
      .i_pb_wr_ready     (i_pb_wr_ready),
      .o_pb_wr           (o_pb_wr),
      .o_pb_link_wr_valid(o_pb_link_wr_valid),
      .o_pb_link_wr      (o_pb_link_wr),
      .o_desc_we         (desc_we),
      .o_desc            (desc_wdata),
      .o_arrival_valid   (arrival_valid),
      .i_arrival_ready   (arrival_ready),
      .o_err_malformed   (o_err_malformed),
      .o_err_oversize    (o_err_oversize),
      .o_err_zero_len    (o_err_zero_len)
  );

  // Pending-flow table
  txd_ingress_pft u_pft (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_arrival_valid(arrival_valid),
      .o_arrival_ready(arrival_ready),
      .i_arrival_flow (desc_wdata.flow_id),
      .i_arrival_seg  (desc_wdata.seg_id),
      .i_finish_valid (i_finish_valid && init_done),
      .o_finish_ready (o_finish_ready),
      .i_finish       (i_finish),
      .i_start_enable (start_enable),
      .o_desc_re      (pft_desc_re),
      .o_desc_seg     (pft_desc_seg),
      .o_start_pending(start_pending),
      .o_start_push   (start_push),
      .o_init_done    (pft_done)
  );

  // Report each new segment
  assign o_seg_new_valid = desc_we;
  assign o_seg_new_id = desc_wdata.seg_id;
  assign o_seg_new_len = desc_wdata.len;
  assign o_seg_new_first_page = desc_wdata.first_page;

  // Count the pages handed out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pages_out_r <= '0;
    end else begin
      pages_out_r <= pages_out_r + (PAGE_W + 1)'(page_pop) -
          (PAGE_W + 1)'(i_page_free_valid && o_page_free_ready);
    end
  end

  assign o_pages_free = page_list_done ? (PAGE_W + 1)'(NUM_PAGES) - pages_out_r : '0;

  // Descriptor reads for starts and for the egress
  assign start_credit = (32'(start_level) + 32'(start_pending)) < DESC_FIFO_DEPTH;
  assign resp_credit = (32'(resp_level) + 32'(egress_read_r)) < DESC_FIFO_DEPTH;
  assign start_enable = start_credit;
  assign o_desc_rd_ready = resp_credit && init_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egress_read_r <= 1'b0;
    end else begin
      egress_read_r <= i_desc_rd_valid && o_desc_rd_ready;
    end
  end

  // Segment descriptors, one copy per reader
  txd_ram_1r1w #(
      .WIDTH($bits(seg_desc_t)),
      .DEPTH(NUM_SEGS)
  ) u_desc_ram (
      .i_clk  (i_clk),
      .i_we   (desc_we),
      .i_waddr(desc_wdata.seg_id),
      .i_wdata(desc_wdata),
      .i_re   (pft_desc_re),
      .i_raddr(pft_desc_seg),
      .o_rdata(start_rdata)
  );

  txd_ram_1r1w #(
      .WIDTH($bits(seg_desc_t)),
      .DEPTH(NUM_SEGS)
  ) u_desc_copy_ram (
      .i_clk  (i_clk),
      .i_we   (desc_we),
      .i_waddr(desc_wdata.seg_id),
      .i_wdata(desc_wdata),
      .i_re   (i_desc_rd_valid && o_desc_rd_ready),
      .i_raddr(i_desc_rd),
      .o_rdata(resp_rdata)
  );

  txd_fifo #(
      .WIDTH($bits(seg_desc_t)),
      .DEPTH(DESC_FIFO_DEPTH)
  ) u_start_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (start_push),
      .o_in_ready (start_in_ready),
      .i_in_data  (start_rdata),
      .o_out_valid(o_start_valid),
      .i_out_ready(i_start_ready),
      .o_out_data (o_start),
      .o_level    (start_level)
  );

  txd_fifo #(
      .WIDTH($bits(seg_desc_t)),
      .DEPTH(DESC_FIFO_DEPTH)
  ) u_resp_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (egress_read_r),
      .o_in_ready (resp_in_ready),
      .i_in_data  (resp_rdata),
      .o_out_valid(o_desc_rd_resp_valid),
      .i_out_ready(i_desc_rd_resp_ready),
      .o_out_data (o_desc_rd_resp),
      .o_level    (resp_level)
  );

`ifndef SYNTHESIS
  logic [NUM_PAGES-1:0] page_out_r;
  logic [ NUM_SEGS-1:0] seg_out_r;

  // Shadow maps of handed-out pages and descriptors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_out_r <= '0;
      seg_out_r  <= '0;
    end else begin
      if (page_pop) page_out_r[page_head] <= 1'b1;
      if (i_page_free_valid && o_page_free_ready) page_out_r[i_page_free] <= 1'b0;
      if (seg_pop) seg_out_r[seg_head] <= 1'b1;
      if (i_seg_free_valid && o_seg_free_ready) seg_out_r[i_seg_free] <= 1'b0;
    end
  end

  a_pages_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pages_out_r) <= NUM_PAGES)
  else $error("txd_ingress: more pages handed out than the buffer holds");
  a_tready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_axis_tready)
  else $error("txd_ingress: TREADY high after reset");
  a_tready_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_r |-> !o_s_axis_tready)
  else $error("txd_ingress: TREADY high while closed");
  a_page_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_page_free_valid && o_page_free_ready |-> page_out_r[i_page_free])
  else $error("txd_ingress: page freed twice");
  a_page_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) page_pop |-> !page_out_r[page_head])
  else $error("txd_ingress: page handed out twice");
  a_seg_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_free_valid && o_seg_free_ready |-> seg_out_r[i_seg_free])
  else $error("txd_ingress: descriptor freed twice");
  a_seg_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_pop |-> !seg_out_r[seg_head])
  else $error("txd_ingress: descriptor handed out twice");
  a_start_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_push |-> start_in_ready)
  else $error("txd_ingress: start FIFO overflow");
  a_resp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) egress_read_r |-> resp_in_ready)
  else $error("txd_ingress: descriptor response FIFO overflow");
  a_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start_valid && !i_start_ready |=> o_start_valid && $stable(
      o_start
  ))
  else $error("txd_ingress: start changed while stalled");
  a_desc_resp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_rd_resp_valid && !i_desc_rd_resp_ready |=>
      o_desc_rd_resp_valid && $stable(
      o_desc_rd_resp
  ))
  else $error("txd_ingress: descriptor response changed while stalled");
`endif

endmodule
