// Constrained-random traffic

typedef enum {
  LEN_ZERO,
  LEN_ONE,
  LEN_SHORT,
  LEN_64,
  LEN_MID,
  LEN_1500,
  LEN_LONG,
  LEN_OVERSIZE
} txd_len_kind_e;

// Knobs of one traffic mix
class txd_traffic_cfg;
  int unsigned num_flows = 64;
  int unsigned first_flow = 0;
  int unsigned flow_stride = 1;
  int unsigned svc_list[$] = '{0};

  // Length weights, in the order of txd_len_kind_e
  int unsigned len_weight[8] = '{2, 2, 6, 4, 70, 6, 8, 1};
  int unsigned len_min = 64;
  int unsigned len_max = 1500;
  bit fixed_range = 1'b0;

  // Per mille of payload bytes inside planted matches, reached in every segment or, with
  // spread_plants set, over the whole traffic by whole strings in a random share of the segments
  int unsigned plant_per_mille = 10;
  bit spread_plants = 1'b0;

  // With seg_plant_pct set, plants go instead into that share of the segments, drawn at random,
  // and each such segment takes seg_plant_per_mille of its own bytes on average. With
  // seg_plant_until set, each such segment is planted until seg_plant_per_mille of its bytes have
  // been written, and the last string written overshoots that share.
  int unsigned seg_plant_pct = 0;
  int unsigned seg_plant_per_mille = 0;
  bit seg_plant_until = 1'b0;

  // Draw each plant from every rule of the service class's groups, with a fresh byte for each
  // class or wildcard, in place of the case's fixed match strings
  bit plant_rules = 1'b0;
  int unsigned straddle_pct = 5;
  int unsigned end_pct = 10;
  int unsigned no_start_pct = 2;
  int unsigned malformed_pct = 1;
  int unsigned ctx_err_pct = 0;
  int unsigned table_err_pct = 0;
  int unsigned reg_err_pct = 0;

  // Share of new flows that begin with their service class's opener
  int unsigned open_pct = 0;

  // Use only this many segments of 65,535 bytes and more in a run, on flows of this service class
  int unsigned oversize_budget = 0;
  int bulk_svc = -1;
endclass

// Backpressure of one period of a run
class txd_bp_profile;
  typedef enum {
    BP_NONE,
    BP_LIGHT,
    BP_HEAVY,
    BP_BURSTY
  } kind_e;

  rand kind_e kind;
  rand int unsigned pkt_stall_pct;
  rand int unsigned ev_stall_pct;
  rand int unsigned stall_len_max;
  rand int unsigned in_gap_pct;
  rand int unsigned dram_stall_pct;

  constraint c_kind {
    kind dist {
      BP_NONE := 2,
      BP_LIGHT := 4,
      BP_HEAVY := 2,
      BP_BURSTY := 2
    };
  }

  constraint c_levels {
    pkt_stall_pct <= 60;
    ev_stall_pct <= 60;
    in_gap_pct <= 50;
    dram_stall_pct <= 40;
    stall_len_max inside {[1 : 256]};
    (kind == BP_NONE) -> (pkt_stall_pct == 0 && ev_stall_pct == 0 && in_gap_pct == 0
                          && dram_stall_pct == 0 && stall_len_max == 1);
    (kind == BP_LIGHT) -> (pkt_stall_pct <= 10 && ev_stall_pct <= 10 && stall_len_max <= 8);
    (kind == BP_HEAVY) -> (pkt_stall_pct >= 30 && ev_stall_pct >= 30 && stall_len_max <= 32);
    (kind == BP_BURSTY) -> (pkt_stall_pct <= 5 && ev_stall_pct <= 5 && stall_len_max >= 64);
  }

  function void apply(txd_env env);
    env.monitor.pkt_stall_pct = pkt_stall_pct;
    env.monitor.ev_stall_pct = ev_stall_pct;
    env.monitor.stall_len_max = stall_len_max;
    env.driver.gap_pct = in_gap_pct;
    env.dram.ar_stall_pct = dram_stall_pct;
    env.dram.aw_stall_pct = dram_stall_pct;
    env.dram.w_stall_pct = dram_stall_pct;
    env.dram.r_gap_pct = dram_stall_pct;
    env.dram.b_gap_pct = dram_stall_pct;
  endfunction

  function string describe();
    return $sformatf("%s: packet stall %0d%%, event stall %0d%%, stalls up to %0d cycles, input gaps %0d%%, DRAM stalls %0d%%",
                     kind.name(), pkt_stall_pct, ev_stall_pct, stall_len_max, in_gap_pct,
                     dram_stall_pct);
  endfunction
