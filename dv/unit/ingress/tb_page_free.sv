// Early page free testbench

module tb_page_free;

  import txd_pkg::*;

  localparam int MAX_ERRORS = 20;
  localparam int MAX_SEG_PAGES = 6;
  localparam int QUIET_CYCLES = 60;

  // One segment, from its arrival to its descriptor free
  class seg_c;
    int id;
    int len;
    int num_pages;
    int pages[$];
    int mask;
    int cluster[MAX_FLOW_GROUPS];
    int sent_pos[MAX_FLOW_GROUPS];
    bit sent_end[MAX_FLOW_GROUPS];
    int taken_pos[MAX_FLOW_GROUPS];
    bit taken_end[MAX_FLOW_GROUPS];
    int stop_at[MAX_FLOW_GROUPS];
    bit opened;
    bit release_sent;
    bit release_taken;
    int release_due;
    int freed;
  endclass

  // Report waiting on a cluster port
  typedef struct {
    int seg;
    int gidx;
    bit is_end;
  } report_t;

  logic clk;
  logic rst_n;

  logic arrival_valid;
  seg_id_t arrival_seg;
  offset_t arrival_len;
  page_t arrival_first_page;
  logic link_wr_valid;
  pb_link_wr_t link_wr;
  logic open_valid;
  logic open_ready;
  seg_id_t open_seg;
  gmask_t open_mask;
  logic [NUM_CLUSTERS-1:0] report_valid;
  logic [NUM_CLUSTERS-1:0] report_ready;
  logic [NUM_CLUSTERS-1:0] report_end;
  seg_id_t report_seg[NUM_CLUSTERS];
  gidx_t report_gidx[NUM_CLUSTERS];
  logic release_valid;
  logic release_ready;
  seg_id_t release_seg;
  logic page_free_valid;
  logic page_free_ready;
  page_t page_free;
  logic seg_free_valid;
  logic seg_free_ready;
  seg_id_t seg_free;

  // Knobs
  int num_segments;
  int free_stall;
  int report_gap;
  int early_end;
  int no_group;
  int release_early;

  // Run state
  int cycle;
  int errors;
  bit quiet;
  int quiet_left;
  int next_quiet;
  seg_c segs[NUM_SEGS];
  int free_pages[$];
  int free_ids[$];
  int building;
  int build_step;
  int open_queue[$];
  report_t port_queue[NUM_CLUSTERS][$];
  int release_queue[$];
  int made;
  int done_segments;
  int pages_freed;
  int checks;
  int early_frees;

  txd_page_free u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_arrival_valid     (arrival_valid),
      .i_arrival_seg       (arrival_seg),
      .i_arrival_len       (arrival_len),
      .i_arrival_first_page(arrival_first_page),
      .i_link_wr_valid     (link_wr_valid),
      .i_link_wr           (link_wr),
      .i_open_valid        (open_valid),
      .o_open_ready        (open_ready),
      .i_open_seg          (open_seg),
      .i_open_mask         (open_mask),
      .i_report_valid      (report_valid),
      .o_report_ready      (report_ready),
      .i_report_end        (report_end),
      .i_report_seg        (report_seg),
      .i_report_gidx       (report_gidx),
      .i_release_valid     (release_valid),
      .o_release_ready     (release_ready),
      .i_release_seg       (release_seg),
      .o_page_free_valid   (page_free_valid),
      .i_page_free_ready   (page_free_ready),
      .o_page_free         (page_free),
      .o_seg_free_valid    (seg_free_valid),
      .i_seg_free_ready    (seg_free_ready),
      .o_seg_free          (seg_free)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Lowest position over the groups of a segment, as the DUT has taken them
  function automatic int low_taken(seg_c s);
    int low;
    low = s.num_pages;
    for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
      if (s.mask[g] && s.taken_pos[g] < low) low = s.taken_pos[g];
    end
    return low;
  endfunction

  function automatic bit all_ended(seg_c s, bit taken);
    for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
      if (s.mask[g] && !(taken ? s.taken_end[g] : s.sent_end[g])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Make a segment: length, scattered pages, groups and where threads stop
  function automatic seg_c make_segment();
    seg_c s;
    int   count;
    s = new();
    s.id = free_ids.pop_front();
    case ($urandom_range(
        9
    ))
      0: s.len = 0;
      1: s.len = PAGE_BYTES * $urandom_range(1, MAX_SEG_PAGES);
      default: s.len = $urandom_range(1, PAGE_BYTES * MAX_SEG_PAGES);
    endcase
    s.num_pages = (s.len + PAGE_BYTES - 1) / PAGE_BYTES;
    free_pages.shuffle();
    for (int i = 0; i < s.num_pages; i++) s.pages.push_back(free_pages.pop_front());
    count  = ($urandom_range(99) < no_group || s.len == 0) ? 0 : $urandom_range(1, MAX_FLOW_GROUPS);
    s.mask = (1 << count) - 1;
    for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
      s.cluster[g]   = $urandom_range(NUM_CLUSTERS - 1);
      s.sent_pos[g]  = 0;
      s.taken_pos[g] = 0;
      s.sent_end[g]  = 1'b0;
      s.taken_end[g] = 1'b0;
      // A thread passes every page it finishes, and the last one only when
      // the segment ends on a page boundary, or stops early on an error
      if ($urandom_range(99) < early_end) begin
        s.stop_at[g] = $urandom_range(s.num_pages);
      end else begin
        s.stop_at[g] = (s.len % PAGE_BYTES == 0) ? s.num_pages : s.num_pages - 1;
      end
      if (s.stop_at[g] < 0) s.stop_at[g] = 0;
    end
    s.freed = 0;
    return s;
  endfunction

  // Queue the next report of one thread, if it has any left
  function automatic bit next_report(seg_c s, int g);
    report_t r;
    if (!s.mask[g] || s.sent_end[g]) return 1'b0;
    r.seg  = s.id;
    r.gidx = g;
    if (s.sent_pos[g] < s.stop_at[g]) begin
      r.is_end = 1'b0;
      s.sent_pos[g]++;
    end else begin
      r.is_end = 1'b1;
      s.sent_end[g] = 1'b1;
    end
    port_queue[s.cluster[g]].push_back(r);
    return 1'b1;
  endfunction

  // Check every segment after a quiet spell: pages up to the lowest position
  // are free, and a finished, released segment has its descriptor back
  function automatic void check_quiet();
    for (int i = 0; i < NUM_SEGS; i++) begin
      if (segs[i] != null && segs[i].opened) begin
        checks++;
        if (segs[i].freed != low_taken(segs[i])) begin
          fail($sformatf(
               "segment %0d freed %0d pages after a quiet spell, lowest position %0d",
               i,
               segs[i].freed,
               low_taken(
                   segs[i]
               )
               ));
        end
        if (segs[i].release_taken && all_ended(segs[i], 1'b1)) begin
          fail($sformatf("segment %0d finished and released but its descriptor is held", i));
        end
      end
    end
  endfunction

  // Drive and check, one cycle at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid <= 1'b0;
      link_wr_valid <= 1'b0;
      open_valid <= 1'b0;
      report_valid <= '0;
      release_valid <= 1'b0;
      page_free_ready <= 1'b0;
      seg_free_ready <= 1'b0;
    end else begin
      cycle++;

      // Handshakes of the cycle that ends here
      if (open_valid && open_ready) begin
        segs[open_seg].opened = 1'b1;
        void'(open_queue.pop_front());
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (report_valid[c] && report_ready[c]) begin
          report_t r;
          seg_c s;
          r = port_queue[c].pop_front();
          s = segs[r.seg];
          if (r.is_end) begin
            s.taken_end[r.gidx] = 1'b1;
            s.taken_pos[r.gidx] = s.num_pages;
          end else begin
            s.taken_pos[r.gidx]++;
          end
        end
      end
      if (release_valid && release_ready) begin
        segs[release_seg].release_taken = 1'b1;
        void'(release_queue.pop_front());
      end

      // Each page in chain order, and only behind every group's thread
      if (page_free_valid && page_free_ready) begin
        bit found;
        found = 1'b0;
        for (int i = 0; i < NUM_SEGS; i++) begin
          seg_c s;
          s = segs[i];
          if (s != null && s.opened && s.freed < s.num_pages && s.pages[s.freed] == page_free) begin
            found = 1'b1;
            if (s.freed >= low_taken(s)) begin
              fail($sformatf(
                   "page %0d of segment %0d freed at index %0d before every group passed it (lowest %0d)",
                   page_free,
                   i,
                   s.freed,
                   low_taken(
                       s
                   )
                   ));
            end
            if (!all_ended(s, 1'b1)) early_frees++;
            s.freed++;
            pages_freed++;
            free_pages.push_back(int'(page_free));
            break;
          end
        end
        if (!found) fail($sformatf("page %0d freed out of order or twice", page_free));
      end

      if (seg_free_valid && seg_free_ready) begin
        seg_c s;
        s = segs[seg_free];
        if (s == null) begin
          fail($sformatf("descriptor %0d freed twice", seg_free));
        end else begin
          if (!s.release_taken)
            fail($sformatf("descriptor %0d freed before its release", seg_free));
          if (!all_ended(s, 1'b1))
            fail($sformatf("descriptor %0d freed with a thread left", seg_free));
          if (s.freed != s.num_pages) begin
            fail($sformatf(
                 "descriptor %0d freed with %0d of %0d pages", seg_free, s.freed, s.num_pages));
          end
          segs[seg_free] = null;
          free_ids.push_back(int'(seg_free));
          done_segments++;
        end
      end

      // Quiet spells: nothing new is sent, every free is taken at once, and
      // the check waits until every queued event has been taken
      if (!quiet && cycle >= next_quiet) begin
        quiet = 1'b1;
        quiet_left = QUIET_CYCLES;
      end else if (quiet) begin
        bit queued;
        queued = (building >= 0) || (open_queue.size() > 0) || (release_queue.size() > 0);
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (port_queue[c].size() > 0) queued = 1'b1;
        end
        if (queued) quiet_left = QUIET_CYCLES;
        else quiet_left--;
        if (quiet_left == 0) begin
          check_quiet();
          quiet = 1'b0;
          next_quiet = cycle + $urandom_range(300, 1500);
        end
      end

      // Build a segment: its links one a cycle, then its arrival
      arrival_valid <= 1'b0;
      link_wr_valid <= 1'b0;
      if (building < 0 && !quiet && made < num_segments && free_ids.size() > 0 &&
          free_pages.size() >= MAX_SEG_PAGES && $urandom_range(
              3
          ) == 0) begin
        seg_c s;
        s = make_segment();
        segs[s.id] = s;
        building = s.id;
        build_step = 1;
        made++;
      end else if (building >= 0) begin
        seg_c s;
        s = segs[building];
        if (build_step < s.num_pages) begin
          link_wr_valid <= 1'b1;
          link_wr.page  <= page_t'(s.pages[build_step-1]);
          link_wr.next  <= page_t'(s.pages[build_step]);
          build_step++;
        end else begin
          arrival_valid <= 1'b1;
          arrival_seg <= seg_id_t'(s.id);
          arrival_len <= offset_t'(s.len);
          arrival_first_page <= (s.num_pages > 0) ? page_t'(s.pages[0]) : '0;
          open_queue.push_back(s.id);
          building = -1;
        end
      end

      // Starts in arrival order
      if (open_queue.size() > 0 && !(open_valid && !open_ready)) begin
        open_valid <= 1'b1;
        open_seg   <= seg_id_t'(open_queue[0]);
        open_mask  <= gmask_t'(segs[open_queue[0]].mask);
      end else if (open_queue.size() == 0) begin
        open_valid <= 1'b0;
      end

      // Thread reports, in order per thread, on the thread's cluster port
      if (!quiet && $urandom_range(99) >= report_gap) begin
        int pick;
        pick = $urandom_range(NUM_SEGS - 1);
        for (int k = 0; k < NUM_SEGS; k++) begin
          seg_c s;
          s = segs[(pick+k)%NUM_SEGS];
          if (s != null && s.opened) begin
            int g;
            g = $urandom_range(MAX_FLOW_GROUPS - 1);
            if (next_report(s, g)) break;
          end
        end
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        report_valid[c] <= port_queue[c].size() > 0;
        if (port_queue[c].size() > 0) begin
          report_end[c]  <= port_queue[c][0].is_end;
          report_seg[c]  <= seg_id_t'(port_queue[c][0].seg);
          report_gidx[c] <= gidx_t'(port_queue[c][0].gidx);
        end
      end

      // Release once every end is on its way, now and then while a report
      // of the segment still waits on its port
      for (int i = 0; i < NUM_SEGS; i++) begin
        seg_c s;
        s = segs[i];
        if (s != null && s.opened && !s.release_sent && all_ended(s, 1'b0)) begin
          if (s.release_due == 0) begin
            s.release_due = cycle +
                (($urandom_range(99) < release_early) ? 0 : $urandom_range(5, 60));
          end else if (cycle >= s.release_due && !quiet) begin
            s.release_sent = 1'b1;
            release_queue.push_back(i);
          end
        end
      end
      if (release_queue.size() > 0 && !(release_valid && !release_ready)) begin
        release_valid <= 1'b1;
        release_seg   <= seg_id_t'(release_queue[0]);
      end else if (release_queue.size() == 0) begin
        release_valid <= 1'b0;
      end

      page_free_ready <= quiet || ($urandom_range(99) >= free_stall);
      seg_free_ready  <= quiet || ($urandom_range(99) >= free_stall);
    end
  end

  initial begin
    if (!$value$plusargs("segments=%d", num_segments)) num_segments = 2000;
    if (!$value$plusargs("free_stall=%d", free_stall)) free_stall = 20;
    if (!$value$plusargs("report_gap=%d", report_gap)) report_gap = 30;
    if (!$value$plusargs("early_end=%d", early_end)) early_end = 20;
    if (!$value$plusargs("no_group=%d", no_group)) no_group = 10;
    if (!$value$plusargs("release_early=%d", release_early)) release_early = 30;
    cycle = 0;
    errors = 0;
    quiet = 1'b0;
    next_quiet = 500;
    building = -1;
    made = 0;
    done_segments = 0;
    pages_freed = 0;
    checks = 0;
    early_frees = 0;
    for (int p = 0; p < NUM_PAGES; p++) free_pages.push_back(p);
    for (int i = 0; i < NUM_SEGS; i++) free_ids.push_back(i);
    $display("tb_page_free: %0d segments, free stall %0d%%, early end %0d%%, no group %0d%%",
             num_segments, free_stall, early_end, no_group);

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    while (done_segments < num_segments && cycle < num_segments * 200) begin
      @(posedge clk);
      if (cycle % 20000 == 0) begin
        $display("cycle %0d: %0d of %0d segments done, %0d pages freed, %0d free", cycle,
                 done_segments, num_segments, pages_freed, free_pages.size());
      end
    end
    repeat (QUIET_CYCLES) @(posedge clk);

    if (done_segments != num_segments) begin
      fail($sformatf("%0d of %0d segments done at the time limit", done_segments, num_segments));
    end
    if (free_pages.size() != NUM_PAGES) begin
      fail($sformatf("%0d of %0d pages free when idle", free_pages.size(), NUM_PAGES));
    end
    if (free_ids.size() != NUM_SEGS) begin
      fail($sformatf("%0d of %0d descriptors free when idle", free_ids.size(), NUM_SEGS));
    end
    if (checks == 0) fail("no quiet spell was checked");
    if (early_frees == 0) fail("no page was freed while a thread of its segment was running");

    $display("tb_page_free: %0d segments, %0d pages freed, %0d of them early, %0d quiet checks",
             done_segments, pages_freed, early_frees, checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
