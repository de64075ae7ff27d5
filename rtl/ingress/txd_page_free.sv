// Early page freeing of the lookaside variant

module txd_page_free
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Segments as they arrive, and their page links
    input logic        i_arrival_valid,
    input seg_id_t     i_arrival_seg,
    input offset_t     i_arrival_len,
    input page_t       i_arrival_first_page,
    input logic        i_link_wr_valid,
    input pb_link_wr_t i_link_wr,

    // Segment starts, with the groups that get a thread
    input  logic    i_open_valid,
    output logic    o_open_ready,
    input  seg_id_t i_open_seg,
    input  gmask_t  i_open_mask,

    // Thread positions from the clusters
    input  logic    [NUM_CLUSTERS-1:0] i_report_valid,
    output logic    [NUM_CLUSTERS-1:0] o_report_ready,
    input  logic    [NUM_CLUSTERS-1:0] i_report_end,
    input  seg_id_t                    i_report_seg  [NUM_CLUSTERS],
    input  gidx_t                      i_report_gidx [NUM_CLUSTERS],

    // Segment records written by the egress
    input  logic    i_release_valid,
    output logic    o_release_ready,
    input  seg_id_t i_release_seg,

    // Frees to the ingress
    output logic    o_page_free_valid,
    input  logic    i_page_free_ready,
    output page_t   o_page_free,
    output logic    o_seg_free_valid,
    input  logic    i_seg_free_ready,
    output seg_id_t o_seg_free
);

  localparam int COUNT_W = OFFSET_W - 8 + 1;
  localparam int IN_DEPTH = 2;
  localparam int JOB_DEPTH = 4;
  localparam int JOB_LEVEL_W = $clog2(JOB_DEPTH + 1);
  localparam int CLUSTER_IDX_W = (NUM_CLUSTERS > 1) ? $clog2(NUM_CLUSTERS) : 1;

  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    KIND_OPEN    = 2'd0,
    KIND_PASS    = 2'd1,
    KIND_END     = 2'd2,
    KIND_RELEASE = 2'd3
  } kind_e;

  typedef struct packed {
    count_t pages;
    page_t  first_page;
  } arrival_t;

  // Positions count the pages each group has left behind
  typedef struct packed {
    gmask_t                       mask;
    gmask_t                       ended;
    logic                         released;
    count_t                       freed;
    count_t [MAX_FLOW_GROUPS-1:0] pos;
  } seg_state_t;

  typedef struct packed {
    seg_id_t seg;
    logic    first;
    page_t   first_page;
    count_t  count;
    logic    last;
    logic    free_seg;
  } job_t;

  typedef struct packed {
    seg_id_t seg;
    gmask_t  mask;
  } open_t;

  // Intake
  logic       [$clog2(IN_DEPTH+1)-1:0] open_level;
  logic       [$clog2(IN_DEPTH+1)-1:0] release_level;
  logic                                open_valid;
  open_t                               open_in;
  open_t                               open_head;
  logic                                release_valid;
  seg_id_t                             release_head;
  logic       [      NUM_CLUSTERS-1:0] report_grant;
  logic       [     CLUSTER_IDX_W-1:0] report_idx;
  logic                                report_any;
  logic                                room;
  logic                                pick_open;
  logic                                pick_report;
  logic                                pick_release;
  logic                                pick;
  kind_e                               sel_kind;
  seg_id_t                             sel_seg;

  // Update stage
  logic                                s1_valid_r;
  kind_e                               s1_kind_r;
  seg_id_t                             s1_seg_r;
  gidx_t                               s1_gidx_r;
  gmask_t                              s1_mask_r;
  seg_state_t                          state_rdata;
  arrival_t                            arrival_rdata;
  arrival_t                            arrival_wdata;
  seg_state_t                          state_old;
  seg_state_t                          state_new;
  logic                                wr_valid_r;
  seg_id_t                             wr_seg_r;
  seg_state_t                          wr_state_r;
  count_t                              low;
  count_t     [   MAX_FLOW_GROUPS-1:0] pos_masked;
  count_t     [ MAX_FLOW_GROUPS/2-1:0] pair_low;
  logic                                done_old;
  logic                                done_new;
  logic                                job_push;
  job_t                                job_in;

  // Walk
  logic                                job_in_ready;
  logic                                job_valid;
  logic                                job_ready;
  job_t                                job_head;
  logic       [       JOB_LEVEL_W-1:0] job_level;

  // Pages of each segment, kept from its arrival
  assign arrival_wdata.pages = count_t'(i_arrival_len[OFFSET_W-1:8]) +
      count_t'(i_arrival_len[7:0] != '0);
  assign arrival_wdata.first_page = i_arrival_first_page;

  txd_ram_1r1w #(
      .WIDTH($bits(arrival_t)),
      .DEPTH(NUM_SEGS)
  ) u_arrival_ram (
      .i_clk  (i_clk),
      .i_we   (i_arrival_valid),
      .i_waddr(i_arrival_seg),
      .i_wdata(arrival_wdata),
      .i_re   (pick),
      .i_raddr(sel_seg),
      .o_rdata(arrival_rdata)
  );

  // Queue starts and releases
  assign open_in.seg  = i_open_seg;
  assign open_in.mask = i_open_mask;

  txd_fifo #(
      .WIDTH($bits(open_t)),
      .DEPTH(IN_DEPTH)
  ) u_open_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_open_valid),
      .o_in_ready (o_open_ready),
      .i_in_data  (open_in),
      .o_out_valid(open_valid),
      .i_out_ready(pick_open),
      .o_out_data (open_head),
      .o_level    (open_level)
  );

  txd_fifo #(
      .WIDTH(SEG_ID_W),
      .DEPTH(IN_DEPTH)
  ) u_release_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_release_valid),
      .o_in_ready (o_release_ready),
      .i_in_data  (i_release_seg),
      .o_out_valid(release_valid),
      .i_out_ready(pick_release),
      .o_out_data (release_head),
      .o_level    (release_level)
  );

  txd_rr_arb #(
      .N(NUM_CLUSTERS)
  ) u_report_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_report_valid),
      .i_advance  (pick_report),
      .o_grant    (report_grant),
      .o_grant_idx(report_idx),
      .o_valid    (report_any)
  );

  // Take one event a cycle. Starts go first, so a start is applied before
  // any report of its threads, which are created only after it is queued.
  assign room = (32'(job_level) + 32'(s1_valid_r)) < JOB_DEPTH;
  assign pick_open = room && open_valid;
  assign pick_report = room && !open_valid && report_any;
  assign pick_release = room && !open_valid && !report_any && release_valid;
  assign pick = pick_open || pick_report || pick_release;
  assign o_report_ready = pick_report ? report_grant : '0;

  always_comb begin
    if (open_valid) begin
      sel_kind = KIND_OPEN;
      sel_seg  = open_head.seg;
    end else if (report_any) begin
      sel_kind = i_report_end[report_idx] ? KIND_END : KIND_PASS;
      sel_seg  = i_report_seg[report_idx];
    end else begin
      sel_kind = KIND_RELEASE;
      sel_seg  = release_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      s1_kind_r <= sel_kind;
      s1_seg_r  <= sel_seg;
      s1_gidx_r <= i_report_gidx[report_idx];
      s1_mask_r <= open_head.mask;
    end
  end

  // Segment state, read with the event and written back the next cycle
  txd_ram_1r1w #(
      .WIDTH($bits(seg_state_t)),
      .DEPTH(NUM_SEGS)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_we   (s1_valid_r),
      .i_waddr(s1_seg_r),
      .i_wdata(state_new),
      .i_re   (pick),
      .i_raddr(sel_seg),
      .o_rdata(state_rdata)
  );

  // The write of the cycle before is not yet in the read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      wr_seg_r   <= s1_seg_r;
      wr_state_r <= state_new;
    end
  end

  assign state_old = (wr_valid_r && (wr_seg_r == s1_seg_r)) ? wr_state_r : state_rdata;

  // Apply the event
  always_comb begin
    state_new = state_old;
    case (s1_kind_r)
      KIND_OPEN: begin
        state_new.mask     = s1_mask_r;
        state_new.ended    = '0;
        state_new.released = 1'b0;
        state_new.freed    = '0;
        state_new.pos      = '0;
      end
      KIND_PASS: begin
        if (state_old.pos[s1_gidx_r] != arrival_rdata.pages) begin
          state_new.pos[s1_gidx_r] = state_old.pos[s1_gidx_r] + 1'b1;
        end
      end
      KIND_END: begin
        state_new.pos[s1_gidx_r]   = arrival_rdata.pages;
        state_new.ended[s1_gidx_r] = 1'b1;
      end
      default: begin
        state_new.released = 1'b1;
      end
    endcase

    // Lowest position of the groups that have a thread, as a tree of compares
    for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
      pos_masked[g] = state_new.mask[g] ? state_new.pos[g] : arrival_rdata.pages;
    end
    for (int g = 0; g < MAX_FLOW_GROUPS / 2; g++) begin
      pair_low[g] = (pos_masked[2*g] < pos_masked[2*g+1]) ? pos_masked[2*g] : pos_masked[2*g+1];
    end
    low = (pair_low[0] < pair_low[1]) ? pair_low[0] : pair_low[1];
    state_new.freed = low;
  end

  // A descriptor is freed once every thread has ended and its record is out
  assign done_old = (s1_kind_r != KIND_OPEN) && state_old.released &&
      (state_old.ended == state_old.mask);
  assign done_new = state_new.released && (state_new.ended == state_new.mask);

  always_comb begin
    job_in.seg        = s1_seg_r;
    job_in.first      = (s1_kind_r == KIND_OPEN) || (state_old.freed == '0);
    job_in.first_page = arrival_rdata.first_page;
    job_in.count      = state_new.freed - ((s1_kind_r == KIND_OPEN) ? '0 : state_old.freed);
    job_in.last       = state_new.freed == arrival_rdata.pages;
    job_in.free_seg   = done_new && !done_old;
  end

  assign job_push = s1_valid_r && ((job_in.count != '0) || job_in.free_seg);

  txd_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (job_push),
      .o_in_ready (job_in_ready),
      .i_in_data  (job_in),
      .o_out_valid(job_valid),
      .i_out_ready(job_ready),
      .o_out_data (job_head),
      .o_level    (job_level)
  );

  txd_page_walk u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_wr_valid  (i_link_wr_valid),
      .i_link_wr        (i_link_wr),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job_seg        (job_head.seg),
      .i_job_first      (job_head.first),
      .i_job_first_page (job_head.first_page),
      .i_job_count      (job_head.count),
      .i_job_last       (job_head.last),
      .i_job_free_seg   (job_head.free_seg),
      .o_page_free_valid(o_page_free_valid),
      .i_page_free_ready(i_page_free_ready),
      .o_page_free      (o_page_free),
      .o_seg_free_valid (o_seg_free_valid),
      .i_seg_free_ready (i_seg_free_ready),
      .o_seg_free       (o_seg_free)
  );

`ifndef SYNTHESIS
  initial begin
    assert (MAX_FLOW_GROUPS == 4)
    else $fatal(1, "txd_page_free: the lowest position is built for four groups");
  end

  logic [NUM_SEGS-1:0] open_r;

  // Segments between their start and their descriptor free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      if (s1_valid_r && (s1_kind_r == KIND_OPEN)) open_r[s1_seg_r] <= 1'b1;
      if (o_seg_free_valid && i_seg_free_ready) open_r[o_seg_free] <= 1'b0;
    end
  end

  a_in_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(open_level) <= IN_DEPTH && 32'(release_level) <= IN_DEPTH)
  else $error("txd_page_free: start or release queue past its depth");
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> job_in_ready)
  else $error("txd_page_free: free job queue overflow");
  a_open_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_kind_r == KIND_OPEN) |-> !open_r[s1_seg_r])
  else $error("txd_page_free: segment %0d started twice", s1_seg_r);
  a_event_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_kind_r != KIND_OPEN) |-> open_r[s1_seg_r])
  else $error("txd_page_free: event for segment %0d, which is not started", s1_seg_r);
  a_group_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_kind_r inside {KIND_PASS, KIND_END}) |-> state_old.mask[s1_gidx_r])
  else $error("txd_page_free: report of group %0d outside the segment's mask", s1_gidx_r);
  a_pass_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_kind_r == KIND_PASS) |->
      !state_old.ended[s1_gidx_r] && (state_old.pos[s1_gidx_r] < arrival_rdata.pages))
  else $error("txd_page_free: page passed beyond the end of segment %0d", s1_seg_r);
  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_kind_r == KIND_END) |-> !state_old.ended[s1_gidx_r])
  else $error("txd_page_free: thread of segment %0d ended twice", s1_seg_r);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_kind_r == KIND_RELEASE) |-> !state_old.released)
  else $error("txd_page_free: segment %0d released twice", s1_seg_r);
  a_freed_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_kind_r != KIND_OPEN) |-> state_new.freed >= state_old.freed)
  else $error("txd_page_free: free cursor of segment %0d moved back", s1_seg_r);
`endif

endmodule