endclass

// Host side of one period on the lookaside variant
class txd_host_profile;
  typedef enum {
    HOST_FAST,
    HOST_LIGHT,
    HOST_HEAVY,
    HOST_SLOW
  } kind_e;

  rand kind_e kind;
  rand int unsigned read_latency;
  rand int unsigned read_jitter;
  rand int unsigned read_stall_pct;
  rand int unsigned write_stall_pct;
  rand int unsigned write_latency;
  rand int unsigned beat_cycles;
  rand int unsigned consume_gap_pct;
  rand int unsigned consume_gap_max;
  rand int unsigned head_batch;
  rand int unsigned post_gap_pct;

  constraint c_kind {
    kind dist {
      HOST_FAST := 2,
      HOST_LIGHT := 4,
      HOST_HEAVY := 2,
      HOST_SLOW := 2
    };
  }

  constraint c_levels {
    read_latency inside {[100 : 1200]};
    read_jitter <= 400;
    read_stall_pct <= 40;
    write_stall_pct <= 60;
    write_latency inside {[20 : 400]};
    beat_cycles inside {[1 : 4]};
    consume_gap_pct <= 60;
    consume_gap_max inside {[1 : 64]};
    head_batch inside {[1 : 32]};
    post_gap_pct <= 50;
    (kind == HOST_FAST) -> (read_latency == 100 && read_jitter == 0 && read_stall_pct == 0
                            && write_stall_pct == 0 && write_latency == 20 && beat_cycles == 1
                            && consume_gap_pct == 0 && head_batch == 1 && post_gap_pct == 0);
    (kind == HOST_LIGHT) -> (read_latency <= 300 && read_stall_pct <= 10 && write_stall_pct <= 10
                             && beat_cycles == 1 && consume_gap_pct <= 10 && consume_gap_max <= 8);
    (kind == HOST_HEAVY) -> (write_stall_pct >= 30 && consume_gap_pct >= 30 && head_batch >= 8);
    (kind == HOST_SLOW) -> (read_latency >= 600 && read_jitter >= 200 && read_stall_pct >= 20
                            && write_latency >= 200 && beat_cycles == 4);
  }

  // Set the record writes and the host's pace, and the reads too unless outputs_only is set
  function void apply(txd_lookaside_agent agent, bit outputs_only);
    agent.host.aw_stall_pct = write_stall_pct;
    agent.host.w_stall_pct = write_stall_pct;
    agent.host.b_gap_pct = write_stall_pct;
    agent.host.write_latency = write_latency;
    agent.consume_gap_pct = consume_gap_pct;
    agent.consume_gap_max = consume_gap_max;
    agent.head_batch = head_batch;
    if (outputs_only) return;
    agent.host.read_latency = read_latency;
    agent.host.read_jitter = read_jitter;
    agent.host.ar_stall_pct = read_stall_pct;
    agent.host.r_gap_pct = read_stall_pct;
    agent.host.beats_per_window = 1;
    agent.host.window_cycles = beat_cycles;
    agent.post_gap_pct = post_gap_pct;
  endfunction

  function string describe(bit outputs_only);
    if (outputs_only) begin
      return $sformatf("%s: record writes stalled %0d%%, responses after %0d cycles, host pauses after %0d%% of records for up to %0d cycles, CQ_HEAD every %0d records",
                       kind.name(), write_stall_pct, write_latency, consume_gap_pct, consume_gap_max,
                       head_batch);
    end
    return $sformatf("%s: reads after %0d+%0d cycles, one beat per %0d cycles, read stalls %0d%%, record writes stalled %0d%%, responses after %0d cycles, host pauses after %0d%% of records for up to %0d cycles, CQ_HEAD every %0d records, doorbell gaps %0d%%",
                     kind.name(), read_latency, read_jitter, beat_cycles, read_stall_pct,
                     write_stall_pct, write_latency, consume_gap_pct, consume_gap_max, head_batch,
                     post_gap_pct);
  endfunction
