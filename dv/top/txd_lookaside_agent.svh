// Lookaside host agent

// Ring registers of the lookaside variant
localparam logic [15:0] LA_SQ_BASE_LO = 16'h0200;
localparam logic [15:0] LA_SQ_BASE_HI = 16'h0204;
localparam logic [15:0] LA_SQ_SIZE = 16'h0208;
localparam logic [15:0] LA_SQ_TAIL = 16'h020C;
localparam logic [15:0] LA_SQ_HEAD = 16'h0210;
localparam logic [15:0] LA_RING_STATUS = 16'h0214;
localparam logic [15:0] LA_CQ_BASE_LO = 16'h0220;
localparam logic [15:0] LA_CQ_BASE_HI = 16'h0224;
localparam logic [15:0] LA_CQ_SIZE = 16'h0228;
localparam logic [15:0] LA_CQ_HEAD = 16'h022C;
localparam logic [15:0] LA_CQ_TAIL = 16'h0230;
localparam logic [15:0] LA_CQ_IRQ = 16'h0234;
localparam logic [15:0] LA_RING_CNT_BASE = 16'h0240;

localparam int LA_RS_IDLE = 0;
localparam int LA_RS_SQ_STOPPED = 1;
localparam int LA_RS_CQ_FULL = 2;

localparam int LA_RC_TAKEN = 0;
localparam int LA_RC_STOPS = 1;
localparam int LA_RC_PAYLOAD_ERR = 2;
localparam int LA_RC_WRITE_ERR = 3;
localparam int LA_RC_LEN_ERR = 4;
localparam int LA_RC_RECORDS = 5;
localparam int LA_NUM_RING_COUNTERS = 6;

localparam int LA_DMA_ID_DESC = 0;
localparam int LA_DMA_ID_PAYLOAD = 1;
localparam int LA_DMA_ID_RECORD = 2;

