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

  localparam int CREATE_DEPTH = 2;
  localparam int CREATE_LEVEL_W = $clog2(CREATE_DEPTH + 1);
  localparam int FIN_DEPTH = 2;
  localparam int FIN_LEVEL_W = $clog2(FIN_DEPTH + 1);
  localparam int CREATE_PORTS = (NUM_CLUSTERS > 1) ? 2 : 1;
  localparam int PORT_CLUSTERS = NUM_CLUSTERS / CREATE_PORTS;
  localparam int PORT_LANES = TOTAL_LANES / CREATE_PORTS;
  localparam int PORT_LANE_W = (PORT_LANES > 1) ? $clog2(PORT_LANES) : 1;

  // Lane i of port p: the port's clusters take turns, lane by lane
  function automatic int port_lane_cluster(input int p, input int i);
    return p + CREATE_PORTS * (i % PORT_CLUSTERS);
  endfunction

  function automatic int port_lane_lane(input int i);
    return i / PORT_CLUSTERS;
  endfunction

  function automatic int port_lane_global(input int p, input int i);
    return port_lane_lane(i) * NUM_CLUSTERS + port_lane_cluster(p, i);
  endfunction

  // Threads still to create for a segment
  typedef struct packed {
    seg_start_t  seg_start;
    offset_t     len;
    page_t       first_page;
    page_t       second_page;
    logic [2:0]  count;
    group_list_t groups;
    state_list_t states;
  } plan_t;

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

  // Create stage
  logic c2_valid_r;
  logic c2_sent_r;
  gidx_t c2_gidx_r;
  plan_t c2_r;
  logic [2:0] c2_left;
  logic c2_free;
  logic next_valid_r;
  logic next_sent_r;
  plan_t next_r;
  logic start_sent;
  logic load_scan;
  logic c2_last;
  logic c2_go;
  logic create_fire;
  logic [2:0] create_count;
  logic prefer_port_r;

  // Ports, lanes and credits
  logic [CREATE_PORTS-1:0] port_fire;
  logic [CREATE_PORTS-1:0] port_any;
  gidx_t port_gidx[CREATE_PORTS];
  cluster_t port_cluster[CREATE_PORTS];
  thread_create_t create_rec[CREATE_PORTS];
  logic [TOTAL_LANES-1:0] lane_taken[CREATE_PORTS];
  logic [CREDIT_W-1:0] credit_r[TOTAL_LANES];
  logic [TOTAL_LANES-1:0] credit_back;
  logic [TOTAL_LANES-1:0] credit_take;
  logic [CREATE_LEVEL_W-1:0] create_level[NUM_CLUSTERS];
  logic [NUM_CLUSTERS-1:0] create_in;
  logic [NUM_CLUSTERS-1:0] create_in_ready;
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
  assign thread_ok = !c1_r.scan || !next_valid_r || c2_free;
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

  // Create up to two threads a cycle once the start record leaves, the next
  // group on each port. A second segment waits behind the current one, so the
  // announce stage can pass unscanned segments while threads are created. The first may go in the start record's own cycle
  // because the create queue adds a cycle before the cluster sees it.
  assign c2_left = c2_r.count - 3'(c2_gidx_r);
  assign c2_go   = c2_valid_r && (c2_sent_r || start_sent);

  if (CREATE_PORTS > 1) begin : g_two_ports
    logic first_any;
    logic second_any;
    logic first_port;
    assign first_any  = port_any[prefer_port_r] || port_any[!prefer_port_r];
    assign second_any = port_any[0] && port_any[1];
    assign first_port = port_any[prefer_port_r] ? prefer_port_r : !prefer_port_r;
    always_comb begin
      port_fire = '0;
      port_gidx[0] = c2_gidx_r;
      port_gidx[1] = c2_gidx_r;
      if (c2_go && first_any) begin
        port_fire[first_port]  = 1'b1;
        port_gidx[!first_port] = c2_gidx_r + 1'b1;
        if (second_any && c2_left >= 3'd2) begin
          port_fire[!first_port] = 1'b1;
        end
      end
    end
  end else begin : g_one_port
    always_comb begin
      port_fire = c2_go && port_any[0];
      port_gidx[0] = c2_gidx_r;
    end
  end

  assign create_count = 3'($countones(port_fire));
  assign create_fire = port_fire != '0;
  assign c2_last = create_count >= c2_left;

  // Move the next segment up as the current one creates its last thread. The
  // start record that leaves belongs to the latest segment taken.
  assign start_sent = seg_start_valid_r && i_seg_start_ready;
  assign load_scan = c1_fire && c1_r.scan;
  assign c2_free = !c2_valid_r || (create_fire && c2_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
      c2_sent_r <= 1'b0;
      c2_gidx_r <= '0;
      next_valid_r <= 1'b0;
      next_sent_r <= 1'b0;
      prefer_port_r <= '0;
    end else begin
      if (c2_free) begin
        c2_gidx_r <= '0;
        if (next_valid_r) begin
          c2_valid_r <= 1'b1;
          c2_sent_r <= next_sent_r || start_sent;
          next_valid_r <= load_scan;
          next_sent_r <= 1'b0;
        end else begin
          c2_valid_r <= load_scan;
          c2_sent_r  <= 1'b0;
        end
      end else begin
        if (create_fire) begin
          c2_gidx_r <= c2_gidx_r + gidx_t'(create_count);
        end
        if (next_valid_r) begin
          if (start_sent) begin
            next_sent_r <= 1'b1;
          end
        end else begin
          if (start_sent) begin
            c2_sent_r <= 1'b1;
          end
          if (load_scan) begin
            next_valid_r <= 1'b1;
            next_sent_r  <= 1'b0;
          end
        end
      end
      // Alternate the port of single threads
      if (create_count == 3'd1) begin
        prefer_port_r <= !port_fire[prefer_port_r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c2_free) begin
      c2_r <= next_valid_r ? next_r : c1_r.plan;
    end
    if (load_scan && (next_valid_r ? c2_free : !c2_free)) begin
      next_r <= c1_r.plan;
    end
  end

  // Pick a lane with a credit on each port, interleaving the port's clusters
  for (genvar p = 0; p < CREATE_PORTS; p++) begin : g_port
    logic [PORT_LANES-1:0] eligible;
    logic [PORT_LANES-1:0] grant;
    logic [PORT_LANE_W-1:0] pick;
    cluster_t pick_cluster;
    lane_t pick_lane;
    group_t group;
    // Start state, class map and match base of the group are not for the thread
    /* verilator lint_off UNUSEDSIGNAL */
    group_desc_t gd;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int i = 0; i < PORT_LANES; i++) begin
        eligible[i] = credit_r[port_lane_global(p, i)] != '0 &&
            create_in_ready[port_lane_cluster(p, i)];
      end
    end

    txd_rr_arb #(
        .N(PORT_LANES)
    ) u_lane_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (eligible),
        .i_advance  (port_fire[p]),
        .o_grant    (grant),
        .o_grant_idx(pick),
        .o_valid    (port_any[p])
    );

    assign pick_cluster = cluster_t'(port_lane_cluster(p, 32'(pick)));
    assign pick_lane = lane_t'(port_lane_lane(32'(pick)));
    assign port_cluster[p] = pick_cluster;

    always_comb begin
      for (int l = 0; l < TOTAL_LANES; l++) begin
        lane_taken[p][l] = 1'b0;
      end
      for (int i = 0; i < PORT_LANES; i++) begin
        if (port_fire[p] && grant[i]) lane_taken[p][port_lane_global(p, i)] = 1'b1;
      end
    end

    // Build the thread record
    always_comb begin
      group = c2_r.groups[port_gidx[p]];
      gd = i_group_desc[c2_r.seg_start.slot][group];
      create_rec[p] = '0;
      create_rec[p].lane = pick_lane;
      create_rec[p].svec.rescan = c2_r.seg_start.rescan;
      create_rec[p].svec.slot = c2_r.seg_start.slot;
      create_rec[p].svec.gidx = port_gidx[p];
      create_rec[p].svec.group = group;
      create_rec[p].svec.state = c2_r.states[port_gidx[p]];
      create_rec[p].ctx_idx = c2_r.seg_start.ctx_idx;
      create_rec[p].flow_id = c2_r.seg_start.flow_id;
      create_rec[p].flow_base = c2_r.seg_start.flow_base;
      create_rec[p].seq = c2_r.seg_start.seq;
      create_rec[p].seg_id = c2_r.seg_start.seg_id;
      create_rec[p].len = c2_r.len;
      create_rec[p].first_page = c2_r.first_page;
      create_rec[p].second_page = c2_r.second_page;
      create_rec[p].group_mask = c2_r.seg_start.group_mask;
      create_rec[p].table_base = gd.table_base;
      create_rec[p].state_bits = gd.state_bits;
      create_rec[p].row_shift = gd.row_shift;
      create_rec[p].base_hash = gd.base_hash;
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_create
    localparam int P = c % CREATE_PORTS;
    assign create_in[c] = port_fire[P] && port_cluster[P] == cluster_t'(c);

    txd_fifo #(
        .WIDTH($bits(thread_create_t)),
        .DEPTH(CREATE_DEPTH)
    ) u_create_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (create_in[c]),
        .o_in_ready (create_in_ready[c]),
        .i_in_data  (create_rec[P]),
        .o_out_valid(o_create_valid[c]),
        .i_out_ready(i_create_ready[c]),
        .o_out_data (o_create[c]),
        .o_level    (create_level[c])
    );
  end

  // Lane credits, numbered lane by lane with the clusters interleaved
  always_comb begin
    for (int l = 0; l < TOTAL_LANES; l++) begin
      credit_back[l] = i_credit_return[l%NUM_CLUSTERS][l/NUM_CLUSTERS];
      credit_take[l] = 1'b0;
      for (int p = 0; p < CREATE_PORTS; p++) begin
        if (lane_taken[p][l]) credit_take[l] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < TOTAL_LANES; l++) begin
        credit_r[l] <= CREDIT_W'(LANE_THREADS);
      end
    end else begin
      for (int l = 0; l < TOTAL_LANES; l++) begin
        credit_r[l] <= credit_r[l] + CREDIT_W'(credit_back[l]) - CREDIT_W'(credit_take[l]);
      end
    end
  end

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
  a_start_before_threads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) create_fire |-> c2_go)
  else $error("txd_fcm_start: thread created before its segment start");
  a_next_after_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> c2_valid_r && c2_sent_r)
  else $error("txd_fcm_start: waiting segment ahead of an unsent one");
  a_groups_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      create_fire |-> create_count <= c2_left && c2_left != '0)
  else $error("txd_fcm_start: thread created past the segment's groups");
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

  for (genvar l = 0; l < TOTAL_LANES; l++) begin : g_credit_check
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r[l]) <= LANE_THREADS)
    else $error("txd_fcm_start: lane credit above %0d", LANE_THREADS);
    a_credit_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_take[l] |-> credit_r[l] != '0)
    else $error("txd_fcm_start: thread created on a lane without credit");
    a_credit_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_back[l] |->
        32'(credit_r[l]) < LANE_THREADS || credit_take[l])
    else $error("txd_fcm_start: credit returned to a full lane");
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_create_check
    a_create_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        create_in[c] |->
        create_in_ready[c] && 32'(create_level[c]) < CREATE_DEPTH)
    else $error("txd_fcm_start: thread queue overflow");
  end
`endif

endmodule
