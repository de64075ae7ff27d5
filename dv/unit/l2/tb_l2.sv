// L2 unit testbench

module tb_l2;
  import txd_pkg::*;

  localparam int RANGE_LINES = 512;
  localparam line_addr_t RANGE_BASE = line_addr_t'(34'h1_0000);
  localparam line_addr_t MERGE_BASE = line_addr_t'(34'h2_0000);
  localparam line_addr_t RACE_BASE = line_addr_t'(34'h3_0000);
  localparam int MAX_OUTSTANDING = 48;
  localparam int WATCHDOG = 400000;

  typedef struct {
    line_addr_t line;
    logic       slot;
    longint     issued;
    int         min_version;
  } pending_t;

  typedef struct {
    line_addr_t line;
    req_tag_t   tag;
    logic       err;
    line_t      data;
    longint     due;
  } dram_resp_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  string first_error;

  // DUT ports
  logic [L2_PORTS-1:0] req_valid;
  logic [L2_PORTS-1:0] req_ready;
  l2_req_t req[L2_PORTS];
  logic [L2_PORTS-1:0] resp_valid;
  logic [L2_PORTS-1:0] resp_ready;
  l2_resp_t resp[L2_PORTS];
  logic [L2_BANKS-1:0] mem_rd_valid;
  logic [L2_BANKS-1:0] mem_rd_ready;
  mem_rd_req_t mem_rd[L2_BANKS];
  logic [L2_BANKS-1:0] mem_resp_valid;
  logic [L2_BANKS-1:0] mem_resp_ready;
  mem_rd_resp_t mem_resp[L2_BANKS];
  logic sweep;
  logic sweep_slot;
  logic sweep_done;
  logic init_done;
  logic [L2_BANKS-1:0] stat_miss;

  txd_l2 u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_req_valid        (req_valid),
      .o_req_ready        (req_ready),
      .i_req              (req),
      .o_resp_valid       (resp_valid),
      .i_resp_ready       (resp_ready),
      .o_resp             (resp),
      .o_mem_rd_valid     (mem_rd_valid),
      .i_mem_rd_ready     (mem_rd_ready),
      .o_mem_rd           (mem_rd),
      .i_mem_rd_resp_valid(mem_resp_valid),
      .o_mem_rd_resp_ready(mem_resp_ready),
      .i_mem_rd_resp      (mem_resp),
      .i_sweep            (sweep),
      .i_sweep_slot       (sweep_slot),
      .o_sweep_done       (sweep_done),
      .o_init_done        (init_done),
      .o_stat_miss        (stat_miss)
  );

  // Stimulus controls
  bit traffic_on;
  bit slot_on[NUM_VSLOTS];
  int issue_percent;
  int ready_percent;
  int version;
  int min_version[NUM_VSLOTS];

  // Scoreboard state
  pending_t pending[L2_PORTS][req_tag_t];
  int reads_of[line_addr_t];
  int errors_left[line_addr_t];
  longint error_cycles[line_addr_t][$];
  dram_resp_t dram_q[L2_BANKS][$];
  int requests;
  int responses;
  int error_responses;
  int dram_reads;
  int bank_reads[L2_BANKS];
  int bank_misses[L2_BANKS];
  int dram_extra;
  longint mshr_full_cycles;
  int dram_pick[L2_BANKS];
  bit [L2_PORTS-1:0] req_ready_seen;
  bit [L2_PORTS-1:0] inject_valid;
  l2_req_t inject[L2_PORTS];

  // DRAM image of a line at a version
  function automatic line_t image(line_addr_t line, int ver);
    line_t data;
    for (int w = 0; w < LINE_WORDS; w++) begin
      data[w*WORD_W+:WORD_W] = 32'(line) * 32'd2654435761 + 32'(w) * 32'd40503 + 32'(ver) * 32'd977;
    end
    return data;
  endfunction

  // Lines that fail their first two DRAM reads
  function automatic bit error_line(line_addr_t line);
    return (line % 11) == 3;
  endfunction

  function automatic void fail(string message);
    if (errors == 0) first_error = message;
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Check responses and accept DRAM requests on the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < L2_PORTS; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          pending[p][req[p].tag] = '{
              line: req[p].line,
              slot: req[p].slot,
              issued: cycle,
              min_version: min_version[req[p].slot]
          };
          requests++;
        end
        if (resp_valid[p] && resp_ready[p]) check_response(p, resp[p]);
      end
      for (int b = 0; b < L2_BANKS; b++) begin
        if (mem_rd_valid[b] && mem_rd_ready[b]) dram_read(b, mem_rd[b]);
        if (mem_resp_valid[b] && mem_resp_ready[b]) dram_deliver(b);
        if (stat_miss[b]) bank_misses[b]++;
        if (bank_reads[b] > bank_misses[b]) begin
          fail($sformatf(
               "bank %0d: %0d DRAM reads but %0d misses counted", b, bank_reads[b], bank_misses[b]
               ));
          bank_misses[b] = bank_reads[b];
        end
      end
    end
  end

  function automatic int total_misses();
    int n;
    n = 0;
    for (int b = 0; b < L2_BANKS; b++) n += bank_misses[b];
    return n;
  endfunction

  // Every miss counted must have sent exactly one DRAM read by the end
  task automatic check_misses();
    for (int b = 0; b < L2_BANKS; b++) begin
      if (bank_misses[b] != bank_reads[b]) begin
        fail($sformatf(
             "bank %0d: %0d misses counted, %0d DRAM reads", b, bank_misses[b], bank_reads[b]));
      end
    end
  endtask

  task automatic check_response(int p, l2_resp_t r);
    pending_t entry;
    bit found;
    if (!pending[p].exists(r.tag)) begin
      fail($sformatf("port %0d: response with unknown tag %0d", p, r.tag));
      return;
    end
    entry = pending[p][r.tag];
    pending[p].delete(r.tag);
    responses++;
    if (r.err) begin
      error_responses++;
      found = 0;
      if (error_cycles.exists(entry.line)) begin
        for (int i = 0; i < error_cycles[entry.line].size(); i++) begin
          if (error_cycles[entry.line][i] >= entry.issued) found = 1;
        end
      end
      if (!found) begin
        fail($sformatf(
             "port %0d tag %0d line %h: error with no failed DRAM read after the request",
             p,
             r.tag,
             entry.line
             ));
      end
    end else begin
      found = 0;
      for (int v = entry.min_version; v <= version; v++) begin
        if (r.data == image(entry.line, v)) found = 1;
      end
      if (!found) begin
        fail($sformatf(
             "port %0d tag %0d line %h slot %0d: wrong data", p, r.tag, entry.line, entry.slot));
      end
    end
  endtask

  task automatic dram_read(int b, mem_rd_req_t m);
    dram_resp_t d;
    d.line = m.line;
    d.tag  = m.tag;
    d.err  = 1'b0;
    if (error_line(m.line)) begin
      if (!errors_left.exists(m.line)) errors_left[m.line] = 2;
      if (errors_left[m.line] > 0) begin
        errors_left[m.line]--;
        d.err = 1'b1;
      end
    end
    d.data = d.err ? line_t'(0) : image(m.line, version);
    d.due  = cycle + 8 + $urandom_range(0, 60) + dram_extra;
    if (!reads_of.exists(m.line)) reads_of[m.line] = 0;
    reads_of[m.line]++;
    dram_reads++;
    bank_reads[b]++;
    dram_q[b].push_back(d);
  endtask

  // Record when an error reached the L2
  task automatic dram_deliver(int b);
    dram_resp_t d;
    d = dram_q[b][dram_pick[b]];
    dram_q[b].delete(dram_pick[b]);
    if (d.err) error_cycles[d.line].push_back(cycle);
  endtask

  // Count cycles with a bank out of MSHRs
  for (genvar b = 0; b < L2_BANKS; b++) begin : g_cover
    always @(posedge clk) begin
      if (rst_n && u_dut.g_bank[b].u_bank.mshr_busy == '1) mshr_full_cycles++;
    end
  end

  // Present a random due DRAM response of each bank, so returns are out of order

  always @(negedge clk) begin
    for (int b = 0; b < L2_BANKS; b++) begin
      mem_resp_valid[b] <= 1'b0;
      mem_rd_ready[b]   <= rst_n && ($urandom_range(0, 99) < 80);
      dram_pick[b] = -1;
      for (int i = 0; i < dram_q[b].size(); i++) begin
        if (dram_q[b][i].due <= cycle && (dram_pick[b] < 0 || $urandom_range(0, 1) == 0)) begin
          dram_pick[b] = i;
        end
      end
      if (rst_n && dram_pick[b] >= 0) begin
        mem_resp_valid[b] <= 1'b1;
        mem_resp[b] <= '{
            tag: dram_q[b][dram_pick[b]].tag,
            err: dram_q[b][dram_pick[b]].err,
            data: dram_q[b][dram_pick[b]].data
        };
      end
    end
  end

  // Random requests over a small range, held until taken
  always @(negedge clk) begin
    for (int p = 0; p < L2_PORTS; p++) begin
      resp_ready[p] <= $urandom_range(0, 99) < ready_percent;
      if (!rst_n) begin
        req_valid[p] <= 1'b0;
      end else if (!req_valid[p] || req_ready_seen[p]) begin
        req_valid[p] <= 1'b0;
        if (inject_valid[p]) begin
          l2_req_t r;
          r = inject[p];
          r.tag = free_tag(p);
          req[p] <= r;
          req_valid[p] <= 1'b1;
          inject_valid[p] = 1'b0;
        end else if (traffic_on && pending[p].size() < MAX_OUTSTANDING && $urandom_range(
                0, 99
            ) < issue_percent) begin
          l2_req_t r;
          logic s;
          s = 1'($urandom_range(0, 1));
          if (!slot_on[s]) s = !s;
          if (slot_on[s]) begin
            r.line = RANGE_BASE + line_addr_t'($urandom_range(0, RANGE_LINES - 1));
            r.slot = s;
            r.tag  = free_tag(p);
            req[p] <= r;
            req_valid[p] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < L2_PORTS; p++) req_ready_seen[p] = req_valid[p] && req_ready[p];
  end

  function automatic req_tag_t free_tag(int p);
    req_tag_t t;
    do
    t = req_tag_t'($urandom_range(0, 255));
    while (pending[p].exists(
        t
    ) || (req_valid[p] && req[p].tag == t));
    return t;
  endfunction

  function automatic int outstanding();
    int n;
    n = 0;
    for (int p = 0; p < L2_PORTS; p++) n += pending[p].size();
    for (int p = 0; p < L2_PORTS; p++) n += int'(req_valid[p]) + int'(inject_valid[p]);
    return n;
  endfunction

  function automatic int outstanding_slot(logic s);
    int n;
    n = 0;
    for (int p = 0; p < L2_PORTS; p++) begin
      req_tag_t t;
      if (pending[p].first(t)) begin
        do begin if (pending[p][t].slot == s) n++;
            end while (pending[p].next(t));
      end
      if (req_valid[p] && req[p].slot == s) n++;
    end
    return n;
  endfunction

  task automatic wait_drain(string what);
    int waited;
    waited = 0;
    while (outstanding() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("%s: %0d requests never answered", what, outstanding()));
        return;
      end
    end
  endtask

  task automatic wait_drain_slot(logic s);
    int waited;
    waited = 0;
    while (outstanding_slot(
        s
    ) != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("slot %0d requests never answered", s));
        return;
      end
    end
  endtask

  task automatic run(int cycles);
    errors_left.delete();
    repeat (cycles) @(posedge clk);
  endtask

  // Sweep one slot while the other keeps running
  task automatic sweep_phase(logic s);
    $display("[%0d] sweep of slot %0d during traffic", cycle, s);
    slot_on[s] = 0;
    wait_drain_slot(s);
    version++;
    @(negedge clk);
    sweep <= 1'b1;
    sweep_slot <= s;
    @(negedge clk);
    sweep <= 1'b0;
    if (!sweep_done) fail("no sweep done pulse");
    min_version[s] = version;
    slot_on[s] = 1;
    run(3000);
  endtask

  // Every port asks for one new line in the same cycle
  task automatic merge_phase(line_addr_t line);
    int reads_before;
    int misses_before;
    $display("[%0d] merge of one line from every port", cycle);
    traffic_on = 0;
    wait_drain("before merge");
    @(posedge clk);
    misses_before = total_misses();
    for (int p = 0; p < L2_PORTS; p++) begin
      inject[p] = '{line: line, slot: 1'b0, tag: '0};
      inject_valid[p] = 1'b1;
    end
    repeat (2) @(posedge clk);
    wait_drain("merge");
    if (reads_of[line] != 1) fail($sformatf("merge: %0d DRAM reads, expected 1", reads_of[line]));
    if (total_misses() != misses_before + 1) begin
      fail($sformatf("merge: %0d misses counted, expected 1", total_misses() - misses_before));
    end
    reads_before = reads_of[line];
    inject[0] = '{line: line, slot: 1'b1, tag: '0};
    inject_valid[0] = 1'b1;
    repeat (2) @(posedge clk);
    wait_drain("other slot");
    if (reads_of[line] != reads_before + 1) fail("a line of slot 0 hit for slot 1");
    reads_before = reads_of[line];
    misses_before = total_misses();
    inject[1] = '{line: line, slot: 1'b0, tag: '0};
    inject_valid[1] = 1'b1;
    repeat (2) @(posedge clk);
    wait_drain("hit");
    if (reads_of[line] != reads_before) fail("a cached line was read again");
    if (total_misses() != misses_before) fail("a hit was counted as a miss");
    traffic_on = 1;
  endtask

  // Offer one request on a port
  task automatic offer(int p, line_addr_t line, logic s);
    inject[p] = '{line: line, slot: s, tag: '0};
    inject_valid[p] = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Wait until a line has been read from DRAM a number of times
  task automatic wait_reads(line_addr_t line, int count);
    int waited;
    waited = 0;
    while (!reads_of.exists(line) || reads_of[line] < count) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("line %h: DRAM read %0d never sent", line, count));
        return;
      end
    end
  endtask

  // Pulse the sweep of one slot and wait for its done pulse
  task automatic sweep_now(logic s);
    int waited;
    @(negedge clk);
    sweep <= 1'b1;
    sweep_slot <= s;
    @(negedge clk);
    sweep <= 1'b0;
    waited = 0;
    while (!sweep_done) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("no sweep done pulse for slot %0d", s));
        return;
      end
    end
  endtask

  function automatic void expect_reads(string what, line_addr_t line, int count);
    int seen;
    seen = reads_of.exists(line) ? reads_of[line] : 0;
    if (seen != count) begin
      fail($sformatf("%s: %0d DRAM reads of line %h, expected %0d", what, seen, line, count));
    end
  endfunction

  // Sweep while misses are still out in DRAM
  // A sweep of the other slot must leave a pending miss open to merges, and its fill is
  // cached. A sweep of the miss's own slot detaches it, so a later request of that line
  // reads DRAM again and gets the new version, and the old fill is never installed.
  task automatic sweep_race_phase();
    line_addr_t kept;
    line_addr_t dropped;
    kept = RACE_BASE;
    dropped = RACE_BASE + line_addr_t'(1);
    $display("[%0d] sweeps with misses in flight", cycle);
    traffic_on = 0;
    wait_drain("before sweep race");
    dram_extra = 200;

    // Sweep slot 1 under a slot 0 miss
    offer(0, kept, 1'b0);
    wait_reads(kept, 1);
    sweep_now(1'b1);
    offer(1, kept, 1'b0);
    wait_drain("merge across a sweep");
    expect_reads("request after a sweep of the other slot", kept, 1);
    offer(0, kept, 1'b0);
    wait_drain("hit across a sweep");
    expect_reads("hit after a sweep of the other slot", kept, 1);
    $display("[%0d] other-slot sweep: line %h read once", cycle, kept);

    // Sweep slot 0 under its own miss
    offer(0, dropped, 1'b0);
    wait_reads(dropped, 1);
    version++;
    sweep_now(1'b0);
    min_version[0] = version;
    offer(1, dropped, 1'b0);
    wait_drain("miss after a sweep of its slot");
    expect_reads("request after a sweep of its own slot", dropped, 2);
    offer(0, dropped, 1'b0);
    wait_drain("hit after the new fill");
    expect_reads("hit after the new fill", dropped, 2);
    $display("[%0d] own-slot sweep: line %h read again after the sweep", cycle, dropped);

    dram_extra = 0;
    traffic_on = 1;
  endtask

  // Reset in mid-traffic, then offer a request in the first cycle after it
  task automatic reset_phase();
    $display("[%0d] reset during traffic", cycle);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    if (stat_miss != '0) fail("miss counted in reset");
    for (int p = 0; p < L2_PORTS; p++) pending[p].delete();
    for (int b = 0; b < L2_BANKS; b++) begin
      dram_q[b].delete();
      bank_reads[b]  = 0;
      bank_misses[b] = 0;
    end
    rst_n <= 1'b1;
    #0.1;
    if (req_ready != '0) fail("request ready in the first cycle after reset");
    run(2000);
  endtask

  initial begin
    string mode;
    int seed_cycles;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    sweep = 1'b0;
    sweep_slot = 1'b0;
    traffic_on = 0;
    slot_on[0] = 1;
    slot_on[1] = 1;
    issue_percent = 60;
    ready_percent = 75;
    version = 0;
    dram_extra = 0;
    mshr_full_cycles = 0;
    min_version[0] = 0;
    min_version[1] = 0;
    req_valid = '0;
    inject_valid = '0;
    for (int b = 0; b < L2_BANKS; b++) begin
      bank_reads[b]  = 0;
      bank_misses[b] = 0;
    end
    resp_ready = '0;
    mem_rd_ready = '0;
    mem_resp_valid = '0;
    if (!$value$plusargs("cycles=%d", seed_cycles)) seed_cycles = 6000;
    if (!$value$plusargs("mode=%s", mode)) mode = "all";
    $display("[0] L2 test, %0d ports, %0d banks of %0d sets, mode %s", L2_PORTS, L2_BANKS, L2_SETS,
             mode);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!init_done) fail("init not done one cycle after reset");
    traffic_on = 1;

    $display("[%0d] random traffic", cycle);
    run(seed_cycles);
    $display("[%0d] %0d requests, %0d DRAM reads, %0d error responses", cycle, requests,
             dram_reads, error_responses);
    if (mode == "all" || mode == "merge") merge_phase(MERGE_BASE);
    if (mode == "all" || mode == "sweep") begin
      sweep_phase(1'b1);
      sweep_phase(1'b0);
    end
    if (mode == "sweep_race") sweep_race_phase();
    if (mode == "all" || mode == "stall") begin
      $display("[%0d] heavy response backpressure", cycle);
      ready_percent = 15;
      run(seed_cycles);
      ready_percent = 75;
    end
    if (mode == "all" || mode == "mshr") begin
      $display("[%0d] slow DRAM, MSHRs fill up", cycle);
      dram_extra = 300;
      run(seed_cycles);
      dram_extra = 0;
      if (mshr_full_cycles == 0) fail("no bank ran out of MSHRs");
      $display("[%0d] %0d bank cycles with every MSHR busy", cycle, mshr_full_cycles);
    end
    if (mode == "all" || mode == "reset") begin
      reset_phase();
    end
    traffic_on = 0;
    wait_drain("end");
    check_misses();
    $display("[%0d] %0d misses counted, one for each DRAM read", cycle, total_misses());
    $display("[%0d] %0d requests, %0d responses, %0d DRAM reads, %0d error responses", cycle,
             requests, responses, dram_reads, error_responses);
    if (responses == 0 || error_responses == 0) fail("no responses or no error responses");
    if (dram_reads >= requests) fail("no request was served from the cache");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

endmodule
