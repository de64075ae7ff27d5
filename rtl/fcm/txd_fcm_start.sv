// Segment start, version binding and thread creation

module txd_fcm_start
  import txd_pkg::*;
  import txd_fcm_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_hit_valid,
    output logic                              o_hit_ready,
    input  ctx_hit_t                          i_hit,
    output logic                              o_commit_req,
    input  logic                              i_commit_gnt,
    output ctx_commit_t                       o_commit,
    output logic                              o_seg_start_valid,
    input  logic                              i_seg_start_ready,
    output seg_start_t                        o_seg_start,
    output logic           [NUM_CLUSTERS-1:0] o_create_valid,
    input  logic           [NUM_CLUSTERS-1:0] i_create_ready,
    output thread_create_t                    o_create           [NUM_CLUSTERS],
    input  logic           [   NUM_LANES-1:0] i_credit_return    [NUM_CLUSTERS],
    output logic                              o_info_valid,
    output ctx_idx_t                          o_info_idx,
    output seg_info_t                         o_info,
    output logic                              o_fin_valid,
    input  logic                              i_fin_ready,
    output fin_t                              o_fin,
    input  logic                              i_unbind_busy,
    output logic                              o_bind_valid,
    output logic                              o_bind_slot,
    output logic                              o_unbind_valid,
    output logic                              o_unbind_slot,
    output logic                              o_seg_started,
    output logic                              o_seg_started_slot,
    output logic                              o_invalid_ctx_start,
    output logic                              o_rebind,
    input  group_desc_t                       i_group_desc       [  NUM_VSLOTS][  NUM_GROUPS],
    input  profile_t                          i_profile          [  NUM_VSLOTS][NUM_PROFILES],
    input  logic                              i_active_valid,
    input  logic                              i_active_slot,
    input  flow_bytes_t                       i_byte_limit
);

  localparam int FIN_DEPTH = 2;
  localparam int FIN_LEVEL_W = $clog2(FIN_DEPTH + 1);
  // Announce stage contents
  typedef struct packed {
    plan_t       plan;
    ctx_commit_t commit;
    logic        has_commit;
    logic        bind_flow;
    logic        unbind;
    logic        unbind_slot;
    logic        invalid_ctx;
    logic        rebind;
    logic        scan;
    fin_t        fin;
    seg_info_t   info;
  } announce_t;

  // Binding stage
  logic b_valid_r;
  ctx_hit_t b_r;
  logic b_adv;
  announce_t b_out;

  // Announce stage
  logic c1_valid_r;
  announce_t c1_r;
  logic c1_fire;
  logic seg_out_free;
  logic unbind_ok;
  logic thread_ok;
  logic fin_ok;
  logic seg_start_valid_r;
  seg_start_t seg_start_r;
  logic start_sent;
  logic load_scan;
  logic create_room;

  logic fin_in_ready;
  logic [FIN_LEVEL_W-1:0] fin_level;
  logic fin_wait_r;
  fin_t fin_wait_data_r;

  // Work out binding, groups and start states
  always_comb begin
    // The stored rescan and error flags describe the previous segment, and the
    // truncation flag is for the egress
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_body_t body;
    seg_desc_t desc;
    /* verilator lint_on UNUSEDSIGNAL */
    state_list_t states;
    logic restart;
    logic rebind;
    logic fresh;
    logic slot;
    svc_t svc;
    profile_t profile;
    logic [2:0] count;
    group_list_t groups;
    gmask_t mask;
    logic scan;
    flow_bytes_t flow_base;
    flow_bytes_t bound_base;
    flow_bytes_t advance;
    logic [FLOW_BYTES_W:0] bound_sum;

    body = b_r.body;
    states = b_r.states;
    desc = b_r.desc;
    restart = !b_r.set_failed && (desc.flow_start || !b_r.live || b_r.read_err);
    rebind = !b_r.set_failed && !restart && i_active_valid && body.slot != i_active_slot &&
        body.bound_bytes >= i_byte_limit;
    fresh = restart || rebind;
    slot = (fresh || b_r.set_failed) ? i_active_slot : body.slot;
    svc = restart ? desc.svc : body.svc;
    profile = i_profile[i_active_slot][svc];
    count = fresh ? profile.count : body.group_count;
    if (count > 3'(MAX_FLOW_GROUPS)) begin
      count = 3'(MAX_FLOW_GROUPS);
    end
    groups = fresh ? profile.groups : body.groups;
    scan   = !b_r.set_failed && desc.len != '0 && !desc.malformed && count != '0;
    mask   = '0;
    for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
      mask[g] = scan && (3'(g) < count);
    end

    // Advance the offsets by every kept byte, saturating the byte count
    flow_base = restart ? '0 : body.flow_offset;
    bound_base = fresh ? '0 : body.bound_bytes;
    advance = b_r.set_failed ? '0 : flow_bytes_t'(desc.len);
    bound_sum = {1'b0, bound_base} + {1'b0, advance};

    for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
      if (fresh) begin
        states[g] = i_group_desc[i_active_slot][groups[g]].start_state;
      end
    end

    b_out.plan.seg_start.ctx_idx = b_r.ctx_idx;
    b_out.plan.seg_start.flow_id = desc.flow_id;
    b_out.plan.seg_start.seq = b_r.set_failed ? '0 : body.seq;
    b_out.plan.seg_start.group_mask = mask;
    b_out.plan.seg_start.seg_id = desc.seg_id;
    b_out.plan.seg_start.slot = slot;
    b_out.plan.seg_start.rescan = rebind;
    b_out.plan.seg_start.err = b_r.read_err || b_r.write_err || b_r.set_failed;
    b_out.plan.seg_start.flow_base = flow_base;
    b_out.plan.len = desc.len;
    b_out.plan.first_page = desc.first_page;
    b_out.plan.second_page = desc.second_page;
    b_out.plan.count = scan ? count : '0;
    b_out.plan.groups = groups;
    b_out.plan.states = states;
    b_out.scan = scan;

    b_out.commit.ctx_idx = b_r.ctx_idx;
    b_out.commit.body.groups = groups;
    b_out.commit.body.flow_offset = flow_base + advance;
    b_out.commit.body.bound_bytes = bound_sum[FLOW_BYTES_W] ? '1 : bound_sum[FLOW_BYTES_W-1:0];
    b_out.commit.body.seq = body.seq + 1'b1;
    b_out.commit.body.group_count = fresh ? count : body.group_count;
    b_out.commit.body.svc = svc;
    b_out.commit.body.err = b_r.read_err;
    b_out.commit.body.rescan = rebind;
    b_out.commit.body.slot = slot;
    // The flow end takes effect now, because the context stays held until the finish
    b_out.commit.body.live = !desc.flow_end;
    b_out.commit.write_states = fresh && !scan;
    b_out.commit.states = states;
    b_out.has_commit = !b_r.set_failed;

    b_out.bind_flow = fresh;
    b_out.unbind = (restart && b_r.live) || rebind;
    b_out.unbind_slot = body.slot;
    b_out.invalid_ctx = !b_r.set_failed && !b_r.live && !desc.flow_start && !b_r.read_err;
    b_out.rebind = rebind;

    // A segment refused for its set never reads a context, so its flow flags are
    // not applied and its start record carries sequence 0
    b_out.fin.flow_id = desc.flow_id;
    b_out.fin.seg_id = desc.seg_id;
    b_out.fin.ctx_idx = b_r.ctx_idx;
    b_out.fin.flow_end = desc.flow_end && !b_r.set_failed;
    b_out.fin.slot = slot;
    b_out.fin.holds_ctx = !b_r.set_failed;

    b_out.info.groups = groups;
    b_out.info.slot = slot;
    b_out.info.flow_end = desc.flow_end;
    b_out.info.mask = mask;
  end

  // Take looked-up contexts into the binding stage
  assign b_adv = b_valid_r && (!c1_valid_r || c1_fire);
  assign o_hit_ready = !b_valid_r || b_adv;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (o_hit_ready) begin
      b_valid_r <= i_hit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_hit_ready && i_hit_valid) begin
      b_r <= i_hit;
    end
  end

  // Announce the segment, write its context and account the versions
  assign seg_out_free = !seg_start_valid_r || i_seg_start_ready;
  assign unbind_ok = !c1_r.unbind || !i_unbind_busy;
  assign thread_ok = !c1_r.scan || create_room;
  assign fin_ok = c1_r.scan || (32'(fin_level) + 32'(fin_wait_r)) < FIN_DEPTH;
  assign o_commit_req = c1_valid_r && c1_r.has_commit && seg_out_free && unbind_ok &&
      thread_ok && fin_ok;
  assign o_commit = c1_r.commit;
  assign c1_fire = c1_valid_r && seg_out_free && unbind_ok && thread_ok && fin_ok &&
      (!c1_r.has_commit || i_commit_gnt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      seg_start_valid_r <= 1'b0;
    end else begin
      if (!c1_valid_r || c1_fire) begin
        c1_valid_r <= b_adv;
      end
      if (c1_fire) begin
        seg_start_valid_r <= 1'b1;
      end else if (i_seg_start_ready) begin
        seg_start_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_adv) begin
      c1_r <= b_out;
    end
    if (c1_fire) begin
      seg_start_r <= c1_r.plan.seg_start;
    end
  end

  assign o_seg_start_valid = seg_start_valid_r;
  assign o_seg_start = seg_start_r;

  assign o_info_valid = c1_fire && c1_r.scan;
  assign o_info_idx = c1_r.plan.seg_start.ctx_idx;
  assign o_info = c1_r.info;

  assign o_bind_valid = c1_fire && c1_r.bind_flow;
  assign o_bind_slot = c1_r.plan.seg_start.slot;
  assign o_unbind_valid = c1_fire && c1_r.unbind;
  assign o_unbind_slot = c1_r.unbind_slot;
  assign o_seg_started = c1_fire;
  assign o_seg_started_slot = c1_r.plan.seg_start.slot;
  assign o_invalid_ctx_start = c1_fire && c1_r.invalid_ctx;
  assign o_rebind = c1_fire && c1_r.rebind;

  // Finish unscanned segments once their start record has left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_wait_r <= 1'b0;
    end else if (c1_fire && !c1_r.scan) begin
      fin_wait_r <= 1'b1;
    end else if (seg_start_valid_r && i_seg_start_ready) begin
      fin_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_fire && !c1_r.scan) begin
      fin_wait_data_r <= c1_r.fin;
    end
  end

  txd_fifo #(
      .WIDTH($bits(fin_t)),
      .DEPTH(FIN_DEPTH)
  ) u_fin_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (fin_wait_r && seg_start_valid_r && i_seg_start_ready),
      .o_in_ready (fin_in_ready),
      .i_in_data  (fin_wait_data_r),
      .o_out_valid(o_fin_valid),
      .i_out_ready(i_fin_ready),
      .o_out_data (o_fin),
      .o_level    (fin_level)
  );

  // Thread creation
  assign start_sent = seg_start_valid_r && i_seg_start_ready;
  assign load_scan  = c1_fire && c1_r.scan;

  txd_fcm_create u_create (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         (load_scan),
      .i_plan         (c1_r.plan),
      .i_start_sent   (start_sent),
      .o_room         (create_room),
      .o_create_valid (o_create_valid),
      .i_create_ready (i_create_ready),
      .o_create       (o_create),
      .i_credit_return(i_credit_return),
      .i_group_desc   (i_group_desc)
  );

`ifndef SYNTHESIS
  a_hit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hit_valid && !o_hit_ready |=> i_hit_valid && $stable(
      i_hit
  ))
  else $error("txd_fcm_start: context record changed while stalled");
  a_seg_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_start_valid && !i_seg_start_ready |=> o_seg_start_valid && $stable(
      o_seg_start
  ))
  else $error("txd_fcm_start: segment start changed while stalled");
  a_seg_start_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c1_fire |-> seg_out_free)
  else $error("txd_fcm_start: segment start overwritten");
  a_fin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fin_wait_r && seg_start_valid_r && i_seg_start_ready |-> fin_in_ready)
  else $error("txd_fcm_start: finish queue overflow");
  a_unbind_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_unbind_valid && i_unbind_busy))
  else $error("txd_fcm_start: two unbinds in one cycle");

`endif

endmodule
