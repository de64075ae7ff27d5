// Progress tests

class txd_test_progress extends txd_test_perf;

  // WARP_CTRL of the run: a low switch threshold keeps slots in use long
  int unsigned threshold = 4;
  int unsigned oldest_bound = OLDEST_BOUND_RESET;

  // Cycles between new output backpressure draws
  int unsigned bp_cycles = 2000;

  // Share of lane-cycles that must hold at least txd_ready_wait::full_lane threads
  real full_share_min = 0.5;

  function new(txd_env env, string name);
    super.new(env, name);
  endfunction

  static task run_test(txd_env env, string name);
    txd_test_progress test = new(env, name);
    test.read_knobs();
    case (name)
      "starve_scarce": test.run_starve_scarce();
      "starve": test.run_starve(1'b1);
      "starve_reset": test.run_starve(1'b0);
      "starve_oldest": test.run_starve_oldest();
      default: tb_error({"unknown test ", name});
    endcase
  endtask

  function void read_knobs();
    int value;
    super.read_knobs();
    if ($value$plusargs("WARP_THRESHOLD=%d", value)) threshold = value;
    if ($value$plusargs("OLDEST_BOUND=%d", value)) oldest_bound = value;
    if ($value$plusargs("BP_CYCLES=%d", value)) bp_cycles = value;
    if ($value$plusargs("FULL_SHARE=%d", value)) full_share_min = real'(value) / 100.0;
  endfunction

  task program_warp_ctrl();
    env.reg_write(REG_WARP_CTRL, {16'(oldest_bound), 10'd0, 6'(threshold)});
    env.expect_reg(REG_WARP_CTRL, '1, {16'(oldest_bound), 10'd0, 6'(threshold)}, "WARP_CTRL");
    tb_note($sformatf("WARP_CTRL: switch threshold %0d lanes, oldest-first bound %0d cycles", threshold,
                      oldest_bound));
  endtask

  // Segments of one page on every service class and 2,048 flows, so that the lanes fill before the
  // pages do and the contexts stay in the cache once each flow has been seen
  function void load_traffic();
    cfg.num_flows = 2048;
    cfg.fixed_range = 1'b1;
    cfg.len_min = 64;
    cfg.len_max = 256;
    cfg.plant_per_mille = 10;
    cfg.straddle_pct = 0;
    cfg.end_pct = 5;
    cfg.no_start_pct = 0;
    cfg.malformed_pct = 0;
    cfg.ctx_err_pct = 0;
    cfg.table_err_pct = 0;
    cfg.reg_err_pct = 0;
    feed_depth = 512;
  endfunction

  // DRAM reads after 100 to 150 cycles. Input at full rate on the inline top; on the lookaside top,
  // reads after 200 cycles at a beat a cycle and a completion ring of 16 entries
  function void load_ports();
    quiet_ports();
    env.dram.read_latency = 100;
    env.dram.read_jitter = 50;
    if (env.lookaside) begin
      env.agent.cq_log2 = 4;
      env.agent.publish_idle = 200;
    end
  endfunction

  // New random stalls on the outputs. The mean share of stalled cycles stays under about half, so that
  // the outputs keep up with the scan on average while their bursts fill the payload buffer.
  function void draw_backpressure();
    if (env.lookaside) begin
      if (!host_bp.randomize() with {
            consume_gap_pct <= 20;
            consume_gap_max <= 16;
            write_stall_pct <= 40;
          }) begin
        tb_error("host profile: randomize() failed");
        return;
      end
      host_bp.apply(env.agent, 1'b1);
      tb_note({"host ", host_bp.describe(1'b1)});
      return;
    end
    case ($urandom_range(3))
      0: begin
        env.monitor.pkt_stall_pct = 0;
        env.monitor.stall_len_max = 1;
      end
      1: begin
        env.monitor.pkt_stall_pct = $urandom_range(10, 1);
        env.monitor.stall_len_max = $urandom_range(8, 1);
      end
      2: begin
        env.monitor.pkt_stall_pct = $urandom_range(3, 2);
        env.monitor.stall_len_max = $urandom_range(48, 16);
      end
      default: begin
        env.monitor.pkt_stall_pct = 1;
        env.monitor.stall_len_max = $urandom_range(192, 64);
      end
    endcase
    env.monitor.ev_stall_pct = env.monitor.pkt_stall_pct;
    tb_note($sformatf("output backpressure: stalls start with a chance of %0d%% and last up to %0d cycles",
                      env.monitor.pkt_stall_pct, env.monitor.stall_len_max));
  endfunction

  // Run for a number of cycles, drawing new output backpressure as it goes
  task run_cycles(string what, longint unsigned cycles, bit backpressure);
    longint unsigned left = cycles;
    longint unsigned next_draw = 0;
    while (left > 0) begin
      int unsigned step = left > 1000 ? 1000 : int'(left);
      if (backpressure && cycles - left >= next_draw) begin
        draw_backpressure();
        next_draw += bp_cycles;
      end
      env.clocks(step);
      left -= step;
      if ((cycles - left) % 5000 == 0 || left == 0) begin
        tb_note($sformatf("%s: %0d of %0d cycles, %0d segments in, %0d released, longest wait %0d, resident %.1f%% at %0d or more",
                          what, cycles - left, cycles, env.segments_in(), env.released(),
                          txd_ready_wait::longest, 100.0 * txd_ready_wait::full_share(),
                          txd_ready_wait::full_lane));
        if (env.lookaside) ring_note();
      end
    end
  endtask

  // Stop the input and let the block drain, so that the scoreboard sees every packet and event
  task drain();
    feeding = 1'b0;
    env.drop_queued();
    env.monitor.pkt_stall_pct = 0;
    env.monitor.ev_stall_pct = 0;
    if (env.lookaside) begin
      env.agent.consume_gap_pct = 0;
      env.agent.host.aw_stall_pct = 0;
      env.agent.host.w_stall_pct = 0;
      env.agent.host.b_gap_pct = 0;
    end
    env.watchdog_cycles = 200000;
    env.wait_idle("drain");
    check_all_counters(1'b0);
    tb_note(gen.summary());
  endtask

  // Lanes kept near full under random output backpressure, with a mix of L1 and DRAM misses
  task run_load();
    logic [31:0] stalls_first;
    logic [31:0] stalls_last;
    logic [31:0] issued;
    load_traffic();
    load_ports();
    bring_up();
    cfg.svc_list.delete();
    foreach (gen.plants[svc]) cfg.svc_list.push_back(svc);
    program_warp_ctrl();
    fork
      feed();
    join_none

    // Fill the block, then measure
    run_cycles("progress warm-up", warmup, 1'b1);
    txd_ready_wait::clear();
    txd_ready_wait::sampling = 1'b1;
    env.read_counter(CNT_IN_STALLS, stalls_first);
    fork
      sample_occupancy(window);
      run_cycles("progress window", window, 1'b1);
    join
    env.read_counter(CNT_IN_STALLS, stalls_last);
    txd_ready_wait::sampling = 1'b0;
    txd_ready_wait::report("progress window");
    tb_note($sformatf("progress window: payload held %.1f KiB on average, %.1f KiB at most (buffer %0d KiB), input held %0d cycles",
                      occupancy_samples > 0 ? real'(occupancy_sum) / real'(occupancy_samples) / 16.0 : 0.0,
                      real'(occupancy_max) / 16.0, NUM_PAGES * PAGE_BYTES / 1024,
                      32'(stalls_last - stalls_first)));
    drain();

    // Check the waits, the load and the monitor's own view of the issues
    txd_ready_wait::check_all(tb_cycle);
    txd_ready_wait::report("whole run");
    env.read_counter(CNT_ISSUE_LANES, issued);
    tb_note($sformatf("issues seen by the monitors %0d, lanes issued by CNT[%0d] %0d", txd_ready_wait::issues_total,
                      CNT_ISSUE_LANES, issued));
    check_monitors(issued);
    if (txd_ready_wait::over > 0) tb_error($sformatf("%0d ready threads waited over %0d cycles", txd_ready_wait::over,
                                                     txd_ready_wait::bound));
    if (txd_ready_wait::full_share() < full_share_min) begin
      tb_error($sformatf("load not reached: %.1f%% of lane-cycles held %0d or more threads, %.0f%% needed",
                         100.0 * txd_ready_wait::full_share(), txd_ready_wait::full_lane,
                         100.0 * full_share_min));
    end
    if (stalls_last == stalls_first) tb_error("the input was never held, so the payload buffer never filled");
    if (env.lookaside) begin
      tb_note($sformatf("completion ring: %0d records, %0d of them filled the ring", env.agent.records_seen,
                        env.agent.cq_full_seen));
      if (env.agent.cq_full_seen == 0) tb_error("the completion ring never filled");
    end
  endtask

  // The monitors found every lane, and their issues are close to the lanes issued that the counter
  // reports. They are not equal at full load: the scheduler's pick output also carries some lanes that
  // the counter does not count (about 1% with DRAM misses, none on L1-resident tables).
  function void check_monitors(logic [31:0] issued);
    if (txd_ready_wait::lanes_found != NUM_CLUSTERS * NUM_LANES) begin
      tb_error($sformatf("ready-wait monitors bound to %0d lanes of %0d", txd_ready_wait::lanes_found,
                         NUM_CLUSTERS * NUM_LANES));
    end
    if (txd_ready_wait::count == 0) tb_error("the ready-wait monitors closed no wait");
    if (real'(txd_ready_wait::issues_total) > 1.02 * real'(issued)
        || real'(txd_ready_wait::issues_total) < 0.98 * real'(issued)) begin
      tb_error($sformatf("the monitors saw %0d issues, CNT[%0d] reads %0d, more than 2%% apart",
                         txd_ready_wait::issues_total, CNT_ISSUE_LANES, issued));
    end
  endfunction

  // Sustained load on L1-resident tables with slots that switch out only when empty, so that a thin
  // slot competes with fuller ones. A slot switches out within 16 issues whatever the oldest-first
  // bound, so no ready wait may pass 4,096 cycles, at the largest bound as at the reset one.
  task run_starve(bit at_max);
    threshold = 1;
    oldest_bound = at_max ? 16'hFFFF : OLDEST_BOUND_RESET;
    starve_load(256, 1024, 2);
  endtask

  // Longer segments with no planted matches at an oldest-first bound of 8 cycles. A thread popped
  // into a formed slot or a join entry must issue within the bound plus 30 cycles, the limit of a
  // joined thread, which is longer than that of a ready slot.
  task run_starve_oldest();
    int value;
    threshold = $value$plusargs("WARP_THRESHOLD=%d", value) ? value : 1;
    oldest_bound = $value$plusargs("OLDEST_BOUND=%d", value) ? value : 8;
    txd_ready_wait::pop_bound = oldest_bound + 30;
    starve_load(512, 1024, 0);
  endtask

  // Run segments of the given lengths at full rate with no output backpressure, drain, and fail on
  // any ready wait over the monitors' bounds
  task starve_load(int unsigned len_min, int unsigned len_max, int unsigned plant_per_mille);
    logic [31:0] issued;
    txd_ready_wait::expect_over = 1'b0;
    load_traffic();
    cfg.num_flows = 1024;
    cfg.len_min = len_min;
    cfg.len_max = len_max;
    cfg.plant_per_mille = plant_per_mille;
    load_ports();
    bring_up();
    cfg.svc_list.delete();
    foreach (gen.plants[svc]) cfg.svc_list.push_back(svc);
    program_warp_ctrl();
    fork
      feed();
    join_none
    run_cycles("starvation warm-up", warmup, 1'b0);
    txd_ready_wait::sampling = 1'b1;
    run_cycles("starvation load", window, 1'b0);
    txd_ready_wait::sampling = 1'b0;
    drain();
    txd_ready_wait::check_all(tb_cycle);
    txd_ready_wait::report("starvation");
    env.read_counter(CNT_ISSUE_LANES, issued);
    check_monitors(issued);
    if (txd_ready_wait::over > 0) begin
      tb_error($sformatf("%0d ready threads waited over %0d cycles with the oldest-first bound at %0d",
                         txd_ready_wait::over, txd_ready_wait::bound, oldest_bound));
    end
    if (txd_ready_wait::pop_over > 0) begin
      tb_error($sformatf("%0d popped threads waited over %0d cycles for their first issue with the oldest-first bound at %0d",
                         txd_ready_wait::pop_over, txd_ready_wait::pop_bound, oldest_bound));
    end
  endtask

  // About seven threads per lane on 114 flows of two groups, with every payload byte the same, so that
  // every step reads its group's start row and no lane loses its bank. A thin slot then waits beside
  // fuller ones that seldom empty, at a switch threshold of one lane and the largest oldest-first bound.
  // +HELD limits the segments queued or held in the block (0 for no limit), and +STAY_WAIT=1 also times
  // the threads that stay in their slot, which a slot that never switches out keeps waiting.
  // +FLOWS replaces the 114 flows, and +LEN_MIN and +LEN_MAX set the segment lengths. +DRAIN=0 resets
  // the block after the window instead of draining it, because segments of several KiB take tens of
  // thousands of cycles to drain.
  task run_starve_scarce();
    logic [31:0] issued;
    int value;
    int unsigned held_max;
    bit drain_after;
    threshold = 1;
    oldest_bound = 16'hFFFF;
    txd_ready_wait::expect_over = 1'b0;
    load_traffic();
    cfg.num_flows = 114;
    cfg.len_min = $value$plusargs("LEN_MIN=%d", value) ? value : 256;
    cfg.len_max = $value$plusargs("LEN_MAX=%d", value) ? value : 1024;
    drain_after = !($value$plusargs("DRAIN=%d", value) && value == 0);
    cfg.plant_per_mille = 0;
    load_ports();
    bring_up();
    cfg.svc_list.delete();
    foreach (gen.plants[svc]) cfg.svc_list.push_back(svc);
    program_warp_ctrl();
    held_max = $value$plusargs("HELD=%d", value) ? value : 4 * cfg.num_flows;
    if (held_max == 0) begin
      tb_note($sformatf("scarce load: %0d flows, segments of %0d to %0d bytes, every payload byte 0x41, no limit on the segments held",
                        cfg.num_flows, cfg.len_min, cfg.len_max));
    end else begin
      tb_note($sformatf("scarce load: %0d flows, segments of %0d to %0d bytes, every payload byte 0x41, at most %0d segments held",
                        cfg.num_flows, cfg.len_min, cfg.len_max, held_max));
    end
    fork
      feed_same_byte(8'h41, held_max);
    join_none
    run_cycles("scarce warm-up", warmup, 1'b0);
    txd_ready_wait::sampling = 1'b1;
    run_cycles("scarce load", window, 1'b0);
    txd_ready_wait::sampling = 1'b0;

    // Flag the waits still open at the end of the window, before the drain empties the slots
    txd_ready_wait::check_lanes(tb_cycle);
    txd_ready_wait::report("scarce load");
    if (drain_after) begin
      drain();
      txd_ready_wait::check_all(tb_cycle);
      txd_ready_wait::report("scarce");
    end
    env.read_counter(CNT_ISSUE_LANES, issued);
    check_monitors(issued);
    if (txd_ready_wait::over > 0) begin
      tb_error($sformatf("%0d ready threads waited over %0d cycles with the oldest-first bound at %0d",
                         txd_ready_wait::over, txd_ready_wait::bound, oldest_bound));
    end

    // Fail the stay check if it judged nothing
    if (txd_ready_wait::stay_on) begin
      if (txd_ready_wait::stay_count == 0) tb_error("stay wait: no thread stayed in its slot and issued again");
      if (txd_ready_wait::stay_over > 0) begin
        tb_error($sformatf("%0d threads that stayed in their slot waited over %0d cycles to issue again",
                           txd_ready_wait::stay_over, txd_ready_wait::bound));
      end
    end

    // Drop the traffic left in the block
    if (!drain_after) finish_window();
  endtask

  // Keep up to feed_depth segments queued, and up to held_max queued or in the block unless it is 0,
  // each made of one byte value
  task feed_same_byte(byte value, int unsigned held_max);
    feeding = 1'b1;
    while (feeding) begin
      while (env.queued() < feed_depth
             && (held_max == 0 || env.queued() + env.segments_in() - env.released() < held_max)) begin
        txd_seg seg = gen.next();
        if (seg == null) return;
        foreach (seg.payload[i]) seg.payload[i] = value;
        env.send(seg);
      end
      env.clocks(16);
    end
  endtask

endclass
