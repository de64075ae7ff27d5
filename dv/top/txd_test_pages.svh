// Page freeing tests of the lookaside variant

class txd_test_pages extends txd_test_perf;

  // Segments of the last batch, sent while the completion ring is held
  int unsigned held_segments = 40;

  // A segment record must follow within this many cycles while segments are outstanding
  int unsigned record_gap_max = 40000;
  bit watching;
  bit holding;
  longint unsigned longest_gap;

  function new(txd_env env, string name);
    super.new(env, name);
  endfunction

  static task run_test(txd_env env, string name);
    txd_test_pages test = new(env, name);
    test.read_knobs();
    if (!env.lookaside) begin
      tb_error({name, " runs on the lookaside top only"});
      return;
    end
    case (name)
      "pages_unscanned": test.run_unscanned();
      "pages_thread_err": test.run_thread_err();
      default: tb_error({"unknown test ", name});
    endcase
  endtask

  function void read_knobs();
    int value;
    super.read_knobs();
    if ($value$plusargs("HELD=%d", value)) held_segments = value;
  endfunction

  // Fail if segment records stop while segments are outstanding
  task watch_records();
    longint unsigned last_records = env.agent.segment_records;
    longint unsigned last_change = tb_cycle;
    watching = 1'b1;
    while (watching) begin
      env.clocks(100);
      if (env.agent.segment_records != last_records || env.sb.pending() == 0 || holding) begin
        if (tb_cycle - last_change > longest_gap) longest_gap = tb_cycle - last_change;
        last_records = env.agent.segment_records;
        last_change = tb_cycle;
      end else if (tb_cycle - last_change > record_gap_max) begin
        tb_error($sformatf("traffic stopped: no segment record for %0d cycles with %0d records outstanding, %s",
                           tb_cycle - last_change, env.sb.pending(), txd_page_count::describe()));
        last_change = tb_cycle;
      end
    end
  endtask

  task send_segments(int unsigned count);
    for (int i = 0; i < count; i++) begin
      txd_seg seg;
      while (env.queued() >= 16) env.clocks(8);
      seg = gen.next();
      if (seg == null) break;
      env.send(seg);
      if (i % 100 == 99) begin
        tb_note($sformatf("%0d of %0d segments sent, %0d records returned, %s", i + 1, count,
                          env.agent.segment_records, txd_page_count::describe()));
      end
    end
  endtask

  // Hold the completion ring, send a last batch and let it scan. Every page must be free while the
  // records of the batch still wait in the block, then the ring is released and the batch drains.
  task held_batch();
    logic [31:0] steps;
    logic [31:0] last_steps;
    longint unsigned start = tb_cycle;
    tb_note($sformatf("completion ring held, %0d more segments", held_segments));
    holding = 1'b1;
    env.agent.consume_wait = 32'hFFFF_FFFF;
    send_segments(held_segments);

    // Wait until the descriptors are taken and the steps stop
    env.read_counter(CNT_STEPS, last_steps);
    forever begin
      env.clocks(2000);
      env.read_counter(CNT_STEPS, steps);
      if (steps == last_steps && env.queued() == 0 && env.agent.sq_outstanding() == 0) break;
      last_steps = steps;
      if (tb_cycle - start > 200000) begin
        tb_error("the held batch did not finish scanning in 200,000 cycles");
        break;
      end
    end
    tb_note($sformatf("held batch scanned after %0d cycles: %0d records written, %0d segments and events outstanding, %s",
                      tb_cycle - start, env.agent.records_written, env.sb.pending(),
                      txd_page_count::describe()));
    if (env.agent.cq_full_seen == 0) tb_error("the held completion ring never filled");
    if (txd_page_count::free_pages != NUM_PAGES) begin
      tb_error($sformatf("%0d pages still taken after the scan, with %0d segments and events waiting for the completion ring",
                         NUM_PAGES - txd_page_count::free_pages, env.sb.pending()));
    end
    env.agent.consume_wait = 0;
    holding = 1'b0;
  endtask

  // Drain, then check the scoreboard, the counters and the page count
  task finish_pages();
    env.wait_idle();
    watching = 1'b0;
    tb_note(gen.summary());
    check_all_counters(1'b0);
    tb_note($sformatf("records came at most %0d cycles apart; %s", longest_gap, txd_page_count::describe()));
    if (!txd_page_count::bound) tb_error("the free-list monitors are not bound");
    if (txd_page_count::takes == 0) tb_error("the free-list monitors saw no page taken");
    if (txd_page_count::free_pages != NUM_PAGES) begin
      tb_error($sformatf("%0d free pages at the end, expected %0d", txd_page_count::free_pages, NUM_PAGES));
    end
  endtask

  // Many segments that no thread walks, with no groups, a payload read error or no payload, among
  // normal two-group segments
  task run_unscanned();
    cfg.num_flows = 96;
    cfg.len_weight = '{6, 1, 8, 4, 70, 4, 0, 0};
    cfg.malformed_pct = 20;
    cfg.end_pct = 10;
    cfg.straddle_pct = 5;
    cfg.plant_per_mille = 5;
    bring_up();
    cfg.svc_list.delete();
    foreach (gen.plants[svc]) cfg.svc_list.push_back(svc);
    cfg.svc_list.push_back(NUM_PROFILES - 1);
    cfg.svc_list.push_back(NUM_PROFILES - 2);
    tb_note($sformatf("service classes %p, of which %0d and %0d have no groups", cfg.svc_list,
                      NUM_PROFILES - 1, NUM_PROFILES - 2));
    fork
      watch_records();
    join_none
    send_segments(segments);
    env.wait_idle("the first segments");
    held_batch();
    finish_pages();
    if (gen.payload_errors == 0) tb_error("no payload read error was made");
    if (env.agent.dma_errors == 0) tb_error("no segment record carried dma_err");
  endtask

  // Two-group segments whose second group ends early on table read errors and table errors
  task run_thread_err();
    cfg.num_flows = 96;
    cfg.len_weight = '{0, 0, 2, 4, 80, 10, 0, 0};
    cfg.malformed_pct = 0;
    cfg.end_pct = 10;
    cfg.straddle_pct = 5;
    cfg.plant_per_mille = 20;
    bring_up();
    cfg.svc_list = '{0};
    fork
      watch_records();
    join_none
    send_segments(segments);
    env.wait_idle("the first segments");
    held_batch();
    finish_pages();
    tb_note($sformatf("table read errors %0d, table errors %0d, by the reference model",
                      env.ref_model.counters[CNT_TABLE_READ_ERR], env.ref_model.counters[CNT_TABLE_ERR]));
    if (env.ref_model.counters[CNT_TABLE_READ_ERR] == 0) tb_error("no step ended on a table read error");
    if (env.ref_model.counters[CNT_TABLE_ERR] == 0) tb_error("no step ended on a table error");
  endtask

endclass
