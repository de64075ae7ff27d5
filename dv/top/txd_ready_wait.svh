// Ready-wait record

// Ready waits of every lane thread, kept by the monitors bound to the lane queues and warp schedulers.
// A wait runs from the cycle a thread enters its ready FIFO to the cycle its lane first issues it.
class txd_ready_wait;
  localparam int KEYS = NUM_CLUSTERS * NUM_LANES;
  localparam int BINS = 15;

  static longint unsigned bound = 4096;
  static int unsigned full_lane = 24;

  // Closed waits, and waits seen past the bound
  static longint unsigned longest;
  static longint unsigned count;
  static longint unsigned total;
  static longint unsigned histogram[BINS];
  static longint unsigned over;
  static longint unsigned longest_open;
  static bit expect_over;

  // Resident threads per lane, sampled while sampling is set
  static bit sampling;
  static longint unsigned lane_cycles;
  static longint unsigned full_lane_cycles;
  static longint unsigned resident_sum;

  // Issues seen in the window and since the start, and offers of entries that were not in a warp slot
  static longint unsigned issues;
  static longint unsigned issues_total;
  static longint unsigned issues_again;
  static longint unsigned stray_issues;

  // Clusters and lanes found by the monitors
  static string clusters[$];
  static bit lane_found[KEYS];
  static int lanes_found;

  // Per lane and entry: wait open since a cycle, entry in a warp slot, wait already flagged
  static bit open[KEYS][LANE_THREADS];
  static bit active[KEYS][LANE_THREADS];
  static bit flagged[KEYS][LANE_THREADS];
  static longint unsigned since[KEYS][LANE_THREADS];

  // Issues of the last two cycles, by cycle parity
  static bit pick_valid[KEYS][2];
  static bit pick_again[KEYS][2];
  static entry_t pick_entry[KEYS][2];
  static longint unsigned pick_cycle[KEYS][2];

  // Path without its last two names
  static function string parent_of_parent(string path);
    int dots = 0;
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == ".") dots++;
      if (dots == 2) return path.substr(0, i - 1);
    end
    return "";
  endfunction

  static function int add_cluster(string path);
    clusters.push_back(parent_of_parent(path));
    return clusters.size() - 1;
  endfunction

  // Key of a lane queue's monitor: its cluster's scheduler, and the last index of its path below that
  static function int lane_of(string path);
    for (int c = 0; c < clusters.size(); c++) begin
      string prefix = {clusters[c], "."};
      string rest;
      int lane = -1;
      if (path.len() <= prefix.len() || path.substr(0, prefix.len() - 1) != prefix) continue;
      rest = path.substr(prefix.len(), path.len() - 1);
      for (int i = rest.len() - 1; i >= 0 && lane < 0; i--) begin
        if (rest[i] == "[") lane = rest.substr(i + 1, rest.len() - 1).atoi();
      end
      if (lane < 0 && NUM_LANES == 1) lane = 0;
      if (lane < 0 || lane >= NUM_LANES || c >= NUM_CLUSTERS) break;
      if (lane_found[c*NUM_LANES+lane]) break;
      lane_found[c*NUM_LANES+lane] = 1'b1;
      lanes_found++;
      return c * NUM_LANES + lane;
    end
    tb_error({"ready-wait monitor: no scheduler lane for ", path});
    return -1;
  endfunction

  static function void lane_reset(int key);
    for (int e = 0; e < LANE_THREADS; e++) begin
      open[key][e] = 1'b0;
      active[key][e] = 1'b0;
      flagged[key][e] = 1'b0;
    end
  endfunction

  static function void ready(int key, entry_t entry, longint unsigned cycle);
    active[key][entry] = 1'b0;
    if (open[key][entry]) return;
    open[key][entry] = 1'b1;
    flagged[key][entry] = 1'b0;
    since[key][entry] = cycle;
  endfunction

  static function void taken(int key, entry_t entry);
    active[key][entry] = 1'b1;
  endfunction

  static function void left(int key, entry_t entry);
    active[key][entry] = 1'b0;
  endfunction

  static function void issue(int key, longint unsigned cycle, bit valid, bit again, entry_t entry);
    pick_valid[key][cycle%2] = valid;
    pick_again[key][cycle%2] = again;
    pick_entry[key][cycle%2] = entry;
    pick_cycle[key][cycle%2] = cycle;
  endfunction

  // Close the wait of the entry that the lane issued in the given cycle. The scheduler can offer a
  // lane whose thread has already left the slot, and the lane does not issue it (CNT[5] does not
  // count it either), so such offers are counted apart.
  static function void take_issue(int key, longint unsigned cycle);
    entry_t entry = pick_entry[key][cycle%2];
    if (!pick_valid[key][cycle%2] || pick_cycle[key][cycle%2] != cycle) return;
    if (!active[key][entry]) begin
      stray_issues++;
      return;
    end
    issues++;
    issues_total++;
    if (pick_again[key][cycle%2]) issues_again++;
    if (!open[key][entry]) return;
    open[key][entry] = 1'b0;
    record(key, entry, cycle - since[key][entry]);
  endfunction

  static function void record(int key, entry_t entry, longint unsigned cycles);
    int bin = 0;
    count++;
    total += cycles;
    if (cycles > longest) longest = cycles;
    while (bin < BINS - 1 && cycles >= (longint'(8) << bin)) bin++;
    histogram[bin]++;
    if (cycles > bound && !flagged[key][entry]) flag(key, entry, cycles, "issued after");
  endfunction

  static function void flag(int key, entry_t entry, longint unsigned cycles, string what);
    flagged[key][entry] = 1'b1;
    over++;
    if (over <= 4) begin
      string text = $sformatf("cluster %0d lane %0d: ready thread entry %0d %s %0d cycles, bound %0d",
                              key / NUM_LANES, key % NUM_LANES, entry, what, cycles, bound);
      if (expect_over) tb_note({"starvation seen: ", text});
      else tb_error(text);
    end
  endfunction

  // Flag waits still open past the bound
  static function void check_open(int key, longint unsigned cycle);
    for (int e = 0; e < LANE_THREADS; e++) begin
      if (!open[key][e]) continue;
      if (cycle - since[key][e] > longest_open) longest_open = cycle - since[key][e];
      if (cycle - since[key][e] > bound && !flagged[key][e]) begin
        flag(key, entry_t'(e), cycle - since[key][e], "waiting for");
      end
    end
  endfunction

  static function void check_all(longint unsigned cycle);
    for (int key = 0; key < KEYS; key++) begin
      if (lane_found[key]) check_open(key, cycle);
    end
  endfunction

  static function void sample(int key, int resident);
    if (!sampling) return;
    lane_cycles++;
    resident_sum += longint'(resident);
    if (resident >= int'(full_lane)) full_lane_cycles++;
  endfunction

  static function void clear();
    longest = 0;
    count = 0;
    total = 0;
    over = 0;
    longest_open = 0;
    issues = 0;
    foreach (histogram[i]) histogram[i] = 0;
    lane_cycles = 0;
    full_lane_cycles = 0;
    resident_sum = 0;
  endfunction

  static function real mean();
    return count > 0 ? real'(total) / real'(count) : 0.0;
  endfunction

  static function real full_share();
    return lane_cycles > 0 ? real'(full_lane_cycles) / real'(lane_cycles) : 0.0;
  endfunction

  static function string histogram_text();
    string text = "";
    for (int i = 0; i < BINS; i++) begin
      string range;
      if (histogram[i] == 0) continue;
      if (i == 0) range = "0-7";
      else if (i == BINS - 1) range = $sformatf("%0d+", longint'(8) << (i - 1));
      else range = $sformatf("%0d-%0d", longint'(8) << (i - 1), (longint'(8) << i) - 1);
      text = {text, $sformatf(" %s:%0d", range, histogram[i])};
    end
    return text;
  endfunction

  // Print the figures of the waits and the load
  static function void report(string what);
    tb_note($sformatf("%s: %0d lanes monitored, %0d waits closed by an issue, longest %0d cycles, mean %.1f, bound %0d, %0d over it, longest still open %0d",
                      what, lanes_found, count, longest, mean(), bound, over, longest_open));
    tb_note($sformatf("%s: %0d issues in all (%0d marked again), and %0d offers of entries no longer in a warp slot",
                      what, issues_total, issues_again, stray_issues));
    tb_note($sformatf("%s: wait histogram in cycles:%s", what, histogram_text()));
    if (lane_cycles > 0) begin
      tb_note($sformatf("%s: resident threads per lane %.1f on average, %.1f%% of lane-cycles with at least %0d",
                        what, real'(resident_sum) / real'(lane_cycles), 100.0 * full_share(),
                        full_lane));
    end
  endfunction
endclass

// Defined after the target tests, which it extends
typedef class txd_test_progress;
