// Texoma-DFA reference model
//
// txd_mem: sparse DRAM of 64-byte lines with error ranges. txd_ref_model: register state,
// COMMIT, flow contexts and segment(), which returns a segment's events in flow order and
// its verdict. Segments are given in flow arrival order; one call runs a segment to release.

package txd_ref_pkg;

  import txd_pkg::*;
  import txd_regs_pkg::*;

  // Expected event, fields as in event_t
  typedef struct packed {
    logic        slot;
    logic        rescan;
    epoch_t      epoch;
    logic [31:0] flow_offset;
    flow_id_t    flow_id;
    offset_t     seg_offset;
    group_t      group;
    rule_t       rule;
  } ref_event_t;

  // Expected verdict, fields as in out_tuser_t
  typedef struct packed {
    logic        slot;
    epoch_t      epoch;
    logic        malformed;
    logic        truncated;
    logic        rescan;
    logic        err;
    logic [15:0] match_count;
  } ref_verdict_t;

  localparam rule_t ERR_RULE = 16'hFFFF;
  localparam int DESC_WORDS = GROUP_STRIDE / 4;

  function automatic event_t ref_to_event(input ref_event_t ev);
    event_t out;
    out = '0;
    out.rule = ev.rule;
    out.group = ev.group;
    out.seg_offset = ev.seg_offset;
    out.flow_id = ev.flow_id;
    out.flow_offset = ev.flow_offset;
    out.epoch = ev.epoch;
    out.rescan = ev.rescan;
    out.slot = ev.slot;
    return out;
  endfunction

  class txd_mem;
    line_t lines[line_addr_t];
    line_addr_t error_low[$];
    line_addr_t error_high[$];

    function void write_line(line_addr_t line, line_t data, logic [LINE_BYTES-1:0] strb = '1);
      line_t old;
      old = read_line(line);
      for (int i = 0; i < LINE_BYTES; i++) begin
        if (strb[i]) old[8*i+:8] = data[8*i+:8];
      end
      lines[line] = old;
    endfunction

    function line_t read_line(line_addr_t line);
      if (lines.exists(line)) return lines[line];
      return '0;
    endfunction

    // Reads of these lines return an AXI error
    function void add_error_range(line_addr_t low, line_addr_t high);
      error_low.push_back(low);
      error_high.push_back(high);
    endfunction

    function void clear_error_ranges();
      error_low.delete();
      error_high.delete();
    endfunction

    function bit is_error(line_addr_t line);
      foreach (error_low[i]) begin
        if (line >= error_low[i] && line <= error_high[i]) return 1;
      end
      return 0;
    endfunction

    function logic [7:0] read_byte(addr_t addr);
      line_t data;
      data = read_line(addr[ADDR_W-1:LINE_OFFSET_W]);
      return data[8*addr[LINE_OFFSET_W-1:0]+:8];
    endfunction

    function word_t read_word32(addr_t addr);
      word_t value;
      for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + addr_t'(i));
      return value;
    endfunction

    // Load LINEADDR DATA lines, byte 0 of a line in the last two digits
    function int load_file(string path);
      int fd;
      int count;
      string text;
      line_addr_t line;
      line_t data;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $error("txd_mem: cannot open %s", path);
        return -1;
      end
      count = 0;
      while ($fgets(
          text, fd
      ) != 0) begin
        if ($sscanf(text, "%h %h", line, data) == 2) begin
          lines[line] = data;
          count++;
        end
      end
      $fclose(fd);
      return count;
    endfunction

    // Load LO_LINE HI_LINE error ranges
    function int load_errors(string path);
      int fd;
      int count;
      string text;
      line_addr_t low;
      line_addr_t high;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $error("txd_mem: cannot open %s", path);
        return -1;
      end
      count = 0;
      while ($fgets(
          text, fd
      ) != 0) begin
        if ($sscanf(text, "%h %h", low, high) == 2) begin
          add_error_range(low, high);
          count++;
        end
      end
      $fclose(fd);
      return count;
    endfunction
  endclass

  // Flow context as the model keeps it
  typedef struct {
    bit          valid;
    bit          slot;
    svc_t        svc;
    int          group_count;
    group_t      groups[MAX_FLOW_GROUPS];
    state_t      states[MAX_FLOW_GROUPS];
    logic [31:0] flow_offset;
    logic [31:0] bound_bytes;
    seq_t        seq;
    bit          lost;
  } ref_ctx_t;

  typedef state_t state_q_t[$];

  // Tally of one thread, a (flow, group) walk over one segment
  typedef struct {
    flow_id_t    flow_id;
    int          gidx;
    group_t      group;
    int unsigned steps;
    int unsigned hot_hits;
    int unsigned windows;
  } ref_thread_t;

  function automatic ref_ctx_t empty_ctx();
    ref_ctx_t ctx;
    ctx.valid = 0;
    ctx.slot = 0;
    ctx.svc = '0;
    ctx.group_count = 0;
    foreach (ctx.groups[i]) begin
      ctx.groups[i] = '0;
      ctx.states[i] = '0;
    end
    ctx.flow_offset = '0;
    ctx.bound_bytes = '0;
    ctx.seq = '0;
    ctx.lost = 0;
    return ctx;
  endfunction

  class txd_ref_model;
    txd_mem      mem;

    // Register state
    word_t       desc_words   [  NUM_VSLOTS] [  NUM_GROUPS] [DESC_WORDS];
    word_t       profiles     [  NUM_VSLOTS] [NUM_PROFILES];
    word_t       byte_limit;
    word_t       ctx_base_lo;
    word_t       ctx_base_hi;
    word_t       ctx_flows;
    slot_state_e slot_state   [  NUM_VSLOTS];
    epoch_t      epoch;
    epoch_t      slot_epoch   [  NUM_VSLOTS];
    bit          active_valid;
    bit          active_slot;
    bit          committed;

    // Copies taken at COMMIT
    group_desc_t desc         [  NUM_VSLOTS] [  NUM_GROUPS];
    class_t      class_map    [  NUM_VSLOTS] [  NUM_GROUPS] [       256];

    ref_ctx_t    contexts     [   flow_id_t];
    int unsigned counters     [NUM_COUNTERS];

    // Steps served by the hot-row table, and the tally of every thread in walk order
    int unsigned hot_hits;
    ref_thread_t threads[$];

    // Table RAM reads of every step and accept, keyed by par_read_key() and the byte address
    int unsigned class_reads[longint];
    int unsigned hot_reads[longint];
    int unsigned l1_reads[longint];
    int unsigned match_reads[longint];

    function new(txd_mem mem);
      this.mem = mem;
      byte_limit = BYTE_LIMIT_RESET;
      ctx_flows = 32'(CTX_FLOWS_RESET);
      ctx_base_lo = '0;
      ctx_base_hi = '0;
      epoch = '0;
      active_valid = 0;
      active_slot = 0;
      committed = 0;
      foreach (slot_state[s]) begin
        slot_state[s] = SLOT_FREE;
        slot_epoch[s] = '0;
      end
      foreach (desc_words[s, g, w]) desc_words[s][g][w] = '0;
      foreach (desc_words[s, g]) begin
        desc_words[s][g][GD_HOT_KEY/4] = {18'd0, 6'(4 * g + 2 + s), 2'd0, 6'(4 * g + s)};
      end
      foreach (profiles[s, p]) profiles[s][p] = '0;
      foreach (counters[i]) counters[i] = 0;
    endfunction

    // Register write; returns 0 where the block answers SLVERR
    function bit reg_write(reg_addr_t addr, word_t data);
      int offset;
      int slot;
      offset = int'(addr);
      if (offset >= int'(REG_GROUP_BASE) && offset < int'(REG_GROUP_BASE) + NUM_VSLOTS * GROUP_SLOT_STRIDE) begin
        offset -= int'(REG_GROUP_BASE);
        slot = offset / GROUP_SLOT_STRIDE;
        if (slot_state[slot] != SLOT_FREE || offset % 4 != 0) return 0;
        desc_words[slot][(offset%GROUP_SLOT_STRIDE)/GROUP_STRIDE][(offset%GROUP_STRIDE)/4] = data;
        return 1;
      end
      if (offset >= int'(REG_PROFILE_BASE) && offset < int'(REG_PROFILE_BASE) + NUM_VSLOTS * PROFILE_SLOT_STRIDE) begin
        offset -= int'(REG_PROFILE_BASE);
        slot = offset / PROFILE_SLOT_STRIDE;
        if (slot_state[slot] != SLOT_FREE || offset % 4 != 0) return 0;
        profiles[slot][(offset%PROFILE_SLOT_STRIDE)/4] = data;
        return 1;
      end
      case (addr)
        REG_BYTE_LIMIT: byte_limit = data;
        REG_CTX_BASE_LO:
        if (!committed) ctx_base_lo = data;
        else return 0;
        REG_CTX_BASE_HI:
        if (!committed) ctx_base_hi = data;
        else return 0;
        REG_CTX_FLOWS:
        if (!committed) ctx_flows = data;
        else return 0;
        REG_INT_STATUS, REG_INT_ENABLE, REG_WARP_CTRL, REG_FLOW_ADJ, REG_COMMIT: ;
        default: return 0;
      endcase
      return 1;
    endfunction

    function group_desc_t decode_desc(int slot, int group);
      group_desc_t d;
      d = '0;
      d.table_base = {
        desc_words[slot][group][GD_TBL_BASE_HI/4][7:0], desc_words[slot][group][GD_TBL_BASE_LO/4]
      };
      d.state_bits = desc_words[slot][group][GD_TBL_CFG/4][4:0];
      d.row_shift = desc_words[slot][group][GD_TBL_CFG/4][10:8];
      d.start_state = desc_words[slot][group][GD_START_STATE/4][23:0];
      d.class_map = {
        desc_words[slot][group][GD_CLASS_MAP_HI/4][7:0],
        desc_words[slot][group][GD_CLASS_MAP_LO/4][31:6],
        6'd0
      };
      d.match_base = {
        desc_words[slot][group][GD_MATCH_BASE_HI/4][7:0],
        desc_words[slot][group][GD_MATCH_BASE_LO/4]
      };
      d.base_hash = line_hash(d.table_base[ADDR_W-1:LINE_OFFSET_W]);
      return d;
    endfunction

    // COMMIT of a slot; returns 0 when refused or when a class-map read fails
    function bit commit(bit slot);
      group_desc_t staged[NUM_GROUPS];
      if (slot_state[slot] != SLOT_FREE) return 0;

      // Load the class maps, failing on any read error
      for (int g = 0; g < NUM_GROUPS; g++) begin
        staged[g] = decode_desc(int'(slot), g);
        for (int line = 0; line < 4; line++) begin
          if (mem.is_error(staged[g].class_map[ADDR_W-1:LINE_OFFSET_W] + line_addr_t'(line)))
            return 0;
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        desc[slot][g] = staged[g];
        for (int b = 0; b < 256; b++)
        class_map[slot][g][b] = class_t'(mem.read_byte(staged[g].class_map + addr_t'(b)));
      end

      // Clear the context array at the first COMMIT
      if (!committed) contexts.delete();
      committed = 1;

      // Switch the active slot
      if (active_valid && active_slot != slot) slot_state[active_slot] = SLOT_RETIRING;
      slot_state[slot] = SLOT_ACTIVE;
      active_slot = slot;
      active_valid = 1;
      epoch++;
      slot_epoch[slot] = epoch;
      check_retire();
      return 1;
    endfunction

    function int flows_bound(bit slot);
      int count;
      count = 0;
      foreach (contexts[f]) begin
        if (contexts[f].valid && contexts[f].slot == slot) count++;
      end
      return count;
    endfunction

    function void check_retire();
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        if (slot_state[s] == SLOT_RETIRING && flows_bound(1'(s)) == 0) slot_state[s] = SLOT_FREE;
      end
    endfunction

    // The next segment of this flow finds its context read in error
    function void ctx_read_error(flow_id_t flow_id);
      ref_ctx_t ctx;
      ctx = contexts.exists(flow_id) ? contexts[flow_id] : empty_ctx();
      ctx.lost = 1;
      contexts[flow_id] = ctx;
    endfunction

    function void bind_flow(ref ref_ctx_t ctx, input svc_t svc);
      profile_t profile;
      profile = profiles[active_slot][svc][$bits(profile_t)-1:0];
      ctx.valid = 1;
      ctx.slot = active_slot;
      ctx.svc = svc;
      ctx.group_count = (int'(profile.count) > MAX_FLOW_GROUPS) ? MAX_FLOW_GROUPS : int'(profile.count);
      for (int i = 0; i < MAX_FLOW_GROUPS; i++) begin
        ctx.groups[i] = profile.groups[i];
        ctx.states[i] = desc[active_slot][profile.groups[i]].start_state;
      end
      ctx.bound_bytes = '0;
    endfunction

    // Scan one group over the payload from its saved state
    function automatic void walk(bit slot, group_t group, ref state_t state, ref byte payload[$],
                                 input int len, ref ref_event_t list[$], ref bit err);
      group_desc_t d;
      addr_t entry_addr;
      trans_t trans;
      logic [7:0] value;
      word_t hot;
      d = desc[slot][group];
      hot = desc_words[slot][group][GD_HOT_STATE/4];
      for (int k = 0; k < len; k++) begin
        value = payload[k];
        class_reads[class_read_key(slot, group, value)]++;

        // Count a window fetch for every 16 bytes the walk takes up
        if (k % WINDOW_BYTES == 0) counters[CNT_WINDOW_FETCH]++;

        // A class beyond the padded row is a table error, and nothing is read
        if ((int'(class_map[slot][group][value]) >> d.row_shift) != 0) begin
          counters[CNT_TABLE_ERR]++;
          err   = 1;
          state = d.start_state;
          return;
        end
        entry_addr = trans_addr(d.table_base, state, d.row_shift, class_map[slot][group][value]);
        if (mem.is_error(entry_addr[ADDR_W-1:LINE_OFFSET_W])) begin
          counters[CNT_TABLE_READ_ERR]++;
          err   = 1;
          state = d.start_state;
          return;
        end
        trans = trans_t'(mem.read_word32(entry_addr));

        // A step from the start state or a valid hot state is served by the hot-row table
        if (state == d.start_state || (hot[HOT_STATE_VALID] && state == hot[STATE_W-1:0])) begin
          hot_hits++;
          hot_reads[hot_read_key(slot, group, state != d.start_state, class_map[slot][group][value])]++;
        end else begin
          l1_reads[longint'(entry_addr)]++;
        end
        if (int'(d.state_bits) < STATE_W && (trans.next_state >> d.state_bits) != 0) begin
          counters[CNT_TABLE_ERR]++;
          err   = 1;
          state = d.start_state;
          return;
        end
        counters[CNT_STEPS]++;
        state = trans.next_state;
        if (trans.accept) accept(d, state, trans.list, group, k + 1, list, err);
      end
    endfunction

    function longint class_read_key(bit slot, group_t group, logic [7:0] value);
      return (longint'(slot) << 12) | (longint'(group) << 8) | longint'(value);
    endfunction

    function longint hot_read_key(bit slot, group_t group, bit row, class_t cls);
      return (longint'(slot) << 11) | (longint'(group) << 7) | (longint'(row) << 6) | longint'(cls);
    endfunction

    // Next state of one step, for tests that aim at one table line
    function state_t next_state(bit slot, group_t group, state_t state, logic [7:0] value);
      trans_t trans;
      trans = trans_t'(mem.read_word32(entry_address(slot, group, state, value)));
      return trans.next_state;
    endfunction

    function addr_t entry_address(bit slot, group_t group, state_t state, logic [7:0] value);
      return trans_addr(desc[slot][group].table_base, state, desc[slot][group].row_shift,
                        class_map[slot][group][value]);
    endfunction

    // Turn one accept into its rule IDs
    function automatic void accept(group_desc_t d, state_t state, bit is_list, group_t group,
                                   int seg_offset, ref ref_event_t list[$], ref bit err);
      addr_t record_addr;
      word_t record;
      match_list_t header;
      rule_t rules[$];
      bit failed;
      ref_event_t ev;
      record_addr = d.match_base + (addr_t'(state) << 2);
      failed = mem.is_error(record_addr[ADDR_W-1:LINE_OFFSET_W]);
      match_reads[longint'(record_addr)]++;
      if (!failed) begin
        record = mem.read_word32(record_addr);
        if (!is_list) begin
          rules.push_back(record[15:0]);
        end else begin
          header = match_list_t'(record);
          for (int i = 0; i < int'(header.count); i++) begin
            addr_t rule_addr;
            rule_addr = d.match_base + addr_t'(header.list_offset) + addr_t'(2 * i);
            match_reads[longint'(rule_addr)]++;
            if (mem.is_error(rule_addr[ADDR_W-1:LINE_OFFSET_W])) failed = 1;
            rules.push_back({mem.read_byte(rule_addr + 1), mem.read_byte(rule_addr)});
          end
        end
      end
      if (failed) begin
        counters[CNT_TABLE_READ_ERR]++;
        err = 1;
        rules.delete();
        rules.push_back(ERR_RULE);
      end
      foreach (rules[i]) begin
        ev = '0;
        ev.rule = rules[i];
        ev.group = group;
        ev.seg_offset = offset_t'(seg_offset);
        list.push_back(ev);
      end
    endfunction

    // Run one segment from start to release
    function void segment(flow_id_t flow_id, svc_t svc, bit flow_start, bit flow_end,
                          byte payload[$], bit malformed, bit truncated,
                          output ref_event_t events[$], output ref_verdict_t verdict);
      ref_ctx_t ctx;
      int len;
      bit err;
      bit rescan;
      ref_event_t per_group[MAX_FLOW_GROUPS][$];
      int head[MAX_FLOW_GROUPS];

      events.delete();
      verdict = '0;
      if (!active_valid) begin
        $error("txd_ref_model: segment of flow %0d before the first COMMIT", flow_id);
        return;
      end

      // Count the input
      len = payload.size();
      counters[CNT_SEG_IN]++;
      counters[CNT_BYTES_IN] += len;
      if (len > MAX_SEG_BYTES) begin
        len = MAX_SEG_BYTES;
        truncated = 1;
      end
      if (truncated) counters[CNT_OVERSIZE]++;
      if (malformed) counters[CNT_MALFORMED]++;
      if (len == 0) counters[CNT_ZERO_LEN]++;

      // Find the context, start or rebind the flow
      err = 0;
      rescan = 0;
      if (contexts.exists(flow_id)) ctx = contexts[flow_id];
      else ctx = empty_ctx();
      if (ctx.lost) begin
        counters[CNT_CTX_READ_ERR]++;
        err = 1;
        ctx.lost = 0;
        flow_start = 1;
      end else if (!ctx.valid && !flow_start) begin
        counters[CNT_INVALID_CTX]++;
        flow_start = 1;
      end
      if (flow_start) begin
        bind_flow(ctx, svc);
        ctx.flow_offset = '0;
        ctx.seq = '0;
      end else if (ctx.slot != active_slot && ctx.bound_bytes >= byte_limit) begin
        bind_flow(ctx, ctx.svc);
        counters[CNT_REBINDS]++;
        rescan = 1;
      end

      // Walk every group
      if (!malformed && len > 0) begin
        for (int gidx = 0; gidx < ctx.group_count; gidx++) begin
          state_t state;
          ref_event_t found[$];
          ref_thread_t thread;
          thread.flow_id = flow_id;
          thread.gidx = gidx;
          thread.group = ctx.groups[gidx];
          thread.steps = counters[CNT_STEPS];
          thread.hot_hits = hot_hits;
          thread.windows = counters[CNT_WINDOW_FETCH];
          state = ctx.states[gidx];
          walk(ctx.slot, ctx.groups[gidx], state, payload, len, found, err);
          thread.steps = counters[CNT_STEPS] - thread.steps;
          thread.hot_hits = hot_hits - thread.hot_hits;
          thread.windows = counters[CNT_WINDOW_FETCH] - thread.windows;
          threads.push_back(thread);
          ctx.states[gidx] = state;
          per_group[gidx]  = found;
        end
      end

      // Merge by (seg_offset, gidx), list order kept within an accept
      foreach (head[i]) head[i] = 0;
      forever begin
        int pick;
        pick = -1;
        for (int gidx = 0; gidx < MAX_FLOW_GROUPS; gidx++) begin
          if (head[gidx] < per_group[gidx].size()) begin
            if (pick < 0 || per_group[gidx][head[gidx]].seg_offset < per_group[pick][head[pick]].seg_offset)
              pick = gidx;
          end
        end
        if (pick < 0) break;
        events.push_back(per_group[pick][head[pick]]);
        head[pick]++;
      end
      foreach (events[i]) begin
        events[i].flow_id = flow_id;
        events[i].flow_offset = ctx.flow_offset + 32'(events[i].seg_offset);
        events[i].epoch = slot_epoch[ctx.slot];
        events[i].rescan = rescan;
        events[i].slot = ctx.slot;
      end
      counters[CNT_EVENTS] += events.size();

      // Finish the segment
      ctx.flow_offset += 32'(len);
      ctx.bound_bytes = (ctx.bound_bytes + 33'(len) > 33'hFFFF_FFFF) ? 32'hFFFF_FFFF : ctx.bound_bytes + 32'(len);
      ctx.seq++;
      if (flow_end) ctx.valid = 0;
      contexts[flow_id] = ctx;
      counters[CNT_SEG_OUT]++;
      check_retire();

      verdict.match_count = (events.size() > 65535) ? 16'hFFFF : 16'(events.size());
      verdict.err = err;
      verdict.rescan = rescan;
      verdict.truncated = truncated;
      verdict.malformed = malformed;
      verdict.epoch = slot_epoch[ctx.slot];
      verdict.slot = ctx.slot;
    endfunction

    // Saved DFA states of a flow, one per group, empty when the flow has no valid context
    function state_q_t flow_states(flow_id_t flow_id);
      state_q_t states;
      if (!contexts.exists(flow_id) || !contexts[flow_id].valid) return states;
      for (int i = 0; i < contexts[flow_id].group_count; i++)
      states.push_back(contexts[flow_id].states[i]);
      return states;
    endfunction

    function int flow_group_count(flow_id_t flow_id);
      if (!contexts.exists(flow_id) || !contexts[flow_id].valid) return 0;
      return contexts[flow_id].group_count;
    endfunction
  endclass

  // Word of a table RAM in the layout of PAR_CAPTURE and PAR_INJECT
  localparam int PAR_L2_SET_W = $clog2(L2_SETS);

  function automatic par_word_t par_word(par_kind_e kind, int unsigned unit, int unsigned lane,
                                         longint unsigned index);
    par_word_t word;
    word.kind = kind;
    word.unit = PAR_UNIT_W'(unit);
    word.lane = PAR_LANE_W'(lane);
    word.index = PAR_INDEX_W'(index);
    return word;
  endfunction

  function automatic par_word_t par_l1_word(addr_t entry, int unsigned way);
    line_addr_t line = entry[ADDR_W-1:LINE_OFFSET_W];
    return par_word(PAR_L1_DATA, 0, 0, (longint'(line_hash(line)) << 8) | (longint'(line[2:0]) << 5) |
                    (longint'(way) << 4) | longint'(entry[5:2]));
  endfunction

  function automatic par_word_t par_hot_word(bit slot, group_t group, bit row, class_t cls, class_t key);
    return par_word(PAR_HOT_ROW, 0, 0, (longint'(cls ^ key) << 6) | (longint'(slot) << 5) |
                    (longint'(group) << 1) | longint'(row));
  endfunction

  function automatic par_word_t par_class_word(int unsigned lane, bit slot, group_t group, logic [7:0] value);
    return par_word(PAR_CLASS, 0, lane, (longint'(slot) << 12) | (longint'(group) << 8) | longint'(value));
  endfunction

  function automatic longint unsigned par_l2_set(line_addr_t line);
    return longint'(line >> 3) & ((longint'(1) << PAR_L2_SET_W) - 1);
  endfunction

  function automatic par_word_t par_l2_tag_word(line_addr_t line, int unsigned way);
    return par_word(PAR_L2_TAG, l2_bank_of(line), 0, (par_l2_set(line) << 2) | longint'(way));
  endfunction

  function automatic par_word_t par_l2_data_word(addr_t entry, int unsigned way);
    line_addr_t line = entry[ADDR_W-1:LINE_OFFSET_W];
    return par_word(PAR_L2_DATA, l2_bank_of(line), 0, (par_l2_set(line) << 6) | (longint'(way) << 4) |
                    longint'(entry[5:2]));
  endfunction

  function automatic string par_word_text(par_word_t word);
    return $sformatf("kind %0d unit %0d lane %0d index 0x%04h", word.kind, word.unit, word.lane, word.index);
  endfunction

  // Parity registers as the interface document gives them. Which read fails first, and how
  // often a word fails before it is rewritten, depend on timing, so the counters are bounds.
  class txd_par_model;
    bit inject_armed;
    bit inject_done;
    par_word_t inject;
    bit capture_valid;
    par_word_t capture;
    bit capture_lane_free;
    bit irq_cause;
    int unsigned count_min[PAR_KINDS][2];
    int unsigned count_max[PAR_KINDS][2];

    function new();
      inject_armed = 0;
      inject_done = 0;
      inject = '0;
      capture_valid = 0;
      capture = '0;
      capture_lane_free = 0;
      irq_cause = 0;
      foreach (count_min[k, u]) begin
        count_min[k][u] = 0;
        count_max[k][u] = 0;
      end
    endfunction

    function logic [31:0] inject_value();
      return (32'(inject_armed) << PAR_INJECT_ARMED) | (32'(inject_done) << PAR_INJECT_DONE) | 32'(inject);
    endfunction

    function logic [31:0] capture_value();
      return (32'(capture_valid) << PAR_CAPTURE_VALID) | (capture_valid ? 32'(capture) : 32'h0);
    endfunction

    // Register write; returns 0 where the block answers SLVERR
    function bit reg_write(reg_addr_t addr, word_t data);
      case (addr)
        REG_PAR_INJECT: begin
          if (data[PAR_INJECT_ARMED] && (inject_armed || data[PAR_KIND_LSB+:3] >= 3'(PAR_KINDS))) return 0;
          inject_armed = data[PAR_INJECT_ARMED];
          inject_done = 0;
          inject = par_word_t'(data[PAR_WORD_BITS-1:0]);
          return 1;
        end
        REG_PAR_CAPTURE: begin
          if (data[PAR_CAPTURE_VALID]) begin
            capture_valid = 0;
            capture = '0;
          end
          return 1;
        end
        REG_INT_STATUS: begin
          if (data[INT_PARITY]) irq_cause = 0;
          return 1;
        end
        default: return 0;
      endcase
    endfunction

    // The armed word was written
    function void injected();
      inject_armed = 0;
      inject_done = 1;
    endfunction

    // A read of this word fails: count it within the bounds, capture it if nothing is held
    function void read_fails(par_word_t word, bit uncorrected, int unsigned min, int unsigned max,
                             bit lane_free = 0);
      count_min[word.kind][uncorrected] += min;
      count_max[word.kind][uncorrected] += max;
      if (min > 0) irq_cause = 1;
      if (min > 0 && !capture_valid) begin
        capture_valid = 1;
        capture = word;
        capture_lane_free = lane_free;
      end
    endfunction
  endclass

endpackage
