// Transition pipeline testbench

module tb_xpipe;

  import txd_pkg::*;
  import txd_cluster_pkg::*;
  import xpipe_tb_pkg::*;

  localparam int LANES = NUM_LANES;
  localparam int ENTRIES = LANE_THREADS;
  localparam int MAX_TABLES = 8;
  localparam int HISTORY = 8;
  localparam int BANKS = 64;
  localparam int HOT_WORDS = 4;
  localparam int LATENCY = 5;

  typedef enum int {
    POLICY_IDLE,
    POLICY_RANDOM,
    POLICY_DIRECTED
  } policy_e;

  logic                 clk;
  logic                 rst_n;
  logic     [LANES-1:0] issue_valid;
  issue_t               issue          [LANES];
  class_t               issue_cls      [LANES];
  logic     [LANES-1:0] early_valid;
  result_t              early          [LANES];
  logic     [LANES-1:0] result_valid;
  result_t              result         [LANES];
  logic     [LANES-1:0] wake_valid;
  logic     [LANES-1:0] wake_ready;
  wake_t                wake           [LANES];
  logic     [LANES-1:0] wake_load;
  wake_t                wake_load_wake [LANES];
  logic                 l2_req_valid;
  logic                 l2_req_open;
  logic  [L2_BANKS-1:0] l2_req_credit;
  l2_req_t              l2_req;
  logic                 l2_resp_valid;
  logic                 l2_resp_ready;
  l2_resp_t             l2_resp;
  logic                 l1_clear;
  logic                 l1_clear_slot;
  logic     [      7:0] stat_losers;
  logic     [      7:0] stat_misses;
  logic                 stat_mshr_full;

  // No hot rows here: every step goes to the L1
  hot_desc_t            hot_desc       [NUM_VSLOTS] [NUM_GROUPS];
  logic     [LANES-1:0] hot_valid;
  class_t               hot_bank       [LANES];
  hot_addr_t            hot_addr       [LANES];
  word_t                hot_word       [LANES];

  initial begin
    foreach (hot_desc[s, g]) hot_desc[s][g] = '0;
    foreach (hot_word[l]) hot_word[l] = '0;
  end

  txd_xpipe #(
      .CLUSTER_ID(0)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s0_valid      (issue_valid),
      .i_s0_issue      (issue),
      .i_issue_cls     (issue_cls),
      .i_issue_cls_hold('0),
      .i_issue_cls_fail('0),
      .i_hot_desc      (hot_desc),
      .i_hot_invalid   ('0),
      .o_hot_valid     (hot_valid),
      .o_hot_bank      (hot_bank),
      .o_hot_addr      (hot_addr),
      .i_hot_served    ('0),
      .i_hot_word      (hot_word),
      .i_hot_err       ('0),
      .o_result_valid  (early_valid),
      .o_result        (early),
      .i_wake_ready    (wake_ready),
      .o_wake_load     (wake_load),
      .o_wake_load_wake(wake_load_wake),
      .o_l2_req_valid  (l2_req_valid),
      .o_l2_req        (l2_req),
      .i_l2_req_open   (l2_req_open),
      .i_l2_req_credit (l2_req_credit),
      .i_l2_resp_valid (l2_resp_valid),
      .o_l2_resp_ready (l2_resp_ready),
      .i_l2_resp       (l2_resp),
      .i_l1_clear      (l1_clear),
      .i_l1_clear_slot (l1_clear_slot),
      .i_l1_inject     (1'b0),
      .i_l1_inject_index('0),
      .o_l1_injected   (),
      .o_par_l1_report (),
      .o_stat_losers   (stat_losers),
      .o_stat_misses   (stat_misses),
      .o_stat_mshr_full(stat_mshr_full)
  );

  // Send the class a cycle after the step, as the class RAM of the collector does
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) issue_cls[l] <= issue[l].cls;
  end

  // Open the L2 request port a few cycles after reset, as the banks finish their walks
  logic [2:0] open_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_count  <= '0;
      l2_req_open <= 1'b0;
    end else begin
      if (open_count != '1) open_count <= open_count + 1'b1;
      l2_req_open <= open_count == '1;
    end
  end

  // Register the results as the lane write-back does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= '0;
    end else begin
      result_valid <= early_valid;
    end
    result <= early;
  end

  // Hold each lane's wake as the lane write-back does
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (!rst_n) begin
        wake_valid[l] <= 1'b0;
      end else if (wake_load[l]) begin
        wake_valid[l] <= 1'b1;
      end else if (wake_ready[l]) begin
        wake_valid[l] <= 1'b0;
      end
      if (wake_load[l]) wake[l] <= wake_load_wake[l];
      if (rst_n && wake_load[l] && wake_valid[l] && !wake_ready[l]) begin
        $error("lane %0d wake loaded over one that was not taken", l);
      end
    end
  end

  // Settings
  string                mode;
  int                   run_cycles;
  int                   max_cycles;
  int                   reset_at;
  int                   issue_percent;
  int                   wake_percent;
  int                   hot_percent;
  xpipe_l2_model        l2;

  // Tables
  int                   tables;
  bit                   table_slot         [MAX_TABLES];
  logic          [39:0] table_base         [MAX_TABLES];
  int                   table_state_bits   [MAX_TABLES];
  int                   table_row_shift    [MAX_TABLES];
  int                   bank_load          [     BANKS];
  int                   hot_table          [ HOT_WORDS];
  int                   hot_state          [ HOT_WORDS];
  int                   hot_class          [ HOT_WORDS];

  // Threads
  bit                   has_step           [     LANES] [ENTRIES];
  bit                   busy               [     LANES] [ENTRIES];
  bit                   parked             [     LANES] [ENTRIES];
  int                   step_table         [     LANES] [ENTRIES];
  int                   step_state         [     LANES] [ENTRIES];
  int                   step_class         [     LANES] [ENTRIES];
  logic          [39:0] parked_addr        [     LANES] [ENTRIES];
  bit                   parked_slot        [     LANES] [ENTRIES];

  // Issues in flight
  bit                   h_valid            [   HISTORY] [  LANES];
  int                   h_entry            [   HISTORY] [  LANES];
  logic          [39:0] h_addr             [   HISTORY] [  LANES];
  bit                   h_slot             [   HISTORY] [  LANES];
  int                   h_bank             [   HISTORY] [  LANES];
  bit                   h_resident         [   HISTORY] [  LANES];
  bit                   h_must_miss        [   HISTORY] [  LANES];
  bit                   h_pending          [   HISTORY] [  LANES];
  bit                   h_hot              [   HISTORY];

  // Line state known to the model
  bit                   resident           [string];
  bit                   must_miss          [string];
  longint               fill_taken_at      [string];

  // Run state
  longint               cycle;
  policy_e              policy;
  bit                   hot;
  bit                   clear_request;
  bit                   clear_slot_request;
  int                   errors;
  string                first_error;

  // Coverage
  int                   n_issued;
  int                   n_hits;
  int                   n_lost;
  int                   n_parked;
  int                   n_wakes;
  int                   n_err_wakes;
  int                   n_broadcast_hits;
  int                   n_broadcast_parks;
  int                   n_conflicts;
  int                   n_mshr_full;
  int                   n_pending_joins;
  int                   n_fill_races;
  int                   n_clears;
  int                   n_resets;
  int                   n_same_line_rounds;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Report a failed check
  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Fold a line address into a bank, written apart from the design's own function
  function automatic int fold_bank(logic [33:0] line);
    logic [5:0] hash;
    hash = '0;
    for (int i = 0; i < 34; i++) hash[i%6] ^= line[i];
    return int'(hash);
  endfunction

  // Produce the table word at an address
  function automatic logic [31:0] table_word(bit slot, logic [39:0] addr);
    logic [63:0] x;
    x = {23'd0, slot, addr} * 64'h9E37_79B9_7F4A_7C15;
    x ^= x >> 29;
    x *= 64'hBF58_476D_1CE4_E5B9;
    x ^= x >> 32;
    return x[31:0];
  endfunction

  function automatic line_t table_line(bit slot, logic [33:0] line);
    line_t data;
    for (int w = 0; w < 16; w++) begin
      data[w*32+:32] = table_word(slot, {line, 6'(w * 4)});
    end
    return data;
  endfunction

  function automatic logic [39:0] entry_addr(int t, int state, int cls);
    return table_base[t] | (40'(state) << (table_row_shift[t] + 2)) | (40'(cls) << 2);
  endfunction

  function automatic string line_key(bit slot, logic [39:0] addr);
    return xpipe_l2_model::key(slot, addr[39:6]);
  endfunction

  function automatic bit evictable(logic [39:0] addr);
    return bank_load[fold_bank(addr[39:6])] > 2;
  endfunction

  // Build the tables of a mode
  // When the set must stay resident, bases are drawn again until no bank holds more
  // than two of its lines, so no line can be evicted.
  function automatic void build_tables(int count, int bits_min, int bits_max, int shift_min,
                                       int shift_max, bit resident_set);
    bit counted[string];
    int tries;
    tables = count;
    tries  = 0;
    do begin
      counted.delete();
      foreach (bank_load[b]) bank_load[b] = 0;
      for (int t = 0; t < tables; t++) begin
        int size_bits;
        table_slot[t] = t % 2;
        table_state_bits[t] = $urandom_range(bits_max, bits_min);
        table_row_shift[t] = $urandom_range(shift_max, shift_min);
        size_bits = table_state_bits[t] + table_row_shift[t] + 2;
        table_base[t] = {$urandom(), $urandom()};
        table_base[t] &= ~((40'd1 << size_bits) - 1);
        for (longint offset = 0; offset < (longint'(1) << size_bits); offset += 64) begin
          logic [39:0] addr;
          addr = table_base[t] + 40'(offset);
          if (!counted.exists(line_key(table_slot[t], addr))) begin
            counted[line_key(table_slot[t], addr)] = 1;
            bank_load[fold_bank(addr[39:6])]++;
          end
        end
      end
      tries++;
    end while (resident_set && bank_load.max() [0] > 2 && tries < 10000);
    if (resident_set && bank_load.max() [0] > 2)
      fail("no table placement keeps every line resident");
    for (int h = 0; h < HOT_WORDS; h++) begin
      hot_table[h] = $urandom_range(tables - 1);
      hot_state[h] = $urandom_range((1 << table_state_bits[hot_table[h]]) - 1);
      hot_class[h] = $urandom_range((1 << table_row_shift[hot_table[h]]) - 1);
    end
    for (int t = 0; t < tables; t++) begin
      $display("table %0d: slot %0d base %010h state bits %0d row shift %0d", t, table_slot[t],
               table_base[t], table_state_bits[t], table_row_shift[t]);
    end
  endfunction

  // Drop model state at a reset
  function automatic void clear_model();
    for (int l = 0; l < LANES; l++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        busy[l][e] = 0;
        parked[l][e] = 0;
        has_step[l][e] = 0;
      end
    end
    for (int h = 0; h < HISTORY; h++) begin
      for (int l = 0; l < LANES; l++) h_valid[h][l] = 0;
    end
    resident.delete();
    must_miss.delete();
    l2.reset();
  endfunction

  function automatic bit all_idle();
    for (int l = 0; l < LANES; l++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (busy[l][e] || parked[l][e]) return 0;
      end
    end
    return l2.idle() && wake_valid == '0 && l2_req_valid == 1'b0;
  endfunction

  function automatic int parked_count();
    int count = 0;
    for (int l = 0; l < LANES; l++) begin
      for (int e = 0; e < ENTRIES; e++) count += parked[l][e];
    end
    return count;
  endfunction

  function automatic int next_state(int t, logic [31:0] word);
    return int'(word[23:0]) & ((1 << table_state_bits[t]) - 1);
  endfunction

  // Check the results of the issue five cycles back
  function automatic void check_results();
    int h;
    int lost;
    int parks;
    h = int'((cycle - LATENCY) % HISTORY);
    lost = 0;
    parks = 0;
    for (int l = 0; l < LANES; l++) begin
      if (result_valid[l] !== h_valid[h][l]) begin
        fail($sformatf("lane %0d result valid %b, expected %b", l, result_valid[l], h_valid[h][l]));
      end
    end

    // Check each lane on its own
    for (int l = 0; l < LANES; l++) begin
      int e;
      string key;
      if (!h_valid[h][l] || !result_valid[l]) continue;
      e   = h_entry[h][l];
      key = line_key(h_slot[h][l], h_addr[h][l]);
      if (int'(result[l].entry) != e) begin
        fail($sformatf("lane %0d result for entry %0d, issued %0d", l, result[l].entry, e));
        continue;
      end
      busy[l][e] = 0;
      if (fill_taken_at.exists(
              key
          ) && cycle - LATENCY >= fill_taken_at[key] - 3 &&
              cycle - LATENCY <= fill_taken_at[key] + 3 && result[l].outcome != STEP_LOST) begin
        n_fill_races++;
      end
      case (result[l].outcome)
        STEP_HIT: begin
          logic [31:0] expected;
          expected = table_word(h_slot[h][l], h_addr[h][l]);
          n_hits++;
          if (result[l].word !== expected) begin
            fail($sformatf(
                 "lane %0d hit at %010h slot %0d returned %08h, table holds %08h",
                 l,
                 h_addr[h][l],
                 h_slot[h][l],
                 result[l].word,
                 expected
                 ));
          end
          if (h_must_miss[h][l]) begin
            fail($sformatf("lane %0d hit line %s after its slot was cleared", l, key));
          end
          if (!evictable(h_addr[h][l])) resident[key] = 1;
          step_state[l][e] = next_state(step_table[l][e], result[l].word);
          has_step[l][e]   = 0;
        end
        STEP_PARKED: begin
          n_parked++;
          parks++;
          if (h_resident[h][l]) begin
            fail($sformatf("lane %0d missed on line %s that is resident", l, key));
          end
          if (h_hot[h]) fail($sformatf("lane %0d parked during the resident phase", l));
          if (h_pending[h][l]) n_pending_joins++;
          if (must_miss.exists(key)) must_miss.delete(key);
          parked[l][e] = 1;
          parked_addr[l][e] = h_addr[h][l];
          parked_slot[l][e] = h_slot[h][l];
        end
        STEP_LOST: begin
          n_lost++;
          lost++;
        end
        default: fail($sformatf("lane %0d result outcome %0d undefined", l, result[l].outcome));
      endcase
    end

    // Check bank arbitration and broadcast
    for (int b = 0; b < BANKS; b++) begin
      int requested;
      int served;
      int lost_here;
      logic [39:0] served_addr;
      bit served_slot;
      step_outcome_e served_outcome;
      requested = 0;
      served = 0;
      lost_here = 0;
      for (int l = 0; l < LANES; l++) begin
        if (!h_valid[h][l] || h_bank[h][l] != b) continue;
        requested++;
        if (result[l].outcome == STEP_LOST) begin
          lost_here++;
        end else if (served == 0) begin
          served = 1;
          served_addr = h_addr[h][l];
          served_slot = h_slot[h][l];
          served_outcome = result[l].outcome;
        end else begin
          served++;
          if (h_addr[h][l][39:2] != served_addr[39:2] || h_slot[h][l] != served_slot) begin
            fail($sformatf("bank %0d served two different words in one cycle", b));
          end
          if (result[l].outcome != served_outcome) begin
            fail($sformatf("bank %0d lanes of one word got different outcomes", b));
          end
        end
      end
      if (requested == 0) continue;
      if (served > 0) begin
        for (int l = 0; l < LANES; l++) begin
          if (h_valid[h][l] && h_bank[h][l] == b && result[l].outcome == STEP_LOST
              && h_addr[h][l][39:2] == served_addr[39:2] && h_slot[h][l] == served_slot) begin
            fail($sformatf("lane %0d lost although bank %0d served its word", l, b));
          end
        end
        if (served > 1 && served_outcome == STEP_HIT) n_broadcast_hits++;
        if (served > 1 && served_outcome == STEP_PARKED) n_broadcast_parks++;
        if (lost_here > 0) n_conflicts++;
      end else if (h_hot[h]) begin
        fail($sformatf("bank %0d served no lane while every line was resident", b));
      end
    end

    // Check the counters
    if (int'(stat_losers) != lost)
      fail($sformatf("loser count %0d, expected %0d", stat_losers, lost));
    if (int'(stat_misses) != parks)
      fail($sformatf("miss count %0d, expected %0d", stat_misses, parks));
    if (stat_mshr_full) begin
      n_mshr_full++;
      if (hot) fail("MSHR-full flag during the resident phase");
    end
  endfunction

  // Take wake-ups
  function automatic void take_wakes();
    for (int l = 0; l < LANES; l++) begin
      wake_ready[l] = $urandom_range(99) < wake_percent;
      if (wake_valid[l] && wake_ready[l]) begin
        int e;
        string key;
        e = int'(wake[l].entry);
        n_wakes++;
        if (!parked[l][e]) begin
          fail($sformatf("lane %0d wake for entry %0d that is not parked", l, e));
          continue;
        end
        key = line_key(parked_slot[l][e], parked_addr[l][e]);
        parked[l][e] = 0;
        has_step[l][e] = 0;
        if (wake[l].err) begin
          n_err_wakes++;
          if (!l2.had_err_fill(parked_slot[l][e], parked_addr[l][e][39:6])) begin
            fail($sformatf("lane %0d error wake for line %s that had no error fill", l, key));
          end
          step_state[l][e] = 0;
        end else begin
          logic [31:0] expected;
          expected = table_word(parked_slot[l][e], parked_addr[l][e]);
          if (wake[l].word !== expected) begin
            fail($sformatf(
                 "lane %0d wake at %010h returned %08h, table holds %08h",
                 l,
                 parked_addr[l][e],
                 wake[l].word,
                 expected
                 ));
          end
          if (!evictable(parked_addr[l][e])) resident[key] = 1;
          step_state[l][e] = next_state(step_table[l][e], wake[l].word);
        end
      end
    end
  endfunction

  // Serve line requests and fills
  function automatic void serve_l2();
    string message;
    l2_req_credit = l2.credit_pulses(cycle);
    if (l2_req_valid) begin
      if (!l2_req_open) fail("line request before the L2 is open");
      message = l2.spend(l2_req.line, cycle);
      if (message != "") fail(message);
      message = l2.accept(int'(l2_req.tag), l2_req.line, l2_req.slot, cycle);
      if (message != "") fail(message);
      if (hot) fail("line request during the resident phase");
    end
    l2.choose(cycle);
    l2_resp_valid = l2.presenting;
    if (l2.presenting) begin
      l2_resp.tag = req_tag_t'(l2.current.tag);
      l2_resp.err = l2.current.err;
      l2_resp.data = l2.current.err ? line_t'({16{$urandom()}}) :
          table_line(l2.current.slot, l2.current.line);
      if (l2_resp_ready) begin
        fill_taken_at[xpipe_l2_model::key(l2.current.slot, l2.current.line)] = cycle;
        l2.taken();
      end
    end
  endfunction

  // Choose a new step for a thread
  function automatic void new_step(int l, int e);
    int t;
    if ($urandom_range(99) < hot_percent) begin
      int pick = $urandom_range(HOT_WORDS - 1);
      step_table[l][e] = hot_table[pick];
      step_state[l][e] = hot_state[pick];
      step_class[l][e] = hot_class[pick];
    end else begin
      t = $urandom_range(tables - 1);
      step_table[l][e] = t;
      step_state[l][e] = $urandom_range((1 << table_state_bits[t]) - 1);
      step_class[l][e] = $urandom_range((1 << table_row_shift[t]) - 1);
    end
    has_step[l][e] = 1;
  endfunction

  // Drive one lane step
  function automatic void drive_issue(int l, int e);
    int t;
    int h;
    logic [39:0] addr;
    string key;
    t = step_table[l][e];
    h = int'(cycle % HISTORY);
    addr = entry_addr(t, step_state[l][e], step_class[l][e]);
    key = line_key(table_slot[t], addr);
    issue_valid[l] = 1'b1;
    issue[l] = '0;
    issue[l].entry = entry_t'(e);
    issue[l].svec.state = state_t'(step_state[l][e]);
    issue[l].svec.slot = table_slot[t];
    issue[l].svec.group = group_t'(t);
    issue[l].cls = class_t'(step_class[l][e]);
    issue[l].table_base = table_base[t];
    issue[l].row_shift = ROW_SHIFT_W'(table_row_shift[t]);
    issue[l].base_hash = bank_hash_t'(fold_bank(table_base[t][39:6]));
    busy[l][e] = 1;
    h_valid[h][l] = 1;
    h_entry[h][l] = e;
    h_addr[h][l] = addr;
    h_slot[h][l] = table_slot[t];
    h_bank[h][l] = fold_bank(addr[39:6]);
    h_resident[h][l] = resident.exists(key);
    h_must_miss[h][l] = must_miss.exists(key);
    h_pending[h][l] = 0;
    foreach (l2.pending[i]) begin
      if (l2.pending[i].line == addr[39:6] && l2.pending[i].slot == table_slot[t]) begin
        h_pending[h][l] = 1;
      end
    end
    n_issued++;
  endfunction

  // Issue lanes by the current policy
  function automatic void issue_lanes();
    int h;
    h = int'(cycle % HISTORY);
    h_hot[h] = hot;
    issue_valid = '0;
    for (int l = 0; l < LANES; l++) begin
      int idle[$];
      h_valid[h][l] = 0;
      if (policy == POLICY_IDLE) continue;
      for (int e = 0; e < ENTRIES; e++) begin
        if (!busy[l][e] && !parked[l][e] && (policy == POLICY_RANDOM || has_step[l][e])) begin
          idle.push_back(e);
        end
      end
      if (idle.size() == 0) continue;
      if (policy == POLICY_RANDOM) begin
        int e;
        if ($urandom_range(99) >= issue_percent) continue;
        e = idle[$urandom_range(idle.size()-1)];
        if (!has_step[l][e]) new_step(l, e);
        drive_issue(l, e);
      end else begin
        drive_issue(l, idle[0]);
      end
    end
  endfunction

  // Clear the L1 lines of one slot in the model
  function automatic void model_clear(bit slot);
    string keys[$];
    foreach (resident[key]) begin
      if (key.substr(0, 0) == (slot ? "1" : "0")) keys.push_back(key);
    end
    foreach (keys[i]) begin
      resident.delete(keys[i]);
      must_miss[keys[i]] = 1;
    end
    for (int h = 0; h < HISTORY; h++) begin
      for (int l = 0; l < LANES; l++) begin
        if (h_valid[h][l] && h_slot[h][l] == slot) begin
          h_resident[h][l] = 0;
          if (h == int'(cycle % HISTORY) || h == int'((cycle - 1) % HISTORY)) begin
            h_must_miss[h][l] = 1;
          end
        end
      end
    end
  endfunction

  // Run one cycle of the environment
  task automatic step();
    @(negedge clk);
    if (cycle >= max_cycles) begin
      fail($sformatf("watchdog: %0d cycles, %0d steps still parked", cycle, parked_count()));
      finish();
    end
    if (rst_n) begin
      check_results();
      take_wakes();
      serve_l2();
      issue_lanes();
      l1_clear = clear_request;
      l1_clear_slot = clear_slot_request;
      if (clear_request) begin
        model_clear(clear_slot_request);
        n_clears++;
      end
      clear_request = 0;
    end else begin
      if (result_valid != '0 || wake_valid != '0 || l2_req_valid || l2_resp_ready) begin
        fail("output valid or fill ready during reset");
      end
    end
    cycle++;
    if (cycle % 2000 == 0) begin
      $display("cycle %0d: %0d steps, %0d hits, %0d lost, %0d parked, %0d wakes, %0d line requests",
               cycle, n_issued, n_hits, n_lost, n_parked, n_wakes, l2.requests);
    end
  endtask

  task automatic run(int count);
    repeat (count) step();
  endtask

  // Stop issuing until every step has ended and the L2 is idle
  task automatic drain(int limit);
    policy_e saved;
    int waited;
    saved  = policy;
    policy = POLICY_IDLE;
    waited = 0;
    while (!all_idle() || waited < LATENCY + 1) begin
      step();
      waited++;
      if (waited > limit) begin
        fail($sformatf("drain: %0d steps still parked after %0d cycles", parked_count(), limit));
        finish();
      end
    end
    policy = saved;
  endtask

  // Hold the reset for a few cycles
  task automatic apply_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    issue_valid = '0;
    l2_resp_valid = 1'b0;
    l2_req_credit = '0;
    wake_ready = '0;
    l1_clear = 1'b0;
    clear_model();
    repeat (length) begin
      cycle++;
      @(negedge clk);
      if (result_valid != '0 || wake_valid != '0 || l2_req_valid || l2_resp_ready) begin
        fail("output valid or fill ready during reset");
      end
    end
    rst_n = 1'b1;
    n_resets++;

    // Issue in the first cycle after the reset
    check_after_negedge();
  endtask

  // Warm every line of the set into the L1
  task automatic warm_up();
    int saved_hot;
    saved_hot = hot_percent;
    hot_percent = 0;
    policy = POLICY_RANDOM;
    while (resident.size() < lines_in_set()) begin
      run(100);
    end
    drain(20000);
    hot_percent = saved_hot;
    $display("cycle %0d: %0d lines resident", cycle, resident.size());
  endtask

  function automatic int lines_in_set();
    bit seen[string];
    for (int t = 0; t < tables; t++) begin
      int size_bits = table_state_bits[t] + table_row_shift[t] + 2;
      for (longint offset = 0; offset < (longint'(1) << size_bits); offset += 64) begin
        seen[line_key(table_slot[t], table_base[t]+40'(offset))] = 1;
      end
    end
    return seen.size();
  endfunction

  // All lanes step into one cold line in the same cycle
  task automatic same_line_round(bit one_word);
    int t;
    int state;
    int cls;
    logic [39:0] addr;
    string key;
    int served;
    t = 0;
    state = n_same_line_rounds % (1 << table_state_bits[t]);
    cls = $urandom_range((1 << table_row_shift[t]) - 1);
    for (int l = 0; l < LANES; l++) begin
      step_table[l][0] = t;
      step_state[l][0] = state;
      step_class[l][0] = one_word ? cls : $urandom_range((1 << table_row_shift[t]) - 1);
      has_step[l][0]   = 1;
    end
    addr   = entry_addr(t, state, 0);
    policy = POLICY_DIRECTED;
    step();
    policy = POLICY_IDLE;
    run(LATENCY - 1);
    served = 0;
    @(negedge clk);
    for (int l = 0; l < LANES; l++) begin
      if (result_valid[l] && result[l].outcome == STEP_PARKED) served++;
      if (result_valid[l] && result[l].outcome == STEP_HIT) begin
        fail("same-line round hit a line that was never filled");
      end
    end
    if (one_word && served != LANES) begin
      fail($sformatf("all lanes asked for one cold word and %0d of %0d parked", served, LANES));
    end
    if (served == 0) fail("same-line round parked no lane");
    policy = POLICY_DIRECTED;
    check_after_negedge();
    while (steps_left()) begin
      step();
      if (cycle > max_cycles) break;
    end
    drain(20000);
    key = line_key(table_slot[t], addr);
    if (l2.requests_per_line[key] != 1) begin
      fail($sformatf("line %s requested %0d times for one cold miss", key, l2.requests_per_line[key]
           ));
    end
    n_same_line_rounds++;
  endtask

  // Reset just after a fill, then miss in the first cycle after the reset
  // The filled MSHR is the lowest one, so the new miss is allocated to it again. The
  // lane must get exactly one wake, with the word of the new line.
  task automatic reset_fill_round(int round);
    int t;
    int old_state;
    int new_state;
    logic [39:0] addr;
    string key;
    int wakes_before;
    int waited;
    t = 0;
    old_state = (2 * round) % (1 << table_state_bits[t]);
    new_state = (2 * round + 1) % (1 << table_state_bits[t]);

    // Miss on one lane and wait for its fill
    step_table[0][0] = t;
    step_state[0][0] = old_state;
    step_class[0][0] = $urandom_range((1 << table_row_shift[t]) - 1);
    has_step[0][0] = 1;
    addr = entry_addr(t, old_state, step_class[0][0]);
    key = line_key(table_slot[t], addr);
    fill_taken_at.delete(key);
    policy = POLICY_DIRECTED;
    step();
    policy = POLICY_IDLE;
    waited = 0;
    while (!fill_taken_at.exists(key)) begin
      step();
      waited++;
      if (waited > 2000) begin
        fail($sformatf("round %0d: fill of line %s never taken", round, key));
        return;
      end
    end
    run(round % 4);

    // Reset with a new step ready on the same lane
    @(negedge clk);
    rst_n = 1'b0;
    issue_valid = '0;
    l2_resp_valid = 1'b0;
    l2_req_credit = '0;
    wake_ready = '0;
    l1_clear = 1'b0;
    clear_model();
    repeat (3) begin
      cycle++;
      @(negedge clk);
      if (result_valid != '0 || wake_valid != '0 || l2_req_valid || l2_resp_ready) begin
        fail("output valid or fill ready during reset");
      end
    end
    rst_n = 1'b1;
    n_resets++;
    step_table[0][0] = t;
    step_state[0][0] = new_state;
    step_class[0][0] = $urandom_range((1 << table_row_shift[t]) - 1);
    has_step[0][0] = 1;
    wakes_before = n_wakes;
    policy = POLICY_DIRECTED;
    check_after_negedge();
    policy = POLICY_IDLE;

    // Expect one wake for the new miss
    drain(5000);
    if (has_step[0][0]) begin
      fail($sformatf("round %0d: step issued after the reset never ended", round));
    end
    if (n_wakes != wakes_before + 1) begin
      fail($sformatf("round %0d: %0d wakes after the reset, expected 1", round,
                     n_wakes - wakes_before));
    end
  endtask

  function automatic bit steps_left();
    for (int l = 0; l < LANES; l++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (has_step[l][e] || busy[l][e] || parked[l][e]) return 1;
      end
    end
    return 0;
  endfunction

  // Finish the cycle whose outputs were inspected by hand
  task automatic check_after_negedge();
    check_results();
    take_wakes();
    serve_l2();
    issue_lanes();
    cycle++;
  endtask

  // Count lines fetched again without an error fill, which means they were evicted
  function automatic int refetches();
    int count = 0;
    foreach (l2.requests_per_line[key]) begin
      if (l2.requests_per_line[key] > 1 && !l2.err_fills.exists(key)) count++;
    end
    return count;
  endfunction

  // Report and stop
  task automatic finish();
    $display("steps %0d, hits %0d, lost %0d, parked %0d, wakes %0d (error wakes %0d)", n_issued,
             n_hits, n_lost, n_parked, n_wakes, n_err_wakes);
    $display("broadcast hits %0d, broadcast parks %0d, conflicts %0d, mshr full %0d",
             n_broadcast_hits, n_broadcast_parks, n_conflicts, n_mshr_full);
    $display("pending joins %0d, fill races %0d, clears %0d, resets %0d, same-line rounds %0d",
             n_pending_joins, n_fill_races, n_clears, n_resets, n_same_line_rounds);
    $display("line requests %0d, error fills %0d, refetched lines %0d", l2.requests,
             l2.errors_sent, refetches());
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    end
    $finish;
  endtask

  // Require a cover point of the mode
  function automatic void require_cover(string name, int count);
    if (count == 0) fail($sformatf("cover point %s never hit", name));
  endfunction

  // Test sequence
  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 8000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    max_cycles = 20 * run_cycles + 50000;
    issue_percent = 70;
    wake_percent = 70;
    hot_percent = 20;
    policy = POLICY_IDLE;
    hot = 0;
    cycle = 0;
    errors = 0;
    clear_request = 0;
    clear_slot_request = 0;
    $display("mode %s, %0d cycles, %0d lanes", mode, run_cycles, LANES);

    case (mode)
      "random": l2 = new(1, 60, 5, 80);
      "conflict": l2 = new(4, 20, 0, 100);
      "same_line": l2 = new(10, 40, 0, 100);
      "mshr_full": l2 = new(150, 250, 0, 100);
      "fill_race": l2 = new(1, 8, 30, 100);
      "error": l2 = new(1, 40, 40, 80);
      "clear": l2 = new(4, 30, 0, 100);
      "reset_fill": l2 = new(20, 40, 0, 100);
      default: begin
        l2 = new(1, 1, 0, 100);
        fail($sformatf("unknown mode %s", mode));
        finish();
      end
    endcase

    // Start from reset
    rst_n = 1'b0;
    issue_valid = '0;
    for (int l = 0; l < LANES; l++) issue[l] = '0;
    wake_ready = '0;
    l2_req_credit = '0;
    l2_resp_valid = 1'b0;
    l2_resp = '0;
    l1_clear = 1'b0;
    l1_clear_slot = 1'b0;
    clear_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (mode)
      "random", "error": begin
        build_tables(MAX_TABLES, 7, 9, 4, 4, 0);
        policy = POLICY_RANDOM;
        if (reset_at > 0) begin
          run(reset_at);
          $display("cycle %0d: reset in mid-traffic", cycle);
          apply_reset(3);
          run(run_cycles - reset_at);
        end else begin
          run(run_cycles);
        end
        drain(50000);
        require_cover("hit", n_hits);
        require_cover("parked", n_parked);
        require_cover("conflict", n_conflicts);
        require_cover("broadcast hit", n_broadcast_hits);
        require_cover("pending join", n_pending_joins);
        require_cover("refetch after eviction", refetches());
        if (mode == "error") require_cover("error wake", n_err_wakes);
        if (reset_at > 0) require_cover("reset", n_resets);
      end
      "conflict": begin
        build_tables(2, 3, 4, 3, 4, 1);
        warm_up();
        hot = 1;
        hot_percent = 40;
        issue_percent = 90;
        policy = POLICY_RANDOM;
        run(run_cycles);
        drain(20000);
        hot = 0;
        require_cover("conflict", n_conflicts);
        require_cover("broadcast hit", n_broadcast_hits);
      end
      "same_line": begin
        build_tables(1, 6, 6, 4, 4, 0);
        wake_percent = 100;
        for (int r = 0; r < run_cycles / 200 && r < 64; r++) begin
          same_line_round(r % 2 == 0);
        end
        require_cover("same-line round", n_same_line_rounds);
        require_cover("broadcast park", n_broadcast_parks);
        require_cover("pending join", n_pending_joins);
      end
      "mshr_full": begin
        build_tables(4, 8, 9, 4, 4, 0);
        issue_percent = 100;
        wake_percent = 90;
        hot_percent = 0;
        policy = POLICY_RANDOM;
        run(run_cycles);
        drain(50000);
        require_cover("mshr full", n_mshr_full);
        require_cover("parked", n_parked);
      end
      "fill_race": begin
        build_tables(2, 2, 2, 4, 4, 1);
        issue_percent = 100;
        wake_percent = 80;
        hot_percent = 30;
        policy = POLICY_RANDOM;
        run(run_cycles);
        drain(20000);
        require_cover("fill race", n_fill_races);
        require_cover("pending join", n_pending_joins);
        require_cover("error wake", n_err_wakes);
      end
      "clear": begin
        build_tables(2, 3, 4, 3, 4, 1);
        for (int round = 0; round < 6; round++) begin
          warm_up();
          clear_request = 1;
          clear_slot_request = round % 2;
          $display("cycle %0d: clear slot %0d", cycle, round % 2);
          policy = POLICY_RANDOM;
          run(run_cycles / 6);
          drain(20000);
        end
        require_cover("clear", n_clears);
      end
      "reset_fill": begin
        build_tables(1, 6, 6, 4, 4, 0);
        wake_percent = 100;
        for (int round = 0; round < 16; round++) reset_fill_round(round);
        require_cover("reset", n_resets);
        require_cover("parked", n_parked);
      end
      default: ;
    endcase
    finish();
  end

endmodule
