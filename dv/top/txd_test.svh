// Top-level test scenarios

class txd_test;

  txd_env env;
  string name;
  string case_dir;
  bit re_check = 1'b1;
  bit steps_exact = 1'b1;

  function new(virtual txd_sys_if sys, virtual txd_axis_if #(512, 64, 28) pkt_in,
               virtual txd_axis_if #(512, 64, 64) pkt_out, virtual txd_axis_if #(128, 1, 1) ev_out,
               virtual txd_axi_if dram_vif, virtual txd_axil_if regs_vif);
    env = new(sys, pkt_in, pkt_out, ev_out, dram_vif, regs_vif);
  endfunction

  // Apply knobs given on the command line
  function void read_knobs();
    int value;
    if ($value$plusargs("DRAM_LATENCY=%d", value)) env.dram.read_latency = value;
    if ($value$plusargs("DRAM_JITTER=%d", value)) env.dram.read_jitter = value;
    if ($value$plusargs("DRAM_STALL=%d", value)) begin
      env.dram.ar_stall_pct = value;
      env.dram.aw_stall_pct = value;
      env.dram.w_stall_pct = value;
      env.dram.r_gap_pct = value;
      env.dram.b_gap_pct = value;
    end
    if ($value$plusargs("DRAM_BW_BEATS=%d", value)) env.dram.beats_per_window = value;
    if ($value$plusargs("DRAM_BW_CYCLES=%d", value)) env.dram.window_cycles = value;
    if ($value$plusargs("IN_GAP=%d", value)) env.driver.gap_pct = value;
    if ($value$plusargs("OUT_STALL=%d", value)) begin
      env.monitor.pkt_stall_pct = value;
      env.monitor.ev_stall_pct = value;
    end
    if ($value$plusargs("WATCHDOG=%d", value)) env.watchdog_cycles = value;
    if (env.lookaside) read_lookaside_knobs();
    if ($value$plusargs("MAX_CYCLES=%d", value)) env.max_cycles = value;
  endfunction

  // Host memory and ring knobs of the lookaside variant
  function void read_lookaside_knobs();
    int value;
    if ($value$plusargs("IN_GAP=%d", value)) env.agent.post_gap_pct = value;
    if ($value$plusargs("OUT_STALL=%d", value)) env.agent.consume_gap_pct = value;
    if ($value$plusargs("HOST_LATENCY=%d", value)) env.agent.host.read_latency = value;
    if ($value$plusargs("HOST_JITTER=%d", value)) env.agent.host.read_jitter = value;
    if ($value$plusargs("HOST_STALL=%d", value)) begin
      env.agent.host.ar_stall_pct = value;
      env.agent.host.aw_stall_pct = value;
      env.agent.host.w_stall_pct = value;
      env.agent.host.r_gap_pct = value;
      env.agent.host.b_gap_pct = value;
    end
    if ($value$plusargs("SQ_LOG2=%d", value)) env.agent.sq_log2 = value;
    if ($value$plusargs("CQ_LOG2=%d", value)) env.agent.cq_log2 = value;
    if ($value$plusargs("HEAD_BATCH=%d", value)) env.agent.head_batch = value;
    if ($value$plusargs("UNALIGNED=%d", value)) env.agent.unaligned_pct = value;
  endfunction

  task run();
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = {"build/cases/", name};
    env.start();
    tb_note($sformatf("test %s on the %s variant, case %s, %0d clusters of %0d lanes, %0d context entries",
                      name, env.lookaside ? "lookaside" : "inline", case_dir, NUM_CLUSTERS, NUM_LANES,
                      CTX_ENTRIES));
    if (!env.load_case(case_dir)) env.finish();
    configure();
    read_knobs();
    if (re_check) env.cs.check_expect_re(mem_for_re());
    case (name)
      "reset": run_reset();
      "dr8": run_dr8();
      "regs": run_regs();
      "regs_access", "regs_gaps": txd_test_regs::run_test(env, name);
      "counters": run_counters();
      "version": run_version();
      "version_mid": run_version_mid();
      "retire": txd_test_retire::run_test(env, name);
      "stale_ctx": txd_test_review::run_test(env, name);
      "stale_ctx_reset": txd_test_review::run_test(env, name);
      "zero_len_end": txd_test_review::run_test(env, name);
      "commit_err": txd_test_review::run_test(env, name);
      "pinned_set": txd_test_review::run_test(env, name);
      "hot_load_err", "hot_load_rewrite", "offset_wrap", "zero_len_commit": txd_test_plan::run_plan(env, name);
      "throughput", "utilization", "utilization_mix", "progress", "random", "counters_all", "record_gap":
      txd_test_perf::run_test(env, name);
      "counters_hot", "counters_stall": txd_test_counters::run_test(env, name);
      "starve", "starve_reset", "starve_oldest", "starve_scarce": txd_test_progress::run_test(env, name);
      "pages_unscanned", "pages_thread_err": txd_test_pages::run_test(env, name);
      "par_l1", "par_l2_tag", "par_l2_data", "par_hot", "par_class", "par_class_again", "par_class_commit",
          "par_flight", "par_retire", "par_regs":
      txd_test_parity::run_test(env, name);
      "wake_credit", "wake_credit_err", "wake_credit_lists", "malformed_beats", "table_err_count",
          "cluster_spread", "oversize_irq":
      txd_test_defects::run_test(env, name);
      "ring_regs", "ring_wrap", "sq_full", "cq_full", "doorbell_race", "slow_host", "unaligned",
          "zero_len_desc", "oversize_desc", "desc_err", "payload_err", "record_err", "ring_irq":
      txd_test_ring::run_test(env, name);
      default: begin
        bring_up();
        stimulus();
        env.wait_idle();
        final_checks();
      end
    endcase
    env.report_stats();
    env.finish();
  endtask

  // The re check runs over a copy without injected read errors
  function txd_mem mem_for_re();
    txd_mem copy = new();
    copy.lines = env.mem.lines;
    return copy;
  endfunction

  // Per-test knobs
  function void configure();
    case (name)
      "multi": begin
        env.monitor.pkt_stall_pct = 10;
        env.monitor.ev_stall_pct = 10;
      end
      "backpressure": begin
        env.monitor.pkt_stall_pct = 30;
        env.monitor.ev_stall_pct = 30;
        env.monitor.stall_len_max = 64;
        env.driver.gap_pct = 40;
        env.dram.ar_stall_pct = 30;
        env.dram.r_gap_pct = 30;
      end
      "parked": begin
        env.dram.read_latency = 1000;
        env.dram.read_jitter = 300;
        env.driver.gap_pct = 0;
      end
      "same_line": begin
        env.driver.gap_pct = 0;
        env.dram.read_latency = 400;
      end
      // Whether an accept whose match record fails still counts as a useful step is open
      "match_err": steps_exact = 1'b0;
      "table_error", "pages_thread_err": re_check = 1'b0;
      "dr2": env.dram.read_latency = 600;
      "dr4", "dr5": env.driver.gap_pct = 0;
      default: ;
    endcase
    if (env.lookaside) configure_lookaside();
  endfunction

  // The same intent on the rings: a slow host in place of output backpressure
  function void configure_lookaside();
    case (name)
      "multi": env.agent.consume_gap_pct = 10;
      "backpressure": begin
        env.agent.cq_log2 = 4;
        env.agent.consume_gap_pct = 30;
        env.agent.consume_gap_max = 64;
        env.agent.head_batch = 32;
        env.agent.publish_idle = 2000;
        env.agent.post_gap_pct = 40;
        env.agent.host.ar_stall_pct = 30;
        env.agent.host.r_gap_pct = 30;
      end
      "parked", "same_line", "dr4", "dr5": env.agent.post_gap_pct = 0;
      default: ;
    endcase
  endfunction

  task bring_up();
    env.reset();
    env.check_ready();
    env.program_and_commit();
    env.traffic_start_cycle = tb_cycle;

    // Count walk fills only, not the class-map loads of the COMMIT
    env.dram.line_reads.delete();
  endtask

  // Queue the traffic of the selected test
  task stimulus();
    case (name)
      "ctx_err": stimulus_ctx_err();
      "dr7_wb_err": stimulus_wb_err();
      "dr2": stimulus_dr2();
      "dr3": stimulus_dr3();
      "dr4": stimulus_dr4();
      "dr5": stimulus_dr5();
      "dr6": stimulus_dr6();
      "oversize": stimulus_oversize();
      "ctx_evict": stimulus_evict();
      "smoke", "multi", "straddle", "backpressure", "parked", "same_line", "table_err",
          "table_error", "match_err", "zero_len", "oversize_scan":
      env.send_case();
      default: begin
        tb_error({"unknown test ", name});
        env.finish();
      end
    endcase
  endtask

  // Checks at the end of every test
  task final_checks();
    logic [31:0] value;
    env.check_counters(steps_exact);
    case (name)
      "parked": begin
        if (env.sb.busy_arrivals == 0) tb_error("no segment arrived while its flow was scanning");
        env.read_counter(CNT_L1_MISSES, value);
        if (value == 0) tb_error("no L1 miss counted");
        tb_note($sformatf("%0d segments arrived while their flow was busy", env.sb.busy_arrivals));
      end
      "same_line": check_single_fills();
      "ctx_evict": begin
        env.read_counter(CNT_CTX_WRITEBACKS, value);
        if (value == 0) tb_error("no context was written back");
        env.read_counter(CNT_CTX_MISSES, value);
        if (value == 0) tb_error("no context cache miss");
        if (env.sb.busy_arrivals == 0) tb_error("no segment arrived while its flow was pending");
      end
      "table_err", "match_err": begin
        env.expect_reg(REG_INT_STATUS, 32'h1 << INT_TABLE_READ_ERR, 32'h1 << INT_TABLE_READ_ERR,
                       "INT_STATUS.table_read_err");
      end
      "table_error": begin
        env.expect_reg(REG_INT_STATUS, 32'h1 << INT_TABLE_ERR, 32'h1 << INT_TABLE_ERR,
                       "INT_STATUS.table_err");
      end
      "ctx_err": check_ctx_err();
      "dr7_wb_err": begin
        env.read_counter(CNT_CTX_WRITE_ERR, value);
        if (value == 0) tb_error("no context write-back error reached the block");
        if (env.sb.write_error_verdicts == 0) tb_error("no segment started after a context write error");
        tb_note($sformatf("%0d context write errors counted, %0d answered, %0d segments after them had err",
                          value, env.dram.write_errors, env.sb.write_error_verdicts));
        env.expect_reg(REG_INT_STATUS, 32'h1 << INT_CTX_WRITE_ERR, 32'h1 << INT_CTX_WRITE_ERR,
                       "INT_STATUS.ctx_write_err");
      end
      "backpressure": begin
        if (env.lookaside && env.agent.cq_full_seen == 0) tb_error("the slow host never let the completion ring fill");
      end
      "zero_len": begin
        if (env.sb.zero_length_in == 0) tb_error("the case has no zero-length segment");
        if (env.driver.malformed_sent == 0) tb_error("no malformed segment was driven");
        tb_note($sformatf("%0d zero-length and %0d malformed segments sent", env.sb.zero_length_in,
                          env.driver.malformed_sent));
      end
      default: ;
    endcase
  endtask

  // Every table line is fetched from DRAM at most once
  function void check_single_fills();
    longint ctx_line = longint'(ctx_base() >> 6);
    int unsigned lines = 0;
    foreach (env.dram.line_reads[line]) begin
      if (line >= ctx_line) continue;
      lines++;
      if (env.dram.line_reads[line] > 1) begin
        tb_error($sformatf("table line 0x%0h read from DRAM %0d times", line,
                           env.dram.line_reads[line]));
      end
    end
    tb_note($sformatf("%0d table lines each read from DRAM once", lines));
  endfunction

  function longint ctx_base();
    longint base = 0;
    if (env.reg_shadow.exists(REG_CTX_BASE_LO)) base = env.reg_shadow[REG_CTX_BASE_LO];
    if (env.reg_shadow.exists(REG_CTX_BASE_HI)) base |= longint'(env.reg_shadow[REG_CTX_BASE_HI][7:0]) << 32;
    return base;
  endfunction

  function longint ctx_line(int unsigned flow);
    return (ctx_base() + 32 * longint'(flow)) >> 6;
  endfunction

  function txd_seg text_segment(int unsigned flow, int unsigned svc, bit flow_start, bit flow_end,
                                string text);
    txd_seg seg = new(flow, svc, flow_start, flow_end);
    seg.append_text(text);
    return seg;
  endfunction

  // Random bytes with a string planted at an offset
  function txd_seg planted_segment(int unsigned flow, int unsigned svc, bit flow_start, bit flow_end,
                                   int unsigned length, int unsigned offset, string text);
    txd_seg seg = new(flow, svc, flow_start, flow_end);
    seg.fill_random(length);
    for (int i = 0; i < text.len() && offset + i < length; i++) seg.payload[offset+i] = byte'(text[i]);
    return seg;
  endfunction

  // A context read error restarts the flow
  task stimulus_ctx_err();
    int unsigned bad = 41;
    env.dram.add_error(ctx_line(bad), ctx_line(bad), 1'b1, 1'b0);
    tb_note($sformatf("context line 0x%0h of flow %0d returns SLVERR on reads", ctx_line(bad), bad));
    for (int s = 0; s < 3; s++) begin
      for (int f = 0; f < 6; f++) begin
        int unsigned flow = (f == 0) ? bad : 50 + 2 * f;
        txd_seg seg = planted_segment(flow, 0, s == 0 && f != 0, s == 2, $urandom_range(400, 60),
                                      $urandom_range(40), "GET /abc.php");
        if (flow == bad && s == 0) seg.ctx_restart = 1'b1;
        env.send(seg);
      end
    end
  endtask

  task check_ctx_err();
    logic [31:0] value;
    env.expect_reg(REG_ERR_FLOW, 32'h800F_FFFF, 32'h8000_0000 | 41, "ERR_FLOW");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_CTX_READ_ERR, 32'h1 << INT_CTX_READ_ERR,
                   "INT_STATUS.ctx_read_err");
    env.reg_write(REG_ERR_FLOW, 32'h8000_0000, 2'b10);
    env.expect_reg(REG_ERR_FLOW, 32'h800F_FFFF, 32'h8000_0000 | 41, "ERR_FLOW after a refused write");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h1 << INT_REG_ERR, "INT_STATUS.reg_err after an ERR_FLOW write");

    // Every flow has ended, so only the lost binding may remain counted
    env.reg_read(REG_SLOT0_FLOWS, value);
    if (value > 1) tb_error($sformatf("SLOT0_FLOWS reads %0d after every flow ended", value));
    if (value == 1) begin
      env.reg_write(REG_FLOW_ADJ, 32'h0);
      env.expect_reg(REG_SLOT0_FLOWS, 32'hFFFF_FFFF, 32'h0, "SLOT0_FLOWS after FLOW_ADJ");
    end
  endtask

  // The case thrashes one context set, then two segments of each flow arrive back to back
  task stimulus_evict();
    evict_open();
    evict_close();
  endtask

  task evict_open();
    env.send_case();
    for (int f = 1700; f < 1860; f++) begin
      for (int s = 0; s < 2; s++) begin
        env.send(planted_segment(f, 0, s == 0, 1'b0, $urandom_range(200, 40), $urandom_range(30),
                                 (f + s) % 3 == 0 ? "GET /a.php" : "passwd="));
      end
    end
  endtask

  task evict_close();
    for (int f = 1700; f < 1860; f++) begin
      env.send(planted_segment(f, 0, 1'b0, 1'b1, $urandom_range(200, 40), $urandom_range(30), "passwd="));
    end
  endtask

  // A context write-back error keeps the context resident
  task stimulus_wb_err();
    int unsigned bad[2] = '{53, 1701};
    foreach (bad[i]) begin
      env.dram.add_error(ctx_line(bad[i]), ctx_line(bad[i]), 1'b0, 1'b1);
      env.sb.wb_err_flows[bad[i]] = 1'b1;
      env.sb.wb_err_flows[bad[i] ^ 1] = 1'b1;
      tb_note($sformatf("context line 0x%0h of flows %0d and %0d returns SLVERR on writes",
                        ctx_line(bad[i]), bad[i] & ~1, bad[i] | 1));
    end

    // Close the open flows only once their failed write-backs have been answered
    evict_open();
    env.wait_idle("open flows");
    evict_close();
  endtask

  // A slow match walk ahead of a 1-byte segment of the same flow
  task stimulus_dr2();
    for (int f = 60; f < 68; f++) begin
      env.send(planted_segment(f, 0, 1'b1, 1'b0, 200, 186, "GET /index.php"));
      env.send(text_segment(f, 0, 1'b0, 1'b1, "x"));
    end
  endtask

  // Windows across pages
  task stimulus_dr3();
    txd_seg seg = new(70, 0, 1'b1, 1'b1);
    for (int i = 0; i < 300; i++) seg.payload.push_back(byte'("."));
    plant(seg, 240, "GET /abcdefghijklmnopqrstuvw.php");
    env.send(seg);
    for (int f = 71; f < 79; f++) begin
      for (int s = 0; s < 3; s++) begin
        seg = planted_segment(f, 0, s == 0, s == 2, $urandom_range(1500, 1000), 250, "GET /ab.php");
        plant(seg, 505, "passwd=");
        plant(seg, 760, "GET /pagecross.php");
        env.send(seg);
      end
    end
  endtask

  function void plant(txd_seg seg, int unsigned offset, string text);
    for (int i = 0; i < text.len() && offset + i < seg.length(); i++) begin
      seg.payload[offset+i] = byte'(text[i]);
    end
  endfunction

  // Back-to-back segments with accepts in both groups
  task stimulus_dr4();
    for (int f = 80; f < 88; f++) begin
      env.send(text_segment(f, 0, 1'b1, 1'b0, "passwd=abcdef"));
      env.send(text_segment(f, 0, 1'b0, 1'b0, "cde"));
      env.send(text_segment(f, 0, 1'b0, 1'b0, "abcdeGET /x.php"));
      env.send(text_segment(f, 0, 1'b0, 1'b1, "cdefpassword="));
    end
  endtask

  // A match list read racing a single-rule accept of the other group
  task stimulus_dr5();
    env.send(text_segment(90, 0, 1'b1, 1'b1, "Evil12 Evil34 vil5"));
    env.wait_idle("warm-up");
    for (int f = 91; f < 99; f++) begin
      env.send(text_segment(f, f % 2, 1'b1, 1'b0, "cmd.exeEvil12"));
      env.send(text_segment(f, 0, 1'b0, 1'b1, "xEvil1cmd.exeEvil99d.exe"));
    end
  endtask

  // Oversize segments on a service class with no groups, then a scanned flow
  task stimulus_oversize();
    txd_seg seg = planted_segment(20, 1, 1'b1, 1'b0, 66000, 65530, "GET /cut.php");
    env.send(seg);
    env.send(text_segment(20, 0, 1'b0, 1'b0, "e..GET /x.php"));
    env.send(planted_segment(20, 0, 1'b0, 1'b1, 65536, 100, "cmd.exe"));
    env.send(planted_segment(21, 0, 1'b1, 1'b1, 600, 500, "GET /index.php"));
  endtask

  // A flow end scanning while the next connection of the same ID waits
  task stimulus_dr6();
    for (int f = 100; f < 105; f++) begin
      env.send(planted_segment(f, 0, 1'b1, 1'b0, 200, 10, "GET /first.php"));
      env.send(planted_segment(f, 0, 1'b0, 1'b1, 1400, 1380, "GET /end.php"));
      env.send(text_segment(f, 0, 1'b1, 1'b0, "passwd=GET /b.php"));
      env.send(text_segment(f, 0, 1'b0, 1'b1, "x"));
    end
  endtask

  // Traffic offered before the first COMMIT
  task run_dr8();
    env.send_case();
    env.reset();
    env.check_ready();
    env.clocks(3000);
    if (env.input_seen()) tb_error(env.lookaside ? "DMA transfer before any COMMIT" : "TREADY high before any COMMIT");
    env.program_and_commit();
    env.traffic_start_cycle = tb_cycle;
    env.wait_idle();
    final_checks();
  endtask

  // Register map, refused accesses and the reset values
  task run_regs();
    logic [31:0] data;
    env.reset();
    env.check_ready();
    env.expect_reg(REG_BYTE_LIMIT, '1, BYTE_LIMIT_RESET, "BYTE_LIMIT reset value");
    env.expect_reg(REG_WARP_CTRL, '1, {OLDEST_BOUND_RESET, 10'd0, WARP_THRESHOLD_RESET}, "WARP_CTRL reset value");
    env.expect_reg(REG_CTX_FLOWS, '1, 32'(CTX_FLOWS_RESET), "CTX_FLOWS reset value");
    env.expect_reg(REG_EPOCH, '1, 32'h0, "EPOCH reset value");
    env.expect_reg(REG_INT_STATUS, '1, 32'h0, "INT_STATUS reset value");
    env.expect_reg(REG_STATUS, 32'h7FE, 32'h0, "STATUS before COMMIT");

    // Refused accesses
    env.reg_read(16'h0058, data, 2'b10);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h1 << INT_REG_ERR, "reg_err after an unmapped read");
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_REG_ERR);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h0, "reg_err after clear");
    env.reg_write(REG_ID, 32'h0, 2'b10);
    env.expect_reg(REG_ID, '1, ID_VALUE, "ID after a refused write");
    env.reg_write(REG_SLOT0_FLOWS, 32'h5, 2'b10);
    env.expect_reg(REG_SLOT0_FLOWS, '1, 32'h0, "SLOT0_FLOWS after a refused write");
    env.reg_write(REG_ERR_FLOW, 32'h8000_0001, 2'b10);
    env.expect_reg(REG_ERR_FLOW, '1, 32'h0, "ERR_FLOW after a refused write");

    // Commit, then the refusals that need an active slot
    env.program_and_commit();
    env.reg_write(REG_CTX_FLOWS, 32'd5, 2'b10);
    env.expect_reg(REG_CTX_FLOWS, 32'h1F, env.reg_shadow[REG_CTX_FLOWS], "CTX_FLOWS after the first COMMIT");
    env.reg_write(REG_GROUP_BASE + 16'(GD_START_STATE), 32'h1, 2'b10);
    env.expect_reg(REG_GROUP_BASE + 16'(GD_START_STATE), '1,
                   env.reg_shadow.exists(REG_GROUP_BASE + 16'(GD_START_STATE)) ?
                   env.reg_shadow[REG_GROUP_BASE + 16'(GD_START_STATE)] : 32'h0,
                   "descriptor of the active slot after a refused write");
    env.reg_write(REG_COMMIT, 32'h0, 2'b10);
    env.expect_reg(REG_STATUS, 32'h1 << ST_COMMIT_ERR, 32'h1 << ST_COMMIT_ERR, "STATUS.commit_err");
    env.expect_reg(REG_EPOCH, '1, 32'h1, "EPOCH after a refused COMMIT");
    env.reg_write(REG_INT_ENABLE, 32'h0);
    env.reg_write(REG_INT_STATUS, 32'h3FF);
    env.expect_reg(REG_INT_STATUS, '1, 32'h0, "INT_STATUS after clearing all");
    if (env.sys.irq !== 1'b0) tb_error("o_irq high with no cause");
    env.reg_write(REG_PROFILE_BASE + 16'(PROFILE_SLOT_STRIDE), 32'h0001_0000);
    env.expect_reg(REG_PROFILE_BASE + 16'(PROFILE_SLOT_STRIDE), '1, 32'h0001_0000, "profile of the free slot");
    env.send_case();
    env.wait_idle();
    final_checks();
  endtask

  // Counters at rest after reset, and misses and losers within the lanes issued
  task run_counters();
    logic [31:0] value;
    logic [31:0] issued;
    logic [31:0] misses;
    logic [31:0] losers;
    logic [31:0] steps;

    // Read every counter before any traffic
    env.reset();
    env.check_ready();
    env.clocks(2000);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      env.read_counter(i, value);
      if (i != CNT_CYCLES && value !== 32'h0) tb_error($sformatf("CNT[%0d] reads %0d with no traffic since reset", i, value));
    end

    // Scan the case and compare the lane counters
    env.program_and_commit();
    env.traffic_start_cycle = tb_cycle;
    env.send_case();
    env.wait_idle();
    env.read_counter(CNT_ISSUE_LANES, issued);
    env.read_counter(CNT_L1_MISSES, misses);
    env.read_counter(CNT_CONFLICTS, losers);
    env.read_counter(CNT_STEPS, steps);
    if (misses > issued) tb_error($sformatf("%0d L1 misses counted for %0d lanes issued", misses, issued));

    // An issued lane steps, loses or misses, and a miss completes its step after the fill
    if (64'(steps) + 64'(losers) > 64'(issued) + 64'(misses)) begin
      tb_error($sformatf("%0d steps and %0d losers for %0d lanes issued and %0d misses",
                         steps, losers, issued, misses));
    end
    tb_note($sformatf("%0d lanes issued, %0d steps, %0d losers, %0d misses", issued, steps, losers, misses));
    final_checks();
  endtask

  // A second rule-set version committed between two halves of the traffic
  task run_version();
    int half = env.cs.segments.size() / 2;
    bit free0;
    bring_up();
    env.reg_write(REG_BYTE_LIMIT, 32'h200);
    for (int i = 0; i < half; i++) env.send(env.cs.segments[i]);
    env.wait_idle("first half");

    // Load slot 1 with the same groups and commit it
    program_slot1();
    commit_slot1();
    env.expect_reg(REG_SLOT_EPOCH, '1, {16'(env.ref_model.slot_epoch[1]), 16'(env.ref_model.slot_epoch[0])},
                   "SLOT_EPOCH");
    tb_note("slot 1 active, sending the second half");

    for (int i = half; i < env.cs.segments.size(); i++) env.send(env.cs.segments[i]);
    env.wait_idle("second half");
    final_checks();
    if (env.ref_model.counters[CNT_REBINDS] == 0) tb_error("no flow moved to the new rule set");

    // Slot accounting at rest
    env.clocks(2000);
    env.expect_reg(REG_SLOT0_FLOWS, '1, 32'(env.ref_model.flows_bound(1'b0)), "SLOT0_FLOWS");
    env.expect_reg(REG_SLOT1_FLOWS, '1, 32'(env.ref_model.flows_bound(1'b1)), "SLOT1_FLOWS");
    env.expect_reg(REG_SLOT0_SEGS, '1, 32'h0, "SLOT0_SEGS");
    env.expect_reg(REG_SLOT1_SEGS, '1, 32'h0, "SLOT1_SEGS");
    free0 = env.ref_model.slot_state[0] == SLOT_FREE;
    env.expect_reg(REG_STATUS, 32'h3 << ST_SLOT0_STATE, 32'(env.ref_model.slot_state[0]) << ST_SLOT0_STATE,
                   "STATUS.slot0_state");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RETIRE, 32'(free0) << INT_RETIRE, "INT_STATUS.retire");
    tb_note($sformatf("%0d flows moved, slot 0 %s", env.ref_model.counters[CNT_REBINDS],
                      free0 ? "retired" : "still bound"));
  endtask

  // Copy the slot 0 descriptors and profiles of the case into slot 1
  task program_slot1();
    foreach (env.cs.reg_writes[i]) begin
      logic [15:0] addr = env.cs.reg_writes[i].addr;
      if (addr >= REG_GROUP_BASE && addr < REG_GROUP_BASE + 16'(GROUP_SLOT_STRIDE)) begin
        env.reg_write(addr + 16'(GROUP_SLOT_STRIDE), env.cs.reg_writes[i].data);
      end else if (addr >= REG_PROFILE_BASE && addr < REG_PROFILE_BASE + 16'(PROFILE_SLOT_STRIDE)) begin
        env.reg_write(addr + 16'(PROFILE_SLOT_STRIDE), env.cs.reg_writes[i].data);
      end
    end
  endtask

  task commit_slot1();
    logic [31:0] status;
    if (!env.ref_model.commit(1'b1)) tb_error("reference model refused COMMIT of slot 1");
    env.reg_write(REG_COMMIT, 32'h1);
    for (int poll = 0; poll < 1000; poll++) begin
      env.clocks(100);
      env.reg_read(REG_STATUS, status);
      if (!status[ST_COMMIT_BUSY] && status[ST_ACTIVE_SLOT]) break;
    end
    if (status[ST_COMMIT_BUSY] || !status[ST_ACTIVE_SLOT]) begin
      tb_error($sformatf("COMMIT of slot 1 not done, STATUS 0x%08h", status));
      env.finish();
    end
    env.expect_reg(REG_EPOCH, 32'hFFFF, 32'(env.ref_model.epoch), "EPOCH after the second COMMIT");
  endtask

  // A COMMIT while segments scan, with a 1-byte segment of each flow behind them
  task run_version_mid();
    int unsigned first = 8;
    bring_up();
    program_slot1();
    for (int f = 200; f < 200 + first; f++) begin
      env.send(planted_segment(f, 0, 1'b1, 1'b0, 1500, 700 + f, "GET /index.php"));
      env.send(text_segment(f, 0, 1'b0, 1'b1, "x"));
    end
    while (env.in_busy()) env.clocks(1);
    if (env.released() == 2 * first) tb_error("every segment was released before the COMMIT");
    tb_note($sformatf("committing slot 1 with %0d of %0d packets released", env.released(), 2 * first));
    commit_slot1();
    for (int f = 220; f < 226; f++) begin
      env.send(planted_segment(f, 0, 1'b1, 1'b1, 300, 100, "GET /new.php"));
    end
    env.wait_idle();
    final_checks();

    // Slot 0 has no flow left and retires
    env.clocks(2000);
    env.expect_reg(REG_STATUS, 32'h3 << ST_SLOT0_STATE, 32'(SLOT_FREE) << ST_SLOT0_STATE, "STATUS.slot0_state");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RETIRE, 32'h1 << INT_RETIRE, "INT_STATUS.retire");
    env.expect_reg(REG_SLOT0_FLOWS, '1, 32'h0, "SLOT0_FLOWS");
    env.expect_reg(REG_SLOT1_FLOWS, '1, 32'h0, "SLOT1_FLOWS");
  endtask

  // Reset in mid-traffic, with a register read and a beat offered in the first cycle after it
  task run_reset();
    logic [31:0] data;
    logic [1:0] resp;
    bit read_done;
    int half = env.cs.segments.size() / 2;
    if (env.lookaside) begin
      for (int i = 0; i < half; i++) env.send(env.cs.segments[i]);
    end else begin
      env.send_case();
    end
    env.reset();
    env.check_ready();
    env.program_and_commit();

    // The block takes descriptors far ahead of its scans, so on the rings hold the second half back
    // until records come out, then queue it in the cycle of the reset
    if (env.lookaside) begin
      while (env.released() < 4 && env.sb.pending() != 0) env.clocks(1);
      for (int i = half; i < env.cs.segments.size(); i++) env.send(env.cs.segments[i]);
    end else begin
      while (env.segments_in() < env.cs.segments.size() / 3 && env.in_busy()) env.clocks(1);
    end
    tb_note($sformatf("asserting reset with %0d segments sent and %0d packets out", env.segments_in(),
                      env.released()));

    // Offer the rest again after the reset as flows without a context
    env.assert_reset();
    env.clocks(20);
    env.forget_traffic();
    env.sys.rst_n <= 1'b1;
    env.reset_release_cycle = tb_cycle + 1;
    read_done = 1'b0;
    fork
      begin
        env.axil.read(REG_STATUS, data, resp);
        read_done = 1'b1;
      end
    join_none
    while (!read_done) env.clocks(1);
    if (resp !== 2'b00) tb_error("STATUS read after reset not OKAY");
    if (!data[ST_READY]) tb_error("STATUS.ready low on the first access after reset");
    if (tb_cycle - env.reset_release_cycle > 2200 + 8) tb_error("block not ready within 2,200 cycles");
    if (env.lookaside) begin
      if (env.queued() == 0) tb_error("no descriptor was left to post across the reset");
      env.agent.setup_rings();
    end else if (!env.driver.busy()) begin
      tb_error("no beat was offered across the reset");
    end
    env.clocks(2000);
    if (env.input_seen()) tb_error(env.lookaside ? "DMA transfer after reset before COMMIT" : "TREADY high after reset before COMMIT");
    env.program_and_commit();
    env.wait_idle("traffic after reset");
    env.check_counters(1'b1);
  endtask

endclass
