// Thread creation, lane credits and create queues

module txd_fcm_create
  import txd_pkg::*;
  import txd_fcm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Segments to scan, and their start records leaving
    input  logic  i_load,
    input  plan_t i_plan,
    input  logic  i_start_sent,
    output logic  o_room,

    // Threads to the clusters, and credits back
    output logic           [NUM_CLUSTERS-1:0] o_create_valid,
    input  logic           [NUM_CLUSTERS-1:0] i_create_ready,
    output thread_create_t                    o_create       [NUM_CLUSTERS],
    input  logic           [   NUM_LANES-1:0] i_credit_return[NUM_CLUSTERS],
    input  group_desc_t                       i_group_desc   [  NUM_VSLOTS][NUM_GROUPS]
);

  localparam int CREATE_DEPTH = 2;
  localparam int CREATE_LEVEL_W = $clog2(CREATE_DEPTH + 1);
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

  // Room for one more segment behind the current one
  assign o_room  = !next_valid_r || c2_free;

  // Create up to two threads a cycle once the start record leaves, the next
  // group on each port. A second segment waits behind the current one, so the
  // announce stage can pass unscanned segments while threads are created. The
  // first may go in the start record's own cycle because the create queue adds
  // a cycle before the cluster sees it.
  assign c2_left = c2_r.count - 3'(c2_gidx_r);
  assign c2_go   = c2_valid_r && (c2_sent_r || i_start_sent);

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
          c2_sent_r <= next_sent_r || i_start_sent;
          next_valid_r <= i_load;
          next_sent_r <= 1'b0;
        end else begin
          c2_valid_r <= i_load;
          c2_sent_r  <= 1'b0;
        end
      end else begin
        if (create_fire) begin
          c2_gidx_r <= c2_gidx_r + gidx_t'(create_count);
        end
        if (next_valid_r) begin
          if (i_start_sent) begin
            next_sent_r <= 1'b1;
          end
        end else begin
          if (i_start_sent) begin
            c2_sent_r <= 1'b1;
          end
          if (i_load) begin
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
      c2_r <= next_valid_r ? next_r : i_plan;
    end
    if (i_load && (next_valid_r ? c2_free : !c2_free)) begin
      next_r <= i_plan;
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
  a_start_before_threads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) create_fire |-> c2_go)
  else $error("txd_fcm_create: thread created before its segment start");
  a_next_after_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> c2_valid_r && c2_sent_r)
  else $error("txd_fcm_create: waiting segment ahead of an unsent one");
  a_groups_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      create_fire |-> create_count <= c2_left && c2_left != '0)
  else $error("txd_fcm_create: thread created past the segment's groups");
  for (genvar l = 0; l < TOTAL_LANES; l++) begin : g_credit_check
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r[l]) <= LANE_THREADS)
    else $error("txd_fcm_create: lane credit above %0d", LANE_THREADS);
    a_credit_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_take[l] |-> credit_r[l] != '0)
    else $error("txd_fcm_create: thread created on a lane without credit");
    a_credit_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_back[l] |->
        32'(credit_r[l]) < LANE_THREADS || credit_take[l])
    else $error("txd_fcm_create: credit returned to a full lane");
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_create_check
    a_create_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        create_in[c] |->
        create_in_ready[c] && 32'(create_level[c]) < CREATE_DEPTH)
    else $error("txd_fcm_create: thread queue overflow");
  end
`endif

endmodule
