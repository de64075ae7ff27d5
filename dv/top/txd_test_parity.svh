// Table memory parity tests

class txd_test_parity extends txd_test_plan;

  txd_par_model par;
  int unsigned next_flow = 3000;
  int unsigned max_plants = 2;
  int unsigned open_flows[$];
  int unsigned flow_svc[int unsigned];
  string rule_texts[$] = '{"GET /abc.php", "passwd=", "password=", "cmd.exe", "Evil12", "root:x:0:0",
                           "select abc from"};

  // Cover marks
  int unsigned reload_with_commit;

  function new(txd_env env);
    super.new(env);
    par = new();
  endfunction

  static task run_test(txd_env env, string name);
    txd_test_parity test = new(env);
    case (name)
      "par_l1": test.run_l1();
      "par_l2_tag": test.run_l2(PAR_L2_TAG);
      "par_l2_data": test.run_l2(PAR_L2_DATA);
      "par_hot": test.run_hot();
      "par_class": test.run_class();
      "par_class_again": test.run_class_again();
      "par_class_commit": test.run_class_commit();
      "par_flight": test.run_flight();
      "par_retire": test.run_retire();
      "par_regs": test.run_regs();
      default: tb_error({"unknown parity test ", name});
    endcase
  endtask

  // Parity registers

  // Write through the model, which gives the expected answer
  task par_write(logic [15:0] addr, logic [31:0] data);
    bit accepted = par.reg_write(addr, data);
    env.reg_write(addr, data, accepted ? 2'b00 : 2'b10);
  endtask

  task arm(par_word_t word, string what);
    tb_note($sformatf("arming injection on %s: %s", what, par_word_text(word)));
    par_write(REG_PAR_INJECT, (32'h1 << PAR_INJECT_ARMED) | 32'(word));
    check_inject($sformatf("PAR_INJECT armed on %s", what));
  endtask

  task check_inject(string what);
    env.expect_reg(REG_PAR_INJECT, '1, par.inject_value(), what);
  endtask

  task injected(string what);
    par.injected();
    check_inject($sformatf("PAR_INJECT after %s", what));
  endtask

  function logic [15:0] pcnt_addr(int kind, int uncorrected);
    return REG_PCNT_BASE + 16'(PCNT_KIND_STRIDE * kind + 4 * uncorrected);
  endfunction

  task read_pcnt(output logic [31:0] values[PAR_KINDS][2]);
    for (int k = 0; k < PAR_KINDS; k++) begin
      for (int u = 0; u < 2; u++) env.reg_read(pcnt_addr(k, u), values[k][u]);
    end
  endtask

  // Counters within the model's bounds, the capture, the interrupt cause and o_irq
  task check_parity(string what);
    logic [31:0] values[PAR_KINDS][2];
    logic [31:0] mask = '1;
    logic [31:0] status;
    logic [31:0] enable;
    read_pcnt(values);
    for (int k = 0; k < PAR_KINDS; k++) begin
      for (int u = 0; u < 2; u++) begin
        if (values[k][u] < par.count_min[k][u] || values[k][u] > par.count_max[k][u]) begin
          tb_error($sformatf("%s: PCNT[%0d][%0d] reads %0d, expected %0d to %0d", what, k, u, values[k][u],
                             par.count_min[k][u], par.count_max[k][u]));
        end
      end
    end
    tb_note($sformatf("%s: PCNT L1 %0d/%0d hot %0d/%0d class %0d/%0d L2 tag %0d/%0d L2 data %0d/%0d", what,
                      values[0][0], values[0][1], values[1][0], values[1][1], values[2][0], values[2][1],
                      values[3][0], values[3][1], values[4][0], values[4][1]));
    if (par.capture_lane_free) mask[PAR_LANE_LSB+:PAR_LANE_W] = '0;
    env.expect_reg(REG_PAR_CAPTURE, mask, par.capture_value(), $sformatf("%s: PAR_CAPTURE", what));
    env.reg_read(REG_INT_STATUS, status);
    env.reg_read(REG_INT_ENABLE, enable);
    if (status[INT_PARITY] !== par.irq_cause) begin
      tb_error($sformatf("%s: INT_STATUS.parity reads %0d, expected %0d", what, status[INT_PARITY], par.irq_cause));
    end
    if (env.sys.irq !== |(status & enable)) begin
      tb_error($sformatf("%s: o_irq %0b with INT_STATUS 0x%08h and INT_ENABLE 0x%08h", what, env.sys.irq, status,
                         enable));
    end
  endtask

  // Counters that must not move across a step of the test
  task expect_pcnt_unchanged(logic [31:0] earlier[PAR_KINDS][2], string what);
    logic [31:0] after[PAR_KINDS][2];
    read_pcnt(after);
    for (int k = 0; k < PAR_KINDS; k++) begin
      for (int u = 0; u < 2; u++) begin
        if (after[k][u] != earlier[k][u]) begin
          tb_error($sformatf("%s: PCNT[%0d][%0d] moved from %0d to %0d", what, k, u, earlier[k][u], after[k][u]));
        end
      end
    end
  endtask

  // Clear the capture and the interrupt cause, a write without the valid bit first
  task clear_capture(string what);
    logic [31:0] held;
    env.reg_read(REG_PAR_CAPTURE, held);
    par_write(REG_PAR_CAPTURE, 32'h7FFF_FFFF);
    env.expect_reg(REG_PAR_CAPTURE, '1, held, $sformatf("%s: PAR_CAPTURE after a write with valid clear", what));
    par_write(REG_PAR_CAPTURE, 32'h1 << PAR_CAPTURE_VALID);
    env.expect_reg(REG_PAR_CAPTURE, '1, 32'h0, $sformatf("%s: PAR_CAPTURE after clearing", what));
    par_write(REG_INT_STATUS, 32'h1 << INT_PARITY);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_PARITY, 32'h0, $sformatf("%s: INT_STATUS.parity after clearing", what));
  endtask

  task expect_reload_idle(string what);
    env.expect_reg(REG_STATUS, 32'h1 << ST_RELOAD_BUSY, 32'h0, $sformatf("%s: STATUS.reload_busy", what));
  endtask

  // Bring-up, with the injection armed ahead of the COMMIT that writes its word
  task bring_up(bit armed_commit, par_word_t word, string what);
    env.reset();
    env.check_ready();
    check_parity("after reset");
    check_inject("PAR_INJECT after reset");
    if (armed_commit) arm(word, what);
    env.program_and_commit();
    env.reg_write(REG_INT_ENABLE, (env.lookaside ? 32'hFFF : 32'h3FF) | (32'h1 << INT_PARITY));
    env.traffic_start_cycle = tb_cycle;
    env.dram.line_reads.delete();
    if (armed_commit) injected("the COMMIT of slot 0");
  endtask

  // Traffic

  function bit text_avoids(string text, bit avoid[256]);
    foreach (avoid[v]) begin
      if (!avoid[v]) continue;
      for (int i = 0; i < text.len(); i++) if (text[i] == byte'(v)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Random bytes outside the avoided set, a few rule strings, and the given byte a few times
  function txd_seg random_seg(int unsigned flow, bit flow_start, bit flow_end, int unsigned length, int must,
                              bit avoid[256]);
    txd_seg seg = new(flow, flow_svc[flow], flow_start, flow_end);
    for (int i = 0; i < length; i++) begin
      int unsigned value;
      do value = $urandom_range(255); while (avoid[value]);
      seg.payload.push_back(byte'(value));
    end
    repeat ($urandom_range(max_plants)) begin
      string text = rule_texts[$urandom_range(rule_texts.size() - 1)];
      if (length > text.len() + 1 && text_avoids(text, avoid)) plant(seg, $urandom_range(length - text.len() - 1), text);
    end
    if (must >= 0) repeat ($urandom_range(3, 1)) seg.payload[$urandom_range(length - 1)] = byte'(must);
    return seg;
  endfunction

  // Segments of new flows, taken in turn so that every flow keeps its order
  function void new_flows(ref txd_seg segs[$], input int unsigned flows, int unsigned per_flow, bit close,
                          int must, bit avoid[256]);
    int unsigned ids[$];
    for (int f = 0; f < flows; f++) begin
      ids.push_back(next_flow);
      flow_svc[next_flow] = $urandom_range(1);
      next_flow++;
    end
    for (int s = 0; s < per_flow; s++) begin
      foreach (ids[i]) begin
        segs.push_back(random_seg(ids[i], s == 0, close && s == per_flow - 1, $urandom_range(700, 64), must,
                                  avoid));
      end
    end
    if (!close) foreach (ids[i]) open_flows.push_back(ids[i]);
  endfunction

  function void close_flows(ref txd_seg segs[$], input int unsigned per_flow, int must, bit avoid[256]);
    for (int s = 0; s < per_flow; s++) begin
      foreach (open_flows[i]) begin
        segs.push_back(random_seg(open_flows[i], 1'b0, s == per_flow - 1, $urandom_range(700, 64), must, avoid));
      end
    end
    open_flows.delete();
  endfunction

  function void no_bytes(output bit avoid[256]);
    foreach (avoid[v]) avoid[v] = 1'b0;
  endfunction

  task send_all(txd_seg segs[$]);
    foreach (segs[i]) env.send(segs[i]);
  endtask

  // Planning on a copy of the model

  function txd_ref_model scratch();
    txd_ref_model model = new(env.mem);
    foreach (env.cs.reg_writes[i]) void'(model.reg_write(env.cs.reg_writes[i].addr, env.cs.reg_writes[i].data));
    if (!model.commit(1'b0)) tb_error("planning model refused the COMMIT of slot 0");
    return model;
  endfunction

  function void plan(txd_ref_model model, txd_seg segs[$]);
    foreach (segs[i]) begin
      ref_event_t events[$];
      ref_verdict_t verdict;
      model.segment(flow_id_t'(segs[i].flow_id), svc_t'(segs[i].svc), segs[i].flow_start, segs[i].flow_end,
                    segs[i].payload, segs[i].malformed, 1'b0, events, verdict);
    end
    if (model.counters[CNT_TABLE_ERR] != 0 || model.counters[CNT_TABLE_READ_ERR] != 0) begin
      tb_error("planned traffic has table errors of its own");
    end
  endfunction

  // First group of profile 0, which every flow scans
  function group_t scanned_group(txd_ref_model model);
    profile_t profile = model.profiles[0][0][$bits(profile_t)-1:0];
    return profile.groups[0];
  endfunction

  function int unsigned class_size(txd_ref_model model, group_t group, logic [7:0] value);
    int unsigned size = 0;
    for (int v = 0; v < 256; v++) if (model.class_map[0][group][v] == model.class_map[0][group][value]) size++;
    return size;
  endfunction

  // The byte of the group whose class holds the fewest bytes, so that its hot word can be avoided
  function logic [7:0] rare_byte(txd_ref_model model, group_t group);
    int unsigned best = 257;
    logic [7:0] pick = 8'hA5;
    for (int v = 32; v < 127; v++) begin
      int unsigned size = class_size(model, group, 8'(v));
      if (size < best && (int'(model.class_map[0][group][v]) >> model.desc[0][group].row_shift) == 0) begin
        best = size;
        pick = 8'(v);
      end
    end
    return pick;
  endfunction

  function void class_bytes(txd_ref_model model, group_t group, logic [7:0] value, output bit same[256]);
    foreach (same[v]) same[v] = model.class_map[0][group][v] == model.class_map[0][group][value];
  endfunction

  function class_t hot_key(txd_ref_model model, bit slot, group_t group, bit row);
    word_t keys = model.desc_words[slot][group][GD_HOT_KEY/4];
    return row ? keys[13:8] : keys[5:0];
  endfunction

  function void add_line(ref int unsigned lines[longint], input longint line);
    if (lines.exists(line)) lines[line]++;
    else lines[line] = 1;
  endfunction

  // Every line that the COMMIT of slot 0 and the planned traffic read through the L2
  function void l2_lines(txd_ref_model model, output int unsigned lines[longint]);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_desc_t desc = model.desc[0][g];
      word_t hot = model.desc_words[0][g][GD_HOT_STATE/4];
      longint rows[$];
      for (int i = 0; i < 4; i++) add_line(lines, longint'(desc.class_map >> LINE_OFFSET_W) + i);
      row_lines(desc, desc.start_state, rows);
      if (hot[HOT_STATE_VALID]) row_lines(desc, hot[STATE_W-1:0], rows);
      foreach (rows[i]) add_line(lines, rows[i]);
    end
    foreach (model.l1_reads[entry]) add_line(lines, entry >> LINE_OFFSET_W);
    foreach (model.match_reads[entry]) add_line(lines, entry >> LINE_OFFSET_W);
  endfunction

  // A line that no other line of the test shares an L2 set with, so its first install is in way 0
  function bit l2_alone(int unsigned lines[longint], longint line);
    foreach (lines[other]) begin
      if (other != line && l2_bank_of(line_addr_t'(other)) == l2_bank_of(line_addr_t'(line)) &&
          par_l2_set(line_addr_t'(other)) == par_l2_set(line_addr_t'(line))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Tests

  // An L1 entry that many steps read, in a bank and set that no other line of the traffic uses
  task run_l1();
    txd_seg segs[$];
    bit none[256];
    txd_ref_model model;
    longint target = -1;
    int unsigned reads = 0;
    int unsigned lines[longint];
    par_word_t word;
    no_bytes(none);
    new_flows(segs, 40, 3, 1'b1, -1, none);
    model = scratch();
    plan(model, segs);
    foreach (model.l1_reads[entry]) add_line(lines, entry >> LINE_OFFSET_W);
    foreach (model.l1_reads[entry]) begin
      line_addr_t line = line_addr_t'(entry >> LINE_OFFSET_W);
      bit alone = 1'b1;
      foreach (lines[other]) begin
        if (other != longint'(line) && line_hash(line_addr_t'(other)) == line_hash(line) &&
            other[2:0] == longint'(line[2:0])) alone = 1'b0;
      end
      if (alone && model.l1_reads[entry] > reads) begin
        target = entry;
        reads = model.l1_reads[entry];
      end
    end
    if (target < 0 || reads < 20) begin
      tb_error($sformatf("no L1 entry alone in its bank and set is read 20 times (best %0d)", reads));
      return;
    end
    word = par_l1_word(addr_t'(target), 0);
    tb_note($sformatf("L1 target entry 0x%0h, %0d reads planned over %0d lines", target, reads, lines.size()));
    bring_up(1'b0, word, "");
    arm(word, "the L1 entry");
    par.read_fails(word, 1'b0, 1, reads, 1'b1);
    send_all(segs);
    env.wait_idle();
    env.check_counters();
    injected("the fill of the line");
    check_parity("L1 data error under traffic");
  endtask

  // An L2 tag or data word of a match-record line that several accepts read
  task run_l2(par_kind_e kind);
    txd_seg segs[$];
    bit none[256];
    txd_ref_model model;
    int unsigned lines[longint];
    int unsigned line_reads[longint];
    longint target = -1;
    longint entry_pick = -1;
    int unsigned reads = 0;
    par_word_t word;
    no_bytes(none);

    // Plant more rule strings, so that the match records are read often
    max_plants = 6;
    new_flows(segs, 48, 3, 1'b1, -1, none);
    model = scratch();
    plan(model, segs);
    l2_lines(model, lines);
    foreach (model.match_reads[entry]) begin
      longint line = entry >> LINE_OFFSET_W;
      line_reads[line] = (line_reads.exists(line) ? line_reads[line] : 0) + model.match_reads[entry];
    end
    foreach (model.match_reads[entry]) begin
      longint line = entry >> LINE_OFFSET_W;
      if (line_reads[line] > reads && l2_alone(lines, line)) begin
        target = line;
        reads = line_reads[line];
        entry_pick = entry;
      end
    end
    if (target < 0 || reads < 8) begin
      tb_error($sformatf("no match-record line alone in its L2 set is read 8 times (best %0d)", reads));
      return;
    end
    word = kind == PAR_L2_TAG ? par_l2_tag_word(line_addr_t'(target), 0) :
        par_l2_data_word(addr_t'(entry_pick), 0);
    tb_note($sformatf("L2 target line 0x%0h, %0d match reads planned over %0d lines", target, reads,
                      lines.size()));
    bring_up(1'b0, word, "");
    arm(word, kind == PAR_L2_TAG ? "the L2 tag" : "the L2 data entry");
    par.read_fails(word, 1'b0, 1, reads);
    send_all(segs);
    env.wait_idle();
    env.check_counters();
    injected("the install of the line");
    check_parity(kind == PAR_L2_TAG ? "L2 tag error under traffic" : "L2 data error under traffic");
  endtask

  // The hot-row word that the traffic reads most; the reloaded row serves every hit of a second pass
  task run_hot();
    txd_seg segs[$];
    txd_seg second[$];
    bit none[256];
    txd_ref_model model;
    longint best = -1;
    int unsigned reads = 0;
    par_word_t word;
    logic [31:0] earlier[PAR_KINDS][2];
    logic [31:0] hits_before;
    logic [31:0] hits_after;
    int unsigned model_hits;
    no_bytes(none);
    new_flows(segs, 40, 3, 1'b1, -1, none);
    new_flows(second, 24, 2, 1'b1, -1, none);
    model = scratch();
    plan(model, segs);
    foreach (model.hot_reads[key]) begin
      if (model.hot_reads[key] > reads) begin
        best = key;
        reads = model.hot_reads[key];
      end
    end
    if (best < 0) begin
      tb_error("the planned traffic reads no hot row");
      return;
    end
    word = par_hot_word(best[11], group_t'(best[10:7]), best[6], class_t'(best[5:0]),
                        hot_key(model, best[11], group_t'(best[10:7]), best[6]));
    tb_note($sformatf("hot-row target: slot %0d group %0d row %0d class %0d, %0d reads planned", best[11],
                      best[10:7], best[6], best[5:0], reads));
    bring_up(1'b1, word, "the hot-row word");
    par.read_fails(word, 1'b0, 1, 2 * reads + 16, 1'b1);
    send_all(segs);
    env.wait_idle();
    env.check_counters();
    check_parity("hot-row error under traffic");
    expect_reload_idle("after the traffic");

    // Reloaded row: every hit of the second pass is served, with no error
    read_pcnt(earlier);
    env.read_counter(CNT_HOT_HITS, hits_before);
    model_hits = env.ref_model.hot_hits;
    send_all(second);
    env.wait_idle("second pass");
    env.clocks(100);
    env.read_counter(CNT_HOT_HITS, hits_after);
    if (hits_after - hits_before != 32'(env.ref_model.hot_hits - model_hits)) begin
      tb_error($sformatf("second pass: %0d hot-row hits, expected %0d with the row reloaded",
                         hits_after - hits_before, env.ref_model.hot_hits - model_hits));
    end
    expect_pcnt_unchanged(earlier, "second pass over the reloaded row");
    env.check_counters();
    clear_capture("hot-row test");
  endtask

  // The class entry of a byte that every segment holds, in lane 0
  task run_class();
    txd_seg segs[$];
    txd_seg second[$];
    bit none[256];
    txd_ref_model model;
    group_t group;
    logic [7:0] value;
    int unsigned reads;
    par_word_t word;
    logic [31:0] earlier[PAR_KINDS][2];
    no_bytes(none);
    model = scratch();
    group = scanned_group(model);
    value = rare_byte(model, group);
    new_flows(segs, 40, 3, 1'b1, value, none);
    new_flows(second, 24, 2, 1'b1, value, none);
    plan(model, segs);
    reads = model.class_reads[model.class_read_key(1'b0, group, value)];
    word = par_class_word(0, 1'b0, group, value);
    tb_note($sformatf("class target: lane 0 group %0d byte 0x%02h, %0d reads planned in all lanes", group, value,
                      reads));
    bring_up(1'b1, word, "the class entry");
    par.read_fails(word, 1'b0, 1, reads);
    send_all(segs);
    env.wait_idle();
    env.check_counters();
    check_parity("class error under traffic");
    expect_reload_idle("after the traffic");

    // The reload wrote a clean entry
    read_pcnt(earlier);
    send_all(second);
    env.wait_idle("second pass");
    env.check_counters();
    expect_pcnt_unchanged(earlier, "second pass over the reloaded entry");
    clear_capture("class test");
  endtask

  // The reload's write of the entry takes a second injection, so its next read is a table error.
  // Segments go one at a time and end with the byte, so the first thread of the group in lane 0 is the
  // one that fails, on its last step, where no accept is lost.
  task run_class_again();
    txd_ref_model model;
    txd_ref_model check_model;
    group_t group;
    logic [7:0] value;
    bit avoid[256];
    par_word_t word;
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    longint unsigned err_before;
    bit failed = 1'b0;
    model = scratch();
    check_model = scratch();
    group = scanned_group(model);
    value = rare_byte(model, group);
    class_bytes(model, group, value, avoid);
    word = par_class_word(0, 1'b0, group, value);
    bring_up(1'b1, word, "the class entry");
    arm(word, "the class entry again, for its reload");
    for (int k = 0; k < 160 && !failed; k++) begin
      txd_seg seg;
      int unsigned flow = next_flow++;
      ref_event_t events[$];
      ref_verdict_t verdict;
      bit last_accept;
      flow_svc[flow] = $urandom_range(1);
      do begin
        seg = random_seg(flow, 1'b1, 1'b1, $urandom_range(48, 16), -1, avoid);
        seg.payload.push_back(byte'(value));
        check_model.segment(flow_id_t'(flow), svc_t'(seg.svc), 1'b1, 1'b1, seg.payload, 1'b0, 1'b0, events,
                            verdict);
        last_accept = 1'b0;
        foreach (events[i]) if (events[i].seg_offset == offset_t'(seg.length())) last_accept = 1'b1;
      end while (last_accept);
      seg.err_any = 1'b1;
      err_before = env.sb.err_any_seen;
      env.send(seg);
      env.wait_idle($sformatf("segment %0d", k));
      env.reg_read(pcnt_addr(PAR_CLASS, 0), corrected);
      env.reg_read(pcnt_addr(PAR_CLASS, 1), uncorrected);
      failed = env.sb.err_any_seen != err_before;
      if (corrected != 32'(failed) || uncorrected != 32'(failed)) begin
        tb_error($sformatf("segment %0d with err %0d: PCNT[2] reads %0d corrected and %0d uncorrected", k, failed,
                           corrected, uncorrected));
      end
      if (failed) begin
        tb_note($sformatf("segment %0d of flow %0d ended with a table error after the reload", k, flow));
        env.ref_model.counters[CNT_STEPS]--;
        env.ref_model.counters[CNT_TABLE_ERR]++;
      end
    end
    if (!failed) begin
      tb_error("no segment stepped the class entry in lane 0 in 160 segments");
      return;
    end
    par.read_fails(word, 1'b0, 1, 1);
    par.read_fails(word, 1'b1, 1, 1);
    injected("the reload of the entry");
    env.check_counters();
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_TABLE_ERR, 32'h1 << INT_TABLE_ERR, "INT_STATUS.table_err");
    check_parity("class entry failing again after its reload");
  endtask

  // An error in a slot 0 class field survives the COMMIT of slot 1, which writes the other fields of the row
  task run_class_commit();
    txd_seg opening[$];
    txd_seg closing[$];
    bit avoid[256];
    bit none[256];
    txd_ref_model model;
    group_t group;
    logic [7:0] value;
    par_word_t word;
    model = scratch();
    group = scanned_group(model);
    value = rare_byte(model, group);
    no_bytes(avoid);
    no_bytes(none);
    avoid[value] = 1'b1;
    new_flows(opening, 32, 1, 1'b0, -1, avoid);
    close_flows(closing, 2, value, none);
    plan(model, opening);
    plan(model, closing);
    word = par_class_word(0, 1'b0, group, value);
    bring_up(1'b1, word, "the slot 0 class entry");

    // Flows bound to slot 0, none of which steps the byte yet
    send_all(opening);
    env.wait_idle("flows opened on slot 0");
    check_parity("before the COMMIT of slot 1");
    program_slot(1'b1);
    commit(1'b1, 1'b1);
    check_inject("PAR_INJECT after the COMMIT of slot 1");
    check_parity("after the COMMIT of slot 1");

    // The open flows step the byte on slot 0
    par.read_fails(word, 1'b0, 1, model.class_reads[model.class_read_key(1'b0, group, value)]);
    send_all(closing);
    env.wait_idle("slot 0 flows closed");
    env.check_counters();
    check_parity("slot 0 class error after the COMMIT of slot 1");
    wait_slot_state(1'b0, SLOT_FREE, 4 * L2_SETS + 3 + 4000, "slot 0 after its flows ended");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RETIRE, 32'h1 << INT_RETIRE, "INT_STATUS.retire");
    expect_reload_idle("after slot 0 retired");
  endtask

  // A class reload queued behind the COMMIT of slot 1, and an injection armed while that COMMIT runs
  task run_flight();
    txd_seg opening[$];
    txd_seg closing[$];
    txd_seg third[$];
    bit avoid[256];
    bit none[256];
    txd_ref_model model;
    txd_ref_model later;
    group_t group;
    logic [7:0] value;
    par_word_t class_word;
    par_word_t hot_word;
    longint best = -1;
    int unsigned reads = 0;
    logic [31:0] status;
    logic [31:0] steps_before;
    logic [31:0] steps_now;
    model = scratch();
    later = scratch();
    group = scanned_group(model);
    value = rare_byte(model, group);
    no_bytes(avoid);
    no_bytes(none);
    avoid[value] = 1'b1;
    new_flows(opening, 32, 1, 1'b0, -1, avoid);
    close_flows(closing, 2, value, none);
    new_flows(third, 24, 2, 1'b1, -1, none);

    // The byte early in every closing segment, so that the error is found soon after the scan starts
    foreach (closing[n]) closing[n].payload[$urandom_range(8)] = byte'(value);
    plan(model, opening);
    plan(model, closing);

    // Slot 1 gets a copy of slot 0, so its hot words are those of slot 0 with the slot 1 keys
    plan(later, third);
    foreach (later.hot_reads[key]) begin
      if (later.hot_reads[key] > reads) begin
        best = key;
        reads = later.hot_reads[key];
      end
    end
    if (best < 0) begin
      tb_error("the planned slot 1 traffic reads no hot row");
      return;
    end
    hot_word = par_hot_word(1'b1, group_t'(best[10:7]), best[6], class_t'(best[5:0]),
                            hot_key(later, 1'b1, group_t'(best[10:7]), best[6]));
    class_word = par_class_word(0, 1'b0, group, value);
    bring_up(1'b1, class_word, "the slot 0 class entry");
    send_all(opening);
    env.wait_idle("flows opened on slot 0");
    program_slot(1'b1);

    // The open flows step the byte while slot 1 loads
    par.read_fails(class_word, 1'b0, 1, model.class_reads[model.class_read_key(1'b0, group, value)]);
    env.read_counter(CNT_STEPS, steps_before);
    send_all(closing);

    // Commit once the closing segments scan, so that the reload is asked for while the COMMIT runs
    steps_now = steps_before;
    for (int poll = 0; poll < 2000 && steps_now == steps_before; poll++) begin
      env.clocks(10);
      env.read_counter(CNT_STEPS, steps_now);
    end
    if (!env.ref_model.commit(1'b1)) tb_error("reference model refused COMMIT of slot 1");
    env.reg_write(REG_COMMIT, 32'h1);
    arm(hot_word, "a slot 1 hot-row word while its COMMIT runs");
    for (int poll = 0; poll < 4000; poll++) begin
      env.reg_read(REG_STATUS, status);
      if (status[ST_COMMIT_BUSY] && status[ST_RELOAD_BUSY]) reload_with_commit++;
      if (!status[ST_COMMIT_BUSY] && status[ST_ACTIVE_SLOT]) break;
      env.clocks(10);
    end
    if (status[ST_COMMIT_BUSY] || !status[ST_ACTIVE_SLOT]) begin
      tb_error($sformatf("COMMIT of slot 1 not done, STATUS 0x%08h", status));
      return;
    end
    tb_note($sformatf("COMMIT of slot 1 done; a reload was queued beside it in %0d polls", reload_with_commit));
    if (reload_with_commit == 0) tb_error("no reload was queued or running while the COMMIT of slot 1 ran");
    injected("the COMMIT of slot 1");
    env.wait_idle("slot 0 flows closed");
    env.check_counters();
    check_parity("class reload behind a COMMIT");
    expect_reload_idle("after the slot 0 flows");
    clear_capture("after the class error");

    // New flows bind to slot 1 and read the hot word
    par.read_fails(hot_word, 1'b0, 1, 2 * reads + 16, 1'b1);
    send_all(third);
    env.wait_idle("slot 1 flows");
    env.check_counters();
    check_parity("hot-row error injected while the COMMIT ran");
    wait_slot_state(1'b0, SLOT_FREE, 4 * L2_SETS + 3 + 4000, "slot 0 after its flows ended");
  endtask

  // A hot-row reload at the end of a retiring slot's last segments, and an L2 tag injection that the
  // sweep of that slot takes
  task run_retire();
    txd_seg opening[$];
    txd_seg closing[$];
    txd_seg third[$];
    bit avoid[256];
    bit none[256];
    txd_ref_model model;
    group_t group;
    logic [7:0] value;
    par_word_t hot_word;
    par_word_t tag_word;
    int unsigned lines[longint];
    longint map_line;
    int unsigned reads;
    logic [31:0] hits_before;
    logic [31:0] hits_after;
    int unsigned model_hits;
    model = scratch();
    group = scanned_group(model);
    value = rare_byte(model, group);
    class_bytes(model, group, value, avoid);
    no_bytes(none);
    new_flows(opening, 32, 1, 1'b0, -1, avoid);
    close_flows(closing, 1, value, none);
    new_flows(third, 24, 2, 1'b1, -1, none);
    plan(model, opening);
    if (model.hot_reads.exists(model.hot_read_key(1'b0, group, 1'b0, model.class_map[0][group][value]))) begin
      tb_error("the opening segments read the target hot word");
    end
    plan(model, closing);
    plan(model, third);
    reads = model.hot_reads[model.hot_read_key(1'b0, group, 1'b0, model.class_map[0][group][value])];
    if (reads == 0) begin
      tb_error($sformatf("the closing segments never step byte 0x%02h from the start state", value));
      return;
    end
    hot_word = par_hot_word(1'b0, group, 1'b0, model.class_map[0][group][value], hot_key(model, 1'b0, group, 1'b0));

    // A class-map line of the group, alone in its L2 set, is in way 0 from the first COMMIT
    l2_lines(model, lines);
    map_line = -1;
    for (int i = 0; i < 4; i++) begin
      longint line = longint'(model.desc[0][group].class_map >> LINE_OFFSET_W) + i;
      if (map_line < 0 && l2_alone(lines, line)) map_line = line;
    end
    if (map_line < 0) begin
      tb_error("no class-map line of the group is alone in its L2 set");
      return;
    end
    tag_word = par_l2_tag_word(line_addr_t'(map_line), 0);

    bring_up(1'b1, hot_word, "the slot 0 start-row word");
    send_all(opening);
    env.wait_idle("flows opened on slot 0");
    check_parity("before the COMMIT of slot 1");
    program_slot(1'b1);
    commit(1'b1, 1'b1);
    arm(tag_word, "the L2 tag of a slot 0 class-map line");

    // The last segments of slot 0 read the bad word, and its row is reloaded while the slot drains
    par.read_fails(hot_word, 1'b0, 1, 2 * reads + 16, 1'b1);
    send_all(closing);
    env.wait_idle("slot 0 flows closed");
    env.check_counters();
    wait_slot_state(1'b0, SLOT_FREE, 4 * L2_SETS + 3 + 4000, "slot 0 after its flows ended");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RETIRE, 32'h1 << INT_RETIRE, "INT_STATUS.retire");
    expect_reload_idle("after slot 0 retired");
    injected("the sweep of slot 0");
    check_parity("hot-row error in the last segments of a retiring slot");
    clear_capture("after retirement");

    // The next COMMIT of slot 0 looks the swept way up and finds its error
    par.read_fails(tag_word, 1'b0, 1, 64);
    program_slot(1'b0);
    commit(1'b0, 1'b1);
    check_parity("L2 tag error left by the sweep");
    env.read_counter(CNT_HOT_HITS, hits_before);
    model_hits = env.ref_model.hot_hits;
    send_all(third);
    env.wait_idle("new flows on slot 0");
    env.clocks(100);
    env.read_counter(CNT_HOT_HITS, hits_after);
    if (hits_after - hits_before != 32'(env.ref_model.hot_hits - model_hits)) begin
      tb_error($sformatf("slot 0 loaded again: %0d hot-row hits, expected %0d", hits_after - hits_before,
                         env.ref_model.hot_hits - model_hits));
    end
    env.check_counters();
    check_parity("after slot 0 was loaded again");
  endtask

  // Register behaviour: reset values, refused writes, a unit that the build lacks, capture and clearing
  task run_regs();
    txd_seg phase_a[$];
    txd_seg phase_b[$];
    txd_seg phase_c1[$];
    txd_seg phase_c2[$];
    bit avoid[256];
    bit none[256];
    txd_ref_model model;
    group_t group;
    logic [7:0] value;
    logic [31:0] data;
    par_word_t class_word;
    par_word_t class_word1;
    par_word_t l1_word;
    par_word_t absent_word;
    longint target = -1;
    int unsigned reads = 0;
    int unsigned lines[longint];
    int unsigned reads_a[longint];
    int unsigned reads_c1[longint];
    model = scratch();
    group = scanned_group(model);
    value = rare_byte(model, group);
    no_bytes(avoid);
    no_bytes(none);
    avoid[value] = 1'b1;
    new_flows(phase_a, 32, 2, 1'b1, -1, avoid);
    new_flows(phase_b, 16, 1, 1'b1, value, none);
    new_flows(phase_c1, 32, 2, 1'b1, -1, avoid);
    new_flows(phase_c2, 16, 1, 1'b1, value, none);
    plan(model, phase_a);
    reads_a = model.l1_reads;
    plan(model, phase_b);
    reads_c1 = model.l1_reads;
    plan(model, phase_c1);
    foreach (model.l1_reads[entry]) begin
      if (reads_c1.exists(entry)) reads_c1[entry] = model.l1_reads[entry] - reads_c1[entry];
      else reads_c1[entry] = model.l1_reads[entry];
    end
    plan(model, phase_c2);

    // An L1 entry that phase A fills and phase C1 reads often, alone in its bank and set
    foreach (model.l1_reads[entry]) add_line(lines, entry >> LINE_OFFSET_W);
    foreach (reads_c1[entry]) begin
      line_addr_t line = line_addr_t'(entry >> LINE_OFFSET_W);
      bit alone = 1'b1;
      foreach (lines[other]) begin
        if (other != longint'(line) && line_hash(line_addr_t'(other)) == line_hash(line) &&
            other[2:0] == longint'(line[2:0])) alone = 1'b0;
      end
      if (alone && reads_a.exists(entry) && reads_c1[entry] > reads) begin
        target = entry;
        reads = reads_c1[entry];
      end
    end
    if (target < 0 || reads < 20) begin
      tb_error($sformatf("no L1 entry alone in its bank and set is read 20 times (best %0d)", reads));
      return;
    end
    l1_word = par_l1_word(addr_t'(target), 0);
    absent_word = l1_word;
    absent_word.unit = 3'd7;
    class_word = par_class_word(0, 1'b0, group, value);
    class_word1 = par_class_word(0, 1'b1, group, value);

    // Reset values and refused accesses
    env.reset();
    env.check_ready();
    check_parity("after reset");
    check_inject("PAR_INJECT after reset");
    env.reg_read(pcnt_addr(PAR_KINDS, 0), data, 2'b10);
    env.reg_write(pcnt_addr(PAR_CLASS, 0), 32'h1, 2'b10);
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h1 << INT_REG_ERR, "reg_err after PCNT accesses");
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_REG_ERR);

    // Every field of the word reads back, a second arm and a kind above 4 are refused
    arm(par_word(PAR_L2_DATA, 5, 21, 16'hA5C3), "a word with every field set");
    par_write(REG_PAR_INJECT, (32'h1 << PAR_INJECT_ARMED) | 32'(class_word));
    check_inject("PAR_INJECT after a second arm");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h1 << INT_REG_ERR, "reg_err after a second arm");
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_REG_ERR);
    par_write(REG_PAR_INJECT, 32'(class_word));
    check_inject("PAR_INJECT after cancelling");
    par_write(REG_PAR_INJECT, (32'h1 << PAR_INJECT_ARMED) | (32'h5 << PAR_KIND_LSB));
    check_inject("PAR_INJECT after arming kind 5");
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_REG_ERR);

    // The class word of slot 0 is injected by its COMMIT, then a unit the build lacks stays armed
    arm(class_word, "the slot 0 class entry");
    env.program_and_commit();
    env.reg_write(REG_INT_ENABLE, env.lookaside ? 32'hFFF : 32'h3FF);
    injected("the COMMIT of slot 0");
    arm(absent_word, "the L1 entry in a cluster that the build lacks");
    send_all(phase_a);
    env.wait_idle("phase A");
    env.check_counters();
    check_inject("PAR_INJECT after the L1 entry was filled in cluster 0");
    check_parity("after phase A");
    par_write(REG_PAR_INJECT, 32'h0);
    check_inject("PAR_INJECT after cancelling");

    // The class error is captured, and the interrupt follows its enable
    par.read_fails(class_word, 1'b0, 1, 64);
    send_all(phase_b);
    env.wait_idle("phase B");
    env.check_counters();
    check_parity("class error with the parity interrupt masked");
    env.reg_write(REG_INT_ENABLE, (env.lookaside ? 32'hFFF : 32'h3FF) | (32'h1 << INT_PARITY));
    check_parity("class error with the parity interrupt enabled");
    clear_capture("after the class error");
    check_parity("after clearing");

    // Slot 1 with an injected class entry, and an L1 entry filled after slot 0 retired
    arm(class_word1, "the slot 1 class entry");
    program_slot(1'b1);
    commit(1'b1, 1'b1);
    injected("the COMMIT of slot 1");
    arm(l1_word, "the L1 entry for slot 1");

    // The L1 error comes first and is kept when the class error follows
    par.read_fails(l1_word, 1'b0, 1, 2 * reads + 16, 1'b1);
    send_all(phase_c1);
    env.wait_idle("phase C1");
    injected("the fill of the L1 line for slot 1");
    check_parity("L1 error after clearing");
    par.read_fails(class_word1, 1'b0, 1, 64);
    send_all(phase_c2);
    env.wait_idle("phase C2");
    env.check_counters();
    check_parity("class error behind a captured L1 error");
    clear_capture("end");
  endtask

endclass
