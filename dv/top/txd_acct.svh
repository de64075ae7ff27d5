// Issue-slot, thread, miss and page accounting of a measuring window

// Why a lane of an issued warp went without a step, by the best state among its entries
typedef enum int {
  EMPTY_READY,
  EMPTY_ACTIVE,
  EMPTY_PARKED,
  EMPTY_WINDOW,
  EMPTY_ENDING,
  EMPTY_NONE
} txd_empty_e;

// States of the payload buffer pages
typedef enum int {
  PAGE_ARRIVING,
  PAGE_BEHIND_FLOW,
  PAGE_WAIT_THREAD,
  PAGE_SCANNING,
  PAGE_SCANNED,
  PAGE_STATES
} txd_page_e;

class txd_acct;
  localparam int HISTOGRAM_BIN = 2;

  static bit open;
  static longint unsigned cycles;

  // Issue slots
  static txd_empty_e lane_cause[NUM_CLUSTERS][NUM_LANES];
  static logic [NUM_LANES-1:0] issue_mask[NUM_CLUSTERS];
  static longint unsigned lanes_hit;
  static longint unsigned lanes_parked;
  static longint unsigned lanes_lost;
  static longint unsigned lanes_empty[6];
  static longint unsigned slots_no_warp;

  // Steps and their spacing per thread
  static longint unsigned hit_steps;
  static longint unsigned wake_steps;
  static longint unsigned hot_hits;
  static longint unsigned last_step[NUM_CLUSTERS][NUM_LANES][LANE_THREADS];
  static longint unsigned gap_sum;
  static longint unsigned gap_count;

  // Window ends by how the next window was found, the waits for a window, and the fetch times
  static longint unsigned window_in_slot;
  static longint unsigned window_late;
  static longint unsigned window_waits;
  static longint unsigned window_wait_sum;
  static longint unsigned first_waits;
  static longint unsigned first_wait_sum;
  static longint unsigned fetches;
  static longint unsigned fetch_sum;

  // Threads held and ready per lane
  static longint unsigned resident_sum[NUM_CLUSTERS][NUM_LANES];
  static longint unsigned ready_sum[NUM_CLUSTERS][NUM_LANES];
  static longint unsigned lane_samples;

  // L1 misses, the lines they asked the L2 for, and the time to wake
  static longint unsigned line_filled[longint unsigned];
  static longint unsigned mshr_sum;
  static longint unsigned mshr_unsent_sum;
  static longint unsigned mshr_full_cycles;
  static longint unsigned l2_lines_hit;
  static longint unsigned l2_lines_dram;
  static longint unsigned wake_count[2];
  static longint unsigned wake_total[2];
  static longint unsigned wake_to_request[2];
  static longint unsigned wake_in_l2[2];
  static longint unsigned wake_l2_input[2];
  static longint unsigned wake_l2_bank[2];
  static longint unsigned wake_l2_return[2];
  static longint unsigned wake_after_fill[2];
  static longint unsigned dram_lines;

  // L2 lookups by how the bank answered them, and the cycles from lookup to answer
  static longint unsigned l2_lookups;
  static longint unsigned l2_hits;
  static longint unsigned l2_misses;
  static longint unsigned l2_merges;
  static longint unsigned l2_dram_reads;
  static longint unsigned l2_hit_wait;
  static longint unsigned l2_fill_wait;

  // Cycles an L1 line request was taken and answered by its bank, by cluster and tag
  static longint unsigned l2_taken_at[longint unsigned];
  static longint unsigned l2_answered_at[longint unsigned];

  static function longint unsigned l2_request_key(int cluster, req_tag_t tag);
    return (longint'(cluster) << REQ_TAG_W) | longint'(tag);
  endfunction

  // Payload pages by state, and the pages taken from the free list and not yet returned
  static int pages[PAGE_STATES];
  static int unsigned pages_in_use;
  static int unsigned pages_in_use_max;
  static longint unsigned page_sum[PAGE_STATES + 1];
  static longint unsigned page_samples;
  static longint unsigned segments_done;
  static longint unsigned segments_started;
  static int unsigned page_faults;

  static function void clear();
    lanes_hit = 0;
    lanes_parked = 0;
    lanes_lost = 0;
    foreach (lanes_empty[i]) lanes_empty[i] = 0;
    slots_no_warp = 0;
    hit_steps = 0;
    wake_steps = 0;
    hot_hits = 0;
    gap_sum = 0;
    gap_count = 0;
    foreach (resident_sum[c, l]) begin
      resident_sum[c][l] = 0;
      ready_sum[c][l] = 0;
    end
    lane_samples = 0;
    window_in_slot = 0;
    window_late = 0;
    window_waits = 0;
    window_wait_sum = 0;
    first_waits = 0;
    first_wait_sum = 0;
    fetches = 0;
    fetch_sum = 0;
    mshr_sum = 0;
    mshr_unsent_sum = 0;
    mshr_full_cycles = 0;
    l2_lines_hit = 0;
    l2_lines_dram = 0;
    for (int k = 0; k < 2; k++) begin
      wake_count[k] = 0;
      wake_total[k] = 0;
      wake_to_request[k] = 0;
      wake_in_l2[k] = 0;
      wake_l2_input[k] = 0;
      wake_l2_bank[k] = 0;
      wake_l2_return[k] = 0;
      wake_after_fill[k] = 0;
    end
    dram_lines = 0;
    l2_lookups = 0;
    l2_hits = 0;
    l2_misses = 0;
    l2_merges = 0;
    l2_dram_reads = 0;
    l2_hit_wait = 0;
    l2_fill_wait = 0;
    foreach (page_sum[i]) page_sum[i] = 0;
    page_samples = 0;
    pages_in_use_max = pages_in_use;
    cycles = 0;
  endfunction

  // Drop the spacing of a thread entry that is created anew
  static function void created(int cluster, int lane, int entry);
    last_step[cluster][lane][entry] = 0;
  endfunction

  static function void step(int cluster, int lane, int entry);
    if (open && last_step[cluster][lane][entry] != 0) begin
      gap_sum += tb_cycle - last_step[cluster][lane][entry];
      gap_count++;
    end
    last_step[cluster][lane][entry] = tb_cycle;
  endfunction

  // Charge the lanes of a cluster that its issued warp left empty
  static function void settle(int cluster);
    if (!open) return;
    if (issue_mask[cluster] == '0) begin
      slots_no_warp += NUM_LANES;
      return;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!issue_mask[cluster][lane]) lanes_empty[lane_cause[cluster][lane]]++;
    end
  endfunction

  // Segments in the payload buffer by arrival number, because a segment ID can be reused while the
  // accounting still holds the segment. A page owned by arrival 0 is taken and not yet given to a segment.
  static longint unsigned arrivals;
  static txd_page_e seg_state[longint unsigned];
  static int unsigned seg_pages[longint unsigned];
  static int unsigned seg_id_of[longint unsigned];
  static longint unsigned page_owner[int unsigned];
  static bit page_filled[int unsigned];
  static int unsigned arriving[$];
  static longint unsigned flow_segs[int unsigned][$];

  static function void page_reset();
    foreach (pages[i]) pages[i] = 0;
    pages_in_use = 0;
    pages_in_use_max = 0;
    seg_state.delete();
    seg_pages.delete();
    seg_id_of.delete();
    page_owner.delete();
    page_filled.delete();
    arriving.delete();
    flow_segs.delete();
  endfunction

  static function void page_fault(string text);
    if (page_faults++ < 8) tb_error({"page accounting: ", text});
  endfunction

  static function void page_move(txd_page_e from, txd_page_e to, int unsigned count);
    pages[from] -= count;
    pages[to] += count;
  endfunction

  static function void page_taken(int unsigned page);
    if (page_owner.exists(page)) begin
      page_fault($sformatf("page %0d taken from the free list while it is held", page));
      return;
    end
    page_owner[page] = 0;
    arriving.push_back(page);
    pages[PAGE_ARRIVING]++;
    pages_in_use++;
  endfunction

  static function void page_written(int unsigned page);
    if (!page_owner.exists(page)) begin
      page_fault($sformatf("row written to page %0d, which is not taken from the free list", page));
    end else if (page_owner[page] == 0) begin
      page_filled[page] = 1'b1;
    end
  endfunction

  static function void seg_retire(longint unsigned id);
    seg_state.delete(id);
    seg_pages.delete(id);
    seg_id_of.delete(id);
  endfunction

  // Give the written pages to the segment whose descriptor is written. The descriptor is written with
  // the segment's last row, so that row is taken first, and a page taken ahead stays with the next segment.
  static function void seg_arrived(int unsigned seg, int unsigned flow, int unsigned first_page);
    longint unsigned id = ++arrivals;
    txd_page_e state = flow_segs.exists(flow) && flow_segs[flow].size() > 0 ? PAGE_BEHIND_FLOW : PAGE_WAIT_THREAD;
    int unsigned count = 0;
    int unsigned ahead[$];
    foreach (arriving[i]) begin
      int unsigned page = arriving[i];
      if (page_filled.exists(page)) begin
        if (count == 0 && page != first_page) begin
          page_fault($sformatf("segment %0d starts at page %0d, and page %0d was written ahead of it", seg,
                               first_page, page));
        end
        page_owner[page] = id;
        page_filled.delete(page);
        count++;
      end else begin
        ahead.push_back(page);
      end
    end
    arriving = ahead;
    seg_state[id] = state;
    seg_pages[id] = count;
    seg_id_of[id] = seg;
    page_move(PAGE_ARRIVING, state, count);
    flow_segs[flow].push_back(id);
  endfunction

  static function void thread_created(int unsigned seg, int unsigned flow);
    longint unsigned id;
    if (!flow_segs.exists(flow) || flow_segs[flow].size() == 0) return;
    id = flow_segs[flow][0];
    if (seg_id_of[id] != seg || seg_state[id] != PAGE_WAIT_THREAD) return;
    seg_state[id] = PAGE_SCANNING;
    page_move(PAGE_WAIT_THREAD, PAGE_SCANNING, seg_pages[id]);
    segments_started++;
  endfunction

  static function void seg_finished(int unsigned seg, int unsigned flow);
    longint unsigned id;
    int index = -1;
    if (flow_segs.exists(flow)) begin
      for (int i = 0; i < flow_segs[flow].size(); i++) begin
        if (seg_id_of[flow_segs[flow][i]] == seg) begin
          index = i;
          break;
        end
      end
    end
    if (index < 0) begin
      page_fault($sformatf("segment %0d of flow %0d finished, and the accounting holds no such segment", seg, flow));
      return;
    end
    id = flow_segs[flow][index];
    flow_segs[flow].delete(index);
    page_move(seg_state[id], PAGE_SCANNED, seg_pages[id]);
    seg_state[id] = PAGE_SCANNED;
    segments_done++;
    if (seg_pages[id] == 0) seg_retire(id);

    // Let the flow's next segment wait for its thread
    if (flow_segs[flow].size() == 0) begin
      flow_segs.delete(flow);
    end else if (seg_state[flow_segs[flow][0]] == PAGE_BEHIND_FLOW) begin
      id = flow_segs[flow][0];
      seg_state[id] = PAGE_WAIT_THREAD;
      page_move(PAGE_BEHIND_FLOW, PAGE_WAIT_THREAD, seg_pages[id]);
    end
  endfunction

  static function void page_freed(int unsigned page);
    longint unsigned id;
    if (!page_owner.exists(page)) begin
      page_fault($sformatf("page %0d returned to the free list while it is not held", page));
      return;
    end
    id = page_owner[page];
    page_owner.delete(page);
    pages_in_use--;
    if (id == 0) begin
      foreach (arriving[i]) begin
        if (arriving[i] == page) begin
          arriving.delete(i);
          break;
        end
      end
      page_filled.delete(page);
      pages[PAGE_ARRIVING]--;
      return;
    end
    pages[seg_state[id]]--;
    seg_pages[id]--;
    if (seg_pages[id] == 0 && seg_state[id] == PAGE_SCANNED) seg_retire(id);
  endfunction

  // Check that the states add up to the pages taken and that these are the pages off the buffer's free list
  static function void page_check(int unsigned free_pages);
    int total = 0;
    foreach (pages[i]) begin
      txd_page_e state = txd_page_e'(i);
      if (pages[i] < 0) page_fault($sformatf("%0d pages in state %s", pages[i], state.name()));
      total += pages[i];
    end
    if (total != int'(pages_in_use)) begin
      page_fault($sformatf("the states add up to %0d pages, and %0d pages are taken", total, pages_in_use));
    end
    if (pages_in_use + free_pages != NUM_PAGES) begin
      page_fault($sformatf("%0d pages are taken and the buffer has %0d free, of %0d", pages_in_use, free_pages,
                           NUM_PAGES));
    end
  endfunction

  static function void page_sample();
    if (!open) return;
    foreach (pages[i]) page_sum[i] += pages[i];
    page_sum[PAGE_STATES] += NUM_PAGES - pages_in_use;
    page_samples++;
    if (pages_in_use > pages_in_use_max) pages_in_use_max = pages_in_use;
  endfunction

  // Instance index that follows NAME[ in a hierarchical path
  static function int path_index(string path, string name);
    for (int i = 0; i + name.len() < path.len(); i++) begin
      if (path.substr(i, i + name.len() - 1) == name && path[i+name.len()] == "[") begin
        int value = 0;
        for (int k = i + name.len() + 1; k < path.len() && path[k] != "]"; k++) begin
          value = value * 10 + (path[k] - "0");
        end
        return value;
      end
    end
    return 0;
  endfunction

  static function real per(longint unsigned count, longint unsigned base);
    return base > 0 ? real'(count) / real'(base) : 0.0;
  endfunction

  // Print the window's accounting under a heading
  static function void report(string what, longint unsigned counter_steps);
    real slots = real'(cycles) * real'(NUM_CLUSTERS * NUM_LANES);
    longint unsigned steps = hit_steps + wake_steps;
    real resident_mean = 0.0;
    real ready_mean = 0.0;
    real resident_low = 1.0e9;
    real resident_high = 0.0;
    real ready_low = 1.0e9;
    real ready_high = 0.0;
    real resident_spread = 0.0;
    int resident_bins[LANE_THREADS / HISTOGRAM_BIN + 1] = '{default: 0};
    real page_total = 0.0;
    string names[6] = '{"ready, not in the warp", "in another warp", "parked on a miss",
                        "waiting for its window", "finished, not yet freed", "no thread"};
    string page_names[PAGE_STATES + 1] = '{"being written", "pending behind the same flow",
                                           "waiting for a thread", "scanning",
                                           "scanned, waiting for release", "free"};
    if (cycles == 0) begin
      tb_error($sformatf("%s: the accounting monitors saw no cycle of the window; they are not bound", what));
      return;
    end
    tb_note($sformatf("%s accounting over %0d cycles, %0d issue slots a cycle:", what, cycles,
                      NUM_CLUSTERS * NUM_LANES));
    tb_note($sformatf("  issued, stepped: %.2f per cycle (%.1f%%)", per(lanes_hit, cycles),
                      100.0 * real'(lanes_hit) / slots));
    tb_note($sformatf("  issued, missed in L1: %.2f per cycle (%.1f%%)", per(lanes_parked, cycles),
                      100.0 * real'(lanes_parked) / slots));
    tb_note($sformatf("  issued, lost a bank: %.2f per cycle (%.1f%%)", per(lanes_lost, cycles),
                      100.0 * real'(lanes_lost) / slots));
    foreach (names[i]) begin
      tb_note($sformatf("  empty, %s: %.2f per cycle (%.1f%%)", names[i], per(lanes_empty[i], cycles),
                        100.0 * real'(lanes_empty[i]) / slots));
    end
    tb_note($sformatf("  no warp issued: %.2f per cycle (%.1f%%)", per(slots_no_warp, cycles),
                      100.0 * real'(slots_no_warp) / slots));
    tb_note($sformatf("  useful steps %.2f per cycle: %.2f from issued lanes, %.2f at wakes (counter %.2f)",
                      per(steps, cycles), per(hit_steps, cycles), per(wake_steps, cycles),
                      per(counter_steps, cycles)));
    tb_note($sformatf("  thread step interval: %.1f cycles between two steps of one thread on average (%0d intervals)",
                      per(gap_sum, gap_count), gap_count));

    tb_note($sformatf("  window ends: %0d stepped on in the slot, %0d found the next window landed after the issue, %0d waited %.1f cycles on average",
                      window_in_slot, window_late, window_waits, per(window_wait_sum, window_waits)));
    tb_note($sformatf("  first windows: %0d waited %.1f cycles on average; window fetches: %0d, %.1f cycles from the port taking the request to the landing",
                      first_waits, per(first_wait_sum, first_waits), fetches, per(fetch_sum, fetches)));

    // Spread of the lanes
    foreach (resident_sum[c, l]) begin
      real resident = per(resident_sum[c][l], lane_samples);
      real ready = per(ready_sum[c][l], lane_samples);
      resident_mean += resident / real'(NUM_CLUSTERS * NUM_LANES);
      ready_mean += ready / real'(NUM_CLUSTERS * NUM_LANES);
      if (resident < resident_low) resident_low = resident;
      if (resident > resident_high) resident_high = resident;
      if (ready < ready_low) ready_low = ready;
      if (ready > ready_high) ready_high = ready;
      resident_bins[$rtoi(resident) / HISTOGRAM_BIN]++;
    end
    foreach (resident_sum[c, l]) begin
      real deviation = per(resident_sum[c][l], lane_samples) - resident_mean;
      resident_spread += deviation * deviation / real'(NUM_CLUSTERS * NUM_LANES);
    end
    resident_spread = $sqrt(resident_spread);
    tb_note($sformatf("  resident threads per lane of %0d entries: mean %.2f; over the lanes' means minimum %.2f, maximum %.2f, standard deviation %.2f",
                      LANE_THREADS, resident_mean, resident_low, resident_high, resident_spread));
    tb_note($sformatf("  ready threads per lane: mean %.2f, lanes %.2f to %.2f", ready_mean, ready_low,
                      ready_high));
    tb_note($sformatf("  lanes by their mean resident threads, of %0d lanes:", NUM_CLUSTERS * NUM_LANES));
    foreach (resident_bins[i]) begin
      if (i * HISTOGRAM_BIN > $rtoi(resident_high) || (i + 1) * HISTOGRAM_BIN <= $rtoi(resident_low)) continue;
      tb_note($sformatf("    %2d to %2d threads: %3d lanes", i * HISTOGRAM_BIN, (i + 1) * HISTOGRAM_BIN,
                        resident_bins[i]));
    end

    // Misses per step
    tb_note($sformatf("  per useful step: L1 hits %.3f, hot-row hits %.3f, L1 misses %.3f, L1 MSHRs answered by an L2 hit %.3f and by DRAM %.3f",
                      per(hit_steps - hot_hits, steps), per(hot_hits, steps), per(lanes_parked, steps),
                      per(l2_lines_hit, steps), per(l2_lines_dram, steps)));
    tb_note($sformatf("  DRAM lines read per useful step: %.4f by the DRAM model, %.4f by the L2 banks' read ports",
                      per(dram_lines, steps), per(l2_dram_reads, steps)));

    // L2 lookups
    tb_note($sformatf("  L2 lookups %0d (%.2f per cycle): hits %.1f%%, merges into a pending read %.1f%%, misses %.1f%%; DRAM reads %.3f per lookup",
                      l2_lookups, per(l2_lookups, cycles), 100.0 * per(l2_hits, l2_lookups),
                      100.0 * per(l2_merges, l2_lookups), 100.0 * per(l2_misses, l2_lookups),
                      per(l2_dram_reads, l2_lookups)));
    tb_note($sformatf("  L2 lookup to answer at the bank: %.1f cycles for a hit, %.1f cycles for a miss or merge",
                      per(l2_hit_wait, l2_hits), per(l2_fill_wait, l2_misses + l2_merges)));

    // L1 MSHRs and the miss to wake time
    tb_note($sformatf("  L1 MSHRs per cluster, of %0d: %.2f open on average, %.2f of them not yet sent to the L2; no MSHR free in %.1f%% of cycles",
                      L1_MSHRS, per(mshr_sum, cycles) / real'(NUM_CLUSTERS),
                      per(mshr_unsent_sum, cycles) / real'(NUM_CLUSTERS),
                      100.0 * per(mshr_full_cycles, cycles) / real'(NUM_CLUSTERS)));
    for (int k = 0; k < 2; k++) begin
      tb_note($sformatf("  L1 miss to wake, answered by %s: %.1f cycles over %0d wakes, of which %.1f waiting for the L2 request, %.1f in the L2%s, %.1f from the fill to the wake",
                        k == 0 ? "an L2 hit" : "DRAM", per(wake_total[k], wake_count[k]), wake_count[k],
                        per(wake_to_request[k], wake_count[k]), per(wake_in_l2[k], wake_count[k]),
                        k == 0 ? "" : " and DRAM", per(wake_after_fill[k], wake_count[k])));
      tb_note($sformatf("    of the time in the L2: %.1f from the send to the bank taking the request, %.1f in the bank, %.1f from the bank's answer to the fill",
                        per(wake_l2_input[k], wake_count[k]), per(wake_l2_bank[k], wake_count[k]),
                        per(wake_l2_return[k], wake_count[k])));
    end

    // Payload pages
    if (page_samples == 0) begin
      tb_error($sformatf("%s: the page monitor saw no cycle of the window; it is not bound", what));
      return;
    end
    foreach (page_sum[i]) page_total += real'(page_sum[i]);
    foreach (page_names[i]) begin
      tb_note($sformatf("  pages %s: %.1f (%.1f%%)", page_names[i], per(page_sum[i], page_samples),
                        page_total > 0 ? 100.0 * real'(page_sum[i]) / page_total : 0.0));
    end
    tb_note($sformatf("  payload held in the buffer: %.1f KiB on average, %.1f KiB at most, of %0d KiB",
                      (real'(NUM_PAGES) - per(page_sum[PAGE_STATES], page_samples)) * real'(PAGE_BYTES) / 1024.0,
                      real'(pages_in_use_max) * real'(PAGE_BYTES) / 1024.0, NUM_PAGES * PAGE_BYTES / 1024));
  endfunction
endclass
