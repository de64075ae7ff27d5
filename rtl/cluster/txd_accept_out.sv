// Accept record queues and output

module txd_accept_out
  import txd_pkg::*;
#(
    parameter int CLUSTER_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_create_valid,
    input lane_t          i_create_lane,
    input entry_t         i_create_entry,
    // Only the fields that go into records are kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input thread_create_t i_create,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic    [NUM_LANES-1:0] i_s5_push,
    input  accept_t                 i_s5_rec         [NUM_LANES],
    input  logic    [NUM_LANES-1:0] i_s5_shared_use,
    input  logic    [NUM_LANES-1:0] i_wake_push,
    input  accept_t                 i_wake_rec       [NUM_LANES],
    input  logic    [NUM_LANES-1:0] i_wake_shared_use,
    output logic    [          2:0] o_queue_free     [NUM_LANES],
    output logic                    o_shared_ok,

    input  logic                          i_release_valid,
    // The last flag of a release is for the match unit alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  pool_release_t                 i_release,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [NUM_LANES-1:0] o_release_valid,
    output entry_t                        o_release_entry,

    output logic   [NUM_LANES-1:0] o_marker_sent,
    output entry_t                 o_marker_entry,
    input  logic                   i_marker_ok,
    output logic                   o_marker_load,

    output logic    o_accept_valid,
    input  logic    i_accept_ready,
    output accept_t o_accept
);

  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int SHARED_W = $clog2(SHARED_CREDITS + 1);
  localparam int USE_W = $clog2(2 * NUM_LANES + 1);
  localparam int INFO_DEPTH = NUM_LANES * LANE_THREADS;

  typedef struct packed {
    entry_t  entry;
    logic    accept;
    logic    last;
    logic    reserve;
    offset_t seg_offset;
    group_t  group;
    gidx_t   gidx;
    logic    slot;
    logic    rescan;
    logic    err;
    state_t  state;
    logic    list;
  } lane_rec_t;

  typedef struct packed {
    ctx_idx_t                ctx_idx;
    flow_id_t                flow_id;
    logic [FLOW_BYTES_W-1:0] flow_base;
    seq_t                    seq;
    seg_id_t                 seg_id;
    gmask_t                  group_mask;
  } thread_info_t;

  // Return the lane record of an accept record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lane_rec_t to_lane_rec(input accept_t rec);
    lane_rec_t r;
    r.entry      = rec.tid.entry;
    r.accept     = rec.accept;
    r.last       = rec.last;
    r.reserve    = rec.reserve;
    r.seg_offset = rec.seg_offset;
    r.group      = rec.group;
    r.gidx       = rec.gidx;
    r.slot       = rec.slot;
    r.rescan     = rec.rescan;
    r.err        = rec.err;
    r.state      = rec.state;
    r.list       = rec.list;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  lane_rec_t                    queue_head    [NUM_LANES];
  logic         [    PTR_W-1:0] wptr_r        [NUM_LANES];
  logic         [    PTR_W-1:0] rptr_r        [NUM_LANES];
  logic         [  COUNT_W-1:0] count_r       [NUM_LANES];
  logic         [NUM_LANES-1:0] nonempty;
  logic         [NUM_LANES-1:0] pop;

  logic         [NUM_LANES-1:0] arb_grant;
  lane_t                        arb_lane;
  logic                         arb_valid;
  logic         [NUM_LANES-1:0] head_last;
  logic                         grant_last;
  logic                         out_advance;
  logic                         out_load;
  logic                         out_valid_r;
  lane_t                        out_lane_r;
  lane_rec_t                    out_rec_r;
  thread_info_t                 info_wdata;
  thread_info_t                 info_rdata;

  logic         [ SHARED_W-1:0] shared_r;
  logic         [    USE_W-1:0] shared_uses;
  logic         [NUM_LANES-1:0] s5_use_r;
  logic         [NUM_LANES-1:0] wake_use_r;
  logic                         shared_return;

  // Lane queues, with a wake and a write-back push in one cycle
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_queue
    lane_rec_t queue_r[DEPTH];

    assign queue_head[l]   = queue_r[rptr_r[l]];
    assign nonempty[l]     = count_r[l] != '0;
    assign pop[l]          = out_load && arb_grant[l];
    assign o_queue_free[l] = 3'(DEPTH) - 3'(count_r[l]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wptr_r[l]  <= '0;
        rptr_r[l]  <= '0;
        count_r[l] <= '0;
      end else begin
        wptr_r[l] <= wptr_r[l] + PTR_W'(i_wake_push[l]) + PTR_W'(i_s5_push[l]);
        rptr_r[l] <= rptr_r[l] + PTR_W'(pop[l]);
        count_r[l] <= count_r[l] + COUNT_W'(i_wake_push[l]) + COUNT_W'(i_s5_push[l])
            - COUNT_W'(pop[l]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_wake_push[l]) begin
        queue_r[wptr_r[l]] <= to_lane_rec(i_wake_rec[l]);
      end
      if (i_s5_push[l]) begin
        queue_r[wptr_r[l]+PTR_W'(i_wake_push[l])] <= to_lane_rec(i_s5_rec[l]);
      end
    end
  end

  // Thread information, written at creation and read with the record
  assign info_wdata.ctx_idx    = i_create.ctx_idx;
  assign info_wdata.flow_id    = i_create.flow_id;
  assign info_wdata.flow_base  = i_create.flow_base;
  assign info_wdata.seq        = i_create.seq;
  assign info_wdata.seg_id     = i_create.seg_id;
  assign info_wdata.group_mask = i_create.group_mask;

  txd_ram_1r1w #(
      .WIDTH($bits(thread_info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info_ram (
      .i_clk  (i_clk),
      .i_we   (i_create_valid),
      .i_waddr({i_create_lane, i_create_entry}),
      .i_wdata(info_wdata),
      .i_re   (out_load),
      .i_raddr({arb_lane, queue_head[arb_lane].entry}),
      .o_rdata(info_rdata)
  );

  // Rotate over the lanes onto the output
  txd_rr_arb #(
      .N(NUM_LANES)
  ) u_lane_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (nonempty),
      .i_advance  (out_load),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_lane),
      .o_valid    (arb_valid)
  );

  // A marker waits for room for its thread end report
  assign out_advance = !out_valid_r || i_accept_ready;
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      head_last[l] = queue_head[l].last;
    end
  end

  assign grant_last = (arb_grant & head_last) != '0;
  assign out_load = out_advance && arb_valid && (!grant_last || i_marker_ok);
  assign o_marker_load = out_load && grant_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_advance) begin
      out_valid_r <= out_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_lane_r <= arb_lane;
      out_rec_r  <= queue_head[arb_lane];
    end
  end

  // Assemble the record
  always_comb begin
    o_accept             = '0;
    o_accept.accept      = out_rec_r.accept;
    o_accept.last        = out_rec_r.last;
    o_accept.reserve     = out_rec_r.reserve;
    o_accept.tid.cluster = CLUSTER_W'(CLUSTER_ID);
    o_accept.tid.lane    = out_lane_r;
    o_accept.tid.entry   = out_rec_r.entry;
    o_accept.ctx_idx     = info_rdata.ctx_idx;
    o_accept.flow_id     = info_rdata.flow_id;
    o_accept.flow_base   = info_rdata.flow_base;
    o_accept.seq         = info_rdata.seq;
    o_accept.seg_id      = info_rdata.seg_id;
    o_accept.seg_offset  = out_rec_r.seg_offset;
    o_accept.group       = out_rec_r.group;
    o_accept.gidx        = out_rec_r.gidx;
    o_accept.group_mask  = info_rdata.group_mask;
    o_accept.slot        = out_rec_r.slot;
    o_accept.rescan      = out_rec_r.rescan;
    o_accept.err         = out_rec_r.err;
    o_accept.state       = out_rec_r.state;
    o_accept.list        = out_rec_r.list;
  end

  assign o_accept_valid = out_valid_r;

  // Report a marker once it has left the cluster
  always_comb begin
    o_marker_sent = '0;
    o_marker_sent[out_lane_r] = out_valid_r && i_accept_ready && out_rec_r.last;
  end
  assign o_marker_entry = out_rec_r.entry;

  // Route releases of reserved entries to their lane
  always_comb begin
    o_release_valid = '0;
    o_release_valid[i_release.tid.lane] = i_release_valid && i_release.reserve
        && (i_release.tid.cluster == CLUSTER_W'(CLUSTER_ID));
  end
  assign o_release_entry = i_release.tid.entry;

  // Shared credits. A record takes one only while enough remain for the
  // write-backs and wakes of every lane in two cycles, because the counter
  // subtracts the uses one cycle late to keep the popcount off the
  // write-back path. No prefix count is needed.
  assign shared_return = i_release_valid && !i_release.reserve
      && (i_release.tid.cluster == CLUSTER_W'(CLUSTER_ID));
  assign shared_uses = USE_W'($countones(s5_use_r)) + USE_W'($countones(wake_use_r));
  assign o_shared_ok = shared_r >= SHARED_W'(4 * NUM_LANES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_use_r   <= '0;
      wake_use_r <= '0;
      shared_r   <= SHARED_W'(SHARED_CREDITS);
    end else begin
      s5_use_r   <= i_s5_shared_use;
      wake_use_r <= i_wake_shared_use;
      shared_r   <= shared_r + SHARED_W'(shared_return) - SHARED_W'(shared_uses);
    end
  end

`ifndef SYNTHESIS
  a_accept_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept_valid && !i_accept_ready |=> o_accept_valid && $stable(
      o_accept
  ))
  else $error("txd_accept_out: record changed while stalled");
  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_r <= SHARED_W'(SHARED_CREDITS))
  else $error("txd_accept_out: more shared credits than issued");
  a_shared_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shared_uses != '0 |-> int'(shared_r) >= int'(shared_uses))
  else $error("txd_accept_out: shared credit taken without cover");
  a_shared_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_s5_shared_use | i_wake_shared_use) != '0 |-> o_shared_ok)
  else $error("txd_accept_out: shared credit taken while short");
  a_shared_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shared_return |-> shared_r < SHARED_W'(SHARED_CREDITS))
  else $error("txd_accept_out: shared credit returned twice");
  a_shared_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_s5_shared_use & ~i_s5_push) == '0) && ((i_wake_shared_use & ~i_wake_push) == '0))
  else $error("txd_accept_out: shared credit without a record");
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_check
    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[l] <= COUNT_W'(DEPTH))
    else $error("txd_accept_out: lane %0d queue past its depth", l);
  end
`endif

endmodule
