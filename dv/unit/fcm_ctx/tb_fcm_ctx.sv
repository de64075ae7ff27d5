// Flow context manager testbench

module tb_fcm_ctx;

  import txd_pkg::*;

  localparam int MAX_FLOWS = 256;
  localparam int CTX_FLOWS = 8;
  localparam int SETS = CTX_ENTRIES / CTX_WAYS;
  localparam longint CTX_BASE = 40'h12_3400_0000;

  // Segment as the ingress holds it
  typedef struct {
    int flow;
    int svc;
    bit flow_start;
    bit flow_end;
    int len;
    bit malformed;
    int seg_id;
  } seg_t;

  // Reference flow context
  typedef struct {
    bit valid;
    bit slot;
    int svc;
    int count;
    int groups[MAX_FLOW_GROUPS];
    int states[MAX_FLOW_GROUPS];
    int seq;
    longint flow_offset;
    longint bound_bytes;
    bit write_err;
  } model_ctx_t;

  // Expected thread of a started segment
  typedef struct {
    bit seen;
    int group;
    int state;
    bit err;
    int final_state;
    int cluster;
    int lane;
  } exp_thread_t;

  // Segment in flight past its start
  typedef struct {
    int seg;
    seg_start_t start;
    int threads_left;
    int dones_left;
    longint last_due;
    bit scan;
    bit refused;
    exp_thread_t threads[MAX_FLOW_GROUPS];
  } live_seg_t;

  typedef struct {
    longint due;
    mem_rd_resp_t resp;
  } rd_pending_t;

  typedef struct {
    longint due;
    mem_wr_resp_t resp;
  } wr_pending_t;

  typedef struct {
    longint due;
    thread_done_t done;
  } done_pending_t;

  typedef struct {
    longint due;
    int ctx_idx;
    int flow;
  } drain_pending_t;

  // Clock and reset
  logic clk;
  logic rst_n;
  longint cycle;

  // Knobs
  string test_name;
  int num_flows;
  int flow_stride;
  int num_segs;
  int lat_min;
  int lat_max;
  int drain_min;
  int drain_max;
  int rd_err_pct;
  int wr_err_pct;
  int thread_err_pct;
  int zero_pct;
  int malformed_pct;
  int start_pct;
  int end_pct;
  int bp_pct;
  int flip_every;
  int byte_limit;
  int max_cycles;
  int max_len;
  bit even_flows;
  string expected_corner;
  int min_rate;
  int rate_skip;
  bit early_drain;
  int done_min;
  int done_max;
  int max_init;
  bit first_cycle;
  int slow_lanes;
  int max_lane_gap;
  int min_cluster_share;

  // DUT ports
  logic init_done;
  logic start_valid;
  logic start_ready;
  seg_desc_t start;
  logic finish_valid;
  logic finish_ready;
  seg_finish_t finish;
  logic seg_start_valid;
  logic seg_start_ready;
  seg_start_t seg_start;
  logic [NUM_CLUSTERS-1:0] create_valid;
  logic [NUM_CLUSTERS-1:0] create_ready;
  thread_create_t create[NUM_CLUSTERS];
  logic [NUM_LANES-1:0] credit_return[NUM_CLUSTERS];
  logic done_valid;
  logic done_ready;
  thread_done_t done;
  logic drained_valid;
  ctx_idx_t drained;
  logic ctx_rd_valid;
  logic ctx_rd_ready;
  mem_rd_req_t ctx_rd;
  logic ctx_rd_resp_valid;
  logic ctx_rd_resp_ready;
  mem_rd_resp_t ctx_rd_resp;
  logic ctx_wr_valid;
  logic ctx_wr_ready;
  mem_wr_req_t ctx_wr;
  logic ctx_wr_resp_valid;
  logic ctx_wr_resp_ready;
  mem_wr_resp_t ctx_wr_resp;
  group_desc_t group_desc[NUM_VSLOTS][NUM_GROUPS];
  profile_t profile[NUM_VSLOTS][NUM_PROFILES];
  logic active_slot;
  logic clear_start;
  logic clear_done;
  logic input_open;
  vcount_t vcount;
  err_pulse_t err;
  logic stat_miss;
  logic stat_writeback;
  logic stat_rebind;

  // Scoreboard state
  seg_t segs[$];
  int pending[MAX_FLOWS][$];
  bit busy[MAX_FLOWS];
  int inflight[MAX_FLOWS];
  int ready_flows[$];
  model_ctx_t model[MAX_FLOWS];
  bit read_err_seen[MAX_FLOWS];
  live_seg_t live[int];
  int started_count;
  int seg_start_count;
  int finished_count;
  int drained_count;
  int errors;
  int leak[NUM_VSLOTS];
  int bound_count[NUM_VSLOTS];
  int seg_count[NUM_VSLOTS];
  int exp_seg_count[NUM_VSLOTS];
  int invalid_starts;
  int exp_invalid_starts;
  int read_errs;
  int exp_read_errs;
  int write_errs;
  int exp_write_errs;
  int set_failures;
  int misses;
  int writebacks;
  int rebinds;
  int exp_rebinds;
  int lane_busy[NUM_CLUSTERS][NUM_LANES];
  logic [LINE_W-1:0] mem[longint];
  rd_pending_t rd_q[$];
  wr_pending_t wr_q[$];
  done_pending_t done_q[$];
  drain_pending_t drain_q[$];
  int clear_writes;
  bit clearing;
  bit pausing;
  int ctx_owner[CTX_ENTRIES];
  int ctx_undrained[CTX_ENTRIES];
  int flow_ctx[MAX_FLOWS];
  int flow_undrained[MAX_FLOWS];
  int lane_ended[NUM_CLUSTERS][NUM_LANES];
  int cluster_creates[NUM_CLUSTERS];
  int gap_checks;
  int gap_max;
  longint gap_sum;
  int gap_misses;
  int full_set_waits;
  int reset_at;
  int resets;
  int dropped;
  int finished_count_base;
  bit offer_pending;
  longint start_cycle[MAX_FLOWS];
  longint set_full_last[SETS];
  int wb_out[MAX_FLOWS];
  int wr_tag_flow[int];
  int wb_races;
  int creates;
  longint first_create;
  longint last_create;
  int seg_started[MAX_FLOWS];
  int owed_threads;
  longint window_cycles;
  longint window_busy;
  int window_creates;
  int window_base;
  int window_dones;
  int window_done_base;
  int done_count;
  int window_done_stalls;
  bit window_open;
  longint reset_release;
  longint ready_cycle;
  longint first_accept;
  longint first_ready;
  longint last_start_cycle;
  int last_start_set;
  longint last_done_cycle;
  int last_done_ctx;
  longint last_drain_cycle;
  int last_drain_ctx;
  longint finish_cycle[MAX_FLOWS];
  int start_pairs_set;
  int done_pairs_set;
  int done_pairs_ctx;
  int drain_pairs_set;
  int quick_restarts;
  bit seg_id_used[NUM_SEGS];
  int next_seg_id;
  int init_checks;

  txd_fcm u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .o_init_done         (init_done),
      .i_start_valid       (start_valid),
      .o_start_ready       (start_ready),
      .i_start             (start),
      .o_finish_valid      (finish_valid),
      .i_finish_ready      (finish_ready),
      .o_finish            (finish),
      .o_seg_start_valid   (seg_start_valid),
      .i_seg_start_ready   (seg_start_ready),
      .o_seg_start         (seg_start),
      .o_create_valid      (create_valid),
      .i_create_ready      (create_ready),
      .o_create            (create),
      .i_credit_return     (credit_return),
      .i_done_valid        (done_valid),
      .o_done_ready        (done_ready),
      .i_done              (done),
      .i_seg_drained_valid (drained_valid),
      .i_seg_drained       (drained),
      .o_ctx_rd_valid      (ctx_rd_valid),
      .i_ctx_rd_ready      (ctx_rd_ready),
      .o_ctx_rd            (ctx_rd),
      .i_ctx_rd_resp_valid (ctx_rd_resp_valid),
      .o_ctx_rd_resp_ready (ctx_rd_resp_ready),
      .i_ctx_rd_resp       (ctx_rd_resp),
      .o_ctx_wr_valid      (ctx_wr_valid),
      .i_ctx_wr_ready      (ctx_wr_ready),
      .o_ctx_wr            (ctx_wr),
      .i_ctx_wr_resp_valid (ctx_wr_resp_valid),
      .o_ctx_wr_resp_ready (ctx_wr_resp_ready),
      .i_ctx_wr_resp       (ctx_wr_resp),
      .i_group_desc        (group_desc),
      .i_profile           (profile),
      .i_active_valid      (1'b1),
      .i_active_slot       (active_slot),
      .i_byte_limit        (32'(byte_limit)),
      .i_ctx_base          (addr_t'(CTX_BASE)),
      .i_ctx_flows         (5'(CTX_FLOWS)),
      .i_ctx_clear_start   (clear_start),
      .o_ctx_clear_done    (clear_done),
      .i_input_open        (input_open),
      .o_vcount            (vcount),
      .o_err               (err),
      .o_stat_ctx_miss     (stat_miss),
      .o_stat_ctx_writeback(stat_writeback),
      .o_stat_rebind       (stat_rebind)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors == 1) $error("tb_fcm_ctx: %s", msg);
  endfunction

  function automatic bit chance(input int pct);
    return $urandom_range(99) < pct;
  endfunction

  // Rule set of both slots
  function automatic int start_state_of(input int slot, input int group);
    return 24'h400000 | (slot << 12) | (group << 4) | 5;
  endfunction

  initial begin
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_desc[s][g].table_base  = addr_t'(64'h1_0000_0000 + (s * 16 + g) * 64'h100_0000);
        group_desc[s][g].state_bits  = 5'(10 + g);
        group_desc[s][g].row_shift   = 3'((s + g) % 7);
        group_desc[s][g].start_state = state_t'(start_state_of(s, g));
        group_desc[s][g].class_map   = addr_t'(64'h2_0000_0000 + g * 256);
        group_desc[s][g].match_base  = addr_t'(64'h3_0000_0000 + g * 4096);
        group_desc[s][g].base_hash   = bank_hash_t'(s * 16 + g);
      end
      for (int p = 0; p < NUM_PROFILES; p++) begin
        profile[s][p].count = (p == 63) ? 3'd0 : 3'(1 + (p + s) % 4);
        if ($test$plusargs("one_group") && p != 63) profile[s][p].count = 3'd1;
        for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
          profile[s][p].groups[g] = 4'((p * 3 + g * 5 + s * 7) % 16);
        end
      end
    end
  end

  // Read the knobs and build the segments
  initial begin
    int flow_ids[$];
    int last_end[int];
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("flows=%d", num_flows)) num_flows = 8;
    if (!$value$plusargs("stride=%d", flow_stride)) flow_stride = 1;
    if (!$value$plusargs("segs=%d", num_segs)) num_segs = 200;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 5;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 60;
    if (!$value$plusargs("drain_min=%d", drain_min)) drain_min = 1;
    if (!$value$plusargs("drain_max=%d", drain_max)) drain_max = 30;
    if (!$value$plusargs("rd_err=%d", rd_err_pct)) rd_err_pct = 0;
    if (!$value$plusargs("wr_err=%d", wr_err_pct)) wr_err_pct = 0;
    if (!$value$plusargs("thread_err=%d", thread_err_pct)) thread_err_pct = 0;
    if (!$value$plusargs("zero=%d", zero_pct)) zero_pct = 0;
    if (!$value$plusargs("malformed=%d", malformed_pct)) malformed_pct = 0;
    if (!$value$plusargs("fs=%d", start_pct)) start_pct = 5;
    if (!$value$plusargs("fe=%d", end_pct)) end_pct = 5;
    if (!$value$plusargs("bp=%d", bp_pct)) bp_pct = 20;
    if (!$value$plusargs("flip=%d", flip_every)) flip_every = 0;
    if (!$value$plusargs("limit=%d", byte_limit)) byte_limit = 32'hFFFF_FFFF;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 1500;
    if (!$value$plusargs("expect=%s", expected_corner)) expected_corner = "";
    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 0;
    if (!$value$plusargs("rate_skip=%d", rate_skip)) rate_skip = 0;
    if (!$value$plusargs("done_min=%d", done_min)) done_min = 2;
    if (!$value$plusargs("done_max=%d", done_max)) done_max = 40;
    if (!$value$plusargs("max_init=%d", max_init)) max_init = 0;
    if (!$value$plusargs("slow_lanes=%d", slow_lanes)) slow_lanes = 0;
    if (!$value$plusargs("max_lane_gap=%d", max_lane_gap)) max_lane_gap = 0;
    if (!$value$plusargs("min_cluster_share=%d", min_cluster_share)) min_cluster_share = 0;
    first_cycle = $test$plusargs("first_cycle");
    early_drain = $test$plusargs("early_drain");
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    even_flows = rd_err_pct != 0;
    for (int i = 0; i < num_flows; i++) begin
      int f;
      f = (i * flow_stride) % MAX_FLOWS;
      if (even_flows) f = (2 * i * flow_stride) % MAX_FLOWS;
      flow_ids.push_back(f);
    end
    for (int i = 0; i < num_segs; i++) begin
      seg_t s;
      s.flow = flow_ids[$urandom_range(num_flows-1)];
      s.svc = (chance(10)) ? 63 : $urandom_range(62);
      s.flow_start = !last_end.exists(s.flow) || last_end[s.flow] ? chance(90) : chance(start_pct);
      s.flow_end = chance(end_pct);
      s.len = chance(zero_pct) ? 0 : $urandom_range(max_len, 1);
      s.malformed = chance(malformed_pct);
      s.seg_id = -1;
      last_end[s.flow] = s.flow_end;
      pending[s.flow].push_back(segs.size());
      segs.push_back(s);
    end
    for (int f = 0; f < MAX_FLOWS; f++) begin
      if (pending[f].size() != 0) ready_flows.push_back(f);
    end
    $display("tb_fcm_ctx: test %s, %0d flows, %0d segments, %0d contexts", test_name, num_flows,
             num_segs, CTX_ENTRIES);
  end

  // Reference model of segment start
  function automatic void predict_start(input int index, input seg_start_t got);
    seg_t s;
    model_ctx_t m;
    live_seg_t ls;
    bit restart;
    bit rebind;
    bit fresh;
    bit read_err;
    bit scan;
    int count;
    int slot;
    longint advance;
    gmask_t mask;
    s = segs[index];
    m = model[s.flow];
    read_err = read_err_seen[s.flow];
    read_err_seen[s.flow] = 1'b0;
    ls.seg = index;
    ls.start = got;
    ls.dones_left = 0;
    ls.refused = 0;
    ls.last_due = 0;

    // A set whose every way failed its write-back refuses the segment. The model
    // only knows that this held at some time since the segment was started.
    if (got.err && got.group_mask == '0 && !read_err && !m.write_err && got.seq == '0 &&
        set_full_last[s.flow%SETS] >= start_cycle[s.flow]) begin
      set_failures++;
      ls.refused = 1;
      ls.scan = 0;
      ls.threads_left = 0;
      live[s.seg_id] = ls;
      exp_seg_count[got.slot]++;
      return;
    end

    if (read_err) begin
      if (m.valid) leak[m.slot]++;
      m = '{default: 0};
      m.groups = '{default: 0};
      m.states = '{default: 0};
      exp_read_errs++;
    end
    restart = s.flow_start || !m.valid || read_err;
    rebind  = !restart && m.slot != active_slot && m.bound_bytes >= longint'(byte_limit);
    fresh   = restart || rebind;
    if (!m.valid && !s.flow_start && !read_err) exp_invalid_starts++;
    if (rebind) exp_rebinds++;
    if (restart) begin
      m.svc = s.svc;
    end
    slot = fresh ? int'(active_slot) : int'(m.slot);
    if (fresh) begin
      count   = profile[slot][m.svc].count;
      m.count = count;
      for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
        m.groups[g] = profile[slot][m.svc].groups[g];
        m.states[g] = start_state_of(slot, m.groups[g]);
      end
      m.bound_bytes = 0;
      if (restart) m.flow_offset = 0;
      m.slot = 1'(slot);
    end
    count = m.count;
    scan  = s.len != 0 && !s.malformed && count != 0;
    mask  = '0;
    for (int g = 0; g < MAX_FLOW_GROUPS; g++) mask[g] = scan && g < count;

    if (got.seq != 16'(m.seq))
      fail($sformatf("flow %0d seq %0d, expected %0d", s.flow, got.seq, m.seq));
    if (got.group_mask != mask)
      fail($sformatf("flow %0d group mask %b, expected %b", s.flow, got.group_mask, mask));
    if (got.slot != 1'(slot))
      fail($sformatf("flow %0d slot %0d, expected %0d", s.flow, got.slot, slot));
    if (got.rescan != rebind)
      fail($sformatf("flow %0d rescan %0d, expected %0d", s.flow, got.rescan, rebind));
    if (got.err != (read_err || m.write_err))
      fail($sformatf("flow %0d err %0d, expected %0d", s.flow, got.err, read_err || m.write_err));
    if (got.flow_base != 32'(m.flow_offset))
      fail($sformatf("flow %0d base %0d, expected %0d", s.flow, got.flow_base, m.flow_offset));
    if (got.flow_id != flow_id_t'(s.flow)) fail("seg_start flow");

    ls.scan = scan;
    ls.threads_left = scan ? count : 0;
    ls.dones_left = ls.threads_left;
    for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
      ls.threads[g].seen  = 0;
      ls.threads[g].group = m.groups[g];
      ls.threads[g].state = m.states[g];
    end
    advance = s.len;
    m.flow_offset = (m.flow_offset + advance) & 64'hFFFF_FFFF;
    m.bound_bytes = m.bound_bytes + advance;
    if (m.bound_bytes > 64'hFFFF_FFFF) m.bound_bytes = 64'hFFFF_FFFF;
    m.seq   = (m.seq + 1) & 16'hFFFF;
    m.valid = 1'b1;
    exp_seg_count[slot]++;
    model[s.flow]  = m;
    live[s.seg_id] = ls;
  endfunction

  function automatic int werr_in_set(input int flow);
    int n;
    n = 0;
    for (int f = 0; f < MAX_FLOWS; f++) begin
      if (model[f].write_err && (f % SETS) == (flow % SETS)) n++;
    end
    return n;
  endfunction

  // Compare a written-back context with the model
  function automatic void check_writeback(input int flow, input ctx_t c);
    model_ctx_t m;
    m = model[flow];
    if (flow_undrained[flow] != 0) begin
      fail($sformatf("flow %0d written back while pinned", flow));
    end

    // A flow end takes effect once the segment completes, which may be before
    // the ingress takes its finish
    if (busy[flow] && live.exists(segs[inflight[flow]].seg_id)) begin
      live_seg_t ls;
      ls = live[segs[inflight[flow]].seg_id];
      if (ls.dones_left != 0) fail($sformatf("flow %0d written back while scanning", flow));
      if (ls.dones_left == 0 && !ls.refused && segs[inflight[flow]].flow_end) m.valid = 1'b0;
    end
    if (c.valid != m.valid || c.seq != 16'(m.seq)) begin
      fail($sformatf(
           "flow %0d written back valid %0d seq %0d, expected %0d %0d",
           flow,
           c.valid,
           c.seq,
           m.valid,
           m.seq
           ));
      return;
    end
    if (!m.valid) return;
    if (c.slot != m.slot || c.svc != svc_t'(m.svc) || c.group_count != 3'(m.count) ||
        c.flow_offset != 32'(m.flow_offset) || c.bound_bytes != 32'(m.bound_bytes)) begin
      fail($sformatf("flow %0d written back with wrong fields", flow));
    end
    for (int g = 0; g < m.count; g++) begin
      if (c.groups[g] != 4'(m.groups[g]) || c.states[g] != state_t'(m.states[g])) begin
        fail($sformatf(
             "flow %0d group %0d written back state %h, expected %h",
             flow,
             g,
             c.states[g],
             m.states[g]
             ));
      end
    end
  endfunction

  // Ingress model: start queue and finish
  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid  <= 1'b0;
      finish_ready <= 1'b0;
    end else begin
      if (start_valid && start_ready) begin
        busy[start.flow_id] = 1'b1;
        seg_started[start.flow_id] = 0;
        offer_pending = 1'b0;
        start_cycle[start.flow_id] = cycle;
        if (wb_out[start.flow_id] != 0) wb_races++;
        started_count++;
        if (first_accept < 0) first_accept = cycle;
        if (last_start_cycle == cycle - 1 && last_start_set == start.flow_id % SETS) begin
          start_pairs_set++;
        end
        if (cycle - finish_cycle[start.flow_id] <= 3) quick_restarts++;
        last_start_cycle = cycle;
        last_start_set   = start.flow_id % SETS;
        start_valid <= 1'b0;
      end
      if (finish_valid && finish_ready) begin
        int f;
        f = finish.flow_id;
        if (!busy[f]) begin
          fail($sformatf("finish of flow %0d that is not busy", f));
        end else if (finish.seg_id != seg_id_t'(segs[inflight[f]].seg_id)) begin
          fail($sformatf(
               "finish of flow %0d segment %0d, expected %0d",
               f,
               finish.seg_id,
               segs[inflight[f]].seg_id
               ));
        end else if (!live.exists(segs[inflight[f]].seg_id)) begin
          fail($sformatf("finish of flow %0d before its segment start", f));
        end else if (live[segs[inflight[f]].seg_id].dones_left != 0) begin
          fail($sformatf("finish of flow %0d before its threads completed", f));
        end else begin
          if (segs[inflight[f]].flow_end && !live[segs[inflight[f]].seg_id].refused) begin
            model[f].valid = 1'b0;
            model[f].write_err = 1'b0;
          end
          busy[f] = 1'b0;
          seg_id_used[segs[inflight[f]].seg_id] = 1'b0;
          live.delete(segs[inflight[f]].seg_id);
          finish_cycle[f] = cycle;
          finished_count++;
          if (pending[f].size() != 0) ready_flows.push_back(f);
        end
      end
      finish_ready <= !chance(bp_pct);
      if (start_ready && !input_open) fail("start accepted while the inputs are closed");
      if ((!start_valid || start_ready) && !pausing && ready_flows.size() != 0 && !chance(
              bp_pct
          )) begin
        int pick;
        int f;
        int index;
        pick = $urandom_range(ready_flows.size() - 1);
        f = ready_flows[pick];
        ready_flows.delete(pick);
        index = pending[f].pop_front();
        inflight[f] = index;

        // Give the segment an identifier that no segment in flight holds
        while (seg_id_used[next_seg_id]) next_seg_id = (next_seg_id + 1) % NUM_SEGS;
        segs[index].seg_id = next_seg_id;
        seg_id_used[next_seg_id] = 1'b1;
        next_seg_id = (next_seg_id + 1) % NUM_SEGS;
        offer_pending = 1'b1;
        start_valid <= 1'b1;
        start.seg_id <= seg_id_t'(segs[index].seg_id);
        start.flow_id <= flow_id_t'(f);
        start.svc <= svc_t'(segs[index].svc);
        start.flow_start <= segs[index].flow_start;
        start.flow_end <= segs[index].flow_end;
        start.len <= offset_t'(segs[index].len);
        start.first_page <= page_t'(index);
        start.second_page <= page_t'(index + 1);
        start.malformed <= segs[index].malformed;
        start.truncated <= 1'b0;
      end
    end
  end

  // Match unit model: segment starts, threads and completions
  always @(posedge clk) begin
    if (!rst_n) begin
      seg_start_ready <= 1'b0;
      create_ready <= '0;
      done_valid <= 1'b0;
      drained_valid <= 1'b0;
      for (int c = 0; c < NUM_CLUSTERS; c++) credit_return[c] <= '0;
    end else begin
      if (seg_start_valid && seg_start_ready) begin
        int f;
        f = seg_start.flow_id;
        seg_start_count++;
        seg_started[f] = 1;
        if (!busy[f]) begin
          fail($sformatf("segment start of flow %0d that is not busy", f));
        end else if (seg_start.seg_id != seg_id_t'(segs[inflight[f]].seg_id)) begin
          fail($sformatf("segment start of flow %0d has the wrong segment", f));
        end else begin
          predict_start(inflight[f], seg_start);
          owed_threads += $countones(seg_start.group_mask);
          // A refused segment borrows a context for its done token, so it follows
          // the same rules: no other flow holds the context, and a flow stays on
          // one context while its tokens drain
          begin
            if (ctx_undrained[seg_start.ctx_idx] != 0 && ctx_owner[seg_start.ctx_idx] != f) begin
              fail($sformatf(
                   "context %0d given to flow %0d while flow %0d holds it",
                   seg_start.ctx_idx,
                   f,
                   ctx_owner[seg_start.ctx_idx]
                   ));
            end
            for (int g = 0; g < MAX_FLOWS; g++) begin
              if (g != f && busy[g] && seg_started[g] != 0 && flow_ctx[g] == seg_start.ctx_idx &&
                  live.exists(
                      segs[inflight[g]].seg_id
                  ) && live[segs[inflight[g]].seg_id].dones_left != 0) begin
                fail($sformatf(
                     "context %0d given to flow %0d while flow %0d scans in it",
                     seg_start.ctx_idx,
                     f,
                     g
                     ));
              end
            end
            if (flow_undrained[f] != 0 && flow_ctx[f] != seg_start.ctx_idx) begin
              fail($sformatf(
                   "flow %0d moved to context %0d while pinned at %0d",
                   f,
                   seg_start.ctx_idx,
                   flow_ctx[f]
                   ));
            end
            ctx_owner[seg_start.ctx_idx] = f;
            flow_ctx[f] = seg_start.ctx_idx;
          end
          ctx_undrained[seg_start.ctx_idx]++;
          flow_undrained[f]++;
          if (seg_start.group_mask == '0) begin
            drain_q.push_back('{cycle + $urandom_range(drain_max, drain_min), seg_start.ctx_idx, f
                              });
          end
        end
      end
      seg_start_ready <= !chance(bp_pct);

      // Threads
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (create_valid[c] && create_ready[c]) begin
          thread_create_t t;
          int id;
          int g;
          t  = create[c];
          id = t.seg_id;
          g  = t.svec.gidx;
          if (!live.exists(id)) begin
            fail($sformatf("thread of segment %0d before its segment start", id));
          end else if (live[id].threads[g].seen) begin
            fail($sformatf("segment %0d group %0d created twice", id, g));
          end else begin
            live_seg_t ls;
            ls = live[id];
            ls.threads[g].seen = 1;
            ls.threads_left--;
            if (t.svec.state != state_t'(ls.threads[g].state) ||
                t.svec.group != group_t'(ls.threads[g].group)) begin
              fail($sformatf(
                   "segment %0d group %0d state %h group %0d, expected %h %0d",
                   id,
                   g,
                   t.svec.state,
                   t.svec.group,
                   ls.threads[g].state,
                   ls.threads[g].group
                   ));
            end
            if (t.svec.offset != '0 || t.svec.err || t.svec.slot != ls.start.slot ||
                t.svec.rescan != ls.start.rescan || t.ctx_idx != ls.start.ctx_idx ||
                t.seq != ls.start.seq || t.flow_base != ls.start.flow_base ||
                t.group_mask != ls.start.group_mask || t.len != offset_t'(segs[ls.seg].len) ||
                t.table_base != group_desc[t.svec.slot][t.svec.group].table_base ||
                t.row_shift != group_desc[t.svec.slot][t.svec.group].row_shift ||
                t.state_bits != group_desc[t.svec.slot][t.svec.group].state_bits ||
                t.first_page != page_t'(ls.seg)) begin
              fail($sformatf("segment %0d group %0d thread fields differ", id, g));
            end
            if (creates == 0) first_create = cycle;
            creates++;
            owed_threads--;
            last_create = cycle;
            // Compare the lane's threads with the least loaded lane of the cluster
            begin
              int fewest;
              int gap;
              fewest = lane_busy[c][0];
              for (int l = 1; l < NUM_LANES; l++) begin
                if (lane_busy[c][l] < fewest) fewest = lane_busy[c][l];
              end
              gap = lane_busy[c][t.lane] - fewest;
              gap_checks++;
              gap_sum += gap;
              if (gap > gap_max) gap_max = gap;
              if (max_lane_gap != 0 && gap > max_lane_gap) gap_misses++;
            end
            lane_busy[c][t.lane]++;
            cluster_creates[c]++;
            if (lane_busy[c][t.lane] > LANE_THREADS) fail("lane holds more than its credits");
            ls.threads[g].err = chance(thread_err_pct);
            ls.threads[g].final_state = (ls.threads[g].state * 33 + id * 7 + g + 1) & 24'hFFFFFF;
            ls.threads[g].cluster = c;
            ls.threads[g].lane = t.lane;
            begin
              thread_done_t d;
              longint due;
              d = '0;
              d.ctx_idx = t.ctx_idx;
              d.flow_id = t.flow_id;
              d.seq = t.seq;
              d.seg_id = t.seg_id;
              d.gidx = gidx_t'(g);
              d.state = state_t'(ls.threads[g].final_state);
              d.offset = t.len;
              d.err = ls.threads[g].err;
              due = cycle + $urandom_range(done_max, done_min) + (t.len / 64);
              done_q.push_back('{due, d});
              if (due > ls.last_due) ls.last_due = due;

              // The done token may leave the match unit before the manager
              // takes the last completion
              if (early_drain && ls.threads_left == 0) begin
                drain_q.push_back('{ls.last_due + $urandom_range(drain_max, drain_min), t.ctx_idx,
                                  t.flow_id});
              end
            end
            live[id] = ls;
          end
        end
        create_ready[c] <= !chance(bp_pct);
      end

      // Completions
      if (done_valid && done_ready) begin
        int id;
        int g;
        int f;
        live_seg_t ls;
        id = done.seg_id;
        g  = done.gidx;
        f  = done.flow_id;
        ls = live[id];
        done_count++;
        if (last_done_cycle == cycle - 1 && last_done_ctx / CTX_WAYS == done.ctx_idx / CTX_WAYS) begin
          done_pairs_set++;
          if (last_done_ctx == done.ctx_idx) done_pairs_ctx++;
        end
        last_done_cycle = cycle;
        last_done_ctx = done.ctx_idx;
        model[f].states[g] = ls.threads[g].err ?
            start_state_of(ls.start.slot, ls.threads[g].group) : ls.threads[g].final_state;
        ls.dones_left--;
        lane_ended[ls.threads[g].cluster][ls.threads[g].lane]++;
        if (ls.dones_left == 0 && !early_drain) begin
          drain_q.push_back('{cycle + $urandom_range(drain_max, drain_min), done.ctx_idx, f});
        end
        live[id] = ls;
        done_valid <= 1'b0;
      end
      if (!done_valid || done_ready) begin
        done_valid <= 1'b0;
        for (int i = 0; i < done_q.size(); i++) begin
          if (done_q[i].due <= cycle && !chance(bp_pct)) begin
            done_valid <= 1'b1;
            done <= done_q[i].done;
            done_q.delete(i);
            break;
          end
        end
      end

      // Credits come back a while after the thread ends
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        logic [NUM_LANES-1:0] r;
        r = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (lane_ended[c][l] != 0 && chance((slow_lanes != 0 && l % slow_lanes == 0) ? 1 : 30))
          begin
            r[l] = 1'b1;
            lane_busy[c][l]--;
            lane_ended[c][l]--;
          end
        end
        credit_return[c] <= r;
      end

      // Drained done tokens, one a cycle
      drained_valid <= 1'b0;
      for (int i = 0; i < drain_q.size(); i++) begin
        if (drain_q[i].due <= cycle) begin
          drained_valid <= 1'b1;
          drained <= ctx_idx_t'(drain_q[i].ctx_idx);
          if (last_drain_cycle == cycle - 1 &&
              last_drain_ctx / CTX_WAYS == drain_q[i].ctx_idx / CTX_WAYS) begin
            drain_pairs_set++;
          end
          last_drain_cycle = cycle;
          last_drain_ctx   = drain_q[i].ctx_idx;
          drained_count++;
          ctx_undrained[drain_q[i].ctx_idx]--;
          flow_undrained[drain_q[i].flow]--;
          drain_q.delete(i);
          break;
        end
      end
    end
  end

  // DRAM model
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_rd_ready <= 1'b0;
      ctx_wr_ready <= 1'b0;
      ctx_rd_resp_valid <= 1'b0;
      ctx_wr_resp_valid <= 1'b0;
    end else begin
      if (ctx_rd_valid && ctx_rd_ready) begin
        longint line;
        int f0;
        rd_pending_t p;
        line = longint'(ctx_rd.line);
        f0   = int'(line - (CTX_BASE >> 6)) * 2;
        if (f0 < 0 || f0 >= (1 << CTX_FLOWS)) fail("context read outside the array");
        p.due = cycle + $urandom_range(lat_max, lat_min);
        p.resp.tag = ctx_rd.tag;
        p.resp.err = 1'b0;
        p.resp.data = mem.exists(line) ? mem[line] : {16{32'hDEAD_BEEF}};
        if (chance(rd_err_pct)) begin
          p.resp.err = 1'b1;
          p.resp.data = {16{32'hBAD0_BAD0}};
          read_err_seen[f0] = 1'b1;
        end
        rd_q.push_back(p);
      end
      if (ctx_wr_valid && ctx_wr_ready) begin
        longint line;
        int f0;
        wr_pending_t p;
        line = longint'(ctx_wr.line);
        f0 = int'(line - (CTX_BASE >> 6)) * 2;
        p.due = cycle + $urandom_range(lat_max, lat_min);
        p.resp.tag = ctx_wr.tag;
        p.resp.err = 1'b0;
        if (f0 < 0 || f0 >= (1 << CTX_FLOWS)) fail("context write outside the array");
        if (clearing) begin
          if (ctx_wr.strb != '1 || ctx_wr.data != '0) fail("clear write not a full line of zero");
          mem[line] = '0;
          clear_writes++;
        end else begin
          int   f;
          ctx_t c;
          if (ctx_wr.strb == {{32{1'b0}}, {32{1'b1}}}) begin
            f = f0;
            c = ctx_wr.data[CTX_W-1:0];
          end else if (ctx_wr.strb == {{32{1'b1}}, {32{1'b0}}}) begin
            f = f0 + 1;
            c = ctx_wr.data[LINE_W-1:CTX_W];
          end else begin
            fail("write-back strobes not one half line");
            f = f0;
            c = '0;
          end
          writebacks++;
          check_writeback(f, c);
          wb_out[f]++;
          wr_tag_flow[ctx_wr.tag] = f;
          if (chance(wr_err_pct)) begin
            p.resp.err = 1'b1;
            model[f].write_err = model[f].valid;
            exp_write_errs++;
          end else begin
            logic [LINE_W-1:0] old;
            old = mem.exists(line) ? mem[line] : '0;
            if (f[0]) old[LINE_W-1:CTX_W] = c;
            else old[CTX_W-1:0] = c;
            mem[line] = old;
          end
        end
        wr_q.push_back(p);
      end
      ctx_rd_ready <= !chance(bp_pct);
      ctx_wr_ready <= !chance(bp_pct);

      // Return responses in any order once due
      if (!ctx_rd_resp_valid || ctx_rd_resp_ready) begin
        ctx_rd_resp_valid <= 1'b0;
        if (rd_q.size() != 0) begin
          int pick;
          pick = $urandom_range(rd_q.size() - 1);
          if (rd_q[pick].due <= cycle) begin
            ctx_rd_resp_valid <= 1'b1;
            ctx_rd_resp <= rd_q[pick].resp;
            rd_q.delete(pick);
          end
        end
      end
      if (!ctx_wr_resp_valid || ctx_wr_resp_ready) begin
        ctx_wr_resp_valid <= 1'b0;
        if (wr_q.size() != 0) begin
          int pick;
          pick = $urandom_range(wr_q.size() - 1);
          if (wr_q[pick].due <= cycle) begin
            if (wr_tag_flow.exists(wr_q[pick].resp.tag)) begin
              wb_out[wr_tag_flow[wr_q[pick].resp.tag]]--;
              wr_tag_flow.delete(wr_q[pick].resp.tag);
            end
            ctx_wr_resp_valid <= 1'b1;
            ctx_wr_resp <= wr_q[pick].resp;
            wr_q.delete(pick);
          end
        end
      end
    end
  end

  // Version and error pulses
  initial set_full_last = '{default: -1};

  always @(posedge clk) begin
    if (rst_n) begin
      if (vcount.bind_valid) bound_count[vcount.bind_slot]++;
      if (vcount.unbind_valid) bound_count[vcount.unbind_slot]--;
      if (vcount.seg_start_valid) seg_count[vcount.seg_start_slot]++;
      if (err.ctx_read_err) read_errs++;
      if (err.ctx_write_err) write_errs++;
      if (err.invalid_ctx_start) invalid_starts++;
      if (stat_miss) misses++;
      if (stat_rebind) rebinds++;
      if (bound_count[0] < 0 || bound_count[1] < 0) fail("bound flow count below zero");
      full_set_waits += count_full_set_waits();
      for (int f = 0; f < MAX_FLOWS; f++) begin
        if (busy[f] && seg_started[f] == 0 && werr_in_set(f) >= CTX_WAYS) begin
          set_full_last[f%SETS] = cycle;
        end
      end
    end
  end

  // Count started segments waiting on a set whose every way is pinned
  function automatic int count_full_set_waits();
    int n;
    n = 0;
    for (int f = 0; f < MAX_FLOWS; f++) begin
      if (busy[f] && seg_started[f] == 0) begin
        int pinned;
        pinned = 0;
        for (int g = 0; g < MAX_FLOWS; g++) begin
          if (g != f && g % SETS == f % SETS && flow_undrained[g] != 0) pinned++;
        end
        if (pinned >= CTX_WAYS) n++;
      end
    end
    return n;
  endfunction

  // Measure the creation rate after the warm-up, in cycles in which the manager
  // has work: a segment offered at its input, or threads of a started segment
  // still to create. In the other cycles every flow waits for its completions,
  // which arrive one a cycle at most.
  always @(negedge clk) begin
    if (rst_n && min_rate != 0) begin
      if (!window_open && creates >= rate_skip && creates != 0) begin
        window_open = 1'b1;
        window_base = creates;
        window_done_base = done_count;
        $display("tb_fcm_ctx: rate window opens at cycle %0d", cycle);
      end
      if (window_open && finished_count < num_segs * 3 / 4) begin
        window_cycles++;
        if (start_valid || owed_threads != 0) window_busy++;
        if (done_valid && !done_ready) window_done_stalls++;
        window_creates = creates - window_base;
        window_dones   = done_count - window_done_base;
      end
    end
  end

  // Keep every port closed until the sweep has finished, and time it
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_release = -1;
      ready_cycle   = -1;
    end else begin
      if (reset_release < 0) reset_release = cycle;
      if (!init_done) begin
        if (start_ready || done_ready || ctx_rd_resp_ready || ctx_wr_resp_ready) begin
          fail("a port is open before the block is ready");
        end
        if (seg_start_valid || create_valid != '0 || finish_valid || ctx_rd_valid || ctx_wr_valid)
          fail("an output is valid before the block is ready");
      end else if (ready_cycle < 0) begin
        ready_cycle = cycle;
        if (init_checks == 0) first_ready = cycle;
        init_checks++;
        $display("tb_fcm_ctx: ready %0d cycles after reset", ready_cycle - reset_release);
        if (max_init != 0 && ready_cycle - reset_release > max_init) begin
          fail($sformatf(
               "ready after %0d cycles, expected at most %0d", ready_cycle - reset_release, max_init
               ));
        end
      end
    end
  end

  // Clear the context array and open the inputs. The clear is requested in the
  // first cycle after the block is ready.
  task automatic clear_contexts();
    longint limit;
    longint asked;
    wait (init_done);
    clearing = 1'b1;
    clear_writes = 0;
    clear_start <= 1'b1;
    @(posedge clk);
    asked = cycle;
    clear_start <= 1'b0;
    limit = cycle + 20000;
    while (!clear_done && cycle < limit) @(posedge clk);
    if (asked != ready_cycle) fail("clear not requested in the first ready cycle");
    if (!clear_done) fail("context clear did not finish");
    @(posedge clk);
    clearing = 1'b0;
    if (clear_writes != (1 << (CTX_FLOWS - 1))) begin
      fail($sformatf("clear wrote %0d lines, expected %0d", clear_writes, 1 << (CTX_FLOWS - 1)));
    end
    $display("tb_fcm_ctx: context array cleared, %0d lines", clear_writes);
    input_open <= 1'b1;
  endtask

  // Forget everything in flight, as the units around the manager would on reset
  function automatic void drop_state();
    if (offer_pending) dropped++;
    offer_pending = 1'b0;
    for (int f = 0; f < MAX_FLOWS; f++) begin
      if (busy[f]) dropped++;
      busy[f] = 1'b0;
      model[f] = '{default: 0};
      model[f].groups = '{default: 0};
      model[f].states = '{default: 0};
      read_err_seen[f] = 1'b0;
      flow_undrained[f] = 0;
      seg_started[f] = 0;
    end
    ready_flows.delete();
    for (int f = 0; f < MAX_FLOWS; f++) begin
      if (pending[f].size() != 0) ready_flows.push_back(f);
    end
    for (int i = 0; i < CTX_ENTRIES; i++) ctx_undrained[i] = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_busy[c][l]  = 0;
        lane_ended[c][l] = 0;
      end
    end
    live.delete();
    seg_id_used = '{default: 0};
    done_q.delete();
    drain_q.delete();
    rd_q.delete();
    wr_q.delete();
    wr_tag_flow.delete();
    wb_out = '{default: 0};
    started_count = 0;
    seg_start_count = 0;
    finished_count_base += finished_count;
    finished_count = 0;
    drained_count = 0;
    bound_count = '{default: 0};
    seg_count = '{default: 0};
    exp_seg_count = '{default: 0};
    leak = '{default: 0};
    invalid_starts = 0;
    exp_invalid_starts = 0;
    read_errs = 0;
    exp_read_errs = 0;
    write_errs = 0;
    exp_write_errs = 0;
    rebinds = 0;
    exp_rebinds = 0;
  endfunction

  // Sequence the test
  initial begin
    int bound_model[NUM_VSLOTS];
    longint last_flip;
    rst_n = 1'b0;
    cycle = 0;
    clear_start = 1'b0;
    input_open = 1'b0;
    active_slot = 1'b0;
    pausing = 1'b0;
    clearing = 1'b0;
    first_accept = -1;
    last_start_cycle = -10;
    last_done_cycle = -10;
    last_drain_cycle = -10;
    finish_cycle = '{default: -10};

    // Offer a segment before the block is ready, to be taken in its first
    // ready cycle, on an array that starts out cleared
    for (int l = 0; l < (1 << (CTX_FLOWS - 1)); l++) begin
      mem[(CTX_BASE>>6)+l] = first_cycle ? '0 : {16{32'hA5A5_0F0F}};
    end
    input_open = first_cycle;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (!first_cycle) clear_contexts();

    // Run the segments, flipping the active slot between starts
    last_flip = cycle;
    while (finished_count_base + finished_count + dropped < num_segs && cycle < max_cycles) begin
      @(posedge clk);
      if (reset_at != 0 && cycle == reset_at) begin
        $display("tb_fcm_ctx: reset at cycle %0d with %0d segments in flight", cycle,
                 started_count - finished_count);
        input_open <= 1'b0;
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        drop_state();
        rst_n <= 1'b1;
        clear_contexts();
        resets++;
      end
      if (flip_every != 0 && cycle - last_flip > flip_every) begin
        pausing = 1'b1;
        if (!start_valid && started_count == seg_start_count) begin
          active_slot <= !active_slot;
          last_flip = cycle;
          pausing   = 1'b0;
        end
      end
      if (cycle % 5000 == 0) begin
        $display("tb_fcm_ctx: cycle %0d, %0d of %0d segments finished, %0d misses", cycle,
                 finished_count_base + finished_count, num_segs, misses);
      end
    end
    while ((drain_q.size() != 0 || drained_count < seg_start_count) && cycle < max_cycles) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    // Final checks
    if (cycle >= max_cycles) begin
      fail($sformatf(
           "watchdog: %0d of %0d segments finished", finished_count_base + finished_count, num_segs
           ));
    end
    bound_model = '{default: 0};
    for (int f = 0; f < MAX_FLOWS; f++) begin
      if (model[f].valid) bound_model[model[f].slot]++;
    end
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      if (bound_count[s] != bound_model[s] + leak[s]) begin
        fail($sformatf(
             "slot %0d bound flows %0d, expected %0d", s, bound_count[s], bound_model[s] + leak[s]
             ));
      end
      if (seg_count[s] != exp_seg_count[s]) begin
        fail($sformatf(
             "slot %0d segment starts %0d, expected %0d", s, seg_count[s], exp_seg_count[s]));
      end
    end
    if (read_errs != exp_read_errs)
      fail($sformatf("read errors %0d, expected %0d", read_errs, exp_read_errs));
    if (write_errs != exp_write_errs)
      fail($sformatf("write errors %0d, expected %0d", write_errs, exp_write_errs));
    if (invalid_starts != exp_invalid_starts) begin
      fail($sformatf("invalid context starts %0d, expected %0d", invalid_starts, exp_invalid_starts
           ));
    end
    if (rebinds != exp_rebinds) fail($sformatf("rebinds %0d, expected %0d", rebinds, exp_rebinds));
    if (init_checks == 0) fail("the block never became ready");
    if (first_cycle && first_accept != first_ready) begin
      fail($sformatf(
           "first segment taken in cycle %0d, ready in cycle %0d", first_accept, first_ready));
    end

    // Thread creation rate in threads per 100 cycles with work, after the warm-up
    if (creates > 1) begin
      $display("tb_fcm_ctx: %0d threads created, %0d per 100 cycles over the whole run", creates,
               int'((longint'(creates) * 100) / (last_create - first_create + 1)));
    end
    if (min_rate != 0) begin
      int rate;
      if (window_busy == 0) begin
        fail("no cycle in the rate window");
      end else begin
        rate = int'((longint'(window_creates) * 100) / window_busy);
        $display("tb_fcm_ctx: rate window %0d cycles, %0d with work, %0d threads, %0d completions",
                 window_cycles, window_busy, window_creates, window_dones);
        $display(
            "tb_fcm_ctx: %0d threads per 100 cycles with work, %0d per 100 cycles, %0d completions per 100 cycles",
            rate, int'((longint'(window_creates) * 100) / window_cycles),
            int'((longint'(window_dones) * 100) / window_cycles));
        $display("tb_fcm_ctx: %0d completions held back in the window", window_done_stalls);
        if (rate < min_rate)
          fail($sformatf("creation rate %0d per 100 cycles, expected %0d", rate, min_rate));
        if (window_done_stalls != 0) fail("completions held back while segments started");
      end
    end

    // Lane balance at creation
    if (gap_checks != 0) begin
      $display(
          "tb_fcm_ctx: lane balance over %0d threads: largest excess over the least loaded lane %0d, mean %0d.%02d, %0d above %0d",
          gap_checks, gap_max, int'(gap_sum / gap_checks), int'((gap_sum * 100 / gap_checks) % 100),
          gap_misses, max_lane_gap);
    end
    if (max_lane_gap != 0) begin
      if (gap_checks == 0) fail("no thread created for the lane balance check");
      if (gap_misses != 0) begin
        fail($sformatf("%0d threads went to a lane more than %0d above the least loaded one",
                       gap_misses, max_lane_gap));
      end
    end

    // Threads per cluster, as a share of all threads created
    if (creates != 0) begin
      string shares;
      shares = "";
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        shares = {shares, $sformatf(" %0d", cluster_creates[c])};
      end
      $display("tb_fcm_ctx: threads per cluster:%s", shares);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (longint'(cluster_creates[c]) * 100 < longint'(creates) * min_cluster_share) begin
          fail($sformatf("cluster %0d took %0d of %0d threads, under %0d%%", c, cluster_creates[c], creates,
                         min_cluster_share));
        end
      end
    end

    // Each scenario must have reached its corner
    if (expected_corner == "writeback" && writebacks == 0) fail("no write-back seen");
    if (expected_corner == "wb_race" && wb_races == 0) fail("no start met its own write-back");
    if (reset_at != 0 && resets == 0) fail("reset not applied");
    if (expected_corner == "full_set" && full_set_waits == 0)
      fail("no start waited on a pinned set");
    if (expected_corner == "refused" && set_failures == 0) fail("no segment refused for its set");
    if (expected_corner == "rebind" && rebinds == 0) fail("no rebind seen");
    if (expected_corner == "same_set" &&
        (start_pairs_set == 0 || done_pairs_set == 0 || drain_pairs_set == 0)) begin
      fail("back-to-back starts, completions and drains of one set not all seen");
    end
    if (expected_corner == "same_ctx" && (done_pairs_ctx == 0 || quick_restarts == 0)) begin
      fail("back-to-back completions and restarts of one context not both seen");
    end
    if (expected_corner == "read_err" && read_errs == 0) fail("no context read error seen");
    if (expected_corner == "write_err" && write_errs == 0) fail("no context write error seen");
    $display("tb_fcm_ctx: %0d segments, %0d misses, %0d write-backs, %0d read errors",
             finished_count_base + finished_count, misses, writebacks, read_errs);
    if (resets != 0) $display("tb_fcm_ctx: %0d segments dropped by reset", dropped);
    $display("tb_fcm_ctx: %0d write errors, %0d refused, %0d rebinds, %0d cycles of full-set wait",
             write_errs, set_failures, rebinds, full_set_waits);
    $display("tb_fcm_ctx: %0d starts met their own write-back", wb_races);
    $display("tb_fcm_ctx: back to back in one set: %0d starts, %0d completions, %0d drains",
             start_pairs_set, done_pairs_set, drain_pairs_set);
    $display("tb_fcm_ctx: %0d completion pairs of one context, %0d restarts within 3 cycles",
             done_pairs_ctx, quick_restarts);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
