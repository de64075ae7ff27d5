// Testbench environment

class txd_env;

  virtual txd_sys_if sys;
  txd_mem mem;
  txd_ref_model ref_model;
  txd_axi_dram dram;
  txd_axis_driver driver;
  txd_out_monitor monitor;
  txd_axil_driver axil;
  txd_scoreboard sb;
  txd_case cs;

  // Lookaside variant: descriptors and completion rings in place of the streams
  bit lookaside;
  txd_lookaside_agent agent;

  int unsigned watchdog_cycles = 50000;
  longint unsigned max_cycles = 3_000_000;
  longint unsigned reset_release_cycle;
  longint unsigned commit_done_cycle;
  longint unsigned traffic_start_cycle;
  logic [31:0] reg_shadow[logic [15:0]];

  function new(virtual txd_sys_if sys, virtual txd_axis_if #(512, 64, 28) pkt_in,
               virtual txd_axis_if #(512, 64, 64) pkt_out, virtual txd_axis_if #(128, 1, 1) ev_out,
               virtual txd_axi_if dram_vif, virtual txd_axil_if regs_vif);
    this.sys = sys;
    mem = new();
    ref_model = new(mem);
    dram = new(dram_vif, mem);
    driver = new(pkt_in);
    monitor = new(pkt_out, ev_out);
    axil = new(regs_vif);
    sb = new(ref_model);
    sb.dram = dram;
    driver.sb = sb;
    monitor.sb = sb;
  endfunction

  // Switch the environment to the lookaside variant before start()
  function void attach_lookaside(virtual txd_axi_if dma_vif);
    lookaside = 1'b1;
    sb.lookaside = 1'b1;
    agent = new(sys, dma_vif, axil, sb);
  endfunction

  // Start the components and the cycle counter
  task start();
    axil.idle();
    if (lookaside) begin
      fork
        count_cycles();
        dram.run();
        agent.run();
      join_none
      return;
    end
    fork
      count_cycles();
      dram.run();
      driver.run();
      monitor.run();
    join_none
  endtask

  // Input and output progress of either variant
  function bit in_busy();
    return lookaside ? agent.busy() : driver.busy();
  endfunction

  function longint unsigned segments_in();
    return lookaside ? agent.predicted : driver.segments_sent;
  endfunction

  function longint unsigned released();
    return lookaside ? agent.segment_records : monitor.packets_seen;
  endfunction

  // The block took input: TREADY, or any DMA transfer
  function bit input_seen();
    return lookaside ? agent.dma_seen() : driver.ready_seen;
  endfunction

  function void drop_queued();
    if (lookaside) agent.queue.delete();
    else driver.queue.delete();
  endfunction

  function int unsigned queued();
    return lookaside ? agent.queue.size() : driver.queue.size();
  endfunction

  // Assert reset with no register access of the agent under way
  task assert_reset();
    if (lookaside) agent.pause();
    sys.rst_n <= 1'b0;
  endtask

  function void forget_traffic();
    ref_model = new(mem);
    sb.flush(ref_model);
    driver.ready_seen = 1'b0;
    if (lookaside) agent.reset_state();
  endfunction

  task count_cycles();
    forever begin
      @(posedge sys.clk);
      tb_cycle++;
      if (tb_cycle >= max_cycles) begin
        tb_error($sformatf("test ran past %0d cycles", max_cycles));
        finish();
      end
    end
  endtask

  task clocks(int unsigned count);
    repeat (count) @(posedge sys.clk);
  endtask

  // Hold reset and restart the reference model
  task reset(int unsigned cycles = 16);
    assert_reset();
    clocks(cycles);
    forget_traffic();
    sys.rst_n <= 1'b1;
    @(posedge sys.clk);
    reset_release_cycle = tb_cycle;
    tb_note($sformatf("reset released after %0d cycles", cycles));
  endtask

  task reg_write(logic [15:0] addr, logic [31:0] data, logic [1:0] expect_resp = 2'b00);
    logic [1:0] resp;
    axil.write(addr, data, resp);
    if (resp !== expect_resp) begin
      tb_error($sformatf("register write 0x%04h = 0x%08h answered %0d, expected %0d", addr, data,
                         resp, expect_resp));
    end
    if (resp == 2'b00) begin
      void'(ref_model.reg_write(addr, data));
      reg_shadow[addr] = data;
    end
  endtask

  task reg_read(logic [15:0] addr, output logic [31:0] data, input logic [1:0] expect_resp = 2'b00);
    logic [1:0] resp;
    axil.read(addr, data, resp);
    if (resp !== expect_resp) begin
      tb_error($sformatf("register read 0x%04h answered %0d, expected %0d", addr, resp, expect_resp));
    end
  endtask

  task expect_reg(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      tb_error($sformatf("%s: register 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h", what,
                         addr, data, value, mask));
    end
  endtask

  function logic [15:0] counter_addr(int index);
    return REG_CNT_BASE + 16'(4 * index);
  endfunction

  task read_counter(int index, output logic [31:0] value);
    reg_read(counter_addr(index), value);
  endtask

  // Identify the block and check that it is ready within its bound
  task check_ready();
    logic [31:0] data;
    reg_read(REG_ID, data);
    if (data !== ID_VALUE) tb_error($sformatf("ID reads 0x%08h", data));
    if (tb_cycle - reset_release_cycle > 2200 + 8) begin
      tb_error($sformatf("first register access took %0d cycles after reset",
                         tb_cycle - reset_release_cycle));
    end
    expect_reg(REG_STATUS, 32'h1 << ST_READY, 32'h1 << ST_READY, "STATUS.ready");
    expect_reg(REG_CONFIG, '1, {8'($clog2(CTX_ENTRIES)), 8'($clog2(L2_BANK_BYTES)), 8'(NUM_LANES),
                                8'(NUM_CLUSTERS)}, "CONFIG");
    tb_note($sformatf("block ready, ID 0x%08h, %0d cycles after reset", data,
                      tb_cycle - reset_release_cycle));
    if (lookaside && agent.setup_on_ready) agent.setup_rings();
  endtask

  // Program slot 0 from the case and commit it
  task program_and_commit();
    logic [31:0] status;
    logic [31:0] data;
    longint unsigned start;
    longint unsigned timeout;
    foreach (cs.reg_writes[i]) reg_write(cs.reg_writes[i].addr, cs.reg_writes[i].data);
    reg_write(REG_INT_ENABLE, lookaside ? 32'hFFF : 32'h3FF);
    tb_note($sformatf("slot 0 programmed with %0d writes, committing", cs.reg_writes.size()));

    // Tell context reads from cache fills
    dram.ctx_lo_line = (longint'(ref_model.ctx_base_hi[7:0]) << 26) | (longint'(ref_model.ctx_base_lo) >> 6);
    dram.ctx_hi_line = dram.ctx_lo_line + ((longint'(1) << ref_model.ctx_flows[4:0]) >> 1) - 1;
    sb.ctx_base = (longint'(ref_model.ctx_base_hi[7:0]) << 32) | longint'(ref_model.ctx_base_lo);

    // Commit the model first, because the input may open before the write response returns
    if (!ref_model.commit(1'b0)) tb_error("reference model refused COMMIT of slot 0");
    if (lookaside) begin
      if (input_seen()) tb_error("DMA transfer before the first COMMIT");
      agent.commit_issued = 1'b1;
      agent.predict();
    end
    reg_write(REG_COMMIT, 32'h0);
    // Allow the first COMMIT time to clear the context array, 16 cycles a line
    timeout = 400000 + 8 * (longint'(1) << ref_model.ctx_flows[4:0]);
    start = tb_cycle;
    forever begin
      bit was_ready = input_seen();
      reg_read(REG_STATUS, status);
      if (!status[ST_ACTIVE_VALID] && was_ready) begin
        tb_error("packet input TREADY high before the first COMMIT completed");
      end
      if (status[ST_ACTIVE_VALID] && !status[ST_COMMIT_BUSY] && !status[ST_CTX_CLEAR_BUSY]) break;
      if (tb_cycle - start > timeout) begin
        tb_error($sformatf("COMMIT not done after %0d cycles, STATUS 0x%08h", timeout, status));
        finish();
      end
      clocks(100);
    end
    commit_done_cycle = tb_cycle;
    if (lookaside) agent.opened = 1'b1;
    if (status[ST_ACTIVE_SLOT] !== 1'b0 || status[ST_SLOT0_STATE+:2] !== 2'(SLOT_ACTIVE) ||
        !status[ST_INPUT_OPEN] || status[ST_COMMIT_ERR]) begin
      tb_error($sformatf("STATUS 0x%08h after COMMIT of slot 0", status));
    end
    expect_reg(REG_EPOCH, 32'hFFFF, 32'(ref_model.epoch), "EPOCH");
    expect_reg(REG_SLOT_EPOCH, 32'hFFFF, 32'(ref_model.slot_epoch[0]), "SLOT_EPOCH");
    expect_reg(REG_INT_STATUS, 32'h1 << INT_COMMIT_DONE, 32'h1 << INT_COMMIT_DONE, "INT_STATUS.commit_done");
    if (sys.irq !== 1'b1) tb_error("o_irq low with commit_done pending and enabled");
    reg_write(REG_INT_STATUS, 32'h1 << INT_COMMIT_DONE);
    reg_read(REG_INT_STATUS, data);
    if (data[INT_COMMIT_DONE]) tb_error("INT_STATUS.commit_done did not clear");
    tb_note($sformatf("COMMIT done in %0d cycles, epoch %0d", commit_done_cycle - start, ref_model.epoch));
  endtask

  // Load a case folder into the memory
  function bit load_case(string dir);
    cs = new(dir);
    return cs.load(mem);
  endfunction

  function void send(txd_seg seg);
    if (lookaside) agent.queue.push_back(seg);
    else driver.queue.push_back(seg);
  endfunction

  function void send_case();
    foreach (cs.segments[i]) send(cs.segments[i]);
  endfunction

  // Wait for every segment to be released, failing on a stall
  task wait_idle(string what = "traffic");
    longint unsigned last_progress = tb_cycle;
    longint unsigned marks;
    longint unsigned seen;
    longint unsigned report = tb_cycle;
    logic [31:0] last_steps = '0;
    tb_note($sformatf("waiting for %s: %0d segments queued", what, queued()));
    forever begin
      @(posedge sys.clk);
      marks = driver.beats_sent + monitor.beats_seen + monitor.events_seen + dram.read_count +
          dram.write_count;
      if (lookaside) marks += agent.host.read_beat_count + agent.host.write_beat_count + agent.records_seen;
      if (marks != seen) begin
        seen = marks;
        last_progress = tb_cycle;
      end
      if (!in_busy() && sb.pending() == 0) break;
      // A long segment can scan for a while with nothing to show outside, so count its steps too
      if (tb_cycle - last_progress > watchdog_cycles) begin
        logic [31:0] steps;
        read_counter(CNT_STEPS, steps);
        if (steps != last_steps) begin
          last_steps = steps;
          last_progress = tb_cycle;
          continue;
        end
        tb_error($sformatf("watchdog: no progress for %0d cycles, %0d segments queued, %0d packets and %0d events outstanding",
                           watchdog_cycles, queued(), sb.pending_packets, sb.pending_events));
        return;
      end
      if (tb_cycle - report >= 20000) begin
        report = tb_cycle;
        tb_note($sformatf("progress: %0d segments in, %0d packets and %0d events out, %0d outstanding",
                          segments_in(), released(), lookaside ? agent.event_records : monitor.events_seen,
                          sb.pending()));
      end
    end
    tb_note($sformatf("%s done: %0d segments, %0d packets, %0d events", what, segments_in(), released(),
                      lookaside ? agent.event_records : monitor.events_seen));
  endtask

  // Compare the block's counters with the reference model's
  task check_counters(bit steps_exact = 1'b1);
    int exact[$] = '{CNT_SEG_IN, CNT_BYTES_IN, CNT_SEG_OUT, CNT_EVENTS, CNT_TABLE_READ_ERR,
                     CNT_TABLE_ERR, CNT_CTX_READ_ERR, CNT_MALFORMED, CNT_OVERSIZE, CNT_ZERO_LEN,
                     CNT_INVALID_CTX, CNT_REBINDS};
    logic [31:0] value;
    if (steps_exact) exact.push_back(CNT_STEPS);
    foreach (exact[i]) begin
      read_counter(exact[i], value);
      if (value !== 32'(ref_model.counters[exact[i]])) begin
        tb_error($sformatf("CNT[%0d] reads %0d, expected %0d", exact[i], value,
                           ref_model.counters[exact[i]]));
      end
    end
    if (lookaside) agent.check_counters();

    // Every DRAM read outside the context array fills a missing L2 line
    read_counter(CNT_L2_MISSES, value);
    if (value < 32'(dram.fill_reads)) begin
      tb_error($sformatf("CNT[%0d] reads %0d, below the %0d DRAM reads outside the context array",
                         CNT_L2_MISSES, value, dram.fill_reads));
    end
  endtask

  // Print the measurement hooks
  task report_stats();
    logic [31:0] value[NUM_COUNTERS];
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(i, value[i]);
    tb_note($sformatf("stats: cycles %0d, input stalls %0d, DRAM reads %0d writes %0d max outstanding %0d",
                      tb_cycle - traffic_start_cycle, driver.stall_cycles, dram.read_count,
                      dram.write_count, dram.max_outstanding));
    tb_note($sformatf("counters: steps %0d issued %0d L1 misses %0d conflicts %0d MSHR full %0d L2 misses %0d window fetches %0d ctx misses %0d write-backs %0d",
                      value[CNT_STEPS], value[CNT_ISSUE_LANES], value[CNT_L1_MISSES],
                      value[CNT_CONFLICTS], value[CNT_MSHR_FULL], value[CNT_L2_MISSES],
                      value[CNT_WINDOW_FETCH], value[CNT_CTX_MISSES], value[CNT_CTX_WRITEBACKS]));
  endtask

  // Drain, check that nothing is left or extra, and end
  task finish();
    if (tb_errors == 0) begin
      clocks(500);
      sb.final_check();
    end
    if (tb_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %s (%0d errors)", tb_first_error, tb_errors);
      $error("test failed");
    end
    $finish;
  endtask

endclass