endclass

typedef class txd_traffic_gen;

// One segment, randomized once per segment
class txd_traffic;
  txd_traffic_cfg cfg;

  // State of the chosen flow, set by the generator before randomize()
  bit flow_open;
  int unsigned open_svc;

  rand int unsigned flow_slot;
  rand int unsigned svc;
  rand int unsigned length;

  // Weighted fields, drawn in pre_randomize()
  txd_len_kind_e len_kind;
  bit flow_start;
  bit flow_end;
  bit malformed;
  bit straddle;
  bit ctx_err;
  bit table_err;
  bit reg_err;

  constraint c_flow {flow_slot < cfg.num_flows;}

  constraint c_svc {
    svc inside {cfg.svc_list};
    flow_open -> svc == open_svc;
  }

  // A scan of 65,535 bytes takes over 390,000 cycles, so such segments go to a class with no groups
  constraint c_bulk {
    (cfg.bulk_svc >= 0 && len_kind == LEN_OVERSIZE) -> (!flow_open && flow_start && svc == cfg.bulk_svc);
  }

  constraint c_length {
    cfg.fixed_range -> length inside {[cfg.len_min : cfg.len_max]};
    !cfg.fixed_range -> {
      (len_kind == LEN_ZERO) -> length == 0;
      (len_kind == LEN_ONE) -> length == 1;
      (len_kind == LEN_SHORT) -> length inside {[2 : 63]};
      (len_kind == LEN_64) -> length == 64;
      (len_kind == LEN_MID) -> length inside {[65 : 1499]};
      (len_kind == LEN_1500) -> length == 1500;
      (len_kind == LEN_LONG) -> length inside {[1501 : 4000]};
      (len_kind == LEN_OVERSIZE) -> length inside {[65535 : 66100]};
    }
  }

  constraint c_malformed {malformed -> length inside {[2 : 4000]};}

  constraint c_straddle {straddle -> (!flow_end && !malformed && length >= 16);}

  // Error injection on the DRAM port and on AXI4-Lite
  constraint c_errors {
    ctx_err -> (!malformed && !straddle);
    table_err -> (!malformed && length >= 64);
  }

  // Segment made from the drawn fields
  txd_traffic_gen gen;
  txd_seg seg;

  function new(txd_traffic_cfg cfg, txd_traffic_gen gen);
    this.cfg = cfg;
    this.gen = gen;
  endfunction

  // Draw the weighted fields here, each at its own rate among the values that the fields drawn
  // before it leave open, so a field named first in an implication keeps its rate. A dist is not
  // used, because the solver of Verilator 5.052 fixes the value that it picks before solving,
  // and randomize() fails there when that value conflicts with an implication.
  function void pre_randomize();
    table_err = 1'b0;
    malformed = 1'b0;
    flow_start = 1'b1;

    // Errors and straddles first
    ctx_err = chance(cfg.ctx_err_pct);
    straddle = !ctx_err && chance(cfg.straddle_pct);
    if (!some_kind_fits()) straddle = 1'b0;
    table_err = chance(cfg.table_err_pct);
    if (!some_kind_fits()) table_err = 1'b0;
    malformed = !ctx_err && !straddle && !table_err && chance(cfg.malformed_pct);
    if (!some_kind_fits()) malformed = 1'b0;
    reg_err = chance(cfg.reg_err_pct);

    // A closed flow normally starts, and an open one restarts only rarely
    flow_end = !straddle && chance(cfg.end_pct);
    flow_start = flow_open ? chance(1) : !chance(cfg.no_start_pct);

    // Length kind among those that fit
    len_kind = pick_len_kind();
  endfunction

  function bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function txd_len_kind_e pick_len_kind();
    int unsigned total = 0;
    int unsigned ticket;
    foreach (cfg.len_weight[kind]) if (fits(txd_len_kind_e'(kind))) total += cfg.len_weight[kind];
    if (total == 0) return LEN_MID;
    ticket = $urandom_range(total - 1);
    foreach (cfg.len_weight[kind]) begin
      if (!fits(txd_len_kind_e'(kind))) continue;
      if (ticket < cfg.len_weight[kind]) return txd_len_kind_e'(kind);
      ticket -= cfg.len_weight[kind];
    end
    return LEN_MID;
  endfunction

  function bit some_kind_fits();
    foreach (cfg.len_weight[kind]) if (cfg.len_weight[kind] > 0 && fits(txd_len_kind_e'(kind))) return 1'b1;
    return 1'b0;
  endfunction

  // True when a length of this kind meets the constraints with the fields drawn so far
  function bit fits(txd_len_kind_e kind);
    int unsigned shortest;
    int unsigned longest;
    if (cfg.fixed_range) begin
      shortest = cfg.len_min;
      longest = cfg.len_max;
    end else begin
      case (kind)
        LEN_ZERO: {shortest, longest} = {32'd0, 32'd0};
        LEN_ONE: {shortest, longest} = {32'd1, 32'd1};
        LEN_SHORT: {shortest, longest} = {32'd2, 32'd63};
        LEN_64: {shortest, longest} = {32'd64, 32'd64};
        LEN_MID: {shortest, longest} = {32'd65, 32'd1499};
        LEN_1500: {shortest, longest} = {32'd1500, 32'd1500};
        LEN_LONG: {shortest, longest} = {32'd1501, 32'd4000};
        default: {shortest, longest} = {32'd65535, 32'd66100};
      endcase
    end
    if (malformed) begin
      if (shortest < 2) shortest = 2;
      if (longest > 4000) longest = 4000;
    end
    if (straddle && shortest < 16) shortest = 16;
    if (table_err && shortest < 64) shortest = 64;
    if (cfg.bulk_svc >= 0 && kind == LEN_OVERSIZE && (flow_open || !flow_start)) return 1'b0;
    return shortest <= longest;
  endfunction

  // Size and fill the payload here, because array size constraints are not portable
  function void post_randomize();
    seg = gen.build(this);
  endfunction
endclass

// Flow pool, payload fill and error bookkeeping
class txd_traffic_gen;
  txd_traffic_cfg cfg;
  txd_traffic item;
  txd_env env;

  typedef struct {
    bit valid;
    bit is_open;
    int unsigned svc;
    byte carry[$];
  } flow_t;

  flow_t flows[];
  byte plants[int unsigned][$][$];
  byte openers[int unsigned][$];
  byte poison[int unsigned][$][$];
  int unsigned next_error_flow;

  // Byte sets and rule shapes of plant_rules.txt
  byte set_members[int unsigned][$];
  int unsigned shape_sets[$];
  int unsigned shape_first[$];
  int unsigned shape_size[$];
  int unsigned rule_first[int unsigned][$];
  int unsigned rule_shapes[int unsigned][$];
  // Rules planted, by their first shape
  bit rules_drawn[longint unsigned];
  longint picked_rule;
  int unsigned oversize_used;

  // Statistics of what was made
  longint unsigned made;
  longint unsigned bytes_made;
  longint unsigned planted_bytes;
  longint unsigned straddles;
  longint unsigned ctx_errors;
  longint unsigned table_errors;
  longint unsigned reg_errors;
  longint unsigned len_kinds[8];
  longint unsigned starts;
  longint unsigned ends;
  longint unsigned missing_starts;
  longint unsigned malformed;
  longint unsigned payload_errors;
  longint unsigned length_errors;
  longint unsigned maximum_lengths;
  int unsigned randomize_fails;

  // Planted bytes still owed to the rate when plants are spread
  real plant_credit;
  int unsigned seg_planted;

  // Flows and lengths of the segments made since the last clear_window()
  longint unsigned window_made;
  longint unsigned window_bytes;
  longint unsigned window_planted;
  int unsigned window_min_len;
  int unsigned window_max_len;
  bit window_flows[int unsigned];

  function new(txd_env env, txd_traffic_cfg cfg);
    this.env = env;
    this.cfg = cfg;
    item = new(cfg, this);
    flows = new[cfg.num_flows];
    next_error_flow = (cfg.first_flow + cfg.num_flows * cfg.flow_stride + 1) & ~1;
    clear_window();
  endfunction

  function int unsigned flow_id(int unsigned slot);
    return cfg.first_flow + slot * cfg.flow_stride;
  endfunction

  // Read SVC HEXBYTES lines: the case's match strings, or its flow openers
  function int load_strings(string path, bit as_opener);
    int fd = $fopen(path, "r");
    string text;
    int count = 0;
    if (fd == 0) return -1;
    while ($fgets(text, fd)) begin
      int unsigned svc;
      string hex;
      byte bytes[$];
      if ($sscanf(text, "%h %s", svc, hex) != 2) continue;
      for (int i = 0; i + 1 < hex.len(); i += 2) begin
        bytes.push_back(byte'(env.cs.nibble(hex[i]) * 16 + env.cs.nibble(hex[i+1])));
      end
      if (as_opener) openers[svc] = bytes;
      else plants[svc].push_back(bytes);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // Split a line into its words
  function void split_words(string text, output string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] inside {8'h20, 8'h09, 8'h0A, 8'h0D}) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(text[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  // Read the S and R lines of plant_rules.txt
  function int load_rules(string path);
    int fd = $fopen(path, "r");
    string text;
    string words[$];
    int count = 0;
    if (fd == 0) return -1;
    while ($fgets(text, fd)) begin
      split_words(text, words);
      if (words.size() == 3 && words[0] == "S") begin
        bit [255:0] mask;
        byte members[$];
        void'($sscanf(words[2], "%h", mask));
        for (int value = 0; value < 256; value++) if (mask[value]) members.push_back(byte'(value));
        set_members[words[1].atohex()] = members;
      end else if (words.size() == 3 && words[0] == "A") begin
        // A class whose groups are those of an earlier class shares its rules
        int unsigned svc = words[1].atohex();
        int unsigned first = words[2].atohex();
        if (!rule_first.exists(first)) begin
          tb_error({"plant_rules.txt: alias of a class with no rules in ", text});
          continue;
        end
        rule_first[svc] = rule_first[first];
        rule_shapes[svc] = rule_shapes[first];
      end else if (words.size() >= 4 && words[0] == "R") begin
        int unsigned svc = words[1].atohex();
        int unsigned rule = words[2].atohex();
        int unsigned firsts[$];
        int unsigned counts[$];

        // Start a rule at its first shape, else add the shape to it
        if (rule_first.exists(svc)) begin
          firsts = rule_first[svc];
          counts = rule_shapes[svc];
        end
        if (rule == firsts.size()) begin
          firsts.push_back(shape_first.size());
          counts.push_back(0);
        end else if (rule + 1 != firsts.size()) begin
          tb_error({"plant_rules.txt: rule out of order in ", text});
          continue;
        end
        counts[rule]++;
        rule_first[svc] = firsts;
        rule_shapes[svc] = counts;

        shape_first.push_back(shape_sets.size());
        shape_size.push_back(words.size() - 3);
        for (int i = 3; i < words.size(); i++) begin
          int unsigned index = words[i].atohex();
          if (!set_members.exists(index) || set_members[index].size() == 0) begin
            tb_error({"plant_rules.txt: unknown or empty byte set in ", text});
          end
          shape_sets.push_back(index);
        end
        count++;
      end
    end
    $fclose(fd);
    return count;
  endfunction

  function bit load(string dir);
    int count = load_strings({dir, "/plants.txt"}, 1'b0);
    if (count <= 0) begin
      tb_error({"no match strings in ", dir, "/plants.txt"});
      return 1'b0;
    end
    if (cfg.plant_rules) begin
      int shapes = load_rules({dir, "/plant_rules.txt"});
      bit counted[int unsigned];
      if (shapes <= 0) begin
        tb_error({"no rule shapes in ", dir, "/plant_rules.txt"});
        return 1'b0;
      end
      foreach (rule_first[svc]) foreach (rule_first[svc][rule]) counted[rule_first[svc][rule]] = 1'b1;
      tb_note($sformatf("traffic: plants drawn from %0d rules (%0d shapes, %0d byte sets) of %0d service classes",
                        counted.num(), shapes, set_members.num(), rule_first.num()));
    end
    void'(load_strings({dir, "/openers.txt"}, 1'b1));
    tb_note($sformatf("traffic: %0d match strings for %0d service classes, %0d openers", count,
                      plants.num(), openers.num()));
    return 1'b1;
  endfunction

  // Make the next segment
  function txd_seg next();
    int unsigned slot;
    slot = $urandom_range(cfg.num_flows - 1);
    item.flow_open = flows[slot].is_open;
    item.open_svc = flows[slot].svc;
    if (!item.randomize() with {flow_slot == slot;}) begin
      randomize_fails++;
      tb_error("traffic: randomize() failed");
      return null;
    end
    return item.seg;
  endfunction

  // Called from post_randomize() of the item
  function txd_seg build(txd_traffic drawn);
    txd_seg seg;
    if (drawn.len_kind == LEN_OVERSIZE && !cfg.fixed_range) begin
      if (oversize_used >= cfg.oversize_budget) begin
        drawn.length = 1500;
        drawn.len_kind = LEN_1500;
      end else begin
        oversize_used++;
      end
    end
    seg = drawn.ctx_err ? error_flow_segment() : fill(drawn.flow_slot);
    if (env.lookaside) as_descriptor(seg);
    count(seg);
    return seg;
  endfunction

  // A descriptor has no malformed framing and no length above 65,535 to truncate. Its payload read
  // fails in place of the malformation, and an oversize length gives len_err or, every other time,
  // the largest length that is scanned.
  function void as_descriptor(txd_seg seg);
    if (seg.malformed) begin
      seg.malformed = 1'b0;
      seg.dma_error = 1'b1;
      payload_errors++;
    end
    if (seg.length() > MAX_SEG_BYTES) begin
      if (length_errors > maximum_lengths) begin
        seg.payload = seg.payload[0:MAX_SEG_BYTES-1];
        maximum_lengths++;
      end else begin
        seg.len_error = 1'b1;
        seg.desc_length = seg.length();
        seg.payload.delete();
        length_errors++;
      end
    end
  endfunction

  // A fresh flow whose context read fails; its one segment ends it, so its ID is never reused
  function txd_seg error_flow_segment();
    txd_seg seg = new(next_error_flow++, item.svc, 1'b0, 1'b1);
    longint base = env.sb.ctx_base;
    longint line = (base + 32 * longint'(seg.flow_id)) >> 6;
    env.dram.add_error(line, line, 1'b1, 1'b0);
    seg.ctx_restart = 1'b1;
    fill_bytes(seg, item.length > 4000 ? 1500 : item.length);
    ctx_errors++;
    return seg;
  endfunction

  function txd_seg fill(int unsigned slot);
    txd_seg seg;
    bit start = item.flow_start;
    if (!flows[slot].is_open && start) flows[slot].svc = item.svc;
    seg = new(flow_id(slot), flows[slot].is_open ? flows[slot].svc : item.svc, start, item.flow_end);
    if (!flows[slot].is_open && !start) missing_starts++;
    if (start) flows[slot].carry.delete();
    seg.malformed = item.malformed;
    fill_bytes(seg, item.length);

    // Open a new flow with its opener
    if (start && openers.exists(seg.svc) && $urandom_range(99) < cfg.open_pct) begin
      place(seg, 0, openers[seg.svc]);
    end

    // Finish a match that the flow's previous segment began
    if (flows[slot].carry.size() > 0 && seg.length() > 0) begin
      place(seg, 0, flows[slot].carry);
      flows[slot].carry.delete();
    end

    // Plant a poisoned string
    if (item.table_err && poison.exists(seg.svc)) begin
      byte text[$] = poison[seg.svc][$urandom_range(poison[seg.svc].size() - 1)];
      place(seg, $urandom_range(seg.length() - text.size()), text);
      table_errors++;
    end

    // Begin a match that the next segment finishes
    if (item.straddle && plants.exists(seg.svc)) begin
      byte text[$] = plants[seg.svc][$urandom_range(plants[seg.svc].size() - 1)];
      if (text.size() >= 2) begin
        int unsigned cut = $urandom_range(text.size() - 1, 1);
        byte head[$] = text[0:cut-1];
        if (head.size() < seg.length()) begin
          place(seg, seg.length() - head.size(), head);
          flows[slot].carry = text[cut:$];
          straddles++;
        end
      end
    end

    flows[slot].is_open = !item.flow_end;
    flows[slot].svc = seg.svc;
    return seg;
  endfunction

  function bit has_plants(int unsigned svc);
    if (cfg.plant_rules) return rule_first.exists(svc) && rule_first[svc].size() > 0;
    return plants.exists(svc);
  endfunction

  // A fixed match string of the case, or a fresh string of a rule drawn from all of the class's rules
  // with the rule's first shape in picked_rule
  function void pick_plant(int unsigned svc, output byte text[$]);
    int unsigned rule;
    int unsigned shape;
    picked_rule = -1;
    if (!cfg.plant_rules) begin
      text = plants[svc][$urandom_range(plants[svc].size() - 1)];
      return;
    end
    text.delete();
    rule = $urandom_range(rule_first[svc].size() - 1);
    shape = rule_first[svc][rule] + $urandom_range(rule_shapes[svc][rule] - 1);
    picked_rule = rule_first[svc][rule];
    for (int i = 0; i < shape_size[shape]; i++) begin
      int unsigned index = shape_sets[shape_first[shape] + i];
      text.push_back(set_members[index][$urandom_range(set_members[index].size() - 1)]);
    end
  endfunction

  // Count the rule of the last string picked as planted
  function void mark_planted();
    if (picked_rule >= 0) rules_drawn[picked_rule] = 1'b1;
  endfunction

  // Random bytes with matches planted at the configured rate
  function void fill_bytes(txd_seg seg, int unsigned length);
    int unsigned target;
    int unsigned planted = 0;
    int unsigned tries = 0;
    seg.fill_random(length);
    if (cfg.seg_plant_pct > 0) begin
      if ($urandom_range(99) < cfg.seg_plant_pct) segment_plant(seg, length);
      return;
    end
    if (cfg.spread_plants) begin
      spread_plant(seg, length);
      return;
    end
    if (!has_plants(seg.svc) || length == 0) return;
    target = (length * cfg.plant_per_mille + $urandom_range(999)) / 1000;
    while (planted < target && tries++ < 20) begin
      byte text[$];
      pick_plant(seg.svc, text);
      if (text.size() > length) continue;
      place(seg, $urandom_range(length - text.size()), text);
      mark_planted();
      planted += text.size();
    end
    planted_bytes += planted;
    seg_planted += planted;
  endfunction

  // Plant whole strings while the bytes owed cover them, and one more with a chance of the
  // bytes owed over its length, so that the planted share of the traffic stays at the rate.
  // The strings go in random order at random gaps and never overlap.
  function void spread_plant(txd_seg seg, int unsigned length);
    byte picked[$][$];
    int unsigned total = 0;
    int unsigned offset = 0;
    int unsigned spare;
    plant_credit += real'(length) * real'(cfg.plant_per_mille) / 1000.0;
    if (!has_plants(seg.svc) || length == 0) return;
    forever begin
      byte text[$];
      real chance;
      pick_plant(seg.svc, text);
      chance = plant_credit / real'(text.size());
      if (text.size() == 0 || total + text.size() > length) break;
      if (chance < 1.0 && real'($urandom_range(999_999)) >= chance * 1_000_000.0) break;
      picked.push_back(text);
      mark_planted();
      total += text.size();
      plant_credit -= real'(text.size());
      if (chance < 1.0) break;
    end
    spare = length - total;
    foreach (picked[i]) begin
      int unsigned gap = $urandom_range(spare / (picked.size() - i));
      offset += gap;
      spare -= gap;
      place(seg, offset, picked[i]);
      offset += picked[i].size();
    end
    planted_bytes += total;
    seg_planted += total;
  endfunction

  // Plant whole strings at random offsets, where they may overlap, until seg_plant_per_mille of
  // the segment is written. Without seg_plant_until, a string longer than the bytes still owed is
  // planted only with a chance of the bytes owed over its length, so the share holds on average.
  function void segment_plant(txd_seg seg, int unsigned length);
    real owed = real'(length) * real'(cfg.seg_plant_per_mille) / 1000.0;
    int unsigned total = 0;
    int unsigned tries = 0;
    if (!has_plants(seg.svc) || length == 0) return;
    while (owed > 0.0 && tries++ < 100) begin
      byte text[$];
      pick_plant(seg.svc, text);
      if (text.size() == 0 || text.size() > length) continue;
      if (!cfg.seg_plant_until && real'(text.size()) > owed
          && real'($urandom_range(999_999)) >= owed / real'(text.size()) * 1_000_000.0) begin
        break;
      end
      place(seg, $urandom_range(length - text.size()), text);
      mark_planted();
      total += text.size();
      owed -= real'(text.size());
    end
    planted_bytes += total;
    seg_planted += total;
  endfunction

  function void place(txd_seg seg, int unsigned offset, byte text[$]);
    for (int i = 0; i < text.size() && offset + i < seg.length(); i++) seg.payload[offset+i] = text[i];
  endfunction

  function void count(txd_seg seg);
    made++;
    bytes_made += seg.length();
    window_made++;
    window_bytes += seg.length();
    window_planted += seg_planted;
    seg_planted = 0;
    window_flows[seg.flow_id] = 1'b1;
    if (seg.length() < window_min_len) window_min_len = seg.length();
    if (seg.length() > window_max_len) window_max_len = seg.length();
    len_kinds[item.len_kind]++;
    if (seg.flow_start) starts++;
    if (seg.flow_end) ends++;
    if (seg.malformed) malformed++;
    if (item.reg_err) reg_errors++;
  endfunction

  // Start the counts of one measuring window
  function void clear_window();
    window_made = 0;
    window_bytes = 0;
    window_planted = 0;
    window_min_len = '1;
    window_max_len = 0;
    window_flows.delete();
  endfunction

  // Flows opened and not ended
  function int unsigned open_flows();
    int unsigned count = 0;
    foreach (flows[slot]) if (flows[slot].is_open) count++;
    return count;
  endfunction

  function string summary();
    if (env.lookaside) begin
      return $sformatf("%s; descriptors: %0d payload read errors, %0d length errors, %0d of the largest length",
                       mix_summary(), payload_errors, length_errors, maximum_lengths);
    end
    return mix_summary();
  endfunction

  function string mix_summary();
    return $sformatf({"traffic made: %0d segments, %0d bytes, %0d planted bytes, %0d straddles, ",
                      "%0d starts, %0d ends, %0d without start, %0d malformed, %0d context read errors, ",
                      "%0d poisoned plants, %0d refused register writes; lengths 0:%0d 1:%0d short:%0d ",
                      "64:%0d mid:%0d 1500:%0d long:%0d oversize:%0d"},
                     made, bytes_made, planted_bytes, straddles, starts, ends, missing_starts,
                     malformed, ctx_errors, table_errors, reg_errors, len_kinds[0], len_kinds[1],
                     len_kinds[2], len_kinds[3], len_kinds[4], len_kinds[5], len_kinds[6],
                     len_kinds[7]);
  endfunction
endclass
