// Ring tests of the lookaside variant

class txd_test_ring;

  txd_env env;
  txd_lookaside_agent agent;

  function new(txd_env env);
    this.env = env;
    this.agent = env.agent;
  endfunction

  static task run_test(txd_env env, string name);
    txd_test_ring test = new(env);
    if (!env.lookaside && name != "ring_regs") begin
      tb_error({"test ", name, " needs the lookaside variant"});
      return;
    end
    case (name)
      "ring_regs": test.run_ring_regs();
      "ring_wrap": test.run_ring_wrap();
      "sq_full": test.run_sq_full();
      "cq_full": test.run_cq_full();
      "doorbell_race": test.run_doorbell_race();
      "slow_host": test.run_slow_host();
      "unaligned": test.run_unaligned();
      "zero_len_desc": test.run_zero_len_desc();
      "oversize_desc": test.run_oversize_desc();
      "desc_err": test.run_desc_err();
      "payload_err": test.run_payload_err();
      "record_err": test.run_record_err();
      "ring_irq": test.run_ring_irq();
      default: tb_error({"unknown ring test ", name});
    endcase
  endtask

  // Segment helpers
  function txd_seg text_seg(int unsigned flow, bit flow_start, bit flow_end, string text);
    txd_seg seg = new(flow, 0, flow_start, flow_end);
    seg.append_text(text);
    return seg;
  endfunction

  function txd_seg planted(int unsigned flow, bit flow_start, bit flow_end, int unsigned length,
                           int unsigned offset, string text);
    txd_seg seg = new(flow, 0, flow_start, flow_end);
    seg.fill_random(length);
    for (int i = 0; i < text.len() && offset + i < length; i++) seg.payload[offset+i] = byte'(text[i]);
    return seg;
  endfunction

  task bring_up();
    env.reset();
    env.check_ready();
    env.program_and_commit();
    env.traffic_start_cycle = tb_cycle;
  endtask

  task expect_ring_err();
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RING_ERR, 32'h1 << INT_RING_ERR, "INT_STATUS.ring_err");
  endtask

  task expect_ring_reg(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    env.expect_reg(addr, mask, value, what);
  endtask

  // Reset values, refused writes and the idle rule of the setup registers
  task run_ring_regs();
    logic [31:0] data;
    if (!env.lookaside) begin
      run_inline_window();
      return;
    end
    agent.setup_on_ready = 1'b0;
    env.reset();
    env.check_ready();
    expect_ring_reg(LA_SQ_BASE_LO, '1, 32'h0, "SQ_BASE_LO reset value");
    expect_ring_reg(LA_SQ_BASE_HI, '1, 32'h0, "SQ_BASE_HI reset value");
    expect_ring_reg(LA_SQ_SIZE, '1, 32'd4, "SQ_SIZE reset value");
    expect_ring_reg(LA_SQ_TAIL, '1, 32'h0, "SQ_TAIL reset value");
    expect_ring_reg(LA_SQ_HEAD, '1, 32'h0, "SQ_HEAD reset value");
    expect_ring_reg(LA_RING_STATUS, '1, 32'h1, "RING_STATUS reset value");
    expect_ring_reg(LA_CQ_BASE_LO, '1, 32'h0, "CQ_BASE_LO reset value");
    expect_ring_reg(LA_CQ_BASE_HI, '1, 32'h0, "CQ_BASE_HI reset value");
    expect_ring_reg(LA_CQ_SIZE, '1, 32'd4, "CQ_SIZE reset value");
    expect_ring_reg(LA_CQ_HEAD, '1, 32'h0, "CQ_HEAD reset value");
    // The phase field gives the first record's phase, 1, although the reset column of the table says 0
    expect_ring_reg(LA_CQ_TAIL, '1, 32'h0001_0000, "CQ_TAIL reset value");
    expect_ring_reg(LA_CQ_IRQ, '1, 32'h1, "CQ_IRQ reset value");
    for (int i = 0; i < LA_NUM_RING_COUNTERS; i++) begin
      expect_ring_reg(LA_RING_CNT_BASE + 16'(4 * i), '1, 32'h0, $sformatf("RING_CNT[%0d] reset value", i));
    end

    // Refused writes leave the registers as they were
    env.reg_write(LA_SQ_SIZE, 32'd3, 2'b10);
    env.reg_write(LA_SQ_SIZE, 32'd17, 2'b10);
    env.reg_write(LA_CQ_SIZE, 32'd2, 2'b10);
    expect_ring_reg(LA_SQ_SIZE, 32'h1F, 32'd4, "SQ_SIZE after refused writes");
    expect_ring_reg(LA_CQ_SIZE, 32'h1F, 32'd4, "CQ_SIZE after a refused write");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h1 << INT_REG_ERR, "reg_err after a refused ring write");
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_REG_ERR);
    env.reg_write(LA_SQ_TAIL, 32'd16, 2'b10);
    env.reg_write(LA_CQ_HEAD, 32'd16, 2'b10);
    env.reg_write(LA_SQ_HEAD, 32'd1, 2'b10);
    env.reg_write(LA_CQ_TAIL, 32'd1, 2'b10);
    env.reg_write(LA_RING_CNT_BASE, 32'd1, 2'b10);
    env.reg_read(16'h0218, data, 2'b10);
    env.reg_read(16'h02FC, data, 2'b10);
    expect_ring_reg(LA_SQ_TAIL, '1, 32'h0, "SQ_TAIL after a refused write");
    expect_ring_reg(LA_CQ_HEAD, '1, 32'h0, "CQ_HEAD after a refused write");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h1 << INT_REG_ERR, "reg_err after refused ring accesses");
    env.reg_write(LA_SQ_BASE_LO, 32'h1234_567F);
    expect_ring_reg(LA_SQ_BASE_LO, '1, 32'h1234_5640, "SQ_BASE_LO low bits");
    env.reg_write(LA_CQ_BASE_LO, 32'hFFFF_FFFF);
    expect_ring_reg(LA_CQ_BASE_LO, '1, 32'hFFFF_FFC0, "CQ_BASE_LO low bits");

    // Set the rings up, then try the setup registers while a descriptor is outstanding
    agent.setup_rings();
    env.program_and_commit();
    agent.host.read_latency = 3000;
    env.send(planted(40, 1'b1, 1'b1, 300, 100, "GET /idle.php"));
    while (agent.doorbells == 0) env.clocks(1);
    env.reg_write(LA_SQ_BASE_LO, 32'h0, 2'b10);
    env.reg_write(LA_CQ_SIZE, 32'(agent.cq_log2), 2'b10);
    env.reg_write(LA_SQ_SIZE, 32'(agent.sq_log2), 2'b10);
    expect_ring_reg(LA_RING_STATUS, 32'h1 << LA_RS_IDLE, 32'h0, "RING_STATUS.idle with a descriptor outstanding");
    expect_ring_reg(LA_SQ_BASE_LO, '1, agent.sq_base[31:0], "SQ_BASE_LO after a refused write");
    env.wait_idle("one descriptor");
    env.clocks(200);
    expect_ring_reg(LA_RING_STATUS, '1, 32'h1, "RING_STATUS at rest");

    // The rings can be set up again once idle
    agent.host.read_latency = 100;
    agent.pause();
    agent.setup_rings();
    env.send(planted(41, 1'b1, 1'b1, 200, 10, "passwd="));
    env.send_case();
    env.wait_idle();
    env.check_counters();
  endtask

  // The inline variant maps nothing in the ring window
  task run_inline_window();
    logic [31:0] data;
    env.reset();
    env.check_ready();
    for (int a = 'h200; a < 'h300; a += 4) begin
      env.reg_read(16'(a), data, 2'b10);
    end
    env.reg_write(LA_SQ_TAIL, 32'd1, 2'b10);
    env.reg_write(LA_CQ_HEAD, 32'd1, 2'b10);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h1 << INT_REG_ERR, "reg_err after ring window accesses");
    env.program_and_commit();
    env.send_case();
    env.wait_idle();
    env.check_counters();
  endtask

  // Both rings wrap several times
  task run_ring_wrap();
    bring_up();
    env.send_case();
    env.wait_idle();
    env.check_counters();
    if (agent.sq_wraps < 2) tb_error($sformatf("submission ring wrapped %0d times", agent.sq_wraps));
    if (agent.cq_wraps < 2) tb_error($sformatf("completion ring wrapped %0d times", agent.cq_wraps));
  endtask

  // The host finds the submission ring full and waits on SQ_HEAD
  task run_sq_full();
    agent.batch_max = 1 << agent.sq_log2;
    agent.post_gap_pct = 0;
    agent.host.read_latency = 400;
    bring_up();
    env.send_case();
    env.wait_idle();
    env.check_counters();
    if (agent.full_seen == 0) tb_error("the submission ring was never full");
  endtask

  // A slow host leaves the completion ring full, and the block waits for CQ_HEAD
  task run_cq_full();
    logic [31:0] status;
    longint unsigned full_reads = 0;
    agent.head_batch = 1 << 16;
    agent.publish_idle = 300;
    agent.consume_gap_pct = 20;
    agent.consume_gap_max = 40;
    bring_up();
    env.send_case();
    while (env.in_busy() || env.sb.pending() != 0) begin
      env.clocks(50);
      env.reg_read(LA_RING_STATUS, status);
      if (status[LA_RS_CQ_FULL]) full_reads++;
      if (tb_cycle - env.traffic_start_cycle > 2_000_000) break;
    end
    env.wait_idle();
    env.check_counters();
    tb_note($sformatf("RING_STATUS.cq_full read as 1 %0d times", full_reads));
    if (full_reads == 0) tb_error("RING_STATUS.cq_full never read as 1");
    if (agent.cq_full_seen == 0) tb_error("no record filled the completion ring");
  endtask

  // One doorbell per descriptor, written while earlier bursts are fetched
  task run_doorbell_race();
    agent.batch_max = 1;
    agent.post_gap_pct = 0;
    agent.host.read_latency = 300;
    agent.host.read_jitter = 100;
    bring_up();
    env.send_case();
    env.wait_idle();
    env.check_counters();
    if (agent.doorbells_racing == 0) tb_error("no SQ_TAIL write met an outstanding descriptor read");
  endtask

  // Long, jittered host latency, stalls on every channel and a quarter of the bandwidth
  task run_slow_host();
    agent.host.read_latency = 800;
    agent.host.read_jitter = 400;
    agent.host.write_latency = 200;
    agent.host.ar_stall_pct = 30;
    agent.host.aw_stall_pct = 30;
    agent.host.w_stall_pct = 30;
    agent.host.r_gap_pct = 30;
    agent.host.b_gap_pct = 30;
    agent.host.beats_per_window = 1;
    agent.host.window_cycles = 4;
    env.watchdog_cycles = 100000;
    bring_up();
    env.send_case();
    env.wait_idle();
    env.check_counters();
  endtask

  // Payloads at every byte alignment, across beat and 256-byte boundaries
  task run_unaligned();
    int unsigned offsets[] = '{1, 31, 32, 63};
    int unsigned lengths[] = '{1, 2, 63, 64, 65, 191, 192, 193, 255, 256, 257, 1500};
    int unsigned flow = 300;
    agent.unaligned_pct = 100;
    bring_up();
    foreach (offsets[o]) begin
      foreach (lengths[l]) begin
        txd_seg seg = planted(flow, l == 0, l == lengths.size() - 1, lengths[l],
                              lengths[l] > 20 ? lengths[l] - 14 : 0, lengths[l] > 20 ? "GET /tail.php" : "d=");
        seg.payload_offset = offsets[o];
        env.send(seg);
      end
      flow++;
    end
    env.send_case();
    env.wait_idle();
    env.check_counters();
  endtask

  // Zero-length descriptors carry flow flags and read no payload
  task run_zero_len_desc();
    txd_seg seg;
    bring_up();
    env.send(planted(500, 1'b1, 1'b0, 200, 190, "GET /ab"));
    seg = new(500, 0, 1'b0, 1'b0);
    env.send(seg);
    env.send(text_seg(500, 1'b0, 1'b0, "c.php passw"));
    seg = new(500, 0, 1'b0, 1'b1);
    env.send(seg);
    seg = new(501, 0, 1'b1, 1'b1);
    env.send(seg);
    seg = new(500, 0, 1'b1, 1'b0);
    env.send(seg);
    env.send(text_seg(500, 1'b0, 1'b0, "ord=GET /new.php"));
    seg = new(500, 0, 1'b0, 1'b1);
    env.send(seg);
    env.wait_idle();
    env.check_counters();
    if (env.ref_model.counters[CNT_ZERO_LEN] != 5) begin
      tb_error($sformatf("model counted %0d zero-length segments, expected 5", env.ref_model.counters[CNT_ZERO_LEN]));
    end
  endtask

  // Lengths above 65,535 complete unscanned with len_err and leave the flow's state
  task run_oversize_desc();
    longint unsigned lengths[] = '{65536, 70000, 64'hFFFF_FFFF, 65536};
    bring_up();
    foreach (lengths[i]) begin
      int unsigned flow = 600 + i;
      txd_seg seg;
      env.send(planted(flow, 1'b1, 1'b0, 150, 143, "GET /ab"));
      seg = new(flow, 0, 1'b0, i == 3);
      seg.len_error = 1'b1;
      seg.desc_length = lengths[i];
      env.send(seg);
      if (i != 3) env.send(text_seg(flow, 1'b0, 1'b1, "c.php"));
    end
    env.send(planted(610, 1'b1, 1'b1, 65535, 65500, "GET /max.php"));
    env.send(text_seg(603, 1'b1, 1'b1, "passwd="));
    env.wait_idle();
    env.check_counters();
    expect_ring_err();
    if (agent.len_errors != 4) tb_error($sformatf("%0d length errors sent", agent.len_errors));
  endtask

  // A descriptor read error stops the ring, and the host restarts it
  task run_desc_err();
    int half = env.cs.segments.size() / 2;
    bring_up();

    // One failed line per half, so that no burst covers both
    fail_entry(6);
    for (int i = 0; i < half; i++) env.send(env.cs.segments[i]);
    env.wait_idle("first half");
    fail_entry((agent.sq_tail + 2) % agent.sq_size());
    for (int i = half; i < env.cs.segments.size(); i++) env.send(env.cs.segments[i]);
    env.wait_idle("second half");
    env.check_counters();
    expect_ring_err();
    if (agent.stops != 2) tb_error($sformatf("%0d ring stops seen, expected 2", agent.stops));
  endtask

  function void fail_entry(int unsigned entry);
    longint line = longint'((agent.sq_base + 32 * entry) >> 6);
    agent.host.add_error(line, line, 1'b1, 1'b0, 1);
    tb_note($sformatf("next read of submission entries %0d and %0d fails", entry & ~1, entry | 1));
  endfunction

  // Payload read errors give dma_err and leave the flow's group states
  task run_payload_err();
    bring_up();
    for (int f = 700; f < 708; f++) begin
      txd_seg seg;
      env.send(planted(f, 1'b1, 1'b0, 120, 113, "GET /ab"));
      seg = planted(f, 1'b0, 1'b0, 40 + 90 * (f - 700), 0, "passwd=");
      seg.dma_error = f % 2 == 0;
      env.send(seg);
      seg = text_seg(f, 1'b0, f % 4 == 3, "c.php GET /x.php");
      seg.dma_error = f == 703;
      env.send(seg);
    end
    env.send_case();
    env.wait_idle();
    env.check_counters();
    expect_ring_err();
  endtask

  // Wait until the host has read every record and its head is at an even entry
  task align_head(int unsigned flow);
    env.wait_idle("records");
    if (agent.cq_head[0]) begin
      env.send(text_seg(flow, 1'b0, 1'b0, "x"));
      env.wait_idle("alignment record");
    end
  endtask

  // Expect the newest prediction of a flow to lose one record
  task send_and_lose(txd_seg seg, bit lose_event);
    longint unsigned sent = env.segments_in();
    int unsigned flow = seg.flow_id;
    txd_exp_packet packet;
    txd_scoreboard::exp_event_t events[$];
    txd_exp_packet packets[$];
    env.send(seg);
    while (env.segments_in() == sent) env.clocks(1);
    packet = env.sb.exp_packets[flow][$];

    // Edit copies of the flow's queues and write them back, which Verilator also compiles
    if (lose_event) begin
      events = env.sb.exp_events[flow];
      for (int i = 0; i < events.size(); i++) begin
        if (events[i].seq == packet.seq) begin
          events.delete(i);
          env.sb.pending_events--;
          break;
        end
      end
      env.sb.exp_events[flow] = events;
    end else begin
      packets = env.sb.exp_packets[flow];
      void'(packets.pop_back());
      env.sb.exp_packets[flow] = packets;
      env.sb.pending_packets--;
    end
  endtask

  // A failed record write uses its entry, and the host skips it
  task run_record_err();
    int unsigned flow = 800;
    longint line;
    bring_up();
    env.send(planted(flow, 1'b1, 1'b0, 100, 10, "GET /warm.php"));
    align_head(flow);

    // Lose an event record
    line = longint'((agent.cq_base + 32 * agent.cq_head) >> 6);
    agent.host.add_error(line, line, 1'b0, 1'b1, 1);
    tb_note($sformatf("first write of completion entry %0d fails, an event record", agent.cq_head));
    send_and_lose(text_seg(flow, 1'b0, 1'b0, "passwd="), 1'b1);
    env.wait_idle("lost event record");
    align_head(flow);

    // Lose a segment record, with a later record written around it
    line = longint'((agent.cq_base + 32 * agent.cq_head) >> 6);
    agent.host.add_error(line, line, 1'b0, 1'b1, 1);
    tb_note($sformatf("first write of completion entry %0d fails, a segment record", agent.cq_head));
    send_and_lose(text_seg(flow, 1'b0, 1'b0, "abc"), 1'b0);
    env.send(text_seg(flow, 1'b0, 1'b1, "def"));
    env.wait_idle("lost segment record");

    // Set the completion ring up again, as the interface document advises after a write error
    agent.pause();
    agent.setup_rings();
    env.send_case();
    env.wait_idle();
    env.check_counters();
    expect_ring_err();
    if (agent.lost_records != 2) tb_error($sformatf("%0d completion entries skipped, expected 2", agent.lost_records));
  endtask

  // Completion interrupt by record count and by time
  task run_ring_irq();
    agent.cq_irq = 32'h0000_0004;
    bring_up();
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_RING);
    env.send(text_seg(900, 1'b1, 1'b0, "passwd=GET /a.php"));
    env.wait_idle("three records");
    env.clocks(100);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RING, 32'h0, "INT_STATUS.ring after three records");
    env.send(text_seg(900, 1'b0, 1'b0, "x"));
    env.wait_idle("fourth record");
    env.clocks(100);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RING, 32'h1 << INT_RING, "INT_STATUS.ring after four records");
    if (env.sys.irq !== 1'b1) tb_error("o_irq low with the completion interrupt pending and enabled");

    // Time trigger alone
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_RING);
    env.reg_write(LA_CQ_IRQ, {16'd4, 16'd0});
    env.send(text_seg(900, 1'b0, 1'b0, "y"));
    env.wait_idle("one record");
    env.clocks(400);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RING, 32'h1 << INT_RING, "INT_STATUS.ring after 4 x 64 cycles");

    // Both triggers off
    env.reg_write(LA_CQ_IRQ, 32'h0);
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_RING);
    env.send(text_seg(900, 1'b0, 1'b1, "passwd="));
    env.wait_idle("records with no trigger");
    env.clocks(400);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RING, 32'h0, "INT_STATUS.ring with both triggers off");
    env.check_counters();
  endtask

endclass
