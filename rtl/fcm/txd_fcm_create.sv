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
  localparam int PORT_CLUSTER_W = (PORT_CLUSTERS > 1) ? $clog2(PORT_CLUSTERS) : 1;
  localparam int GROUP_LANES = (NUM_LANES > 4) ? 4 : NUM_LANES;
  localparam int GROUP_LANE_W = (GROUP_LANES > 1) ? $clog2(GROUP_LANES) : 1;
  localparam int LANE_GROUPS = NUM_LANES / GROUP_LANES;
  localparam int LANE_GROUP_W = (LANE_GROUPS > 1) ? $clog2(LANE_GROUPS) : 1;
  localparam int ROTATE_W = GROUP_LANE_W + LANE_GROUP_W;

  // Cluster k of port p
  function automatic int port_cluster(input int p, input int k);
    return p + CREATE_PORTS * k;
  endfunction

  // Credits are numbered lane by lane with the clusters interleaved
  function automatic int lane_global(input int c, input int l);
    return l * NUM_CLUSTERS + c;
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
  cluster_t port_pick_cluster[CREATE_PORTS];
  lane_t port_pick_lane[CREATE_PORTS];
  thread_create_t create_rec[CREATE_PORTS];
  logic [CREDIT_W-1:0] credit_r[TOTAL_LANES];
  logic [TOTAL_LANES-1:0] credit_free;
  lane_t pick_lane[NUM_CLUSTERS];
  logic [NUM_CLUSTERS-1:0] pick_ok;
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
      // Send the next single thread to the other port
      if (create_count == 3'd1) begin
        prefer_port_r <= port_fire[0];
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

  // Find the lane of each cluster with the most free credits
  // The search runs in two registered stages on counts up to two cycles old,
  // so it stays off the creation path. A lane can then be picked again before
  // its last thread shows in the counts, which is why the exact credit of the
  // picked lane is checked in the creation cycle. Ties go to the lane and the
  // group after the last creation of the cluster.
  for (genvar l = 0; l < TOTAL_LANES; l++) begin : g_credit_free
    assign credit_free[l] = credit_r[l] != '0;
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_balance
    typedef struct packed {
      logic [CREDIT_W-1:0]     credit;
      logic [GROUP_LANE_W-1:0] rank;
    } lane_key_t;

    typedef struct packed {
      logic [CREDIT_W-1:0]     credit;
      logic [LANE_GROUP_W-1:0] rank;
    } group_key_t;

    logic                          pick_valid_r;
    lane_t                         pick_lane_r;
    logic       [    ROTATE_W-1:0] rotate_r;
    logic       [GROUP_LANE_W-1:0] lane_rotate;
    logic       [LANE_GROUP_W-1:0] group_rotate;
    lane_key_t                     lane_key      [  NUM_LANES];
    lane_key_t                     group_best    [LANE_GROUPS];
    logic       [GROUP_LANE_W-1:0] group_lane    [LANE_GROUPS];
    logic       [    CREDIT_W-1:0] group_credit_r[LANE_GROUPS];
    logic       [GROUP_LANE_W-1:0] group_lane_r  [LANE_GROUPS];
    group_key_t                    group_key     [LANE_GROUPS];
    group_key_t                    best;
    logic       [LANE_GROUP_W-1:0] best_group;

    assign group_rotate = rotate_r[LANE_GROUP_W-1:0];
    assign lane_rotate  = rotate_r[ROTATE_W-1:LANE_GROUP_W];

    // Rank the lanes of a group by credit, then by turn
    always_comb begin
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_key[l].credit = credit_r[lane_global(c, l)];
        lane_key[l].rank   = ~(GROUP_LANE_W'(l) - lane_rotate);
      end
    end

    // Stage one finds the best lane of each group
    always_comb begin
      for (int g = 0; g < LANE_GROUPS; g++) begin
        group_best[g] = lane_key[g*GROUP_LANES];
        group_lane[g] = '0;
        for (int i = 1; i < GROUP_LANES; i++) begin
          if (lane_key[g*GROUP_LANES+i] > group_best[g]) begin
            group_best[g] = lane_key[g*GROUP_LANES+i];
            group_lane[g] = GROUP_LANE_W'(i);
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int g = 0; g < LANE_GROUPS; g++) begin
        group_credit_r[g] <= group_best[g].credit;
        group_lane_r[g]   <= group_lane[g];
      end
    end

    // Stage two picks the best group
    always_comb begin
      for (int g = 0; g < LANE_GROUPS; g++) begin
        group_key[g].credit = group_credit_r[g];
        group_key[g].rank   = ~(LANE_GROUP_W'(g) - group_rotate);
      end
      best = group_key[0];
      best_group = '0;
      for (int g = 1; g < LANE_GROUPS; g++) begin
        if (group_key[g] > best) begin
          best = group_key[g];
          best_group = LANE_GROUP_W'(g);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pick_valid_r <= 1'b0;
        rotate_r     <= '0;
      end else begin
        pick_valid_r <= best.credit != '0;
        if (create_in[c]) begin
          rotate_r <= rotate_r + 1'b1;
        end
      end
    end

    if (LANE_GROUPS > 1) begin : g_groups
      always_ff @(posedge i_clk) begin
        pick_lane_r <= lane_t'({best_group, group_lane_r[best_group]});
      end
    end else begin : g_one_group
      always_ff @(posedge i_clk) begin
        pick_lane_r <= lane_t'(group_lane_r[0]);
      end
    end

    assign pick_lane[c] = pick_lane_r;

    // Check the exact credit of the picked lane
    assign pick_ok[c] = pick_valid_r && credit_free[lane_global(
        c, int'(pick_lane_r)
    )] && create_in_ready[c];
  end

  // Take turns between the clusters of each port
  for (genvar p = 0; p < CREATE_PORTS; p++) begin : g_port
    logic [PORT_CLUSTERS-1:0] cluster_ok;
    logic [PORT_CLUSTER_W-1:0] pick;
    group_t group;
    // Start state, class map and match base of the group are not for the thread
    /* verilator lint_off UNUSEDSIGNAL */
    group_desc_t gd;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int k = 0; k < PORT_CLUSTERS; k++) begin
        cluster_ok[k] = pick_ok[port_cluster(p, k)];
      end
    end

    txd_rr_arb #(
        .N(PORT_CLUSTERS)
    ) u_cluster_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (cluster_ok),
        .i_advance  (port_fire[p]),
        // verilator lint_off PINCONNECTEMPTY
        .o_grant    (),
        // verilator lint_on PINCONNECTEMPTY
        .o_grant_idx(pick),
        .o_valid    (port_any[p])
    );

    assign port_pick_cluster[p] = cluster_t'(port_cluster(p, int'(pick)));
    assign port_pick_lane[p] = pick_lane[port_cluster(p, int'(pick))];

    // Build the thread record
    always_comb begin
      group = c2_r.groups[port_gidx[p]];
      gd = i_group_desc[c2_r.seg_start.slot][group];
      create_rec[p] = '0;
      create_rec[p].lane = port_pick_lane[p];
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
    assign create_in[c] = port_fire[P] && port_pick_cluster[P] == cluster_t'(c);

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

  // Take and return the lane credits
  always_comb begin
    for (int l = 0; l < TOTAL_LANES; l++) begin
      credit_back[l] = i_credit_return[l%NUM_CLUSTERS][l/NUM_CLUSTERS];
      credit_take[l] = create_in[l%NUM_CLUSTERS] && (pick_lane[l%NUM_CLUSTERS] == lane_t'(l / NUM_CLUSTERS));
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