class txd_lookaside_agent;

  virtual txd_sys_if sys;
  virtual txd_axi_if vif;
  txd_mem host_mem;
  txd_axi_host host;
  txd_axil_driver axil;
  txd_scoreboard sb;

  // Ring placement and payload area
  longint unsigned sq_base = 40'h10_0000_0000;
  longint unsigned cq_base = 40'h10_0400_0000;
  longint unsigned payload_base = 40'h20_0000_0000;
  int unsigned sq_log2 = 6;
  int unsigned cq_log2 = 7;
  logic [31:0] cq_irq = 32'h0000_0001;
  bit setup_on_ready = 1'b1;

  // Submission knobs: descriptors per doorbell, gaps, unaligned share in percent
  int unsigned batch_max = 4;
  int unsigned post_gap_pct = 20;
  int unsigned post_gap_max = 8;
  int unsigned unaligned_pct = 50;
  int unsigned head_poll_cycles = 64;

  // Host knobs: pauses between records, records per CQ_HEAD write, idle cycles before a lazy write
  int unsigned consume_gap_pct = 0;
  int unsigned consume_gap_max = 8;
  int unsigned head_batch = 1;
  int unsigned publish_idle = 16;

  // Descriptors kept posted at most, below the ring size when set; and when consume_period is set,
  // the host reads the completion ring only every consume_period cycles, taking every record that
  // is there and then writing CQ_HEAD
  int unsigned sq_keep = 0;
  int unsigned consume_period = 0;

  // Submission state
  txd_seg queue[$];
  txd_seg unpredicted[$];
  bit running;
  // Accesses under way in both loops, because one can wait for the lock while the other ends its own
  int unsigned in_access;
  bit commit_issued;
  bit opened;
  int unsigned sq_tail;
  int unsigned sq_head;
  longint unsigned payload_next;
  longint unsigned cookie_serial;
  bit payload_lines[longint];
  int unsigned post_gap;
  longint unsigned last_poll;
  longint unsigned head_moved;

  // Completion state
  int unsigned cq_head;
  bit cq_phase;
  int unsigned unpublished;
  int unsigned consume_wait;
  longint unsigned idle_since;
  longint unsigned records_written;
  longint unsigned consumed_total;
  longint unsigned published_total;

  // Counts since the last reset, for the ring counters and the tests
  longint unsigned posted;
  longint unsigned predicted;
  longint unsigned doorbells;
  longint unsigned doorbells_racing;
  longint unsigned full_seen;
  longint unsigned sq_wraps;
  longint unsigned cq_wraps;
  longint unsigned records_seen;
  longint unsigned event_records;
  longint unsigned segment_records;
  longint unsigned lost_records;
  longint unsigned stops;
  longint unsigned len_errors;
  longint unsigned dma_errors;
  longint unsigned record_write_errors;
  longint unsigned records_ok;
  longint unsigned payload_lines_expected;
  longint unsigned payload_lines_read;
  // Writes that left no entry free for the CQ_HEAD the host had written
  longint unsigned cq_full_seen;
  longint unsigned activity_base;

  // Payload lines of each posted segment, returned when its segment record is taken
  int unsigned lines_of_cookie[longint unsigned];
  longint unsigned payload_lines_done;

  // Records whose write failed, as the W channel carried them, by ring entry
  bit take_failed_records;
  logic [255:0] failed_records[int unsigned];

  function new(virtual txd_sys_if sys, virtual txd_axi_if vif, txd_axil_driver axil, txd_scoreboard sb);
    this.sys = sys;
    this.vif = vif;
    this.axil = axil;
    this.sb = sb;
    host_mem = new();
    host = new(vif, host_mem);
    payload_next = payload_base;
  endfunction

  function int unsigned sq_size();
    return 1 << sq_log2;
  endfunction

  function int unsigned cq_size();
    return 1 << cq_log2;
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Forget the rings across a reset; posted descriptors are lost with the block's state
  function void reset_state();
    running = 1'b0;
    commit_issued = 1'b0;
    opened = 1'b0;
    unpredicted.delete();
    sq_tail = 0;
    sq_head = 0;
    cq_head = 0;
    cq_phase = 1'b1;
    unpublished = 0;
    consume_wait = 0;
    post_gap = 0;
    records_written = 0;
    consumed_total = 0;
    published_total = 0;
    posted = 0;
    predicted = 0;
    doorbells = 0;
    doorbells_racing = 0;
    full_seen = 0;
    sq_wraps = 0;
    cq_wraps = 0;
    records_seen = 0;
    event_records = 0;
    segment_records = 0;
    cq_full_seen = 0;
    lost_records = 0;
    stops = 0;
    len_errors = 0;
    dma_errors = 0;
    record_write_errors = 0;
    records_ok = 0;
    payload_lines_expected = 0;
    payload_lines_read = 0;
    lines_of_cookie.delete();
    payload_lines_done = 0;
    failed_records.delete();
    host.write_errors = 0;
    activity_base = host.read_count + host.write_count;
  endfunction

  // The DMA master issued a transfer since the last reset
  function bit dma_seen();
    return host.read_count + host.write_count != activity_base;
  endfunction

  // Wait until no register access of the agent is under way, then hold it off
  task pause();
    running = 1'b0;
    while (in_access) @(posedge sys.clk);
  endtask

  task reg_write(logic [15:0] addr, logic [31:0] data, logic [1:0] expect_resp = 2'b00);
    logic [1:0] resp;
    axil.write(addr, data, resp);
    if (resp !== expect_resp) begin
      tb_error($sformatf("ring register write 0x%04h = 0x%08h answered %0d, expected %0d", addr, data, resp,
                         expect_resp));
    end
  endtask

  task reg_read(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil.read(addr, data, resp);
    if (resp !== 2'b00) tb_error($sformatf("ring register read 0x%04h answered %0d", addr, resp));
  endtask

  // Clear the completion ring and program both rings
  task setup_rings();
    for (int i = 0; i < cq_size() / 2; i++) host_mem.write_line(line_addr_t'((cq_base >> 6) + i), '0);
    reg_write(LA_SQ_BASE_LO, sq_base[31:0]);
    reg_write(LA_SQ_BASE_HI, 32'(sq_base[39:32]));
    reg_write(LA_SQ_SIZE, 32'(sq_log2));
    reg_write(LA_CQ_BASE_LO, cq_base[31:0]);
    reg_write(LA_CQ_BASE_HI, 32'(cq_base[39:32]));
    reg_write(LA_CQ_SIZE, 32'(cq_log2));
    reg_write(LA_CQ_IRQ, cq_irq);
    sq_tail = 0;
    sq_head = 0;
    cq_head = 0;
    cq_phase = 1'b1;
    records_written = 0;
    consumed_total = 0;
    published_total = 0;
    unpublished = 0;
    running = 1'b1;
    tb_note($sformatf("rings set up: %0d submission entries at 0x%0h, %0d completion entries at 0x%0h",
                      sq_size(), sq_base, cq_size(), cq_base));
  endtask

  function int unsigned sq_outstanding();
    return (sq_tail - sq_head) & (sq_size() - 1);
  endfunction

  // Nothing left to post or to be fetched, and every payload read
  function bit busy();
    return queue.size() > 0 || unpredicted.size() > 0 || sq_outstanding() != 0 ||
        payload_lines_read < payload_lines_expected;
  endfunction

  // Predict posted descriptors once the reference model has an active slot
  function void predict();
    while (unpredicted.size() > 0 && sb.ref_model.active_valid) begin
      sb.segment_accepted(unpredicted.pop_front());
      predicted++;
    end
  endfunction

  // Write the payload and the descriptor of one segment at SQ_TAIL
  function void post(txd_seg seg);
    logic [255:0] desc;
    longint unsigned slot_addr;
    line_t line_data;
    longint unsigned length = seg.descriptor_length();
    int unsigned offset;
    cookie_serial++;
    seg.cookie = {16'hC0DE, 16'(seg.flow_id), 32'(cookie_serial)};

    // Place the payload in lines of its own, at any byte alignment
    if (seg.payload_offset >= 0) offset = seg.payload_offset;
    else offset = chance(unaligned_pct) ? $urandom_range(63, 1) : 0;
    if (seg.len_error || length == 0) begin
      seg.payload_addr = payload_next + offset;
    end else begin
      longint unsigned first;
      longint unsigned last;
      seg.payload_addr = payload_next + offset;
      first = seg.payload_addr >> 6;
      last = (seg.payload_addr + length - 1) >> 6;
      for (longint unsigned l = first; l <= last; l++) begin
        line_t data = '0;
        for (int b = 0; b < 64; b++) begin
          longint signed i = longint'((l << 6) + b) - longint'(seg.payload_addr);
          data[8*b+:8] = (i >= 0 && i < seg.length()) ? seg.payload[i] : 8'($urandom_range(255));
        end
        host_mem.write_line(line_addr_t'(l), data);
      end
      for (longint unsigned l = first; l <= last; l++) payload_lines[l] = 1'b1;
      if (seg.dma_error) begin
        host.add_error(first + (last - first) / 2, first + (last - first) / 2, 1'b1, 1'b0);
        dma_errors++;
      end else begin
        payload_lines_expected += last - first + 1;
        lines_of_cookie[seg.cookie] = last - first + 1;
      end
    end
    if (seg.len_error) len_errors++;
    payload_next = ((seg.payload_addr + length + 63) & ~64'h3F) + 64;
    if (seg.len_error) payload_next = ((seg.payload_addr + 63) & ~64'h3F) + 64;

    // Descriptor at SQ_TAIL
    desc = '0;
    desc[39:0] = seg.payload_addr[39:0];
    desc[71:40] = length[31:0];
    desc[91:72] = 20'(seg.flow_id);
    desc[97:92] = 6'(seg.svc);
    desc[98] = seg.flow_start;
    desc[99] = seg.flow_end;
    desc[191:128] = seg.cookie;
    slot_addr = sq_base + 32 * longint'(sq_tail);
    line_data = '0;
    line_data[256*sq_tail[0]+:256] = desc;
    host_mem.write_line(line_addr_t'(slot_addr >> 6), line_data, sq_tail[0] ? {32'hFFFF_FFFF, 32'h0} :
                        {32'h0, 32'hFFFF_FFFF});
    sq_tail = (sq_tail + 1) & (sq_size() - 1);
    if (sq_tail == 0) sq_wraps++;
    unpredicted.push_back(seg);
    posted++;
  endfunction

  // Read SQ_HEAD, and restart the fetch after a descriptor read error
  task poll_head();
    logic [31:0] value;
    logic [31:0] status;
    int unsigned head_before = sq_head;
    in_access++;
    reg_read(LA_SQ_HEAD, value);
    last_poll = tb_cycle;
    if (value[15:0] >= sq_size()) tb_error($sformatf("SQ_HEAD reads %0d in a ring of %0d", value[15:0], sq_size()));
    if (((value[15:0] - sq_head) & (sq_size() - 1)) > sq_outstanding()) begin
      tb_error($sformatf("SQ_HEAD moved to %0d, past SQ_TAIL %0d from %0d", value[15:0], sq_tail, sq_head));
    end
    sq_head = value[15:0] & (sq_size() - 1);
    if (sq_head != head_before) head_moved = tb_cycle;
    if (sq_outstanding() != 0 && tb_cycle - head_moved > 4 * head_poll_cycles + 2000) begin
      reg_read(LA_RING_STATUS, status);
      if (status[LA_RS_SQ_STOPPED]) begin
        stops++;
        tb_note($sformatf("submission ring stopped at entry %0d, restarting the fetch", sq_head));
        if (sq_head[0] != 1'b0) tb_error($sformatf("SQ_HEAD %0d after a stop is not the first entry of a beat", sq_head));
        reg_write(LA_RING_STATUS, 32'h1 << LA_RS_SQ_STOPPED);
        head_moved = tb_cycle;
      end
    end
    in_access--;
  endtask

  // Post descriptors in batches, one doorbell each
  task submit_loop();
    forever begin
      @(posedge sys.clk);
      if (!running || !sys.rst_n) continue;
      predict();
      if (sq_outstanding() != 0 && tb_cycle - last_poll >= head_poll_cycles) poll_head();
      if (!running) continue;
      if (post_gap > 0) begin
        post_gap--;
        continue;
      end
      if (queue.size() == 0) continue;
      if (sq_keep > 0 && sq_outstanding() >= sq_keep) begin
        if (tb_cycle - last_poll >= 8) poll_head();
        continue;
      end
      if (sq_outstanding() == sq_size() - 1) begin
        full_seen++;
        if (tb_cycle - last_poll >= 8) poll_head();
        continue;
      end
      begin
        int unsigned room = sq_size() - 1 - sq_outstanding();
        int unsigned count = $urandom_range(batch_max, 1);
        if (sq_keep > 0 && sq_keep - sq_outstanding() < room) room = sq_keep - sq_outstanding();
        if (count > room) count = room;
        if (count > queue.size()) count = queue.size();
        if (sq_outstanding() == 0) head_moved = tb_cycle;
        for (int i = 0; i < count; i++) post(queue.pop_front());
      end
      predict();
      in_access++;
      if (host.read_outstanding.exists(LA_DMA_ID_DESC) && host.read_outstanding[LA_DMA_ID_DESC] > 0) doorbells_racing++;
      reg_write(LA_SQ_TAIL, 32'(sq_tail));
      doorbells++;
      in_access--;
      if (post_gap_pct > 0 && chance(post_gap_pct)) post_gap = $urandom_range(post_gap_max, 1);
    end
  endtask

  function logic [255:0] read_record(int unsigned index);
    line_t data = host_mem.read_line(line_addr_t'((cq_base + 32 * longint'(index)) >> 6));
    return data[256*index[0]+:256];
  endfunction

  // Phase that a valid record at this entry has, for the host's position
  function bit phase_at(int unsigned index);
    return index >= cq_head ? cq_phase : !cq_phase;
  endfunction

  // Hand one record to the scoreboard
  function void take_record(logic [255:0] record);
    records_seen++;
    if (record[63:2] != 0) tb_error($sformatf("completion record %0d has bits [63:2] set: 0x%0h", cq_head, record[63:2]));
    if (record[1] == 1'b0) begin
      event_records++;
      sb.event_record_seen(event_t'(record[255:128]), record[127:64]);
    end else begin
      segment_records++;
      sb.segment_record_seen(record);
    end
  endfunction

  function void advance_head();
    cq_head = (cq_head + 1) & (cq_size() - 1);
    if (cq_head == 0) begin
      cq_phase = !cq_phase;
      cq_wraps++;
    end
    unpublished++;
    consumed_total++;
    idle_since = tb_cycle;
  endfunction

  task publish();
    in_access++;
    published_total = consumed_total;
    reg_write(LA_CQ_HEAD, 32'(cq_head));
    unpublished = 0;
    in_access--;
  endtask

  // Consume records as a host would, honouring the phase bit
  task consume_loop();
    forever begin
      @(posedge sys.clk);
      if (!sys.rst_n) continue;
      check_beats();
      if (!commit_issued && (vif.arvalid || vif.awvalid || vif.wvalid || vif.rready || vif.bready)) begin
        tb_error($sformatf("DMA: ARVALID %0b AWVALID %0b WVALID %0b RREADY %0b BREADY %0b before the first COMMIT",
                           vif.arvalid, vif.awvalid, vif.wvalid, vif.rready, vif.bready));
      end
      if (!running) continue;
      if (opened && (vif.rready !== 1'b1 || vif.bready !== 1'b1)) begin
        tb_error($sformatf("DMA: RREADY %0b BREADY %0b low after the input opened", vif.rready, vif.bready));
      end
      if (consume_wait > 0) begin
        consume_wait--;
        continue;
      end
      if (consume_period > 0) begin
        if (tb_cycle % consume_period == 0) consume_all();
        continue;
      end
      begin
        logic [255:0] record = read_record(cq_head);
        int unsigned next = (cq_head + 1) & (cq_size() - 1);
        if (record[0] == cq_phase) begin
          take_record(record);
          advance_head();
          if (consume_gap_pct > 0 && chance(consume_gap_pct)) consume_wait = $urandom_range(consume_gap_max, 1);
          if (unpublished >= head_batch) publish();
        end else if (record_write_errors > lost_records && read_record(next)[0] == (next == 0 ? !cq_phase : cq_phase)) begin
          // Responses return in order, so a later record written around a stale entry means its write failed
          lost_records++;
          tb_note($sformatf("completion entry %0d was not written, skipping it", cq_head));
          if (failed_records.exists(cq_head)) begin
            take_record(failed_records[cq_head]);
            failed_records.delete(cq_head);
          end
          advance_head();
        end else if (unpublished > 0 && tb_cycle - idle_since >= publish_idle) begin
          publish();
        end
      end
    end
  endtask

  // Take every record that the ring holds now, then write CQ_HEAD. Records whose write failed are
  // not looked for, so this host serves only runs without DMA errors.
  task consume_all();
    forever begin
      logic [255:0] record = read_record(cq_head);
      if (record[0] != cq_phase) break;
      take_record(record);
      advance_head();
    end
    if (unpublished > 0) publish();
  endtask

  // Check every DMA beat against the rings and the payload placement
  function void check_beats();
    while (host.read_beats.size() > 0) begin
      txd_host_beat_t beat = host.read_beats.pop_front();
      longint unsigned addr = longint'(beat.line) << 6;
      if (!commit_issued) tb_error("DMA: read before the first COMMIT");
      if (beat.id == LA_DMA_ID_DESC) begin
        if (addr < sq_base || addr >= sq_base + 32 * sq_size()) begin
          tb_error($sformatf("DMA: descriptor read of 0x%0h outside the submission ring", addr));
        end
      end else if (beat.id == LA_DMA_ID_PAYLOAD) begin
        if (!payload_lines.exists(beat.line)) begin
          tb_error($sformatf("DMA: payload read of 0x%0h, which holds no posted payload", addr));
        end else if (host.line_reads[beat.line] > 1) begin
          tb_error($sformatf("DMA: payload line 0x%0h read %0d times", addr, host.line_reads[beat.line]));
        end
        if (!beat.err) payload_lines_read++;
      end
    end
    while (host.write_beats.size() > 0) begin
      txd_host_beat_t beat = host.write_beats.pop_front();
      longint unsigned addr = longint'(beat.line) << 6;
      int unsigned index;
      int unsigned expected_index = records_written & (cq_size() - 1);
      logic [255:0] record;
      if (!commit_issued) tb_error("DMA: write before the first COMMIT");
      if (beat.id != LA_DMA_ID_RECORD) tb_error($sformatf("DMA: write with ID %0d", beat.id));
      if (addr < cq_base || addr >= cq_base + 32 * cq_size()) begin
        tb_error($sformatf("DMA: write of 0x%0h outside the completion ring", addr));
        continue;
      end
      if (beat.strb != {32'h0, 32'hFFFF_FFFF} && beat.strb != {32'hFFFF_FFFF, 32'h0}) begin
        tb_error($sformatf("DMA: completion write strobes 0x%016h do not select one record", beat.strb));
        continue;
      end
      index = int'((addr - cq_base) / 32) + (beat.strb[32] ? 1 : 0);
      record = beat.data[256*index[0]+:256];
      if (index != expected_index) begin
        tb_error($sformatf("DMA: completion record written at entry %0d, expected entry %0d", index, expected_index));
      end
      if (read_record(index)[0] == phase_at(index)) begin
        tb_error($sformatf("DMA: completion entry %0d written before the host read it", index));
      end
      if (records_written >= published_total + cq_size() - 1) begin
        tb_error($sformatf("DMA: completion record %0d written with only %0d entries returned in a ring of %0d",
                           records_written, published_total, cq_size()));
      end
      if (record[0] != phase_at(index)) begin
        tb_error($sformatf("DMA: completion record at entry %0d has phase %0d, expected %0d", index, record[0],
                           phase_at(index)));
      end
      if (beat.err) begin
        record_write_errors++;
        if (take_failed_records) failed_records[index] = record;
      end else begin
        records_ok++;
      end
      if (record[1] && lines_of_cookie.exists(record[127:64])) begin
        payload_lines_done += lines_of_cookie[record[127:64]];
        lines_of_cookie.delete(record[127:64]);
      end
      records_written++;
      if (records_written == published_total + cq_size() - 1) cq_full_seen++;
    end
  endfunction

  // Compare the ring counters with what the agent saw
  task check_counters();
    logic [31:0] value;
    longint unsigned expected[LA_NUM_RING_COUNTERS];
    expected[LA_RC_TAKEN] = posted;
    expected[LA_RC_STOPS] = stops;
    expected[LA_RC_PAYLOAD_ERR] = dma_errors;
    expected[LA_RC_WRITE_ERR] = record_write_errors;
    expected[LA_RC_LEN_ERR] = len_errors;
    expected[LA_RC_RECORDS] = records_ok;
    for (int i = 0; i < LA_NUM_RING_COUNTERS; i++) begin
      axil_read_counter(i, value);
      if (value !== 32'(expected[i])) begin
        tb_error($sformatf("RING_CNT[%0d] reads %0d, expected %0d", i, value, expected[i]));
      end
    end
    reg_read(LA_CQ_TAIL, value);
    if (value[15:0] !== 16'(cq_head) || value[16] !== cq_phase) begin
      tb_error($sformatf("CQ_TAIL reads entry %0d phase %0d at rest, expected entry %0d phase %0d", value[15:0],
                         value[16], cq_head, cq_phase));
    end
    reg_read(LA_RING_STATUS, value);
    if (value[LA_RS_IDLE] !== 1'b1 || value[LA_RS_CQ_FULL] !== 1'b0) begin
      tb_error($sformatf("RING_STATUS reads 0x%0h at rest", value));
    end
    tb_note($sformatf("rings: %0d descriptors, %0d doorbells (%0d during a fetch), %0d records (%0d events), %0d wraps of the submission ring, %0d of the completion ring, %0d cycles with the submission ring full, %0d records that filled the completion ring",
                      posted, doorbells, doorbells_racing, records_seen, event_records, sq_wraps, cq_wraps,
                      full_seen, cq_full_seen));
  endtask

  task axil_read_counter(int index, output logic [31:0] value);
    reg_read(LA_RING_CNT_BASE + 16'(4 * index), value);
  endtask

  task run();
    reset_state();
    fork
      host.run();
      submit_loop();
      consume_loop();
    join_none
  endtask

endclass
