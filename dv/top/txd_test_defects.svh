// Release defect tests

class txd_test_defects;

  typedef struct {
    int unsigned states;
    int unsigned classes;
    int unsigned state_bits;
    int unsigned row_shift;
    int unsigned accept_pct;
    int unsigned list_pct;
    int unsigned list_min;
    int unsigned list_max;
    int unsigned beyond_per_10k;
  } table_spec_t;

  txd_env env;
  string name;
  addr_t next_free = 40'h1000_0000;
  logic [31:0] int_enable;
  int unsigned accepting_states;
  int unsigned list_states;

  // Knobs
  int unsigned segments = 400;
  int unsigned flows = 40;
  int unsigned len_min = 1;
  int unsigned len_max = 600;

  function new(txd_env env, string name);
    this.env = env;
    this.name = name;
    void'($value$plusargs("SEGMENTS=%d", segments));
    void'($value$plusargs("FLOWS=%d", flows));
    void'($value$plusargs("LEN_MIN=%d", len_min));
    void'($value$plusargs("LEN_MAX=%d", len_max));
  endfunction

  static task run_test(txd_env env, string name);
    txd_test_defects test = new(env, name);
    case (name)
      "wake_credit": test.run_wake_credit(4, 3, 1'b0);
      "wake_credit_err": test.run_wake_credit(2, 3, 1'b1);
      "wake_credit_lists": test.run_wake_credit(2, 255, 1'b0);
      "malformed_beats": test.run_malformed_beats();
      "table_err_count": test.run_table_err_count();
      "cluster_spread": test.run_cluster_spread();
      "oversize_irq": test.run_oversize_irq();
      default: tb_error({"unknown defect test ", name});
    endcase
  endtask

  // Memory writes below the context array

  function addr_t allocate(longint unsigned size, longint unsigned align);
    addr_t address = (next_free + addr_t'(align) - 1) & ~(addr_t'(align) - 1);
    next_free = address + addr_t'(size);
    return address;
  endfunction

  function void write_bytes(addr_t address, int unsigned value, int unsigned count);
    line_t data = '0;
    logic [LINE_BYTES-1:0] strb = '0;
    int unsigned offset = int'(address[LINE_OFFSET_W-1:0]);
    for (int i = 0; i < count; i++) begin
      data[8*(offset+i)+:8] = 8'(value >> (8 * i));
      strb[offset+i] = 1'b1;
    end
    env.mem.write_line(address[ADDR_W-1:LINE_OFFSET_W], data, strb);
  endfunction

  function void add_write(logic [15:0] addr, logic [31:0] data);
    env.cs.reg_writes.push_back('{addr, data});
  endfunction

  function logic [15:0] group_reg(int unsigned group, int offset);
    return REG_GROUP_BASE + 16'(group * GROUP_STRIDE) + 16'(offset);
  endfunction

  // Random tables

  // Place a random table, class map and match records, and queue the group's descriptor writes.
  // Transitions go to random states, and a share of them beyond the state bits when asked.
  function void build_group(int unsigned group, table_spec_t spec);
    addr_t table_base;
    addr_t class_map;
    addr_t match_base;
    addr_t list_next;
    int unsigned row_entries = 1 << spec.row_shift;
    bit accepting[];
    int unsigned list_count[];

    // Draw accepting states and list lengths
    accepting = new[spec.states];
    list_count = new[spec.states];
    foreach (accepting[s]) begin
      accepting[s] = spec.accept_pct >= 100 || $urandom_range(99) < spec.accept_pct;
      list_count[s] = 0;
      if (accepting[s]) begin
        accepting_states++;
        if ($urandom_range(99) < spec.list_pct) begin
          list_count[s] = $urandom_range(spec.list_max, spec.list_min);
          list_states++;
        end
      end
    end

    // Write the class map
    class_map = allocate(256, 64);
    for (int b = 0; b < 256; b++) write_bytes(class_map + addr_t'(b), $urandom_range(spec.classes - 1), 1);

    // Write every row of the table
    table_base = allocate(longint'(1) << (spec.state_bits + spec.row_shift + 2),
                          longint'(1) << (spec.state_bits + spec.row_shift + 2));
    for (int s = 0; s < spec.states; s++) begin
      for (int c = 0; c < row_entries; c++) begin
        int unsigned next = $urandom_range(spec.states - 1);
        logic [31:0] entry;
        entry = 32'(next) | (32'(accepting[next]) << 24) | (32'(list_count[next] > 0) << 25);
        if (spec.beyond_per_10k > 0 && $urandom_range(9999) < spec.beyond_per_10k) begin
          entry = 32'((1 << spec.state_bits) | $urandom_range((1 << spec.state_bits) - 1));
        end
        write_bytes(table_base + addr_t'(4 * (s * row_entries + c)), entry, 4);
      end
    end

    // Write the match records and the rule lists behind them
    match_base = allocate(4 * spec.states + 2 * 255 * spec.states, 64);
    list_next = match_base + addr_t'(4 * spec.states);
    for (int s = 0; s < spec.states; s++) begin
      if (!accepting[s]) continue;
      if (list_count[s] == 0) begin
        write_bytes(match_base + addr_t'(4 * s), $urandom_range(16'hFFFE), 4);
        continue;
      end
      write_bytes(match_base + addr_t'(4 * s), (list_count[s] << 24) | int'(list_next - match_base), 4);
      for (int r = 0; r < list_count[s]; r++) begin
        write_bytes(list_next, $urandom_range(16'hFFFE), 2);
        list_next += 2;
      end
    end
    next_free = list_next;

    // Queue the descriptor writes behind those of the case
    add_write(group_reg(group, GD_TBL_BASE_LO), table_base[31:0]);
    add_write(group_reg(group, GD_TBL_BASE_HI), 32'(table_base[ADDR_W-1:32]));
    add_write(group_reg(group, GD_TBL_CFG), 32'(spec.state_bits) | 32'(spec.row_shift << 8));
    add_write(group_reg(group, GD_START_STATE), 32'h0);
    add_write(group_reg(group, GD_CLASS_MAP_LO), class_map[31:0]);
    add_write(group_reg(group, GD_CLASS_MAP_HI), 32'(class_map[ADDR_W-1:32]));
    add_write(group_reg(group, GD_MATCH_BASE_LO), match_base[31:0]);
    add_write(group_reg(group, GD_MATCH_BASE_HI), 32'(match_base[ADDR_W-1:32]));
    tb_note($sformatf("group %0d: %0d states, %0d classes, row shift %0d, table 0x%0h, class map 0x%0h, match 0x%0h",
                      group, spec.states, spec.classes, spec.row_shift, table_base, class_map, match_base));
  endfunction

  function void set_profile(int unsigned svc, int unsigned groups[$]);
    logic [31:0] value = 32'(groups.size()) << 16;
    foreach (groups[i]) value |= 32'(groups[i]) << (4 * i);
    add_write(REG_PROFILE_BASE + 16'(4 * svc), value);
  endfunction

  function table_spec_t random_spec();
    table_spec_t spec;
    spec.states = 312;
    spec.classes = 16;
    spec.state_bits = 9;
    spec.row_shift = 4;
    spec.accept_pct = 4;
    spec.list_pct = 40;
    spec.list_min = 1;
    spec.list_max = 3;
    spec.beyond_per_10k = 0;
    return spec;
  endfunction

  // Traffic and checks

  task bring_up(logic [31:0] enable = 32'hFFFF_FFFF);
    env.reset();
    env.check_ready();
    env.program_and_commit();
    int_enable = enable;
    env.reg_write(REG_INT_ENABLE, int_enable);
    env.traffic_start_cycle = tb_cycle;
  endtask

  // Random segments of random flows, each flow opened by its first segment
  function void send_random(int unsigned first_flow, int unsigned svc_first, int unsigned svc_count);
    bit opened[int unsigned];
    for (int i = 0; i < segments; i++) begin
      int unsigned flow = first_flow + $urandom_range(flows - 1);
      txd_seg seg = new(flow, svc_first + (flow - first_flow) % svc_count, !opened.exists(flow), 1'b0);
      seg.fill_random($urandom_range(len_max, len_min));
      opened[flow] = 1'b1;
      env.send(seg);
    end
  endfunction

  // INT_STATUS holds exactly the causes given, and o_irq follows the enabled ones
  task check_interrupts(logic [31:0] causes, string what);
    logic [31:0] status;
    logic [31:0] mask = 32'h1FFF;

    // The completion interrupt of the rings follows its own triggers
    if (env.lookaside) mask &= ~(32'h1 << INT_RING);
    env.clocks(16);
    env.reg_read(REG_INT_STATUS, status);
    if ((status & mask) !== (causes & mask)) begin
      tb_error($sformatf("%s: INT_STATUS reads 0x%04h, expected 0x%04h under mask 0x%04h", what, status, causes,
                         mask));
    end
    if (env.sys.irq !== |(status & int_enable & 32'h1FFF)) begin
      tb_error($sformatf("%s: o_irq is %0b with INT_STATUS 0x%04h and INT_ENABLE 0x%08h", what, env.sys.irq,
                         status, int_enable));
    end
    tb_note($sformatf("%s: INT_STATUS 0x%04h, o_irq %0b", what, status, env.sys.irq));

    // Clear the causes and check that the output falls
    env.reg_write(REG_INT_STATUS, status & mask);
    env.clocks(4);
    env.reg_read(REG_INT_STATUS, status);
    if ((status & mask) !== 32'h0) tb_error($sformatf("%s: INT_STATUS reads 0x%04h after clearing", what, status));
    if (!env.lookaside && env.sys.irq !== 1'b0) tb_error($sformatf("%s: o_irq high after clearing", what));
  endtask

  task finish_traffic();
    env.wait_idle();
    env.check_counters();
    tb_note($sformatf("model: %0d steps, %0d events, %0d table errors, %0d table read errors",
                      env.ref_model.counters[CNT_STEPS], env.ref_model.counters[CNT_EVENTS],
                      env.ref_model.counters[CNT_TABLE_ERR], env.ref_model.counters[CNT_TABLE_READ_ERR]));
  endtask

  // A wake that finds no match pool credit

  // Four or two groups a flow over random tables larger than the L1, with match lists of up to
  // list_max rules, and with table line read errors when asked
  task run_wake_credit(int unsigned group_count, int unsigned list_max, bit read_errors);
    table_spec_t spec = random_spec();
    int unsigned tables = group_count == 4 ? 6 : 4;
    int unsigned picked[$];
    int unsigned error_lines = 0;
    int unsigned lines_per_table = 1;
    spec.list_max = list_max;

    // Long lists on few accepting states, to keep the events to some tens of thousands
    if (list_max > 3) begin
      spec.accept_pct = 1;
      spec.list_pct = 100;
    end
    void'($value$plusargs("ACCEPT_PCT=%d", spec.accept_pct));
    void'($value$plusargs("LIST_PCT=%d", spec.list_pct));
    void'($value$plusargs("ERROR_LINES=%d", lines_per_table));
    for (int t = 0; t < tables; t++) build_group(8 + t, spec);
    tb_note($sformatf("%0d tables, %0d accepting states, %0d with lists", tables, accepting_states, list_states));

    // Profiles of distinct groups
    for (int p = 0; p < 4; p++) begin
      int unsigned order[$];
      for (int t = 0; t < tables; t++) order.push_back(8 + t);
      order.shuffle();
      picked.delete();
      for (int i = 0; i < group_count; i++) picked.push_back(order[i]);
      set_profile(8 + p, picked);
    end

    // Fail reads of table lines away from the start rows that the COMMIT loads
    if (read_errors) begin
      for (int t = 0; t < tables; t++) begin
        for (int k = 0; k < lines_per_table; k++) begin
          int unsigned state = $urandom_range(spec.states - 1, 1);
          addr_t line = (table_of(8 + t) | (addr_t'(state) << (spec.row_shift + 2))) >> LINE_OFFSET_W;
          env.mem.add_error_range(line_addr_t'(line), line_addr_t'(line));
          error_lines++;
        end
      end
      tb_note($sformatf("%0d table lines return a read error", error_lines));
    end

    bring_up();
    send_random(300, 8, 4);
    finish_traffic();
    if (read_errors && env.ref_model.counters[CNT_TABLE_READ_ERR] == 0) tb_error("no walk met a failed table line");
    check_interrupts(read_errors ? 32'h1 << INT_TABLE_READ_ERR : 32'h0, "after the traffic");
  endtask

  // Table base of a group from the queued descriptor writes
  function addr_t table_of(int unsigned group);
    addr_t base = '0;
    foreach (env.cs.reg_writes[i]) begin
      if (env.cs.reg_writes[i].addr == group_reg(group, GD_TBL_BASE_LO)) base[31:0] = env.cs.reg_writes[i].data;
      if (env.cs.reg_writes[i].addr == group_reg(group, GD_TBL_BASE_HI)) base[ADDR_W-1:32] = env.cs.reg_writes[i].data[7:0];
    end
    return base;
  endfunction

  // Malformed packets with partial beats before the last

  // A group that accepts after every byte with one rule
  function void build_accept_all(int unsigned group);
    table_spec_t spec;
    spec.states = 1;
    spec.classes = 1;
    spec.state_bits = 1;
    spec.row_shift = 0;
    spec.accept_pct = 100;
    spec.list_pct = 0;
    spec.list_min = 1;
    spec.list_max = 1;
    spec.beyond_per_10k = 0;
    build_group(group, spec);
  endfunction

  // A malformed segment in beats of the given TKEEP masks, bytes random
  function txd_seg keep_segment(int unsigned flow, int unsigned svc, bit flow_start, logic [63:0] masks[$]);
    txd_seg seg = new(flow, svc, flow_start, 1'b0);
    seg.malformed = 1'b1;
    foreach (masks[i]) begin
      int top = -1;
      for (int b = 0; b < 64; b++) if (masks[i][b]) top = b;
      seg.keep_masks.push_back(masks[i]);
      for (int b = 0; b <= top; b++) seg.payload.push_back(byte'($urandom_range(255)));
    end
    return seg;
  endfunction

  // On the rings a payload read error takes the malformed packet's place, with the same kept length
  function txd_seg unscanned_segment(int unsigned flow, bit flow_start, logic [63:0] masks[$]);
    txd_seg seg = keep_segment(flow, 8, flow_start, masks);
    if (env.lookaside) begin
      seg.keep_masks.delete();
      seg.malformed = 1'b0;
      seg.dma_error = 1'b1;
    end
    return seg;
  endfunction

  function logic [63:0] low_mask(int unsigned bytes);
    return bytes >= 64 ? '1 : (64'h1 << bytes) - 1;
  endfunction

  // TKEEP of a random beat: full, partial, or with holes below its top byte
  function logic [63:0] random_mask();
    logic [63:0] mask;
    case ($urandom_range(2))
      0: mask = '1;
      1: mask = low_mask($urandom_range(63, 1));
      default: begin
        mask = low_mask($urandom_range(64, 2));
        repeat ($urandom_range(3, 1)) mask[$urandom_range(62)] = 1'b0;
      end
    endcase
    if (mask == '0) mask = 64'h1;
    return mask;
  endfunction

  task run_malformed_beats();
    logic [63:0] masks[$];
    bit opened[int unsigned];
    int unsigned sent = 0;
    build_accept_all(8);
    set_profile(8, '{8});
    bring_up();

    // The partial first beat of the interface document's case, then a 3-byte segment
    masks = '{64'hFF, '1, 64'h3};
    env.send(unscanned_segment(3, 1'b1, masks));
    begin
      txd_seg seg = new(3, 8, 1'b0, 1'b0);
      seg.append_text("abc");
      env.send(seg);
    end
    env.wait_idle("directed packets");

    // Random malformed packets with a partial beat before the last, each followed by a scanned segment
    for (int i = 0; i < segments; i++) begin
      int unsigned flow = 400 + $urandom_range(flows - 1);
      int unsigned beats = $urandom_range(5, 2);
      int unsigned partial = $urandom_range(beats - 2);
      txd_seg seg;
      masks.delete();
      for (int b = 0; b < beats; b++) begin
        logic [63:0] mask = random_mask();
        if (b == partial && mask == '1) mask = low_mask($urandom_range(63, 1));
        masks.push_back(mask);
      end
      env.send(unscanned_segment(flow, !opened.exists(flow), masks));
      opened[flow] = 1'b1;
      seg = new(flow, 8, 1'b0, 1'b0);
      seg.fill_random($urandom_range(40, 1));
      env.send(seg);
      sent++;
    end
    finish_traffic();
    tb_note($sformatf("%0d random %s sent", sent, env.lookaside ? "payload read errors" : "malformed packets"));
    check_interrupts(32'h1 << (env.lookaside ? INT_RING_ERR : INT_MALFORMED), "after the unscanned segments");
  endtask

  // Table errors of one lane and cycle

  task run_table_err_count();
    table_spec_t spec = random_spec();
    logic [31:0] value;
    int unsigned beyond = 500;

    // Tables without accepts keep the match pool out of the run, and 5% of transitions beyond the
    // state bits make errors of one lane meet in a cycle often enough to be seen
    spec.accept_pct = 0;
    void'($value$plusargs("BEYOND=%d", beyond));
    void'($value$plusargs("STATES=%d", spec.states));
    void'($value$plusargs("STATE_BITS=%d", spec.state_bits));
    void'($value$plusargs("ACCEPT_PCT=%d", spec.accept_pct));
    spec.beyond_per_10k = beyond;
    for (int t = 0; t < 4; t++) build_group(8 + t, spec);
    for (int p = 0; p < 4; p++) set_profile(8 + p, '{8 + p, 8 + (p + 1) % 4, 8 + (p + 2) % 4, 8 + (p + 3) % 4});
    bring_up();
    send_random(500, 8, 4);
    finish_traffic();
    if (env.ref_model.counters[CNT_TABLE_ERR] == 0) tb_error("no walk ended on a table error");

    // Hot-row hits, table error steps among them
    env.read_counter(CNT_HOT_HITS, value);
    if (value !== 32'(env.ref_model.hot_hits)) begin
      tb_error($sformatf("CNT[%0d] reads %0d, expected %0d", CNT_HOT_HITS, value, env.ref_model.hot_hits));
    end
    check_interrupts(32'h1 << INT_TABLE_ERR, "after the table errors");
  endtask

  // Single threads over every cluster

  task run_cluster_spread();
    table_spec_t spec = random_spec();
    logic [31:0] issued[CCNT_MAX_CLUSTERS];
    longint unsigned total = 0;
    longint unsigned mean;
    spec.states = 40;
    spec.state_bits = 6;
    build_group(8, spec);
    for (int p = 8; p < 12; p++) set_profile(p, '{8});
    bring_up();
    send_random(600, 8, 4);
    finish_traffic();

    // Every cluster takes its share. Single threads go to the clusters in turn, so each cluster scans
    // about 100 segments of 100 to 200 bytes, whose total is within about 2% of the mean.
    for (int c = 0; c < CCNT_MAX_CLUSTERS; c++) begin
      env.reg_read(REG_CCNT_BASE + 16'(c * CCNT_CLUSTER_STRIDE + 4 * CCNT_ISSUE_LANES), issued[c]);
      if (c < NUM_CLUSTERS) total += issued[c];
    end
    mean = total / NUM_CLUSTERS;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      tb_note($sformatf("cluster %0d issued %0d lanes, mean %0d", c, issued[c], mean));
      if (issued[c] == 0 || 4 * longint'(issued[c]) < 3 * mean || 4 * longint'(issued[c]) > 5 * mean) begin
        tb_error($sformatf("cluster %0d issued %0d lanes, outside 0.75 to 1.25 times the mean of %0d", c,
                           issued[c], mean));
      end
    end
    check_interrupts(32'h0, "after the traffic");
  endtask

  // An oversize packet raises no malformed interrupt

  task run_oversize_irq();
    txd_seg seg = new(20, 1, 1'b1, 1'b1);
    bring_up();
    if (env.lookaside) begin
      seg.len_error = 1'b1;
      seg.desc_length = 65600;
    end else begin
      seg.fill_random(65600);
    end
    env.send(seg);
    finish_traffic();
    check_interrupts(env.lookaside ? 32'h1 << INT_RING_ERR : 32'h0, "after an oversize packet");
  endtask

endclass
