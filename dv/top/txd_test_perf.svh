// Target, random-traffic and counter tests

`include "txd_acct.svh"
`include "txd_ready_wait.svh"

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
    longint unsigned host_reads;
    longint unsigned host_writes;
  } snapshot_t;

  txd_env env;
  string name;
  txd_traffic_cfg cfg;
  txd_traffic_gen gen;
  txd_bp_profile bp;
  txd_host_profile host_bp;

  // Window of the target tests, in cycles after the traffic starts
  int unsigned warmup = 20000;
  int unsigned window = 100000;
  bit drain = 1'b1;
  int unsigned feed_depth = 256;
  bit feeding;

  // Conditions of the target traffic
  int unsigned target_flows = 2048;

  // Knobs of the throughput traffic: planted segments and their share of planted bytes, service
  // classes drawn at a flow's start, and on the lookaside top the descriptors kept posted and the
  // period of the host's completion ring reads. Zero keeps the defaults.
  int unsigned seg_plant_pct;
  int unsigned seg_plant_per_mille;
  bit seg_plant_until;
  int unsigned svcs;
  int unsigned sq_keep;
  int unsigned consume_period;

  // Cycles of each part of the window that gets its own line of figures
  int unsigned part_cycles = 5000;
  int unsigned group_states_min = 0;
  int unsigned group_states_max = 0;

  // Longest time without a completed segment while segments are in the block
  int unsigned completion_bound = 20000;
  longint unsigned completion_gap;
  longint unsigned completion_gap_end;
  bit watching;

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
  int unsigned descriptor_faults;

  function new(txd_env env, string name);
    this.env = env;
    this.name = name;
    cfg = new();
    bp = new();
    if (env.lookaside) host_bp = new();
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
      "record_gap": test.run_record_gap();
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
    if ($value$plusargs("OVERSIZE_WEIGHT=%d", value)) cfg.len_weight[LEN_OVERSIZE] = value;
    if ($value$plusargs("FLOWS=%d", value)) flows = value;
    if ($value$plusargs("SEG_PLANT_PCT=%d", value)) seg_plant_pct = value;
    if ($value$plusargs("SEG_PLANT_PER_MILLE=%d", value)) seg_plant_per_mille = value;
    if ($value$plusargs("SEG_PLANT_UNTIL=%d", value)) seg_plant_until = value != 0;
    if ($value$plusargs("SVCS=%d", value)) svcs = value;
    if ($value$plusargs("SQ_KEEP=%d", value)) sq_keep = value;
    if ($value$plusargs("CONSUME_PERIOD=%d", value)) consume_period = value;
    if ($value$plusargs("PART=%d", value)) part_cycles = value;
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
    quiet_ports();
    cfg.num_flows = target_flows;
    cfg.fixed_range = 1'b1;
    cfg.len_min = 64;
    cfg.len_max = 1500;
    cfg.plant_per_mille = 10;
    cfg.spread_plants = 1'b1;
    cfg.straddle_pct = 0;
    cfg.end_pct = 0;
    cfg.no_start_pct = 0;
    cfg.malformed_pct = 0;
    cfg.ctx_err_pct = 0;
    cfg.table_err_pct = 0;
    cfg.reg_err_pct = 0;
  endfunction

  // Take the gaps and stalls off the packet ports, or on the lookaside variant give a host that keeps
  // up, with reads after 200 cycles at a beat a cycle, large rings and a CQ_HEAD write every 16 records
  function void quiet_ports();
    txd_lookaside_agent agent = env.agent;
    if (!env.lookaside) begin
      env.driver.gap_pct = 0;
      env.monitor.pkt_stall_pct = 0;
      env.monitor.ev_stall_pct = 0;
      return;
    end
    agent.host.read_latency = 200;
    agent.host.read_jitter = 0;
    agent.host.beats_per_window = 1;
    agent.host.window_cycles = 1;
    agent.host.ar_stall_pct = 0;
    agent.host.aw_stall_pct = 0;
    agent.host.w_stall_pct = 0;
    agent.host.r_gap_pct = 0;
    agent.host.b_gap_pct = 0;
    agent.sq_log2 = 10;
    agent.cq_log2 = 10;
    agent.batch_max = 16;
    agent.post_gap_pct = 0;
    agent.consume_gap_pct = 0;
    agent.head_batch = 16;
  endfunction

  // Payload lines taken in and not yet released
  function longint unsigned lines_held();
    if (env.lookaside) return env.agent.payload_lines_read - env.agent.payload_lines_done;
    return env.driver.beats_sent - env.monitor.beats_seen;
  endfunction

  // Keep the input queue full until told to stop
  task feed();
    feeding = 1'b1;
    while (feeding) begin
      while (env.queued() < feed_depth) begin
        txd_seg seg = gen.next();
        if (seg == null) return;
        env.send(seg);
      end
      env.clocks(16);
    end
  endtask

  // Watch for a long time with no segment completed while segments are in the block
  task watch_completions();
    longint unsigned done = env.released();
    longint unsigned since = tb_cycle;
    bit reported = 1'b0;
    watching = 1'b1;
    completion_gap = 0;
    while (watching) begin
      @(posedge env.sys.clk);
      if (env.released() != done || env.segments_in() <= env.released()) begin
        done = env.released();
        since = tb_cycle;
        continue;
      end
      if (tb_cycle - since > completion_gap) begin
        completion_gap = tb_cycle - since;
        completion_gap_end = tb_cycle;
      end
      if (!reported && tb_cycle - since > completion_bound) begin
        reported = 1'b1;
        tb_error($sformatf("no segment completed for %0d cycles with %0d segments in the block (%0d finished scanning, %0d started)",
                           completion_bound, env.segments_in() - env.released(),
                           txd_acct::segments_done, txd_acct::segments_started));
      end
    end
  endtask

  // Read the state counts of the case's groups
  function void check_groups();
    int fd = $fopen({env.cs.dir, "/groups.txt"}, "r");
    string text;
    int lines = 0;
    if (fd == 0) begin
      tb_error({"cannot open ", env.cs.dir, "/groups.txt"});
      return;
    end
    while ($fgets(text, fd)) begin
      int slot;
      int group;
      int states;
      int classes;
      int rules;
      if ($sscanf(text, "%d %d %d %d %d", slot, group, states, classes, rules) != 5) begin
        tb_error({"groups.txt: cannot read line ", text});
        continue;
      end
      lines++;
      tb_note($sformatf("slot %0d group %0d: %0d rules, %0d states, %0d byte classes", slot, group, rules,
                        states, classes));
      if (group_states_max > 0 && (states < group_states_min || states > group_states_max)) begin
        tb_error($sformatf("group %0d has %0d states, the target traffic asks for %0d to %0d", group, states,
                           group_states_min, group_states_max));
      end
    end
    $fclose(fd);
    if (lines == 0) tb_error("groups.txt lists no group");
  endfunction

  // Check the traffic made in the window against the target conditions
  function void check_traffic(string what);
    real share = gen.window_bytes > 0 ? real'(gen.window_planted) / real'(gen.window_bytes) : 0.0;
    real draws = real'(gen.window_made);
    real expected = real'(target_flows) * (1.0 - $exp(draws * $ln(1.0 - 1.0 / real'(target_flows))));
    tb_note($sformatf("%s traffic: %0d segments of %0d to %0d bytes, %0d bytes, %0d planted (%.3f%%), %0d of %0d flows open, %0d flows in the window (%.0f expected)",
                      what, gen.window_made, gen.window_min_len, gen.window_max_len, gen.window_bytes,
                      gen.window_planted, 100.0 * share, gen.open_flows(), cfg.num_flows,
                      gen.window_flows.num(), expected));
    if (cfg.seg_plant_until) begin
      tb_note($sformatf("planted bytes are %.3f%% of the window's bytes: each planted segment is filled until %.1f%% of its bytes are written, so the share is not held at the 1%% of the target traffic and is not checked",
                        100.0 * share, real'(cfg.seg_plant_per_mille) / 10.0));
    end else if (share < 0.009 || share > 0.011) begin
      tb_error($sformatf("planted bytes are %.3f%% of the window's bytes, the target traffic asks for 0.9%% to 1.1%%",
                         100.0 * share));
    end
    if (gen.window_made == 0 || gen.window_min_len < 64 || gen.window_max_len > 1500) begin
      tb_error($sformatf("segments of %0d to %0d bytes in the window, the target traffic asks for 64 to 1,500",
                         gen.window_min_len, gen.window_max_len));
    end
    if (cfg.num_flows != target_flows || real'(gen.window_flows.num()) < 0.95 * expected) begin
      tb_error($sformatf("%0d flows in the window from a pool of %0d, expected %.0f from a pool of %0d",
                         gen.window_flows.num(), cfg.num_flows, expected, target_flows));
    end
  endfunction

  task sample_occupancy(longint unsigned cycles);
    occupancy_sum = 0;
    occupancy_max = 0;
    occupancy_samples = 0;
    repeat (cycles) begin
      longint unsigned held;
      @(posedge env.sys.clk);
      held = lines_held();
      occupancy_sum += held;
      occupancy_samples++;
      if (held > occupancy_max) occupancy_max = held;
    end
  endtask

  // Read the counters and the testbench's own counts at a window edge
  task take_snapshot(output snapshot_t snap);
    logic [31:0] value;
    snap.start_cycle = tb_cycle;
    snap.dram_reads = env.dram.read_count;
    snap.dram_writes = env.dram.write_count;
    if (env.lookaside) begin
      snap.bytes_in = 64 * env.agent.payload_lines_read;
      snap.beats_in = env.agent.payload_lines_read;
      snap.beats_out = env.agent.payload_lines_done;
      snap.host_reads = env.agent.host.read_beat_count;
      snap.host_writes = env.agent.host.write_beat_count;
    end else begin
      snap.bytes_in = env.driver.bytes_sent;
      snap.beats_in = env.driver.beats_sent;
      snap.beats_out = env.monitor.beats_seen;
    end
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

  function real per_step(snapshot_t first, snapshot_t last, int index);
    longint unsigned steps = delta(first, last, CNT_STEPS);
    return steps > 0 ? real'(delta(first, last, index)) / real'(steps) : 0.0;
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
    longint unsigned first_fill_reads;

    while (tb_cycle < env.traffic_start_cycle + warmup) begin
      longint unsigned left = env.traffic_start_cycle + warmup - tb_cycle;
      env.clocks(left > 5000 ? 5000 : int'(left));
      tb_note($sformatf("%s warm-up: %0d segments in, %0d packets out", what, env.segments_in(),
                        env.released()));
      if (env.lookaside) ring_note();
    end
    take_snapshot(first);
    txd_ready_wait::clear();
    gen.clear_window();
    first_fill_reads = env.dram.fill_reads;
    txd_acct::clear();
    txd_acct::open = 1'b1;
    tb_note($sformatf("%s window of %0d cycles opens", what, window));
    fork
      sample_occupancy(window);
      begin
        longint unsigned close = tb_cycle + window;
        longint unsigned left = window;
        snapshot_t part_first = first;
        while (left > 0) begin
          int unsigned step = left > part_cycles ? part_cycles : left;
          snapshot_t part_last;
          env.clocks(step);
          take_snapshot(part_last);
          left = tb_cycle < close ? close - tb_cycle : 0;
          tb_note($sformatf("%s window: %0d of %0d cycles, %0d segments in, %0d packets out; this part %.2f useful steps per cycle, per step %.4f L1 misses, %.4f L2 misses, %.4f bank-conflict losers, %.4f MSHR-full losers",
                            what, window - left, window, env.segments_in(), env.released(),
                            rate(part_first, part_last, CNT_STEPS),
                            per_step(part_first, part_last, CNT_L1_MISSES), per_step(part_first, part_last, CNT_L2_MISSES),
                            per_step(part_first, part_last, CNT_CONFLICTS), per_step(part_first, part_last, CNT_MSHR_FULL)));
          if (env.lookaside) ring_note();
          part_first = part_last;
        end
      end
    join
    txd_acct::open = 1'b0;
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
    if (env.lookaside) begin
      tb_note($sformatf("%s: host memory %.2f B/cycle read (descriptors and payload), %.2f records written per cycle",
                        what, real'(last.host_reads - first.host_reads) * 64.0 / real'(last.start_cycle - first.start_cycle),
                        real'(last.host_writes - first.host_writes) / real'(last.start_cycle - first.start_cycle)));
    end
    if (txd_ready_wait::count > 0) begin
      tb_note($sformatf("%s: longest wait of a ready thread %0d cycles, mean %.1f", what,
                        txd_ready_wait::longest, real'(txd_ready_wait::total) / real'(txd_ready_wait::count)));
    end
    txd_acct::dram_lines = env.dram.fill_reads - first_fill_reads;
    txd_acct::report(what, delta(first, last, CNT_STEPS));
    tb_note($sformatf("%s: longest time without a completed segment %0d cycles, up to cycle %0d (bound %0d)",
                      what, completion_gap, completion_gap_end, completion_bound));
    check_traffic(what);
    check_groups();
  endtask

  // Where the host stands on both rings
  function void ring_note();
    txd_lookaside_agent agent = env.agent;
    tb_note($sformatf("rings: %0d descriptors outstanding, %0d queued, completion entry %0d read, %0d records written, %0d returned",
                      agent.sq_outstanding(), agent.queue.size(), agent.cq_head, agent.records_written,
                      agent.published_total));
  endfunction

  // Stop the input, then drain the accepted traffic, or reset the block to drop it unchecked
  task finish_window();
    feeding = 1'b0;
    env.drop_queued();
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
    group_states_min = 31000;
    group_states_max = 34000;
    cfg.plant_rules = 1'b1;
    cfg.seg_plant_pct = seg_plant_pct;
    cfg.seg_plant_per_mille = seg_plant_per_mille;
    cfg.seg_plant_until = seg_plant_until;
    if (svcs > 0) begin
      cfg.svc_list.delete();
      for (int unsigned svc = 0; svc < svcs; svc++) cfg.svc_list.push_back(svc);
    end
    if (env.lookaside) begin
      env.agent.sq_keep = sq_keep;
      env.agent.consume_period = consume_period;
    end
    bring_up();
    fork
      feed();
      watch_completions();
    join_none
    measure("throughput", steps, share);
    tb_note($sformatf("throughput: %0d different rules planted since the traffic started", gen.rules_drawn.num()));
    watching = 1'b0;
    finish_window();
    if (steps < 62.5) begin
      tb_error($sformatf("throughput target missed: %.2f useful steps per cycle (%.1f Gb/s), target 62.5 (100 Gb/s)",
                         steps, steps / 2.0 * 8.0 * 0.4));
    end
  endtask

  // Send the case's traffic, whose first segment walks 328 table rows that no cache holds.
  // That walk takes one DRAM read per byte, and the segments of the other flows must complete
  // meanwhile, because records of different flows have no order between them.
  task run_record_gap();
    longint unsigned others_done = 0;
    int unsigned total;
    bring_up();
    env.send_case();
    total = env.cs.segments.size();
    fork
      begin
        while (env.released() < total - 1) @(posedge env.sys.clk);
        others_done = tb_cycle;
      end
    join_none
    env.watchdog_cycles = 200000;
    env.wait_idle();
    tb_note($sformatf("record gap: %0d segments, all but the first completed by cycle %0d, the first by cycle %0d",
                      total, others_done, tb_cycle));
    if (others_done == 0 || tb_cycle < others_done + completion_bound) begin
      tb_error($sformatf("the other flows completed %0d cycles before the segment that walks uncached rows, expected at least %0d",
                         others_done == 0 ? 0 : tb_cycle - others_done, completion_bound));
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
      watch_completions();
    join_none
    measure(mix ? "utilization with 8 groups" : "utilization", steps, share);
    watching = 1'b0;
    finish_window();
    if (share < 0.70) begin
      tb_error($sformatf("lane utilization target missed: %.1f%% of issue slots useful, target 70%%",
                         100.0 * share));
    end
  endtask

  // Full-load progress run, in txd_test_progress.svh
  task run_progress();
    txd_test_progress test = new(env, name);
    test.read_knobs();
    test.run_load();
  endtask

  // Slow reads and a completion ring of 16 entries that the host returns late
  function void slow_host();
    env.agent.host.read_latency = 800;
    env.agent.host.read_jitter = 400;
    env.agent.host.ar_stall_pct = 20;
    env.agent.host.r_gap_pct = 20;
    env.agent.host.beats_per_window = 1;
    env.agent.host.window_cycles = 2;
    env.agent.cq_log2 = 4;
    env.agent.publish_idle = 200;
  endfunction

  function void new_backpressure(bit outputs_only);
    if (!bp.randomize()) begin
      tb_error("backpressure profile: randomize() failed");
      return;
    end
    if (env.lookaside) begin
      new_host_profile(outputs_only);
      if (outputs_only) return;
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

  // The host's side on the lookaside variant, where the records are the outputs
  function void new_host_profile(bit outputs_only);
    if (!host_bp.randomize()) begin
      tb_error("host profile: randomize() failed");
      return;
    end
    host_bp.apply(env.agent, outputs_only);
    tb_note({"host ", host_bp.describe(outputs_only)});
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
    if (env.lookaside) env.agent.take_failed_records = 1'b1;
    for (int i = 0; i < segments; i++) begin
      txd_seg seg;
      if (i % bp_period == 0) new_backpressure(1'b0);
      while (env.queued() >= 16) env.clocks(8);
      if (env.lookaside) ring_errors(i);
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
    if (env.lookaside) check_ring_errors();
  endtask

  // Fail two descriptor reads and one record write on the DMA master. The completion ring must be
  // set up again before it wraps onto the failed entry, so only a few segments follow that failure.
  task ring_errors(int unsigned index);
    if (index == segments / 4 || index == 3 * segments / 4) fail_descriptor_read();
    if (index == segments / 2) fail_record_write();
    if (index == segments / 2 + 8) restart_completion_ring();
  endtask

  // The next read of the line two entries past SQ_TAIL fails
  function void fail_descriptor_read();
    txd_lookaside_agent agent = env.agent;
    int unsigned entry = (agent.sq_tail + 2) % agent.sq_size();
    longint line = longint'((agent.sq_base + 32 * entry) >> 6);
    agent.host.add_error(line, line, 1'b1, 1'b0, 1);
    descriptor_faults++;
    tb_note($sformatf("next read of submission entries %0d and %0d fails", entry & ~1, entry | 1));
  endfunction

  // Once the records are all read, the next write of the line two entries ahead fails
  task fail_record_write();
    txd_lookaside_agent agent = env.agent;
    int unsigned entry;
    longint line;
    env.wait_idle("records before a completion write fails");
    entry = (agent.records_written + 2) % agent.cq_size();
    line = longint'((agent.cq_base + 32 * entry) >> 6);
    agent.host.add_error(line, line, 1'b0, 1'b1, 1);
    tb_note($sformatf("next write of completion entries %0d and %0d fails", entry & ~1, entry | 1));
  endtask

  // Set the completion ring up again once idle, because a failed entry may later read as valid
  task restart_completion_ring();
    env.wait_idle("records before the completion ring is set up again");
    if (env.agent.record_write_errors == 0) tb_error("the failed completion write was never made");
    env.clocks(200);
    env.agent.pause();
    env.agent.setup_rings();
  endtask

  task check_ring_errors();
    txd_lookaside_agent agent = env.agent;
    tb_note($sformatf("DMA errors: %0d descriptor reads set to fail, %0d ring stops, %0d payload read errors, %0d length errors, %0d failed record writes, %0d entries skipped",
                      descriptor_faults, agent.stops, agent.dma_errors, agent.len_errors,
                      agent.record_write_errors, agent.lost_records));
    if (agent.stops == 0) tb_error("no descriptor read error stopped the submission ring");
    if (cfg.oversize_budget >= 2 && (gen.length_errors == 0 || gen.maximum_lengths == 0)) begin
      tb_error($sformatf("%0d length errors and %0d descriptors of 65,535 bytes made, expected both",
                         gen.length_errors, gen.maximum_lengths));
    end
    if (agent.lost_records != agent.record_write_errors) begin
      tb_error($sformatf("%0d completion entries skipped for %0d failed writes", agent.lost_records,
                         agent.record_write_errors));
    end
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RING_ERR, 32'h1 << INT_RING_ERR, "INT_STATUS.ring_err");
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

    // Compare the cycles with TVALID high and TREADY low with the driver's count. The lookaside
    // variant counts a payload beat held inside the block, which the testbench cannot see.
    env.read_counter(CNT_IN_STALLS, value);
    if (!env.lookaside && value !== 32'(env.driver.stall_cycles - stall_base)) begin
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

`include "txd_test_progress.svh"
