// Target, random-traffic and counter tests

// Longest wait of a ready thread, filled in by the monitors bound to the lane queues
class txd_ready_wait;
  static longint unsigned bound = 4096;
  static longint unsigned longest;
  static longint unsigned count;
  static longint unsigned total;

  static function void taken(longint unsigned cycles);
    count++;
    total += cycles;
    if (cycles > longest) longest = cycles;
  endfunction

  static function void clear();
    longest = 0;
    count = 0;
    total = 0;
  endfunction
endclass

class txd_test_perf;

  typedef struct {
    longint unsigned cycle[NUM_COUNTERS];
    longint unsigned value[NUM_COUNTERS];
    longint unsigned start_cycle;
    longint unsigned bytes_in;
    longint unsigned beats_in;
    longint unsigned beats_out;
    longint unsigned dram_reads;
    longint unsigned dram_writes;
  } snapshot_t;

  txd_env env;
  string name;
  txd_traffic_cfg cfg;
  txd_traffic_gen gen;
  txd_bp_profile bp;

  // Window of the target tests, in cycles after the traffic starts
  int unsigned warmup = 20000;
  int unsigned window = 100000;
  bit drain = 1'b1;
  int unsigned feed_depth = 256;
  bit feeding;

  // Payload held in the block, sampled each cycle of the window
  longint unsigned occupancy_sum;
  longint unsigned occupancy_max;
  longint unsigned occupancy_samples;

  // Segments of the random tests
  int unsigned segments = 300;
  int unsigned bp_period = 40;
  int unsigned reg_refusals;
  int unsigned flows;
  longint unsigned stall_base;
  longint unsigned write_base;
  longint unsigned write_err_base;

  function new(txd_env env, string name);
    this.env = env;
    this.name = name;
    cfg = new();
    bp = new();
  endfunction

  static task run_test(txd_env env, string name);
    txd_test_perf test = new(env, name);
    test.read_knobs();
    case (name)
      "throughput": test.run_throughput();
      "utilization": test.run_utilization(1'b0);
      "utilization_mix": test.run_utilization(1'b1);
      "progress": test.run_progress();
      "random": test.run_random();
      "counters_all": test.run_counters_all();
      default: tb_error({"unknown test ", name});
    endcase
  endtask

  function void read_knobs();
    int value;
    if ($value$plusargs("WARMUP=%d", value)) warmup = value;
    if ($value$plusargs("WINDOW=%d", value)) window = value;
    if ($value$plusargs("DRAIN=%d", value)) drain = value != 0;
    if ($value$plusargs("SEGMENTS=%d", value)) segments = value;
    if ($value$plusargs("OVERSIZE=%d", value)) cfg.oversize_budget = value;
    if ($value$plusargs("FLOWS=%d", value)) flows = value;
  endfunction

  // Reset, commit slot 0 and start the traffic generator
  task bring_up();
    env.reset();
    env.check_ready();
    env.program_and_commit();
    env.traffic_start_cycle = tb_cycle;
    env.dram.line_reads.delete();
    stall_base = env.driver.stall_cycles;
    write_base = env.dram.write_count;
    write_err_base = env.dram.write_errors;
    if (flows > 0) cfg.num_flows = flows;
    gen = new(env, cfg);
    if (!gen.load(env.cs.dir)) env.finish();
  endtask

  // Conditions of the throughput target: 200-cycle reads at 64 bytes a cycle, no stalls
  function void target_conditions();
    env.dram.read_latency = 200;
    env.dram.read_jitter = 0;
    env.dram.beats_per_window = 1;
    env.dram.window_cycles = 1;
    env.dram.ar_stall_pct = 0;
    env.dram.aw_stall_pct = 0;
    env.dram.w_stall_pct = 0;
    env.dram.r_gap_pct = 0;
    env.dram.b_gap_pct = 0;
    env.driver.gap_pct = 0;
    env.monitor.pkt_stall_pct = 0;
    env.monitor.ev_stall_pct = 0;
    cfg.num_flows = 2048;
    cfg.fixed_range = 1'b1;
    cfg.len_min = 64;
    cfg.len_max = 1500;
    cfg.plant_per_mille = 10;
    cfg.straddle_pct = 0;
    cfg.end_pct = 0;
    cfg.no_start_pct = 0;
    cfg.malformed_pct = 0;
    cfg.ctx_err_pct = 0;
    cfg.table_err_pct = 0;
    cfg.reg_err_pct = 0;
  endfunction

  // Keep the input queue full until told to stop
  task feed();
    feeding = 1'b1;
    while (feeding) begin
      while (env.driver.queue.size() < feed_depth) begin
        txd_seg seg = gen.next();
        if (seg == null) return;
        env.send(seg);
      end
      env.clocks(16);
    end
  endtask

  task sample_occupancy(longint unsigned cycles);
    occupancy_sum = 0;
    occupancy_max = 0;
    occupancy_samples = 0;
    repeat (cycles) begin
      longint unsigned held;
      @(posedge env.sys.clk);
      held = env.driver.beats_sent - env.monitor.beats_seen;
      occupancy_sum += held;
      occupancy_samples++;
      if (held > occupancy_max) occupancy_max = held;
    end
  endtask

  // Read the counters and the testbench's own counts at a window edge
  task take_snapshot(output snapshot_t snap);
    logic [31:0] value;
    snap.start_cycle = tb_cycle;
    snap.bytes_in = env.driver.bytes_sent;
    snap.beats_in = env.driver.beats_sent;
    snap.beats_out = env.monitor.beats_seen;
    snap.dram_reads = env.dram.read_count;
    snap.dram_writes = env.dram.write_count;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      env.read_counter(i, value);
      snap.cycle[i] = tb_cycle;
      snap.value[i] = value;
    end
  endtask

  function real rate(snapshot_t first, snapshot_t last, int index);
    longint unsigned delta = (last.value[index] - first.value[index]) & 64'hFFFF_FFFF;
    return real'(delta) / real'(last.cycle[index] - first.cycle[index]);
  endfunction

  function longint unsigned delta(snapshot_t first, snapshot_t last, int index);
    return (last.value[index] - first.value[index]) & 64'hFFFF_FFFF;
  endfunction

  // Measure the figures of one window and return the useful steps per cycle
  task measure(string what, output real steps_per_cycle, output real useful_share);
    snapshot_t first;
    snapshot_t last;
    longint unsigned cycles;
    real issued;
    real l1_hit;
    real l2_hit;
    real accesses;
    real gbps;
    real dram_bytes;
    real occupancy_kib;

    while (tb_cycle < env.traffic_start_cycle + warmup) begin
      longint unsigned left = env.traffic_start_cycle + warmup - tb_cycle;
      env.clocks(left > 5000 ? 5000 : int'(left));
      tb_note($sformatf("%s warm-up: %0d segments in, %0d packets out", what,
                        env.driver.segments_sent, env.monitor.packets_seen));
    end
    take_snapshot(first);
    txd_ready_wait::clear();
    tb_note($sformatf("%s window of %0d cycles opens", what, window));
    fork
      sample_occupancy(window);
      begin
        longint unsigned left = window;
        while (left > 0) begin
          int unsigned step = left > 5000 ? 5000 : left;
          env.clocks(step);
          left -= step;
          tb_note($sformatf("%s window: %0d of %0d cycles, %0d segments in, %0d packets out",
                            what, window - left, window, env.driver.segments_sent,
                            env.monitor.packets_seen));
        end
      end
    join
    take_snapshot(last);

    // Derive the figures
    cycles = last.cycle[CNT_STEPS] - first.cycle[CNT_STEPS];
    steps_per_cycle = rate(first, last, CNT_STEPS);
    issued = rate(first, last, CNT_ISSUE_LANES);
    useful_share = steps_per_cycle / real'(NUM_CLUSTERS * NUM_LANES);
    accesses = real'(delta(first, last, CNT_ISSUE_LANES)) - real'(delta(first, last, CNT_CONFLICTS));
    l1_hit = accesses > 0 ? 1.0 - real'(delta(first, last, CNT_L1_MISSES)) / accesses : 0.0;
    l2_hit = delta(first, last, CNT_L1_MISSES) > 0 ?
        1.0 - real'(delta(first, last, CNT_L2_MISSES)) / real'(delta(first, last, CNT_L1_MISSES)) : 0.0;
    gbps = steps_per_cycle / 2.0 * 8.0 * 0.4;
    dram_bytes = real'((last.dram_reads - first.dram_reads) + (last.dram_writes - first.dram_writes)) * 64.0
        / real'(last.start_cycle - first.start_cycle);
    occupancy_kib = occupancy_samples > 0 ?
        real'(occupancy_sum) / real'(occupancy_samples) * 64.0 / 1024.0 : 0.0;

    tb_note($sformatf("%s: %0d cycles, %0d clusters of %0d lanes", what, cycles, NUM_CLUSTERS, NUM_LANES));
    tb_note($sformatf("%s: useful steps %.2f per cycle (%.1f%% of %0d issue slots), lanes issued %.2f per cycle (%.1f%%)",
                      what, steps_per_cycle, 100.0 * useful_share, NUM_CLUSTERS * NUM_LANES, issued,
                      100.0 * issued / real'(NUM_CLUSTERS * NUM_LANES)));
    tb_note($sformatf("%s: payload %.1f Gb/s at two groups per flow; input %.2f B/cycle, released %.2f B/cycle by the testbench",
                      what, gbps,
                      real'(last.bytes_in - first.bytes_in) / real'(last.start_cycle - first.start_cycle),
                      real'(last.beats_out - first.beats_out) * 64.0 / real'(last.start_cycle - first.start_cycle)));
    tb_note($sformatf("%s: L1 hit rate %.1f%% (misses %0d, bank-conflict losers %0d, MSHR full %0d), L2 hit rate %.1f%% of L1 misses (L2 misses %0d)",
                      what, 100.0 * l1_hit, delta(first, last, CNT_L1_MISSES),
                      delta(first, last, CNT_CONFLICTS), delta(first, last, CNT_MSHR_FULL),
                      100.0 * l2_hit, delta(first, last, CNT_L2_MISSES)));
    tb_note($sformatf("%s: DRAM %.2f B/cycle (%0d reads, %0d writes), window fetches %.2f per cycle, context misses %0d, input stalls %.1f%% of cycles",
                      what, dram_bytes, last.dram_reads - first.dram_reads,
                      last.dram_writes - first.dram_writes, rate(first, last, CNT_WINDOW_FETCH),
                      delta(first, last, CNT_CTX_MISSES), 100.0 * rate(first, last, CNT_IN_STALLS)));
    tb_note($sformatf("%s: payload held in the block %.1f KiB on average, %.1f KiB at most (buffer %0d KiB)",
                      what, occupancy_kib, real'(occupancy_max) * 64.0 / 1024.0,
                      NUM_PAGES * PAGE_BYTES / 1024));
    tb_note("hot-row hits: not counted by this block's counters");
    if (txd_ready_wait::count > 0) begin
      tb_note($sformatf("%s: longest wait of a ready thread %0d cycles, mean %.1f", what,
                        txd_ready_wait::longest, real'(txd_ready_wait::total) / real'(txd_ready_wait::count)));
    end
  endtask

  // Stop the input, then drain the accepted traffic, or reset the block to drop it unchecked
  task finish_window();
    feeding = 1'b0;
    env.driver.queue.delete();
    if (drain) begin
      env.watchdog_cycles = 200000;
      env.wait_idle("drain");
      check_all_counters(1'b0);
      return;
    end
    tb_note($sformatf("no drain: resetting with %0d packets and %0d events left unchecked",
                      env.sb.pending_packets, env.sb.pending_events));
    env.reset();
  endtask

  task run_throughput();
    real steps;
    real share;
    target_conditions();
    bring_up();
    fork
      feed();
    join_none
    measure("throughput", steps, share);
    finish_window();
    if (steps < 62.5) begin
      tb_error($sformatf("throughput target missed: %.2f useful steps per cycle (%.1f Gb/s), target 62.5 (100 Gb/s)",
                         steps, steps / 2.0 * 8.0 * 0.4));
    end
  endtask

  task run_utilization(bit mix);
    real steps;
    real share;
    target_conditions();
    cfg.open_pct = 90;
    if (mix) cfg.svc_list = '{0, 1, 2, 3, 4, 5, 6, 7};
    else cfg.svc_list = '{0, 1};
    bring_up();
    fork
      feed();
    join_none
    measure(mix ? "utilization with 8 groups" : "utilization", steps, share);
    finish_window();
    if (share < 0.70) begin
      tb_error($sformatf("lane utilization target missed: %.1f%% of issue slots useful, target 70%%",
                         100.0 * share));
    end
  endtask

  // Random backpressure on both outputs with the issue-wait monitor bound to every lane queue
  task run_progress();
    cfg.num_flows = 512;
    cfg.svc_list = '{0, 1};
    cfg.len_weight = '{1, 1, 4, 4, 80, 8, 2, 0};
    cfg.end_pct = 10;
    cfg.malformed_pct = 0;
    bring_up();
    txd_ready_wait::clear();
    for (int i = 0; i < segments; i++) begin
      txd_seg seg;
      if (i % bp_period == 0) new_backpressure(1'b1);
      while (env.driver.queue.size() >= 64) env.clocks(8);
      seg = gen.next();
      if (seg == null) break;
      env.send(seg);
    end
    env.watchdog_cycles = 100000;
    env.wait_idle();
    check_all_counters(1'b0);
    tb_note(gen.summary());
    tb_note($sformatf("ready threads: %0d taken into warp slots, longest wait %0d cycles, mean %.1f, bound %0d",
                      txd_ready_wait::count, txd_ready_wait::longest,
                      txd_ready_wait::count > 0 ? real'(txd_ready_wait::total) / real'(txd_ready_wait::count) : 0.0,
                      txd_ready_wait::bound));
    if (txd_ready_wait::count == 0) tb_error("the issue-wait monitor saw no thread; it is not bound");
    if (txd_ready_wait::longest > txd_ready_wait::bound) begin
      tb_error($sformatf("a ready thread waited %0d cycles for issue", txd_ready_wait::longest));
    end
  endtask

  function void new_backpressure(bit outputs_only);
    if (!bp.randomize()) begin
      tb_error("backpressure profile: randomize() failed");
      return;
    end
    if (outputs_only) begin
      env.monitor.pkt_stall_pct = bp.pkt_stall_pct;
      env.monitor.ev_stall_pct = bp.ev_stall_pct;
      env.monitor.stall_len_max = bp.stall_len_max;
      tb_note($sformatf("output backpressure %s: packet stall %0d%%, event stall %0d%%, stalls up to %0d cycles",
                        bp.kind.name(), bp.pkt_stall_pct, bp.ev_stall_pct, bp.stall_len_max));
    end else begin
      bp.apply(env);
      tb_note({"backpressure ", bp.describe()});
    end
  endfunction

  // Random traffic against the reference model, with errors on every AXI port
  task run_random();
    logic [31:0] value;
    cfg.num_flows = 48;
    cfg.end_pct = 15;
    cfg.straddle_pct = 15;
    cfg.malformed_pct = 2;
    cfg.ctx_err_pct = 2;
    cfg.table_err_pct = 3;
    cfg.reg_err_pct = 2;
    cfg.plant_per_mille = 20;
    bring_up();
    cfg.svc_list.delete();
    foreach (gen.plants[svc]) cfg.svc_list.push_back(svc);
    if (cfg.oversize_budget > 0) begin
      cfg.bulk_svc = NUM_PROFILES - 1;
      cfg.svc_list.push_back(cfg.bulk_svc);
    end
    poison_lines(2);
    fail_context_writes(gen.flow_id(3), gen.flow_id(cfg.num_flows - 6));
    for (int i = 0; i < segments; i++) begin
      txd_seg seg;
      if (i % bp_period == 0) new_backpressure(1'b0);
      while (env.driver.queue.size() >= 16) env.clocks(8);
      seg = gen.next();
      if (seg == null) break;
      env.send(seg);
      if (gen.item.reg_err) refuse_register_write();
    end
    env.wait_idle();
    tb_note(gen.summary());
    check_all_counters(1'b0);
    if (gen.table_errors > 0 && env.ref_model.counters[CNT_TABLE_READ_ERR] == 0) begin
      tb_note("no poisoned plant was reached in a walk");
    end
  endtask

  // A refused write to the read-only ID register answers SLVERR and raises reg_err
  task refuse_register_write();
    env.reg_write(REG_ID, 32'h0, 2'b10);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h1 << INT_REG_ERR, "INT_STATUS.reg_err");
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_REG_ERR);
    reg_refusals++;
  endtask

  // Make one table line of a few match strings answer reads with an error
  function void poison_lines(int unsigned count);
    foreach (cfg.svc_list[i]) begin
      int unsigned svc = cfg.svc_list[i];
      profile_t profile = env.ref_model.profiles[0][svc][$bits(profile_t)-1:0];
      group_t group = profile.groups[0];
      int unsigned made = 0;
      if (profile.count == 0 || !gen.plants.exists(svc)) continue;
      for (int p = 0; p < gen.plants[svc].size(); p++) begin
        byte text[$] = gen.plants[svc][p];
        state_t start = env.ref_model.desc[0][group].start_state;
        state_t state = start;
        addr_t entry;
        byte poisoned[$][$];
        if (made >= count) break;
        if (text.size() < 4) continue;
        for (int k = 0; k < 2; k++) state = env.ref_model.next_state(1'b0, group, state, text[k]);
        if (state == start) continue;
        entry = env.ref_model.entry_address(1'b0, group, state, text[2]);
        env.mem.add_error_range(entry[ADDR_W-1:LINE_OFFSET_W], entry[ADDR_W-1:LINE_OFFSET_W]);

        // Append to a copy and write it back, which Verilator also compiles
        if (gen.poison.exists(svc)) poisoned = gen.poison[svc];
        poisoned.push_back(text);
        gen.poison[svc] = poisoned;
        made++;
        tb_note($sformatf("table line 0x%0h of group %0d (state %0d) answers reads with an error",
                          entry[ADDR_W-1:LINE_OFFSET_W], group, state));
      end
    end
  endfunction

  // Fail every write of two contexts; a line holds the contexts of a pair of flows
  function void fail_context_writes(int unsigned first, int unsigned second);
    int unsigned flows[2] = '{first, second};
    foreach (flows[i]) begin
      longint line = (env.sb.ctx_base + 32 * longint'(flows[i])) >> 6;
      env.dram.add_error(line, line, 1'b0, 1'b1);
      env.sb.wb_err_flows[flows[i]] = 1'b1;
      env.sb.wb_err_flows[flows[i] ^ 1] = 1'b1;
      tb_note($sformatf("context line 0x%0h of flows %0d and %0d answers writes with an error", line,
                        flows[i] & ~1, flows[i] | 1));
    end
  endfunction

  // Every counter against the reference model or the testbench's own counts, at rest
  task check_all_counters(bit exact_windows);
    logic [31:0] value;
    logic [31:0] issued;
    logic [31:0] misses;
    logic [31:0] losers;
    logic [31:0] steps;
    longint unsigned ctx_reads;
    env.clocks(200);
    env.check_counters(1'b1);

    // Cycles with TVALID high and TREADY low, counted by the driver
    env.read_counter(CNT_IN_STALLS, value);
    if (value !== 32'(env.driver.stall_cycles - stall_base)) begin
      tb_error($sformatf("CNT[%0d] input stalls reads %0d, the driver counted %0d", CNT_IN_STALLS,
                         value, env.driver.stall_cycles - stall_base));
    end

    // Context writes after the COMMIT are write-backs; failed attempts count as errors
    env.read_counter(CNT_CTX_WRITEBACKS, value);
    if (value !== 32'(env.dram.write_count - write_base)) begin
      tb_error($sformatf("CNT[%0d] context write-backs reads %0d, the DRAM model took %0d context writes",
                         CNT_CTX_WRITEBACKS, value, env.dram.write_count - write_base));
    end
    env.read_counter(CNT_CTX_WRITE_ERR, value);
    if (value !== 32'(env.dram.write_errors - write_err_base)) begin
      tb_error($sformatf("CNT[%0d] context write errors reads %0d, the DRAM model answered %0d",
                         CNT_CTX_WRITE_ERR, value, env.dram.write_errors - write_err_base));
    end

    // Every context read is a context cache miss
    ctx_reads = env.dram.read_count - env.dram.fill_reads;
    env.read_counter(CNT_CTX_MISSES, value);
    if (64'(value) < ctx_reads) begin
      tb_error($sformatf("CNT[%0d] context misses reads %0d, below the %0d context reads",
                         CNT_CTX_MISSES, value, ctx_reads));
    end

    // One window per 16 bytes each thread takes up
    env.read_counter(CNT_WINDOW_FETCH, value);
    if (exact_windows && value !== 32'(env.ref_model.counters[CNT_WINDOW_FETCH])) begin
      tb_error($sformatf("CNT[%0d] window fetches reads %0d, expected %0d", CNT_WINDOW_FETCH, value,
                         env.ref_model.counters[CNT_WINDOW_FETCH]));
    end

    // Lanes issued, misses and losers
    env.read_counter(CNT_ISSUE_LANES, issued);
    env.read_counter(CNT_L1_MISSES, misses);
    env.read_counter(CNT_CONFLICTS, losers);
    env.read_counter(CNT_STEPS, steps);
    if (steps > issued) tb_error($sformatf("%0d steps for %0d lanes issued", steps, issued));
    if (64'(steps) + 64'(losers) > 64'(issued) + 64'(misses)) begin
      tb_error($sformatf("%0d steps and %0d losers for %0d lanes issued and %0d misses", steps,
                         losers, issued, misses));
    end
    env.read_counter(CNT_MSHR_FULL, value);
    if (value > issued) tb_error($sformatf("%0d MSHR-full refusals for %0d lanes issued", value, issued));
    tb_note($sformatf("counters checked: %0d lanes issued, %0d steps, %0d losers, %0d misses, %0d context reads",
                      issued, steps, losers, misses, ctx_reads));
    tb_note($sformatf("expected outcomes: %0d table read errors, %0d table errors, %0d context read errors, %0d malformed, %0d oversize, %0d zero-length, %0d without context, %0d events",
                      env.ref_model.counters[CNT_TABLE_READ_ERR], env.ref_model.counters[CNT_TABLE_ERR],
                      env.ref_model.counters[CNT_CTX_READ_ERR], env.ref_model.counters[CNT_MALFORMED],
                      env.ref_model.counters[CNT_OVERSIZE], env.ref_model.counters[CNT_ZERO_LEN],
                      env.ref_model.counters[CNT_INVALID_CTX], env.ref_model.counters[CNT_EVENTS]));
  endtask

  // Counters on random traffic with a small context cache, so that contexts are written back and some writes fail
  task run_counters_all();
    cfg.num_flows = 200;
    cfg.first_flow = 1600;
    cfg.svc_list = '{0};
    cfg.end_pct = 5;
    cfg.len_weight = '{2, 2, 10, 5, 70, 5, 5, 1};
    cfg.malformed_pct = 3;
    cfg.ctx_err_pct = 2;
    bring_up();
    fail_context_writes(1610, 1703);
    for (int i = 0; i < segments; i++) begin
      txd_seg seg;
      while (env.driver.queue.size() >= 16) env.clocks(8);
      seg = gen.next();
      if (seg == null) break;
      env.send(seg);
    end
    env.wait_idle();
    tb_note(gen.summary());
    check_all_counters(1'b1);
  endtask

endclass
