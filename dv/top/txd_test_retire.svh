// Slot retirement test

class txd_test_retire;

  txd_env env;
  string name;
  txd_traffic_cfg cfg;
  txd_traffic_gen gen;

  // Slot 1 takes a copy of the case's image at this distance above it
  longint image_offset = 64'h4000_0000;

  // Groups of the case and their state counts
  int unsigned groups[$];
  int unsigned states[int unsigned];
  group_desc_t case_desc[int unsigned];

  // Whether the tables behind each slot are the relabeled ones
  bit relabeled[2];

  int unsigned segments = 48;
  int unsigned next_flow = 100;
  int unsigned svc_list[$];
  int unsigned retirements;

  function new(txd_env env, string name);
    this.env = env;
    this.name = name;
    cfg = new();
  endfunction

  static task run_test(txd_env env, string name);
    txd_test_retire test = new(env, name);
    int value;
    if ($value$plusargs("SEGMENTS=%d", value)) test.segments = value;
    test.run();
  endtask

  // The sweep walks the L2 sets on every other cycle, so a slot retires at least this long after its COMMIT.
  // The margin covers the interrupt and register paths at both ends.
  function int unsigned shortest_retirement();
    return 2 * L2_SETS - 16;
  endfunction

  function int unsigned sweep_bound();
    return 4 * L2_SETS + 3;
  endfunction

  task run();
    bring_up();

    // Fill the caches from slot 0, then move to a copy in slot 1
    scan(0, "slot 0 on the case's tables");
    copy_image();
    program_slot(1'b1);
    commit_and_retire(1'b1);
    scan(1, "slot 1 on the copy");

    // Load slot 0 again with other tables at the same addresses
    relabel(1'b0);
    program_slot(1'b0);
    commit_and_retire(1'b0);
    scan(0, "slot 0 on the relabeled tables");

    // Retire slot 0 a second time, then run on past several sweeps
    relabel(1'b1);
    program_slot(1'b1);
    commit_and_retire(1'b1);
    scan(1, "slot 1 on the relabeled copy");
    run_on(3 * sweep_bound());
    final_checks();
  endtask

  task bring_up();
    env.reset();
    env.check_ready();
    env.program_and_commit();
    gen = new(env, cfg);
    if (!gen.load(env.cs.dir)) env.finish();
    foreach (gen.plants[svc]) svc_list.push_back(svc);
    read_groups();
    foreach (groups[i]) case_desc[groups[i]] = env.ref_model.desc[0][groups[i]];
  endtask

  // Read the slot 0 groups of the case from groups.txt
  function void read_groups();
    int fd = $fopen({env.cs.dir, "/groups.txt"}, "r");
    string text;
    if (fd == 0) begin
      tb_error({"cannot open ", env.cs.dir, "/groups.txt"});
      return;
    end
    while ($fgets(text, fd)) begin
      int slot;
      int group;
      int count;
      int classes;
      int rules;
      if ($sscanf(text, "%d %d %d %d %d", slot, group, count, classes, rules) != 5 || slot != 0) continue;
      groups.push_back(group);
      states[group] = count;
    end
    $fclose(fd);
    if (groups.size() == 0) tb_error("groups.txt lists no group of slot 0");
  endfunction

  // New flows of one segment each, with a few of the case's match strings
  task scan(bit slot, string what);
    for (int i = 0; i < segments; i++) begin
      int unsigned svc = svc_list[$urandom_range(svc_list.size() - 1)];
      txd_seg seg = new(next_flow++, svc, 1'b1, 1'b1);
      seg.fill_random($urandom_range(700, 64));
      repeat ($urandom_range(3, 1)) begin
        byte text[$] = gen.plants[svc][$urandom_range(gen.plants[svc].size() - 1)];
        if (text.size() < seg.length()) gen.place(seg, $urandom_range(seg.length() - text.size()), text);
      end
      env.send(seg);
    end
    env.wait_idle(what);
    if (env.ref_model.active_slot != slot) tb_error($sformatf("%s: the model scanned on slot %0d", what, slot));
  endtask

  // Copy every line of the case's image below the context array
  function void copy_image();
    line_addr_t lines[$];
    line_addr_t shift = line_addr_t'(image_offset >> LINE_OFFSET_W);
    foreach (env.mem.lines[line]) begin
      if (longint'(line) << LINE_OFFSET_W < longint'(env.sb.ctx_base)) lines.push_back(line);
    end
    foreach (lines[i]) begin
      if (longint'(lines[i]) >= shift) begin
        tb_error($sformatf("case image line 0x%0h lies above the copy offset", lines[i]));
        return;
      end
      env.mem.write_line(lines[i] + shift, env.mem.read_line(lines[i]));
    end
    tb_note($sformatf("copied %0d lines of the case's tables to 0x%0h", lines.size(), image_offset));
  endfunction

  function void write_word32(addr_t addr, word_t value);
    line_t data = '0;
    logic [LINE_BYTES-1:0] strb = '0;
    int unsigned offset = int'(addr[LINE_OFFSET_W-1:0]);
    data[8*offset+:32] = value;
    strb[offset+:4] = 4'hF;
    env.mem.write_line(addr[ADDR_W-1:LINE_OFFSET_W], data, strb);
  endfunction

  // Pairs of states swap numbers, and the start state keeps its own
  function state_t swapped(int unsigned group, state_t state);
    if (state == 0) return state;
    if (state[0]) return state + 1 < states[group] ? state + 1 : state;
    return state - 1;
  endfunction

  // Renumber the states of every group in DRAM, which moves each row and match record to
  // another line while the rules and their matches stay the same
  function void relabel(bit copy);
    addr_t offset = copy ? addr_t'(image_offset) : '0;
    foreach (groups[i]) begin
      int unsigned group = groups[i];
      group_desc_t d = case_desc[group];
      addr_t table_base = d.table_base + offset;
      addr_t match_base = d.match_base + offset;
      int unsigned row_entries = 1 << d.row_shift;
      word_t rows[$];
      word_t records[$];

      // Read the old rows and records
      for (int s = 0; s < states[group]; s++) begin
        for (int c = 0; c < row_entries; c++) rows.push_back(env.mem.read_word32(table_base + addr_t'(4 * (s * row_entries + c))));
        records.push_back(env.mem.read_word32(match_base + addr_t'(4 * s)));
      end

      // Write each at its new number
      for (int s = 0; s < states[group]; s++) begin
        state_t to = swapped(group, state_t'(s));
        for (int c = 0; c < row_entries; c++) begin
          trans_t entry = trans_t'(rows[s * row_entries + c]);
          entry.next_state = swapped(group, entry.next_state);
          write_word32(table_base + addr_t'(4 * (int'(to) * row_entries + c)), word_t'(entry));
        end
        write_word32(match_base + addr_t'(4 * int'(to)), records[s]);
      end
    end
    relabeled[copy] = 1'b1;
    tb_note($sformatf("states of %0d groups renumbered in the %s", groups.size(), copy ? "copy" : "case's tables"));
  endfunction

  // Write the case's descriptors and profiles into a slot, at the copy's addresses for slot 1
  task program_slot(bit slot);
    int unsigned group_shift = slot ? GROUP_SLOT_STRIDE : 0;
    int unsigned profile_shift = slot ? PROFILE_SLOT_STRIDE : 0;
    foreach (env.cs.reg_writes[i]) begin
      int unsigned addr = env.cs.reg_writes[i].addr;
      logic [31:0] data = env.cs.reg_writes[i].data;
      if (addr >= REG_GROUP_BASE && addr < REG_GROUP_BASE + GROUP_SLOT_STRIDE) begin
        int unsigned field = (addr - REG_GROUP_BASE) % GROUP_STRIDE;
        int unsigned group = (addr - REG_GROUP_BASE) / GROUP_STRIDE;
        if (slot && field inside {GD_TBL_BASE_LO, GD_CLASS_MAP_LO, GD_MATCH_BASE_LO}) data += 32'(image_offset);
        if (field == GD_HOT_STATE && data[31] && relabeled[slot]) begin
          data = 32'h8000_0000 | 32'(swapped(group, state_t'(data[23:0])));
        end
        env.reg_write(16'(addr + group_shift), data);
      end else if (addr >= REG_PROFILE_BASE && addr < REG_PROFILE_BASE + PROFILE_SLOT_STRIDE) begin
        env.reg_write(16'(addr + profile_shift), data);
      end
    end
    tb_note($sformatf("slot %0d programmed", slot));
  endtask

  // Commit a slot and time the retirement of the other from the ports. The retiring slot must
  // read RETIRING until retire is raised, and retire must come after a whole sweep of the L2.
  task commit_and_retire(bit slot);
    bit old = !slot;
    int unsigned old_field = old ? ST_SLOT1_STATE : ST_SLOT0_STATE;
    logic [31:0] status;
    longint unsigned start;
    longint unsigned done_cycle = 0;
    longint unsigned retire_cycle = 0;
    int unsigned polls = 0;

    // Take commit_done alone on o_irq
    env.reg_write(REG_INT_STATUS, 32'h7 << INT_COMMIT_DONE);
    env.reg_write(REG_INT_ENABLE, 32'h1 << INT_COMMIT_DONE);
    env.expect_reg(REG_INT_STATUS, 32'h7 << INT_COMMIT_DONE, 32'h0, "INT_STATUS before the COMMIT");
    if (env.sys.irq !== 1'b0) tb_error("o_irq high before the COMMIT");
    if (!env.ref_model.commit(slot)) tb_error($sformatf("reference model refused COMMIT of slot %0d", slot));
    if (env.ref_model.slot_state[old] != SLOT_FREE) tb_error($sformatf("slot %0d is still bound in the model", old));

    // Time commit_done
    env.reg_write(REG_COMMIT, 32'(slot));
    start = tb_cycle;
    while (env.sys.irq !== 1'b1) begin
      if (tb_cycle - start > 400000) begin
        tb_error($sformatf("COMMIT of slot %0d raised no commit_done in 400,000 cycles", slot));
        env.finish();
      end
      @(posedge env.sys.clk);
    end
    done_cycle = tb_cycle;
    env.expect_reg(REG_INT_STATUS, 32'h3 << INT_COMMIT_DONE, 32'h1 << INT_COMMIT_DONE, "INT_STATUS after the COMMIT");

    // Then take retire alone
    env.reg_write(REG_INT_ENABLE, 32'h1 << INT_RETIRE);
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_COMMIT_DONE);

    // Poll the retiring slot until retire is raised
    while (env.sys.irq !== 1'b1) begin
      env.reg_read(REG_STATUS, status);
      polls++;
      if (status[old_field+:2] == 2'(SLOT_FREE)) begin
        env.clocks(4);
        if (env.sys.irq !== 1'b1) tb_error($sformatf("slot %0d reads FREE with retire not raised", old));
        break;
      end
      if (status[old_field+:2] != 2'(SLOT_RETIRING)) begin
        tb_error($sformatf("slot %0d reads state %0d while it retires, STATUS 0x%08h", old, status[old_field+:2],
                           status));
      end
      if (tb_cycle - done_cycle > 50000) begin
        tb_error($sformatf("slot %0d did not retire in 50,000 cycles after the COMMIT", old));
        env.finish();
      end
      repeat (16) begin
        if (env.sys.irq === 1'b1) break;
        @(posedge env.sys.clk);
      end
    end
    retire_cycle = tb_cycle;
    retirements++;
    tb_note($sformatf("slot %0d retired %0d cycles after commit_done of slot %0d (at least %0d, sweep bound %0d), %0d polls read RETIRING",
                      old, retire_cycle - done_cycle, slot, shortest_retirement(), sweep_bound(), polls));
    if (retire_cycle - done_cycle < shortest_retirement()) begin
      tb_error($sformatf("slot %0d retired %0d cycles after the COMMIT, before a sweep of %0d L2 sets can end",
                         old, retire_cycle - done_cycle, L2_SETS));
    end

    // Slot states and the interrupt at rest
    env.expect_reg(REG_STATUS, (32'h3 << ST_SLOT0_STATE) | (32'h3 << ST_SLOT1_STATE) | (32'h1 << ST_ACTIVE_SLOT),
                   (32'(env.ref_model.slot_state[0]) << ST_SLOT0_STATE) |
                   (32'(env.ref_model.slot_state[1]) << ST_SLOT1_STATE) | (32'(slot) << ST_ACTIVE_SLOT),
                   "STATUS after the retirement");
    env.expect_reg(REG_EPOCH, 32'hFFFF, 32'(env.ref_model.epoch), "EPOCH");
    env.expect_reg(REG_INT_STATUS, 32'h1 << INT_RETIRE, 32'h1 << INT_RETIRE, "INT_STATUS.retire");
    env.reg_write(REG_INT_STATUS, 32'h1 << INT_RETIRE);
    env.clocks(2);
    if (env.sys.irq !== 1'b0) tb_error("o_irq high after retire was cleared");
    env.reg_write(REG_INT_ENABLE, env.lookaside ? 32'hFFF : 32'h3FF);
  endtask

  // Keep the block running, checking the slot states now and then
  task run_on(int unsigned cycles);
    longint unsigned start = tb_cycle;
    tb_note($sformatf("running on for %0d cycles", cycles));
    while (tb_cycle - start < cycles) begin
      env.clocks(500);
      env.expect_reg(REG_STATUS, (32'h3 << ST_SLOT0_STATE) | (32'h3 << ST_SLOT1_STATE),
                     (32'(env.ref_model.slot_state[0]) << ST_SLOT0_STATE) |
                     (32'(env.ref_model.slot_state[1]) << ST_SLOT1_STATE), "STATUS while running on");
    end
  endtask

  task final_checks();
    env.wait_idle("the end");
    env.check_counters();
    env.expect_reg(REG_SLOT0_FLOWS, '1, 32'(env.ref_model.flows_bound(1'b0)), "SLOT0_FLOWS");
    env.expect_reg(REG_SLOT1_FLOWS, '1, 32'(env.ref_model.flows_bound(1'b1)), "SLOT1_FLOWS");
    env.expect_reg(REG_INT_STATUS, 32'h7 << INT_COMMIT_DONE, 32'h0, "INT_STATUS at the end");
    if (retirements != 3) tb_error($sformatf("%0d retirements, expected 3", retirements));
    tb_note($sformatf("retire: %0d retirements, %0d events checked", retirements, env.ref_model.counters[CNT_EVENTS]));
  endtask

endclass
