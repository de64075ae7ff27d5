// Match merge order properties

module txd_match_merge_props
  import txd_pkg::*;
  import txd_match_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_start_valid,
    input logic                             o_start_ready,
    input seg_start_t                       i_start,
    input logic          [NUM_CLUSTERS-1:0] i_accept_valid,
    input logic          [NUM_CLUSTERS-1:0] o_accept_ready,
    input accept_t                          i_accept       [NUM_CLUSTERS],
    input logic                             o_done_valid,
    input thread_done_t                     o_done,
    input logic                             o_release_valid,
    input logic                             exec_valid,
    input pop_t                             exec,
    input item_t                            exec_item
);

  localparam int ORD_W = 8;
  localparam int COUNT_W = POOL_W + 1;

  // Records taken this cycle
  logic     [NUM_CLUSTERS-1:0] take;
  logic                        start_take;
  seg_id_t                     start_seg;
  ctx_idx_t                    start_ctx;

  assign take = i_accept_valid & o_accept_ready;
  assign start_take = i_start_valid && o_start_ready;
  assign start_seg = i_start.seg_id;
  assign start_ctx = i_start.ctx_idx;

  // Segments in flight, by descriptor
  logic     [        NUM_SEGS-1:0] seg_busy_r;
  ctx_idx_t                        seg_ctx_r  [NUM_SEGS];
  seq_t                            seg_seq_r  [NUM_SEGS];
  gmask_t                          seg_mask_r [NUM_SEGS];
  logic     [           ORD_W-1:0] seg_ord_r  [NUM_SEGS];
  logic     [         COUNT_W-1:0] seg_count_r[NUM_SEGS];
  gmask_t                          seg_ended_r[NUM_SEGS];
  gmask_t                          seg_done_r [NUM_SEGS];
  offset_t                         rec_off_r  [NUM_SEGS] [MAX_FLOW_GROUPS];

  // Flows: segments started and tokens out, and the key of the last item out
  logic     [           ORD_W-1:0] started_r  [CTX_ENTRIES];
  logic     [           ORD_W-1:0] tokens_r   [CTX_ENTRIES];
  seg_id_t                         newest_r   [CTX_ENTRIES];
  key_off_t                        last_key_r [CTX_ENTRIES];
  logic     [         COUNT_W-1:0] live_r;

  // Item leaving the merge
  ctx_idx_t                        out_ctx;
  seg_id_t                         out_seg;
  key_off_t                        out_key;
  logic                            out_record;

  assign out_ctx = exec_item.ctx_idx;
  assign out_seg = exec_item.seg_id;
  assign out_key = (exec_item.accept && !exec_item.token) ? key_off_t'(exec_item.seg_offset)
                                                          : KEY_END;
  assign out_record = exec_valid && !exec_item.token;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_busy_r <= '0;
      for (int c = 0; c < CTX_ENTRIES; c++) begin
        started_r[c]  <= '0;
        tokens_r[c]   <= '0;
        last_key_r[c] <= '0;
      end
      live_r <= '0;
    end else begin
      // Count records by segment, and the pool entries they hold
      for (int s = 0; s < NUM_SEGS; s++) begin
        logic [COUNT_W-1:0] count;
        count = seg_count_r[s];
        for (int k = 0; k < NUM_CLUSTERS; k++) begin
          if (take[k] && i_accept[k].seg_id == seg_id_t'(s)) count += 1'b1;
        end
        if (out_record && out_seg == seg_id_t'(s)) count -= 1'b1;
        seg_count_r[s] <= count;
      end
      live_r <= live_r + COUNT_W'($countones(take)) - COUNT_W'(o_release_valid);

      // Note the groups that ended and the completions that left
      for (int k = 0; k < NUM_CLUSTERS; k++) begin
        if (take[k]) begin
          rec_off_r[i_accept[k].seg_id][i_accept[k].gidx] <= i_accept[k].seg_offset;
          if (i_accept[k].last) seg_ended_r[i_accept[k].seg_id][i_accept[k].gidx] <= 1'b1;
        end
      end
      if (o_done_valid) seg_done_r[o_done.seg_id][o_done.gidx] <= 1'b1;

      // Move the flow on past each item and token
      if (exec_valid) begin
        last_key_r[out_ctx] <= exec.token ? '0 : out_key;
        if (exec.token) begin
          tokens_r[out_ctx] <= tokens_r[out_ctx] + 1'b1;
          seg_busy_r[out_seg] <= 1'b0;
        end
      end

      // Open a segment
      if (start_take) begin
        seg_busy_r[start_seg] <= 1'b1;
        seg_ctx_r[start_seg] <= start_ctx;
        seg_seq_r[start_seg] <= i_start.seq;
        seg_mask_r[start_seg] <= i_start.group_mask;
        seg_ord_r[start_seg] <= started_r[start_ctx];
        seg_count_r[start_seg] <= '0;
        seg_ended_r[start_seg] <= '0;
        seg_done_r[start_seg] <= '0;
        for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
          rec_off_r[start_seg][g] <= '0;
        end
        started_r[start_ctx] <= started_r[start_ctx] + 1'b1;
        newest_r[start_ctx] <= start_seg;
      end
    end
  end

  // Check the environment: a segment starts once the previous one of its
  // flow has finished in every group, with the next sequence number, and
  // each thread sends its records in offset order with a marker last
  logic                    env_start_ok;
  logic [NUM_CLUSTERS-1:0] env_accept_ok;
  logic                    env_room_ok;

  always_comb begin
    logic     busy;
    seg_id_t  newest;
    busy = started_r[start_ctx] != tokens_r[start_ctx];
    newest = newest_r[start_ctx];
    env_start_ok = !seg_busy_r[start_seg]
        && (!busy || (seg_done_r[newest] == seg_mask_r[newest]
                      && i_start.seq == seg_seq_r[newest] + 1'b1));
    for (int k = 0; k < NUM_CLUSTERS; k++) begin
      accept_t a;
      a = i_accept[k];
      env_accept_ok[k] = seg_busy_r[a.seg_id] && seg_ctx_r[a.seg_id] == a.ctx_idx
          && newest_r[a.ctx_idx] == a.seg_id && a.seq == seg_seq_r[a.seg_id]
          && a.group_mask == seg_mask_r[a.seg_id] && seg_mask_r[a.seg_id][a.gidx]
          && !seg_ended_r[a.seg_id][a.gidx] && (a.accept || a.last)
          && a.seg_offset >= rec_off_r[a.seg_id][a.gidx];
    end
    env_room_ok = int'(live_r) + $countones(i_accept_valid) <= MATCH_POOL;
  end

  // Property terms
  logic order_ok;
  logic count_ok;
  logic token_ok;
  logic due_ok;
  logic walk_ok;

  always_comb begin
    order_ok = seg_busy_r[out_seg] && seg_ctx_r[out_seg] == out_ctx
        && seg_ord_r[out_seg] == tokens_r[out_ctx] && exec_item.seq == seg_seq_r[out_seg]
        && out_key >= last_key_r[out_ctx];
    count_ok = exec_item.token || seg_count_r[out_seg] != '0;
    token_ok = !exec.token || (exec_item.token ? (seg_count_r[out_seg] == '0)
        : (exec_item.last && seg_count_r[out_seg] == COUNT_W'(1)));
    due_ok = exec.token || exec_item.token || seg_count_r[out_seg] != COUNT_W'(1)
        || seg_ended_r[out_seg] != seg_mask_r[out_seg];
    walk_ok = exec.walk == (exec_item.accept && !exec_item.token);
  end

`ifdef FORMAL
  // Hold reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Hold each offer until it is taken, as the match unit's input registers do
  logic       start_wait_r;
  seg_start_t start_held_r;

  always_ff @(posedge i_clk) begin
    start_wait_r <= i_rst_n && i_start_valid && !o_start_ready;
    start_held_r <= i_start;
  end

  for (genvar k = 0; k < NUM_CLUSTERS; k++) begin : g_accept_hold
    logic    wait_r;
    accept_t held_r;

    always_ff @(posedge i_clk) begin
      wait_r <= i_rst_n && i_accept_valid[k] && !o_accept_ready[k];
      held_r <= i_accept[k];
    end

    always_comb begin
      if (i_accept_valid[k]) assume (env_accept_ok[k]);
      if (wait_r) assume (i_accept_valid[k] && i_accept[k] == held_r);
    end
  end

  // Constrain the environment. Fields that only pass through to the walkers
  // are held at zero to shorten the proof.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_start_valid) assume (env_start_ok);
    if (start_wait_r) assume (i_start_valid && i_start == start_held_r);
    assume (env_room_ok);
    assume (i_start.flow_id == '0 && i_start.flow_base == '0 && !i_start.slot && !i_start.rescan);
    for (int k = 0; k < NUM_CLUSTERS; k++) begin
      assume (i_accept[k].flow_id == '0 && i_accept[k].flow_base == '0);
      assume (i_accept[k].state == '0 && i_accept[k].group == '0 && !i_accept[k].list);
      assume (!i_accept[k].slot && !i_accept[k].rescan);
    end
  end

  // Proof properties
  a_flow_order :
  assert property (@(posedge i_clk) !i_rst_n || !exec_valid || order_ok);
  a_leave_once :
  assert property (@(posedge i_clk) !i_rst_n || !exec_valid || count_ok);
  a_token_last :
  assert property (@(posedge i_clk) !i_rst_n || !exec_valid || token_ok);
  a_token_due :
  assert property (@(posedge i_clk) !i_rst_n || !exec_valid || due_ok);
  a_walk_accept :
  assert property (@(posedge i_clk) !i_rst_n || !exec_valid || walk_ok);

  // Reachability
  logic token_two_groups;
  logic token_with_next;

  always_comb begin
    token_two_groups = exec_valid && exec.token && !exec_item.token
        && $countones(seg_mask_r[out_seg]) == 2;
    token_with_next = exec_valid && exec.token && started_r[out_ctx] != tokens_r[out_ctx] + 1'b1
        && seg_count_r[newest_r[out_ctx]] != '0;
  end

  c_token_two_groups :
  cover property (@(posedge i_clk) i_rst_n && token_two_groups);
  c_token_with_next :
  cover property (@(posedge i_clk) i_rst_n && token_with_next);

`else
  // Concurrent properties
  a_env_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> env_start_ok)
  else $error("txd_match_merge_props: segment %0d of context %0d starts out of turn",
              $sampled(start_seg), $sampled(start_ctx));
  a_env_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) env_room_ok)
  else $error("txd_match_merge_props: more records offered than the pool holds");

  a_flow_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_valid |-> order_ok)
  else $error("txd_match_merge_props: context %0d item of segment %0d out of order",
              $sampled(out_ctx), $sampled(out_seg));
  a_leave_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_valid |-> count_ok)
  else $error("txd_match_merge_props: segment %0d record left twice", $sampled(out_seg));
  a_token_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_valid |-> token_ok)
  else $error("txd_match_merge_props: segment %0d token ahead of its records",
              $sampled(out_seg));
  a_token_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_valid |-> due_ok)
  else $error("txd_match_merge_props: segment %0d last record left without its token",
              $sampled(out_seg));
  a_walk_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_valid |-> walk_ok)
  else $error("txd_match_merge_props: segment %0d accept record left without a walk",
              $sampled(out_seg));

  for (genvar k = 0; k < NUM_CLUSTERS; k++) begin : g_cluster_check
    a_env_accept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept_valid[k] |-> env_accept_ok[k])
    else $error("txd_match_merge_props: cluster %0d record breaks its segment's order", k);
  end
`endif

endmodule

bind txd_match_merge txd_match_merge_props u_merge_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start_valid  (i_start_valid),
    .o_start_ready  (o_start_ready),
    .i_start        (i_start),
    .i_accept_valid (i_accept_valid),
    .o_accept_ready (o_accept_ready),
    .i_accept       (i_accept),
    .o_done_valid   (o_done_valid),
    .o_done         (o_done),
    .o_release_valid(o_release_valid),
    .exec_valid     (exec_valid_r),
    .exec           (exec_r),
    .exec_item      (item_rdata)
);
