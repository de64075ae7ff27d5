// L2 unit testbench

module tb_l2;
  import txd_pkg::*;

  localparam int RANGE_LINES = 512;
  localparam line_addr_t RANGE_BASE = line_addr_t'(34'h1_0000);
  localparam line_addr_t MERGE_BASE = line_addr_t'(34'h2_0000);
  localparam line_addr_t RACE_BASE = line_addr_t'(34'h3_0000);
  localparam line_addr_t FRESH_BASE = line_addr_t'(34'h4_0000);
  localparam int PORT_OUTSTANDING = 32;
  localparam int CTRL_OUTSTANDING = 1;
  localparam int READY_LIMIT = 2200;
  localparam int INIT_BOUND = L2_SETS + 1;
  localparam int SWEEP_BOUND = 4 * L2_SETS + 3;
  localparam int HIT_BOUND = 100;
  localparam int OTHER_BOUND = 300;
  localparam int BUSY_BANK = 5;
  localparam int BUSY_WINDOW = 1500;
  localparam int SLOW_LATENCY = 2000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int SWEEP_LIMIT = 20000;
  localparam int WATCHDOG = 600000;
  localparam int SET_W = $clog2(L2_SETS);
  localparam int WAY_W = $clog2(L2_WAYS);
  localparam int TAG_W = LINE_ADDR_W - SET_W;
  localparam int TAG_WORD_W = TAG_W + 3;
  localparam int PARITY_WAIT = 3000;

  // Word of the data RAM that the stuck-bit test breaks: bank, set 0, way 0,
  // bit 3 of entry 5
  localparam int STUCK_BANK = 5;
  localparam int STUCK_ADDR = 0;
  localparam int STUCK_BIT = 5 * WORD_W + 3;

  typedef struct {
    int         id;
    line_addr_t line;
    logic       slot;
  } wish_t;

  typedef struct {
    int         id;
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

  typedef enum int {
    SHAPE_RANGE,
    SHAPE_BUSY
  } shape_e;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  string first_error;

  // DUT ports
  logic [L2_PORTS-1:0] req_valid;
  l2_req_t req[L2_PORTS];
  logic [L2_PORTS-1:0] req_open;
  logic [L2_BANKS-1:0] req_credit[L2_PORTS];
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
  logic [L2_BANKS-1:0] stat_mshr_full;
  par_inject_t par_inject;
  logic par_injected;
  par_report_t tag_report[L2_BANKS];
  par_report_t data_report[L2_BANKS];

  txd_l2 u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_req_valid        (req_valid),
      .i_req              (req),
      .o_req_open         (req_open),
      .o_req_credit       (req_credit),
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
      .o_stat_miss        (stat_miss),
      .o_stat_mshr_full   (stat_mshr_full),
      .i_par_inject       (par_inject),
      .o_par_injected     (par_injected),
      .o_par_tag_report   (tag_report),
      .o_par_data_report  (data_report)
  );

  // Stimulus controls
  bit traffic_on;
  shape_e shape;
  bit slot_on[NUM_VSLOTS];
  int issue_percent;
  int ready_percent[L2_PORTS];
  int dram_ready_percent;
  int version;
  int min_version[NUM_VSLOTS];
  int dram_extra;
  int bank_latency[L2_BANKS];
  int line_latency[line_addr_t];
  int forced_errors[line_addr_t];
  line_addr_t busy_lines[$];
  line_addr_t fresh_next[L2_BANKS];

  // Requester state
  wish_t wish[L2_PORTS][$];
  int credits[L2_PORTS][L2_BANKS];
  int rotation[L2_PORTS];
  int drive_id[L2_PORTS];
  bit drive_valid[L2_PORTS];
  logic drive_slot[L2_PORTS];
  int next_id;

  // Scoreboard state
  pending_t pending[L2_PORTS][req_tag_t];
  int waiting_line[line_addr_t];
  longint sent_at[int];
  longint answered_at[int];
  bit answer_err[int];
  int reads_of[line_addr_t];
  int errors_left[line_addr_t];
  longint error_cycles[line_addr_t][$];
  longint delivered_at[line_addr_t];
  dram_resp_t dram_q[L2_BANKS][$];
  int requests;
  int responses;
  int error_responses;
  int dram_reads;
  int bank_reads[L2_BANKS];
  int bank_misses[L2_BANKS];
  int dram_pick[L2_BANKS];
  int credit_returns;
  longint activity;
  longint mshr_full_cycles;
  longint stat_full_cycles;
  bit resp_stalled[L2_PORTS];
  l2_resp_t stalled_resp[L2_PORTS];
  int reset_edges;
  longint reset_release;
  int init_cycles;

  // Parity reports and injections
  int tag_errors[L2_BANKS];
  int data_errors[L2_BANKS];
  int tag_index[L2_BANKS][$];
  int data_index[L2_BANKS][$];
  int injections;
  longint injected_at;
  bit stuck_on;
  bit parity_expected;
  bit parity_planted;

  // Sweep tracking
  bit sweep_active;
  longint sweep_start;
  int sweep_cycles;
  int sweeps_done;

  // Latency figures of the busy-bank window
  bit measure_on;
  int hit_count;
  int hit_max;
  longint hit_sum;
  int other_count;
  int other_max;
  longint other_sum;
  int busy_min_out;

  // DRAM image of a line at a version
  function automatic line_t image(line_addr_t line, int ver);
    line_t data;
    for (int w = 0; w < LINE_WORDS; w++) begin
      data[w*WORD_W+:WORD_W] = 32'(line) * 32'd2654435761 + 32'(w) * 32'd40503 + 32'(ver) * 32'd977;
    end
    return data;
  endfunction

  // Lines of the random range that fail their first two DRAM reads
  function automatic bit error_line(line_addr_t line);
    return line >= RANGE_BASE && line < RANGE_BASE + line_addr_t'(RANGE_LINES) && (line % 11) == 3;
  endfunction

  function automatic int bank_of(line_addr_t line);
    return int'(l2_bank_of(line));
  endfunction

  function automatic int port_limit(int p);
    return (p == L2_PORT_CTRL) ? CTRL_OUTSTANDING : PORT_OUTSTANDING;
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
      $error("watchdog at cycle %0d", cycle);
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Check the ports on the clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges++;
      for (int p = 0; p < L2_PORTS; p++) begin
        for (int b = 0; b < L2_BANKS; b++) credits[p][b] = L2_IN_DEPTH;
      end
      if (reset_edges > 1 && (resp_valid != '0 || mem_rd_valid != '0 || req_open != '0)) begin
        fail("a valid or open output in reset");
      end
      sweep_active = 0;
      for (int p = 0; p < L2_PORTS; p++) resp_stalled[p] = 0;
    end else begin
      reset_edges = 0;
      if (!init_done) check_closed();
      for (int p = 0; p < L2_PORTS; p++) begin
        if (req_valid[p]) take_request(p);
        for (int b = 0; b < L2_BANKS; b++) begin
          if (req_credit[p][b]) begin
            credits[p][b]++;
            credit_returns++;
            activity++;
            if (credits[p][b] > L2_IN_DEPTH) begin
              fail($sformatf("port %0d bank %0d: credit returned with none spent", p, b));
              credits[p][b] = L2_IN_DEPTH;
            end
          end
        end
        if (resp_valid[p]) activity++;
        if (resp_stalled[p] && (!resp_valid[p] || resp[p] !== stalled_resp[p])) begin
          fail($sformatf("port %0d: stalled response changed", p));
        end
        resp_stalled[p] = resp_valid[p] && !resp_ready[p];
        stalled_resp[p] = resp[p];
        if (resp_valid[p] && resp_ready[p]) check_response(p, resp[p]);
      end
      for (int b = 0; b < L2_BANKS; b++) begin
        if (mem_rd_valid[b]) activity++;
        if (mem_rd_valid[b] && mem_rd_ready[b]) dram_read(b, mem_rd[b]);
        if (mem_resp_valid[b] && mem_resp_ready[b]) dram_deliver(b);
        if (stat_miss[b]) begin
          bank_misses[b]++;
          activity++;
        end
        if (stat_mshr_full[b]) stat_full_cycles++;
        if (dram_q[b].size() == L2_MSHRS) mshr_full_cycles++;
        if (bank_reads[b] > bank_misses[b]) begin
          fail($sformatf(
               "bank %0d: %0d DRAM reads but %0d misses counted", b, bank_reads[b], bank_misses[b]
               ));
          bank_misses[b] = bank_reads[b];
        end
      end
      if (measure_on && dram_q[BUSY_BANK].size() < busy_min_out) begin
        busy_min_out = dram_q[BUSY_BANK].size();
      end
      if (sweep) begin
        sweep_active = 1;
        sweep_start  = cycle;
      end
      if (sweep_done) begin
        if (!sweep_active) begin
          fail("sweep done with no sweep running");
        end else begin
          sweep_active = 0;
          sweep_cycles = int'(cycle - sweep_start);
          sweeps_done++;
        end
      end
    end
  end

  // Count the parity reports of every bank and check their form
  always @(posedge clk) begin
    if (rst_n) begin
      if (par_injected) begin
        if (!par_inject.armed) fail("parity injection pulse with nothing armed");
        injections++;
        injected_at = cycle;
        par_inject.armed <= 1'b0;
      end
      for (int b = 0; b < L2_BANKS; b++) begin
        if (check_report(b, tag_report[b], PAR_L2_TAG)) begin
          tag_errors[b] += int'(tag_report[b].corrected);
          tag_index[b].push_back(int'(tag_report[b].first.index));
        end
        if (check_report(b, data_report[b], PAR_L2_DATA)) begin
          data_errors[b] += int'(data_report[b].corrected);
          data_index[b].push_back(int'(data_report[b].first.index));
          if (data_report[b].corrected != 1) begin
            fail($sformatf("bank %0d: %0d data errors in one cycle", b, data_report[b].corrected));
          end
        end
      end
    end
  end

  // Count the failing hits of the busy bank that were replayed heads
  int head_fails;

  always @(posedge clk) begin
    if (rst_n && u_dut.g_bank[BUSY_BANK].u_bank.data_err &&
        u_dut.g_bank[BUSY_BANK].u_bank.s3_r.replay) begin
      head_fails++;
    end
  end

  // Check one report and say whether it holds errors
  function automatic bit check_report(int b, par_report_t r, par_kind_e kind);
    if (r.uncorrected != 0) begin
      fail($sformatf("bank %0d: %0d uncorrected errors of kind %0d", b, r.uncorrected, kind));
    end
    if (r.corrected == 0) begin
      if (r.first_valid)
        fail($sformatf("bank %0d: first error of kind %0d with no count", b, kind));
      return 0;
    end
    if (!parity_expected) begin
      fail($sformatf(
           "bank %0d: parity error of kind %0d at %0h with none planted", b, kind, r.first.index));
    end
    if (!r.first_valid || r.first.kind != kind || int'(r.first.unit) != b || r.first.lane != 0) begin
      fail($sformatf("bank %0d: malformed report of kind %0d", b, kind));
    end
    return 1;
  endfunction

  function automatic int set_of_line(line_addr_t line);
    return int'(line[SET_W+2:3]);
  endfunction

  function automatic int tag_word_index(int s, int w);
    return s * L2_WAYS + w;
  endfunction

  function automatic int data_word_index(int s, int w, int e);
    return (s * L2_WAYS + w) * LINE_WORDS + e;
  endfunction

  // Arm an injection as the control unit does: it stays armed until the
  // L2 reports the write
  task automatic inject(par_kind_e kind, int b, int index);
    @(negedge clk);
    par_inject.armed <= 1'b1;
    par_inject.word  <= '{kind: kind, unit: PAR_UNIT_W'(b), lane: '0, index: PAR_INDEX_W'(index)};
    parity_expected = 1;
    parity_planted  = 1;
  endtask

  task automatic expect_injected(int count, string what);
    if (injections != count) begin
      fail($sformatf("%s: %0d injections reported, expected %0d", what, injections, count));
    end
  endtask

  function automatic int sum_errors(int counts[L2_BANKS]);
    int n;
    n = 0;
    foreach (counts[b]) n += counts[b];
    return n;
  endfunction

  // Tag RAM image of every bank, for the end checks. The check reads the
  // flop arrays, so it runs only at sizes whose tag RAMs are flops.
  localparam bit TAG_IN_FLOPS = L2_SETS * TAG_WORD_W <= 4096;
  logic [TAG_WORD_W-1:0] tag_image[L2_BANKS][L2_WAYS][L2_SETS];

  if (TAG_IN_FLOPS) begin : g_tag_image
    for (genvar b = 0; b < L2_BANKS; b++) begin : g_bank
      for (genvar w = 0; w < L2_WAYS; w++) begin : g_way
        for (genvar s = 0; s < L2_SETS; s++) begin : g_set
          assign tag_image[b][w][s] = u_dut.g_bank[b].u_bank.g_tag[w].u_tag_ram.g_flops.mem_r[s];
        end
      end
    end
  end

  function automatic bit tag_good(logic [TAG_WORD_W-1:0] word);
    return ^word == 1'b0;
  endfunction

  function automatic bit tag_valid(logic [TAG_WORD_W-1:0] word);
    return tag_good(word) && word[TAG_W+1];
  endfunction

  // No line is valid in two ways of its set. A way whose parity fails
  // counts as invalid.
  function automatic void check_one_way(string what);
    int valid_ways;
    if (!TAG_IN_FLOPS) begin
      fail($sformatf(
           "%s: the tag RAMs are macros at this size, so the one-way check cannot run", what));
      return;
    end
    valid_ways = 0;
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int s = 0; s < L2_SETS; s++) begin
        for (int w = 0; w < L2_WAYS; w++) begin
          if (!tag_valid(tag_image[b][w][s])) continue;
          valid_ways++;
          for (int v = w + 1; v < L2_WAYS; v++) begin
            if (!tag_valid(tag_image[b][v][s])) continue;
            if (tag_image[b][v][s][TAG_W:0] == tag_image[b][w][s][TAG_W:0]) begin
              fail($sformatf(
                   "%s: bank %0d set %0d holds one line in ways %0d and %0d", what, b, s, w, v));
            end
          end
        end
      end
    end
    $display("[%0d] %s: %0d valid ways, no line in two ways", cycle, what, valid_ways);
  endfunction

  // Break one word of a data RAM: flip one bit after every write of it, so
  // that every read of the word fails its parity check
  bit stuck_written;

  if (L2_BANK_BYTES == 4096) begin : g_stuck
    localparam int MacroWidth = 25;
    localparam int Column = STUCK_BIT / MacroWidth;
    localparam int ColumnBit = STUCK_BIT % MacroWidth;

    always @(posedge clk) begin
      stuck_written <= stuck_on && u_dut.g_bank[STUCK_BANK].u_bank.u_data_ram.i_en &&
          u_dut.g_bank[STUCK_BANK].u_bank.u_data_ram.i_we &&
          int'(u_dut.g_bank[STUCK_BANK].u_bank.u_data_ram.i_addr) == STUCK_ADDR;
    end

    always @(negedge clk) begin
      if (stuck_written) begin
        u_dut.g_bank[STUCK_BANK].u_bank.u_data_ram.g_macro.g_row[0].g_col[Column].g_64x25.u_macro.u_model.mem[STUCK_ADDR][ColumnBit] =
            !u_dut.g_bank[STUCK_BANK].u_bank.u_data_ram.g_macro.g_row[0].g_col[Column].g_64x25.u_macro.u_model.mem[STUCK_ADDR][ColumnBit];
      end
    end
  end

  // Nothing moves before the L2 is ready
  function automatic void check_closed();
    for (int p = 0; p < L2_PORTS; p++) begin
      if (req_open[p]) fail($sformatf("port %0d open before init done", p));
      if (req_credit[p] != '0) fail($sformatf("port %0d: credit before init done", p));
      if (resp_valid[p]) fail($sformatf("port %0d: response before init done", p));
    end
    if (mem_rd_valid != '0) fail("DRAM read before init done");
  endfunction

  // Record a request on the edge it is sent
  task automatic take_request(int p);
    int b;
    b = bank_of(req[p].line);
    if (!req_open[p]) fail($sformatf("port %0d: request sent while closed", p));
    if (credits[p][b] <= 0) fail($sformatf("port %0d bank %0d: request sent with no credit", p, b));
    if (pending[p].exists(req[p].tag)) fail($sformatf("port %0d: tag %0d reused", p, req[p].tag));
    credits[p][b]--;
    drive_valid[p] = 0;
    pending[p][req[p].tag] = '{
        id: drive_id[p],
        line: req[p].line,
        slot: req[p].slot,
        issued: cycle,
        min_version: min_version[req[p].slot]
    };
    if (!waiting_line.exists(req[p].line)) waiting_line[req[p].line] = 0;
    waiting_line[req[p].line]++;
    sent_at[drive_id[p]] = cycle;
    requests++;
  endtask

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
    int latency;
    if (!pending[p].exists(r.tag)) begin
      fail($sformatf("port %0d: response with unknown tag %0d", p, r.tag));
      return;
    end
    entry = pending[p][r.tag];
    pending[p].delete(r.tag);
    waiting_line[entry.line]--;
    answered_at[entry.id] = cycle;
    answer_err[entry.id]  = r.err;
    responses++;
    latency = int'(cycle - entry.issued);
    if (measure_on && p < NUM_CLUSTERS) begin
      if (bank_of(entry.line) == BUSY_BANK) begin
        hit_count++;
        hit_sum += latency;
        if (latency > hit_max) hit_max = latency;
        if (latency > HIT_BOUND) begin
          fail($sformatf(
               "port %0d: hit of line %h in the busy bank took %0d cycles", p, entry.line, latency
               ));
        end
      end else begin
        other_count++;
        other_sum += latency;
        if (latency > other_max) other_max = latency;
        if (latency > OTHER_BOUND) begin
          fail($sformatf(
               "port %0d: line %h of bank %0d took %0d cycles while bank %0d waits",
               p,
               entry.line,
               bank_of(
                   entry.line
               ),
               latency,
               BUSY_BANK
               ));
        end
      end
    end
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

  // DRAM latency of a read: per line, per bank or random
  function automatic int dram_latency(int b, line_addr_t line);
    if (line_latency.exists(line)) return line_latency[line];
    if (bank_latency[b] > 0) return bank_latency[b] + $urandom_range(0, 20);
    return 8 + $urandom_range(0, 60) + dram_extra;
  endfunction

  task automatic dram_read(int b, mem_rd_req_t m);
    dram_resp_t d;
    for (int i = 0; i < dram_q[b].size(); i++) begin
      if (dram_q[b][i].tag == m.tag) begin
        fail($sformatf("bank %0d: DRAM read tag %0d reused while its read is out", b, m.tag));
      end
    end
    if (dram_q[b].size() >= L2_MSHRS) begin
      fail($sformatf("bank %0d: more DRAM reads out than MSHRs", b));
    end
    if (!waiting_line.exists(m.line) || waiting_line[m.line] <= 0) begin
      fail($sformatf("bank %0d: DRAM read of line %h that no request waits for", b, m.line));
    end
    if (bank_of(m.line) != b)
      fail($sformatf("bank %0d: DRAM read of line %h of another bank", b, m.line));
    d.line = m.line;
    d.tag  = m.tag;
    d.err  = 1'b0;
    if (forced_errors.exists(m.line) && forced_errors[m.line] > 0) begin
      forced_errors[m.line]--;
      d.err = 1'b1;
    end else if (error_line(m.line)) begin
      if (!errors_left.exists(m.line)) errors_left[m.line] = 2;
      if (errors_left[m.line] > 0) begin
        errors_left[m.line]--;
        d.err = 1'b1;
      end
    end
    d.data = d.err ? line_t'(0) : image(m.line, version);
    d.due  = cycle + dram_latency(b, m.line);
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
    delivered_at[d.line] = cycle;
    if (d.err) error_cycles[d.line].push_back(cycle);
  endtask

  // Present a random due DRAM response of each bank, so returns are out of order
  always @(negedge clk) begin
    for (int b = 0; b < L2_BANKS; b++) begin
      mem_resp_valid[b] <= 1'b0;
      mem_rd_ready[b]   <= rst_n && ($urandom_range(0, 99) < dram_ready_percent);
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

  // Random line of the range outside one bank
  function automatic line_addr_t range_line(int avoid_bank);
    line_addr_t line;
    do
    line = RANGE_BASE + line_addr_t'($urandom_range(0, RANGE_LINES - 1));
    while (bank_of(
        line
    ) == avoid_bank);
    return line;
  endfunction

  // Add random requests to each port's list
  task automatic generate_requests();
    for (int p = 0; p < L2_PORTS; p++) begin
      if (traffic_on && wish[p].size() < 3 && pending[p].size() < port_limit(
              p
          ) && $urandom_range(
              0, 99
          ) < issue_percent) begin
        logic s;
        s = 1'($urandom_range(0, 1));
        if (!slot_on[s]) s = !s;
        if (shape == SHAPE_BUSY) begin
          if (p < NUM_CLUSTERS) begin
            if ($urandom_range(0, 1) == 0) begin
              void'(send(p, busy_lines[$urandom_range(0, busy_lines.size()-1)], 1'b0));
            end else begin
              void'(send(p, range_line(BUSY_BANK), 1'b0));
            end
          end
        end else if (slot_on[s]) begin
          void'(send(p, range_line(-1), s));
        end
      end
    end
  endtask

  // Pick a listed request whose bank has a credit, taking the banks in rotation
  function automatic int pick_wish(int p);
    for (int k = 0; k < L2_BANKS; k++) begin
      int b;
      b = (rotation[p] + k) % L2_BANKS;
      if (credits[p][b] > 0) begin
        for (int i = 0; i < wish[p].size(); i++) begin
          if (bank_of(wish[p][i].line) == b) begin
            rotation[p] = (b + 1) % L2_BANKS;
            return i;
          end
        end
      end
    end
    return -1;
  endfunction

  // Send one request a port while it is open and holds a credit
  always @(negedge clk) begin
    generate_requests();
    for (int p = 0; p < L2_PORTS; p++) begin
      resp_ready[p] <= $urandom_range(0, 99) < ready_percent[p];
      req_valid[p]  <= 1'b0;
      if (rst_n && req_open[p] && pending[p].size() < port_limit(p)) begin
        int pick;
        pick = pick_wish(p);
        if (pick >= 0) begin
          l2_req_t r;
          r.line = wish[p][pick].line;
          r.slot = wish[p][pick].slot;
          r.tag = free_tag(p);
          drive_id[p] = wish[p][pick].id;
          drive_valid[p] = 1;
          drive_slot[p] = wish[p][pick].slot;
          wish[p].delete(pick);
          req[p] <= r;
          req_valid[p] <= 1'b1;
        end
      end
    end
  end

  function automatic req_tag_t free_tag(int p);
    req_tag_t t;
    do t = req_tag_t'($urandom_range(0, 255)); while (pending[p].exists(t));
    return t;
  endfunction

  // List a request on a port and return its identity
  function automatic int send(int p, line_addr_t line, logic s);
    wish_t w;
    w.id   = next_id;
    w.line = line;
    w.slot = s;
    next_id++;
    wish[p].push_back(w);
    return w.id;
  endfunction

  function automatic int outstanding();
    int n;
    n = 0;
    for (int p = 0; p < L2_PORTS; p++)
    n += pending[p].size() + wish[p].size() + int'(drive_valid[p]);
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
      for (int i = 0; i < wish[p].size(); i++) if (wish[p][i].slot == s) n++;
      if (drive_valid[p] && drive_slot[p] == s) n++;
    end
    return n;
  endfunction

  function automatic int dram_out();
    int n;
    n = 0;
    for (int b = 0; b < L2_BANKS; b++) n += dram_q[b].size();
    return n;
  endfunction

  task automatic wait_drain(string what);
    int waited;
    waited = 0;
    while (outstanding() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        fail($sformatf("%s: %0d requests never answered", what, outstanding()));
        list_pending();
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
      if (waited > DRAIN_LIMIT) begin
        fail($sformatf("slot %0d requests never answered", s));
        return;
      end
    end
  endtask

  // Print the requests still waiting
  function automatic void list_pending();
    int shown;
    shown = 0;
    for (int p = 0; p < L2_PORTS; p++) begin
      req_tag_t t;
      if (pending[p].first(t)) begin
        do begin
          if (shown < 16) begin
            $display("  port %0d tag %0d line %h bank %0d slot %0d sent at %0d", p, t,
                     pending[p][t].line, bank_of(pending[p][t].line), pending[p][t].slot,
                     pending[p][t].issued);
          end
          shown++;
        end while (pending[p].next(
            t
        ));
      end
    end
  endfunction

  // Wait for the answers of some requests
  task automatic wait_ids(int ids[$], string what);
    int waited;
    bit all;
    waited = 0;
    do begin
      all = 1;
      foreach (ids[i]) if (!answered_at.exists(ids[i])) all = 0;
      if (!all) begin
        @(posedge clk);
        waited++;
      end
    end while (!all && waited <= DRAIN_LIMIT);
    if (!all) begin
      fail($sformatf("%s: requests never answered", what));
      list_pending();
    end
  endtask

  task automatic run(int cycles);
    errors_left.delete();
    repeat (cycles) @(posedge clk);
  endtask

  // Wait until a bank has a number of DRAM reads out
  task automatic wait_out(int b, int count, string what);
    int waited;
    waited = 0;
    while (dram_q[b].size() < count) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf(
             "%s: bank %0d has %0d DRAM reads out, expected %0d", what, b, dram_q[b].size(), count
             ));
        return;
      end
    end
  endtask

  // Wait until a line has been read from DRAM a number of times
  task automatic wait_reads(line_addr_t line, int count);
    int waited;
    waited = 0;
    while (!reads_of.exists(
        line
    ) || reads_of[line] < count) begin
      @(posedge clk);
      waited++;
      if (waited > 4000) begin
        fail($sformatf("line %h: DRAM read %0d never sent", line, count));
        return;
      end
    end
  endtask

  // Wait until a listed request has been sent
  task automatic wait_sent(int id);
    int waited;
    waited = 0;
    while (!sent_at.exists(
        id
    )) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        fail("a request was never sent");
        return;
      end
    end
  endtask

  function automatic int read_count(line_addr_t line);
    return reads_of.exists(line) ? reads_of[line] : 0;
  endfunction

  function automatic void expect_reads(string what, line_addr_t line, int count);
    if (read_count(line) != count) begin
      fail($sformatf(
           "%s: %0d DRAM reads of line %h, expected %0d", what, read_count(line), line, count));
    end
  endfunction

  // Take never-used lines of one bank, at most three in a set under either likely set index
  task automatic fresh_lines(int b, int count, output line_addr_t lines[$]);
    int low_sets[L2_SETS];
    int high_sets[L2_SETS];
    line_addr_t line;
    lines.delete();
    for (int s = 0; s < L2_SETS; s++) begin
      low_sets[s]  = 0;
      high_sets[s] = 0;
    end
    line = fresh_next[b];
    while (lines.size() < count) begin
      if (bank_of(line) == b) begin
        int low;
        int high;
        low  = int'(line[SET_W-1:0]);
        high = int'(line[SET_W+L2_BANK_W-1:L2_BANK_W]);
        if (low_sets[low] < L2_WAYS - 1 && high_sets[high] < L2_WAYS - 1) begin
          low_sets[low]++;
          high_sets[high]++;
          lines.push_back(line);
        end
      end
      line++;
    end
    fresh_next[b] = line;
  endtask

  // Pulse the sweep of one slot and wait for its done pulse
  task automatic sweep_now(logic s);
    int waited;
    int done_count;
    done_count = sweeps_done;
    @(negedge clk);
    sweep <= 1'b1;
    sweep_slot <= s;
    @(negedge clk);
    sweep <= 1'b0;
    waited = 0;
    while (sweeps_done == done_count) begin
      @(negedge clk);
      waited++;
      if (waited > SWEEP_LIMIT) begin
        fail($sformatf("no sweep done pulse for slot %0d", s));
        return;
      end
    end
    $display("[%0d] sweep of slot %0d done in %0d cycles (bound %0d)", cycle, s, sweep_cycles,
             SWEEP_BOUND);
    if (sweep_cycles > SWEEP_BOUND) fail($sformatf("sweep done after %0d cycles", sweep_cycles));
  endtask

  // Sweep one slot while the other keeps running
  task automatic sweep_phase(logic s);
    $display("[%0d] sweep of slot %0d during traffic", cycle, s);
    slot_on[s] = 0;
    wait_drain_slot(s);
    version++;
    sweep_now(s);
    min_version[s] = version;
    slot_on[s] = 1;
    run(3000);
  endtask

  // Every port asks for one new line in the same cycle
  task automatic merge_phase(line_addr_t line);
    int misses_before;
    int reads_before;
    $display("[%0d] merge of one line from every port", cycle);
    traffic_on = 0;
    wait_drain("before merge");
    @(posedge clk);
    misses_before = total_misses();
    for (int p = 0; p < L2_PORTS; p++) void'(send(p, line, 1'b0));
    wait_drain("merge");
    if (read_count(line) != 1)
      fail($sformatf("merge: %0d DRAM reads, expected 1", read_count(line)));
    if (total_misses() != misses_before + 1) begin
      fail($sformatf("merge: %0d misses counted, expected 1", total_misses() - misses_before));
    end
    reads_before = read_count(line);
    void'(send(0, line, 1'b1));
    wait_drain("other slot");
    if (read_count(line) != reads_before + 1) fail("a line of slot 0 hit for slot 1");
    reads_before  = read_count(line);
    misses_before = total_misses();
    void'(send(1, line, 1'b0));
    wait_drain("hit");
    if (read_count(line) != reads_before) fail("a cached line was read again");
    if (total_misses() != misses_before) fail("a hit was counted as a miss");
    traffic_on = 1;
  endtask

  // Offer one request on a port and wait until it is sent
  task automatic offer(int p, line_addr_t line, logic s);
    wait_sent(send(p, line, s));
  endtask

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

  // Wait for the L2 to become ready after reset and check the time it takes
  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > READY_LIMIT) begin
        fail($sformatf("init not done %0d cycles after reset", READY_LIMIT));
        return;
      end
    end
    init_cycles = int'(cycle - reset_release);
    $display("[%0d] init done %0d cycles after reset, %0d sets a bank (bound %0d)", cycle,
             init_cycles, L2_SETS, INIT_BOUND);
    if (init_cycles > INIT_BOUND) fail($sformatf("init done after %0d cycles", init_cycles));
  endtask

  task automatic clear_after_reset();
    for (int p = 0; p < L2_PORTS; p++) begin
      pending[p].delete();
      wish[p].delete();
      drive_valid[p] = 0;
    end
    waiting_line.delete();
    for (int b = 0; b < L2_BANKS; b++) begin
      dram_q[b].delete();
      bank_reads[b]  = 0;
      bank_misses[b] = 0;
    end
  endtask

  // Reset in mid-traffic, then check that no line cached before it hits
  task automatic reset_phase();
    $display("[%0d] reset during traffic", cycle);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    if (stat_miss != '0) fail("miss counted in reset");
    clear_after_reset();
    version++;
    min_version[0] = version;
    min_version[1] = version;
    rst_n <= 1'b1;
    reset_release = cycle;
    #0.1;
    if (req_open != '0) fail("request port open in the first cycle after reset");
    wait_init();
    run(2000);
  endtask

  // Check that nothing moves and every credit is home
  task automatic idle_check(string what, int window);
    longint events;
    int waited;
    wait_drain(what);
    waited = 0;
    while (dram_out() != 0 && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (dram_out() != 0) fail($sformatf("%s: %0d DRAM reads never answered", what, dram_out()));
    repeat (8) @(posedge clk);
    for (int p = 0; p < L2_PORTS; p++) begin
      for (int b = 0; b < L2_BANKS; b++) begin
        if (credits[p][b] != L2_IN_DEPTH) begin
          fail($sformatf(
               "%s: port %0d holds %0d credits of bank %0d once idle", what, p, credits[p][b], b));
        end
      end
    end
    events = activity;
    repeat (window) @(posedge clk);
    if (activity != events) begin
      fail($sformatf("%s: %0d port events in %0d idle cycles", what, activity - events, window));
    end
    $display("[%0d] %s: idle for %0d cycles with every credit returned", cycle, what, window);
  endtask

  // Show that all MSHRs of a bank are free: sixteen new misses all reach DRAM at once
  task automatic mshr_probe(int b);
    line_addr_t lines[$];
    int ids[$];
    fresh_lines(b, L2_MSHRS, lines);
    foreach (lines[i]) begin
      line_latency[lines[i]] = 300;
      ids.push_back(send(L2_PORT_MATCH, lines[i], 1'b0));
    end
    wait_out(b, L2_MSHRS, "MSHR probe");
    wait_ids(ids, "MSHR probe");
    foreach (lines[i]) expect_reads("MSHR probe", lines[i], 1);
    $display("[%0d] bank %0d: %0d new misses all out in DRAM at once", cycle, b, L2_MSHRS);
  endtask

  // Load lines and show that they hit afterwards
  task automatic preload(line_addr_t lines[$], logic s, string what);
    int ids[$];
    int reads_before;
    foreach (lines[i]) ids.push_back(send(i % NUM_CLUSTERS, lines[i], s));
    wait_ids(ids, what);
    ids.delete();
    reads_before = dram_reads;
    foreach (lines[i]) ids.push_back(send((i + 1) % NUM_CLUSTERS, lines[i], s));
    wait_ids(ids, what);
    if (dram_reads != reads_before) fail($sformatf("%s: loaded lines were read again", what));
  endtask

  // Hold every MSHR of a bank with slow reads from the match unit's port
  task automatic hold_mshrs(int b, int latency, int step, output line_addr_t lines[$],
                            output int ids[$]);
    fresh_lines(b, L2_MSHRS, lines);
    ids.delete();
    foreach (lines[i]) begin
      line_latency[lines[i]] = latency + i * step;
      ids.push_back(send(L2_PORT_MATCH, lines[i], 1'b0));
    end
    wait_out(b, L2_MSHRS, "hold MSHRs");
    $display("[%0d] bank %0d: %0d MSHRs held by reads of %0d cycles and more", cycle, b, L2_MSHRS,
             latency);
  endtask

  // Hits and other banks go on while one bank waits on slow DRAM
  task automatic busy_hits_phase();
    line_addr_t lines[$];
    line_addr_t held[$];
    line_addr_t queued[$];
    int held_ids[$];
    int queued_ids[$];
    int merged_ids[$];
    $display("[%0d] hits while bank %0d waits on DRAM", cycle, BUSY_BANK);
    traffic_on = 0;
    wait_drain("before busy bank");
    fresh_lines(BUSY_BANK, 8, lines);
    preload(lines, 1'b0, "busy-bank preload");
    busy_lines = lines;
    hold_mshrs(BUSY_BANK, SLOW_LATENCY, 2, held, held_ids);
    fresh_lines(BUSY_BANK, 8, queued);
    foreach (queued[i]) begin
      line_latency[queued[i]] = 100;
      queued_ids.push_back(send(L2_PORT_MATCH, queued[i], 1'b0));
    end
    merged_ids.push_back(send(L2_PORT_CTRL, held[0], 1'b0));
    repeat (30) @(posedge clk);
    foreach (queued[i]) expect_reads("miss behind full MSHRs", queued[i], 0);

    // Measure hits of the busy bank and traffic of the others
    for (int p = 0; p < L2_PORTS; p++) ready_percent[p] = 100;
    hit_count = 0;
    hit_sum = 0;
    hit_max = 0;
    other_count = 0;
    other_sum = 0;
    other_max = 0;
    busy_min_out = L2_MSHRS;
    shape = SHAPE_BUSY;
    issue_percent = 50;
    measure_on = 1;
    traffic_on = 1;
    repeat (BUSY_WINDOW) @(posedge clk);
    traffic_on = 0;
    for (int p = 0; p < NUM_CLUSTERS; p++) wait_drain_port(p);
    measure_on = 0;
    shape = SHAPE_RANGE;
    issue_percent = 60;
    if (busy_min_out != L2_MSHRS) begin
      fail($sformatf("bank %0d fell to %0d DRAM reads out in the window", BUSY_BANK, busy_min_out));
    end
    if (hit_count == 0 || other_count == 0) fail("no hits or no other-bank answers measured");
    $display("[%0d] busy bank %0d: %0d hits, latency max %0d mean %0.1f (bound %0d)", cycle,
             BUSY_BANK, hit_count, hit_max, real'(hit_sum) / real'(hit_count > 0 ? hit_count : 1),
             HIT_BOUND);
    $display("[%0d] other banks: %0d answers, latency max %0d mean %0.1f (bound %0d)", cycle,
             other_count, other_max, real'(other_sum) / real'(other_count > 0 ? other_count : 1),
             OTHER_BOUND);
    foreach (queued_ids[i]) begin
      if (answered_at.exists(queued_ids[i])) fail("a miss behind full MSHRs was answered early");
    end
    wait_ids(held_ids, "slow reads");
    wait_ids(merged_ids, "merge into a held MSHR");
    wait_ids(queued_ids, "misses behind full MSHRs");
    expect_reads("merge into a held MSHR", held[0], 1);
    foreach (queued[i]) expect_reads("miss behind full MSHRs", queued[i], 1);
    line_latency.delete();
    for (int p = 0; p < L2_PORTS; p++) ready_percent[p] = 75;
    traffic_on = 1;
  endtask

  task automatic wait_drain_port(int p);
    int waited;
    waited = 0;
    while (pending[p].size() + wish[p].size() + int'(drive_valid[p]) != 0 && waited <= DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited > DRAIN_LIMIT) fail($sformatf("port %0d: requests never answered", p));
  endtask

  // Four requesters miss the same lines behind full MSHRs, then traffic stops
  task automatic replay_drain_phase();
    line_addr_t held[$];
    line_addr_t lines[$];
    int held_ids[$];
    int ids[$];
    $display("[%0d] four requesters miss six lines behind full MSHRs", cycle);
    traffic_on = 0;
    wait_drain("before replay drain");
    hold_mshrs(BUSY_BANK, 400, 8, held, held_ids);
    fresh_lines(BUSY_BANK, 6, lines);
    foreach (lines[i]) line_latency[lines[i]] = 300;
    foreach (lines[i]) for (int p = 0; p < 4; p++) ids.push_back(send(p, lines[i], 1'b0));
    repeat (40) @(posedge clk);
    foreach (lines[i]) expect_reads("miss behind full MSHRs", lines[i], 0);
    wait_ids(ids, "replayed misses");
    wait_ids(held_ids, "slow reads");
    foreach (lines[i]) expect_reads("six lines missed by four requesters", lines[i], 1);
    $display("[%0d] %0d replayed requests answered, each line read once", cycle, ids.size());
    line_latency.delete();
    idle_check("after the replays", 1000);
    mshr_probe(BUSY_BANK);
    line_latency.delete();
    traffic_on = 1;
  endtask

  // Two reads of one line from one requester
  task automatic replay_merge_phase();
    line_addr_t held[$];
    line_addr_t lines[$];
    int held_ids[$];
    int ids[$];
    $display("[%0d] one requester reads one line twice", cycle);
    traffic_on = 0;
    wait_drain("before double read");

    // Both reads wait in the replay queue, the second merges at replay
    hold_mshrs(BUSY_BANK, 500, 10, held, held_ids);
    fresh_lines(BUSY_BANK, 2, lines);
    line_latency[lines[0]] = 400;
    line_latency[lines[1]] = 300;
    ids.push_back(send(0, lines[0], 1'b0));
    ids.push_back(send(0, lines[0], 1'b0));
    wait_ids(ids, "two replayed reads of one line");
    foreach (ids[i]) if (answer_err[ids[i]]) fail("double read answered with an error");
    expect_reads("two replayed reads of one line", lines[0], 1);
    $display("[%0d] replayed pair answered at %0d and %0d, line read once", cycle,
             answered_at[ids[0]], answered_at[ids[1]]);
    wait_ids(held_ids, "slow reads");

    // The second read merges into the first one's MSHR
    ids.delete();
    ids.push_back(send(1, lines[1], 1'b0));
    ids.push_back(send(1, lines[1], 1'b0));
    wait_ids(ids, "two merged reads of one line");
    expect_reads("two merged reads of one line", lines[1], 1);
    $display("[%0d] merged pair answered at %0d and %0d, line read once", cycle,
             answered_at[ids[0]], answered_at[ids[1]]);
    line_latency.delete();
    idle_check("after the double reads", 200);
    traffic_on = 1;
  endtask

  // A read error reaches merged and replayed waiters
  task automatic replay_error_phase();
    line_addr_t held[$];
    line_addr_t lines[$];
    int held_ids[$];
    int ids[$];
    int late[$];
    line_addr_t failing;
    line_addr_t racing;
    longint due;
    int count;
    $display("[%0d] read error with merged and replayed waiters", cycle);
    traffic_on = 0;
    wait_drain("before read error");
    hold_mshrs(BUSY_BANK, 400, 10, held, held_ids);
    fresh_lines(BUSY_BANK, 2, lines);
    failing = lines[0];
    racing = lines[1];
    line_latency[failing] = 700;
    forced_errors[failing] = 1;

    // Two wait in the replay queue, three more join once the line has its MSHR
    ids.push_back(send(0, failing, 1'b0));
    ids.push_back(send(1, failing, 1'b0));
    wait_reads(failing, 1);
    ids.push_back(send(2, failing, 1'b0));
    wait_ids(held_ids, "slow reads");
    ids.push_back(send(3, failing, 1'b0));
    ids.push_back(send(L2_PORT_MATCH, failing, 1'b0));
    wait_ids(ids, "waiters of a failed read");
    count = 0;
    foreach (ids[i]) if (answer_err[ids[i]]) count++;
    if (count != ids.size()) begin
      fail($sformatf("read error: %0d of %0d waiters got the error", count, ids.size()));
    end
    expect_reads("waiters of a failed read", failing, 1);
    $display("[%0d] %0d of %0d waiters got the error from one DRAM read", cycle, count, ids.size());

    // The failed line is not cached
    ids.delete();
    ids.push_back(send(0, failing, 1'b0));
    wait_ids(ids, "read after an error");
    if (answer_err[ids[0]]) fail("read after an error answered with an error");
    expect_reads("read after an error", failing, 2);
    $display("[%0d] line %h read again after its error", cycle, failing);

    // Requests around the cycle the error arrives
    line_latency[racing]  = 300;
    forced_errors[racing] = 1;
    ids.delete();
    ids.push_back(send(L2_PORT_MATCH, racing, 1'b0));
    wait_reads(racing, 1);
    due = cycle + 300;
    while (cycle < due - 25) @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      late.push_back(send(i % NUM_CLUSTERS, racing, 1'b0));
      @(posedge clk);
    end
    wait_ids(ids, "first waiter of a failed read");
    wait_ids(late, "requests around an error");
    if (!answer_err[ids[0]]) fail("the first waiter of a failed read got data");
    count = 0;
    foreach (late[i]) if (answer_err[late[i]]) count++;
    $display("[%0d] around the error: %0d of %0d requests got it, line read %0d times", cycle,
             count, late.size(), read_count(racing));
    if (count == late.size() || count == 0) fail("the requests around the error missed its cycle");
    line_latency.delete();
    idle_check("after the read errors", 200);
    traffic_on = 1;
  endtask

  // Requests of a line every cycle around its fill, with every other MSHR of the bank held
  task automatic fill_race_phase();
    line_addr_t held[$];
    line_addr_t lines[$];
    int held_ids[$];
    int ids[$];
    int late[$];
    line_addr_t racing;
    longint due;
    longint worst;
    int held_left;
    $display("[%0d] requests around a fill while the other MSHRs wait", cycle);
    traffic_on = 0;
    wait_drain("before fill race");
    fresh_lines(BUSY_BANK, L2_MSHRS, lines);
    for (int i = 0; i < L2_MSHRS - 1; i++) begin
      held.push_back(lines[i]);
      line_latency[lines[i]] = 1500;
      held_ids.push_back(send(L2_PORT_MATCH, lines[i], 1'b0));
    end
    wait_out(BUSY_BANK, L2_MSHRS - 1, "hold MSHRs");
    racing = lines[L2_MSHRS-1];
    line_latency[racing] = 300;
    ids.push_back(send(L2_PORT_MATCH, racing, 1'b0));
    wait_reads(racing, 1);
    due = cycle + 300;
    while (cycle < due - 25) @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      late.push_back(send(i % NUM_CLUSTERS, racing, 1'b0));
      @(posedge clk);
    end
    wait_ids(ids, "first waiter of the fill");
    wait_ids(late, "requests around the fill");
    held_left = 0;
    foreach (held_ids[i]) if (!answered_at.exists(held_ids[i])) held_left++;
    if (held_left != held.size()) fail("the held reads returned before the fill race ended");
    expect_reads("requests around a fill", racing, 1);

    // Each is answered within the hit bound of its send or of the fill
    worst = 0;
    foreach (late[i]) begin
      longint start;
      start = (sent_at[late[i]] > delivered_at[racing]) ? sent_at[late[i]] : delivered_at[racing];
      if (answered_at[late[i]] - start > worst) worst = answered_at[late[i]] - start;
    end
    $display(
        "[%0d] %0d requests around the fill of cycle %0d answered within %0d cycles (bound %0d)",
        cycle, late.size(), delivered_at[racing], worst, HIT_BOUND);
    if (worst > HIT_BOUND) fail($sformatf("a request around a fill waited %0d cycles", worst));
    wait_ids(held_ids, "slow reads");
    line_latency.delete();
    idle_check("after the fill race", 200);
    traffic_on = 1;
  endtask

  // One requester stops taking answers while the others use another bank
  task automatic stalled_port_phase();
    localparam int OtherBank = 2;
    line_addr_t stalled[$];
    line_addr_t moving[$];
    int blocked[$];
    int others[$];
    int same_bank[$];
    longint worst;
    $display("[%0d] port 0 stops taking answers of bank %0d", cycle, BUSY_BANK);
    traffic_on = 0;
    wait_drain("before the stalled port");
    fresh_lines(BUSY_BANK, 8, stalled);
    fresh_lines(OtherBank, 8, moving);
    preload(stalled, 1'b0, "stalled-bank preload");
    preload(moving, 1'b0, "other-bank preload");
    for (int p = 0; p < L2_PORTS; p++) ready_percent[p] = 100;
    ready_percent[0] = 0;
    for (int i = 0; i < PORT_OUTSTANDING; i++) blocked.push_back(send(0, stalled[i%8], 1'b0));
    repeat (200) @(posedge clk);
    $display("[%0d] port 0 holds %0d of its %0d credits of bank %0d, %0d requests sent", cycle,
             credits[0][BUSY_BANK], L2_IN_DEPTH, BUSY_BANK, pending[0].size());

    // Hits of another bank from the other ports are answered within the hit bound
    for (int i = 0; i < 24; i++) others.push_back(send(1 + i % 3, moving[i%8], 1'b0));
    same_bank.push_back(send(L2_PORT_MATCH, stalled[0], 1'b0));
    wait_ids(others, "hits of another bank");
    worst = 0;
    foreach (others[i]) begin
      if (answered_at[others[i]] - sent_at[others[i]] > worst) begin
        worst = answered_at[others[i]] - sent_at[others[i]];
      end
    end
    $display("[%0d] %0d hits of bank %0d answered within %0d cycles (bound %0d)", cycle,
             others.size(), OtherBank, worst, HIT_BOUND);
    if (worst > HIT_BOUND) fail($sformatf("a hit beside a stalled port waited %0d cycles", worst));
    foreach (blocked[i]) if (answered_at.exists(blocked[i])) fail("a stalled port took an answer");
    ready_percent[0] = 100;
    wait_ids(blocked, "answers of the stalled port");
    wait_ids(same_bank, "request to the stalled bank");
    for (int p = 0; p < L2_PORTS; p++) ready_percent[p] = 75;
    idle_check("after the stalled port", 200);
    traffic_on = 1;
  endtask

  // Sweep one slot while requests of the other wait in the replay queue
  task automatic replay_sweep_phase();
    line_addr_t held[$];
    line_addr_t lines[$];
    line_addr_t loaded[$];
    line_addr_t more[$];
    int held_ids[$];
    int ids[$];
    int again[$];
    int reads_before[$];
    int waiting;
    $display("[%0d] sweep of slot 1 while slot 0 requests wait", cycle);
    traffic_on = 0;
    wait_drain("before sweep with replays");
    for (int b = 0; b < L2_BANKS; b++) begin
      fresh_lines(b, 2, more);
      foreach (more[i]) loaded.push_back(more[i]);
    end
    preload(loaded, 1'b1, "slot 1 preload");
    hold_mshrs(BUSY_BANK, 1500, 4, held, held_ids);
    fresh_lines(BUSY_BANK, 6, lines);
    foreach (lines[i]) ids.push_back(send(i % NUM_CLUSTERS, lines[i], 1'b0));
    repeat (40) @(posedge clk);
    foreach (lines[i]) expect_reads("miss behind full MSHRs", lines[i], 0);
    version++;
    sweep_now(1'b1);
    min_version[1] = version;
    waiting = 0;
    foreach (ids[i]) if (!answered_at.exists(ids[i])) waiting++;
    $display("[%0d] %0d of %0d slot 0 requests still wait after the sweep", cycle, waiting,
             ids.size());
    if (waiting == 0) fail("the sweep did not overlap the waiting requests");

    // Lines of the swept slot miss again
    foreach (loaded[i]) begin
      reads_before.push_back(read_count(loaded[i]));
      again.push_back(send(i % NUM_CLUSTERS, loaded[i], 1'b1));
    end
    wait_ids(again, "slot 1 after its sweep");
    foreach (loaded[i]) begin
      if (read_count(loaded[i]) != reads_before[i] + 1) begin
        fail($sformatf(
             "line %h of the swept slot: %0d DRAM reads after the sweep, expected 1",
             loaded[i],
             read_count(
                 loaded[i]
             ) - reads_before[i]
             ));
      end
    end
    wait_ids(ids, "slot 0 requests behind full MSHRs");
    wait_ids(held_ids, "slow reads");
    $display("[%0d] %0d swept lines read again, waiting requests answered", cycle, loaded.size());
    line_latency.delete();
    idle_check("after the sweep", 200);
    traffic_on = 1;
  endtask

  // Check every data error reported since a count: in one bank, at one word
  task automatic expect_data_errors(string what, int b, int start_count, int index);
    int seen;
    seen = data_errors[b] - start_count;
    if (seen < 1) fail($sformatf("%s: no data error reported in bank %0d", what, b));
    for (int i = 0; i < data_index[b].size(); i++) begin
      if (data_index[b][i] != index) begin
        fail($sformatf("%s: data error at index %0h, expected %0h", what, data_index[b][i], index));
      end
    end
    if (sum_errors(data_errors) != data_errors[b] || sum_errors(tag_errors) != 0) begin
      fail($sformatf("%s: errors reported outside data word %0h of bank %0d", what, index, b));
    end
    $display("[%0d] %s: %0d failing reads of data word %0h in bank %0d", cycle, what, seen, index,
             b);
  endtask

  // Load a new line of a bank with wrong parity in one entry. The line is
  // the first in its set since reset, so it takes way 0.
  task automatic load_bad_line(int b, int entry, output line_addr_t line, output int index);
    line_addr_t lines[$];
    int ids[$];
    fresh_lines(b, 1, lines);
    line  = lines[0];
    index = data_word_index(set_of_line(line), 0, entry);
    inject(PAR_L2_DATA, b, index);
    for (int p = 0; p < 3; p++) ids.push_back(send(p, line, 1'b0));
    wait_ids(ids, "load of a line with a bad entry");
    expect_reads("load of a line with a bad entry", line, 1);
    expect_injected(1, "load of a line with a bad entry");
    if (sum_errors(data_errors) != 0) fail("the waiters of the load read the data RAM");
    $display("[%0d] line %h of bank %0d loaded with bad parity in entry %0d, 3 waiters answered",
             cycle, line, b, entry);
  endtask

  // A data error on a line read by several requesters at once: one refetch,
  // which the failing hits and the later misses merge into
  task automatic par_data_merge_phase();
    line_addr_t line;
    int index;
    int ids[$];
    int errors_before;
    $display("[%0d] data error on a line with merged waiters", cycle);
    traffic_on = 0;
    wait_drain("before the data error");
    load_bad_line(BUSY_BANK, 7, line, index);
    errors_before = data_errors[BUSY_BANK];
    for (int p = 0; p < L2_PORTS; p++) ids.push_back(send(p, line, 1'b0));
    wait_ids(ids, "reads of a line with a data error");
    expect_reads("reads of a line with a data error", line, 2);
    expect_data_errors("reads of a line with a data error", BUSY_BANK, errors_before, index);

    // The refetched copy hits
    errors_before = data_errors[BUSY_BANK];
    ids.delete();
    ids.push_back(send(1, line, 1'b0));
    wait_ids(ids, "read after the refetch");
    expect_reads("read after the refetch", line, 2);
    if (data_errors[BUSY_BANK] != errors_before) fail("the refetched line failed its check");
    idle_check("after the data error", 200);
    check_one_way("after the data error");
    parity_expected = 0;
    traffic_on = 1;
  endtask

  // A data error while every MSHR of the bank is busy: the failing hits wait
  // in the replay queue and share one refetch once an MSHR frees
  task automatic par_data_full_phase();
    line_addr_t line;
    line_addr_t held[$];
    int held_ids[$];
    int index;
    int ids[$];
    int errors_before;
    $display("[%0d] data error with every MSHR busy", cycle);
    traffic_on = 0;
    wait_drain("before the data error");
    load_bad_line(BUSY_BANK, 12, line, index);
    errors_before = data_errors[BUSY_BANK];
    hold_mshrs(BUSY_BANK, 400, 8, held, held_ids);
    for (int p = 0; p < NUM_CLUSTERS; p++) ids.push_back(send(p, line, 1'b0));
    repeat (60) @(posedge clk);
    foreach (ids[i])
      if (answered_at.exists(ids[i])) fail("a failing hit was answered from the RAM");
    expect_reads("failing hits behind full MSHRs", line, 1);
    ids.push_back(send(L2_PORT_MATCH, line, 1'b0));
    wait_ids(ids, "failing hits behind full MSHRs");
    foreach (ids[i]) begin
      if (answered_at[ids[i]] < delivered_at[held[0]]) begin
        fail("a failing hit was answered before any MSHR freed");
      end
    end
    expect_reads("failing hits behind full MSHRs", line, 2);
    wait_ids(held_ids, "slow reads");
    expect_data_errors("failing hits behind full MSHRs", BUSY_BANK, errors_before, index);
    line_latency.delete();
    idle_check("after the data error behind full MSHRs", 200);
    check_one_way("after the data error behind full MSHRs");
    parity_expected = 0;
    mshr_probe(BUSY_BANK);
    line_latency.delete();
    traffic_on = 1;
  endtask

  // Requests of a line every cycle around a fill that stores a bad entry,
  // with every other MSHR of the bank held: lookups parked at the fill are
  // replayed onto the bad line and fail as the replay head
  task automatic par_fill_race_phase();
    line_addr_t lines[$];
    line_addr_t held[$];
    line_addr_t racing;
    int held_ids[$];
    int ids[$];
    int late[$];
    int index;
    int errors_before;
    longint due;
    $display("[%0d] requests around a fill with a bad entry while the other MSHRs wait", cycle);
    traffic_on = 0;
    wait_drain("before the fill race with a bad entry");
    fresh_lines(BUSY_BANK, L2_MSHRS, lines);
    racing = lines[0];
    index  = data_word_index(set_of_line(racing), 0, 3);
    for (int i = 1; i < L2_MSHRS; i++) begin
      held.push_back(lines[i]);
      line_latency[lines[i]] = 1500;
      held_ids.push_back(send(L2_PORT_MATCH, lines[i], 1'b0));
    end
    wait_out(BUSY_BANK, L2_MSHRS - 1, "hold MSHRs");
    inject(PAR_L2_DATA, BUSY_BANK, index);
    errors_before = data_errors[BUSY_BANK];
    line_latency[racing] = 300;
    ids.push_back(send(L2_PORT_MATCH, racing, 1'b0));
    wait_reads(racing, 1);
    due = cycle + 300;
    while (cycle < due - 25) @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      late.push_back(send(i % NUM_CLUSTERS, racing, 1'b0));
      @(posedge clk);
    end
    wait_ids(ids, "first waiter of the bad fill");
    wait_ids(late, "requests around the bad fill");
    expect_injected(1, "requests around the bad fill");
    expect_reads("requests around the bad fill", racing, 2);
    expect_data_errors("requests around the bad fill", BUSY_BANK, errors_before, index);
    $display("[%0d] %0d of the failing hits were replayed heads", cycle, head_fails);
    if (head_fails == 0) fail("no replayed head met the bad line, so the race missed its case");
    foreach (held_ids[i]) begin
      if (answered_at.exists(held_ids[i])) fail("the held reads returned before the race ended");
    end
    wait_ids(held_ids, "slow reads");
    line_latency.delete();
    idle_check("after the fill race with a bad entry", 200);
    check_one_way("after the fill race with a bad entry");
    parity_expected = 0;
    traffic_on = 1;
  endtask

  // Take never-used lines of one bank that share a set
  task automatic same_set_lines(int b, int count, output line_addr_t lines[$]);
    line_addr_t line;
    int set;
    lines.delete();
    line = fresh_next[b];
    while (bank_of(line) != b) line++;
    set = set_of_line(line);
    while (lines.size() < count) begin
      if (bank_of(line) == b && set_of_line(line) == set) lines.push_back(line);
      line++;
    end
    fresh_next[b] = line;
  endtask

  // A fill takes a way whose tag fails as its victim ahead of an empty way.
  // Lines A, B and X fill ways 0 to 2 of a set, A with a bad data entry and X
  // with a bad tag. A's data error empties way 0, and A's refetch must then
  // rewrite way 2.
  task automatic par_tag_victim();
    line_addr_t lines[$];
    int ids[$];
    int set;
    int data_before;
    $display("[%0d] fill victim beside a failing tag and an empty way", cycle);
    same_set_lines(BUSY_BANK, 3, lines);
    set = set_of_line(lines[0]);
    inject(PAR_L2_DATA, BUSY_BANK, data_word_index(set, 0, 0));
    ids.push_back(send(0, lines[0], 1'b0));
    wait_ids(ids, "load of A");
    ids.delete();
    ids.push_back(send(1, lines[1], 1'b0));
    wait_ids(ids, "load of B");
    inject(PAR_L2_TAG, BUSY_BANK, tag_word_index(set, 2));
    ids.delete();
    ids.push_back(send(2, lines[2], 1'b0));
    wait_ids(ids, "load of X");
    expect_injected(3, "loads of A and X");
    if (tag_good(tag_image[BUSY_BANK][2][set])) fail("X's tag way has good parity");

    // Hit A: its data fails, way 0 empties and the refetch takes way 2
    data_before = data_errors[BUSY_BANK];
    ids.delete();
    ids.push_back(send(3, lines[0], 1'b0));
    wait_ids(ids, "read of A");
    expect_reads("read of A", lines[0], 2);
    if (data_errors[BUSY_BANK] == data_before) fail("A's bad entry was not reported");
    if (!tag_valid(tag_image[BUSY_BANK][2][set])) begin
      fail("A's refetch did not take the way whose tag fails");
    end
    if (tag_valid(tag_image[BUSY_BANK][0][set])) fail("A's refetch took the empty way");

    // X misses and is read again
    ids.delete();
    ids.push_back(send(0, lines[2], 1'b0));
    wait_ids(ids, "read of X");
    expect_reads("read of X", lines[2], 2);
    $display("[%0d] the refetch of a failing line rewrote the way whose tag failed", cycle);
  endtask

  // A tag error: the way is invalid for the lookup, and the refetch rewrites it
  task automatic par_tag_phase();
    line_addr_t lines[$];
    line_addr_t line;
    int ids[$];
    int index;
    int set;
    $display("[%0d] tag error", cycle);
    traffic_on = 0;
    wait_drain("before the tag error");
    fresh_lines(BUSY_BANK, 1, lines);
    line  = lines[0];
    set   = set_of_line(line);
    index = tag_word_index(set, 0);
    inject(PAR_L2_TAG, BUSY_BANK, index);
    ids.push_back(send(0, line, 1'b0));
    wait_ids(ids, "load with a bad tag");
    expect_injected(1, "load with a bad tag");
    expect_reads("load with a bad tag", line, 1);
    if (tag_good(tag_image[BUSY_BANK][0][set])) fail("the injected tag has good parity");

    // The lookup misses on the bad way and the fill rewrites it
    ids.delete();
    ids.push_back(send(1, line, 1'b0));
    wait_ids(ids, "read of a line with a bad tag");
    expect_reads("read of a line with a bad tag", line, 2);
    if (!tag_valid(tag_image[BUSY_BANK][0][set])) fail("the failing tag way was not rewritten");
    if (tag_errors[BUSY_BANK] < 1) fail("no tag error reported");
    for (int i = 0; i < tag_index[BUSY_BANK].size(); i++) begin
      if (tag_index[BUSY_BANK][i] != index) begin
        fail($sformatf("tag error at index %0h, expected %0h", tag_index[BUSY_BANK][i], index));
      end
    end
    if (sum_errors(tag_errors) != tag_errors[BUSY_BANK] || sum_errors(data_errors) != 0) begin
      fail("errors reported outside the bad tag");
    end
    $display("[%0d] %0d failing reads of tag word %0h in bank %0d, way rewritten", cycle,
             tag_errors[BUSY_BANK], index, BUSY_BANK);

    // The rewritten way hits
    ids.delete();
    ids.push_back(send(2, line, 1'b0));
    wait_ids(ids, "read after the rewrite");
    expect_reads("read after the rewrite", line, 2);
    par_tag_victim();
    idle_check("after the tag error", 200);
    check_one_way("after the tag error");
    parity_expected = 0;
    traffic_on = 1;
  endtask

  // Close the stuck-bit test: the word failed under traffic and nothing else did
  task automatic par_stuck_check();
    expect_data_errors("stuck bit", STUCK_BANK, 0, data_word_index(
                       STUCK_ADDR / L2_WAYS, STUCK_ADDR % L2_WAYS, STUCK_BIT / WORD_W));
    check_one_way("after the stuck bit");
  endtask

  // Random traffic with changing response backpressure and DRAM latency per bank
  task automatic random_bp_phase(int cycles);
    int latencies[5] = '{12, 40, 120, 300, 600};
    int choices  [6] = '{0, 10, 40, 75, 95, 100};
    $display("[%0d] random traffic with backpressure, %0d cycles", cycle, cycles);
    issue_percent = 70;
    for (int t = 0; t < cycles; t += 500) begin
      for (int b = 0; b < L2_BANKS; b++) bank_latency[b] = latencies[$urandom_range(0, 4)];
      for (int p = 0; p < L2_PORTS; p++) ready_percent[p] = choices[$urandom_range(0, 5)];
      dram_ready_percent = ($urandom_range(0, 3) == 0) ? 20 : 80;
      run(500);
    end
    for (int b = 0; b < L2_BANKS; b++) bank_latency[b] = 0;
    for (int p = 0; p < L2_PORTS; p++) ready_percent[p] = 75;
    dram_ready_percent = 80;
    issue_percent = 60;
    $display("[%0d] %0d bank cycles with 16 DRAM reads out, %0d with the MSHR-full count", cycle,
             mshr_full_cycles, stat_full_cycles);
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
    shape = SHAPE_RANGE;
    slot_on[0] = 1;
    slot_on[1] = 1;
    issue_percent = 60;
    dram_ready_percent = 80;
    version = 0;
    dram_extra = 0;
    mshr_full_cycles = 0;
    stat_full_cycles = 0;
    min_version[0] = 0;
    min_version[1] = 0;
    next_id = 0;
    measure_on = 0;
    sweep_active = 0;
    sweeps_done = 0;
    req_valid = '0;
    for (int b = 0; b < L2_BANKS; b++) begin
      bank_reads[b]   = 0;
      bank_misses[b]  = 0;
      bank_latency[b] = 0;
      fresh_next[b]   = FRESH_BASE;
    end
    for (int p = 0; p < L2_PORTS; p++) begin
      ready_percent[p] = 75;
      rotation[p] = 0;
    end
    resp_ready = '0;
    mem_rd_ready = '0;
    par_inject = '0;
    injections = 0;
    stuck_on = 0;
    parity_expected = 0;
    parity_planted = 0;
    for (int b = 0; b < L2_BANKS; b++) begin
      tag_errors[b]  = 0;
      data_errors[b] = 0;
    end
    mem_resp_valid = '0;
    if (!$value$plusargs("cycles=%d", seed_cycles)) seed_cycles = 6000;
    if (!$value$plusargs("mode=%s", mode)) mode = "all";
    $display("[0] L2 test, %0d ports, %0d banks of %0d sets, mode %s", L2_PORTS, L2_BANKS, L2_SETS,
             mode);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    reset_release = cycle;
    wait_init();
    traffic_on = 1;

    if (mode == "par_data_merge") par_data_merge_phase();
    if (mode == "par_data_full") par_data_full_phase();
    if (mode == "par_tag") par_tag_phase();
    if (mode == "par_fill_race") par_fill_race_phase();
    if (mode == "par_stuck") begin
      if (L2_BANK_BYTES != 4096) fail("the stuck-bit test needs banks of 4 KiB");
      $display("[%0d] bit %0d of data word %0d in bank %0d flips after every write", cycle,
               STUCK_BIT, STUCK_ADDR, STUCK_BANK);
      parity_expected = 1;
      parity_planted = 1;
      stuck_on = 1;
    end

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
      for (int p = 0; p < L2_PORTS; p++) ready_percent[p] = 15;
      run(seed_cycles);
      for (int p = 0; p < L2_PORTS; p++) ready_percent[p] = 75;
    end
    if (mode == "all" || mode == "mshr") begin
      $display("[%0d] slow DRAM, MSHRs fill up", cycle);
      dram_extra = 300;
      run(seed_cycles);
      dram_extra = 0;
      if (mshr_full_cycles == 0) fail("no bank ran out of MSHRs");
      $display("[%0d] %0d bank cycles with 16 DRAM reads out, %0d with the MSHR-full count", cycle,
               mshr_full_cycles, stat_full_cycles);
    end
    if (mode == "all" || mode == "reset") reset_phase();
    if (mode == "busy_hits") busy_hits_phase();
    if (mode == "replay_drain") replay_drain_phase();
    if (mode == "replay_merge") replay_merge_phase();
    if (mode == "replay_error") replay_error_phase();
    if (mode == "replay_sweep") replay_sweep_phase();
    if (mode == "fill_race") fill_race_phase();
    if (mode == "stalled_port") stalled_port_phase();
    if (mode == "random_bp") random_bp_phase(seed_cycles);
    traffic_on = 0;
    idle_check("end", 100);
    if (mode == "par_stuck") par_stuck_check();
    if (!parity_planted && sum_errors(tag_errors) + sum_errors(data_errors) != 0) begin
      fail("parity errors reported with none planted");
    end
    if (par_inject.armed) fail("an injection was never reported");
    $display("[%0d] %0d tag and %0d data parity errors reported, %0d injections", cycle,
             sum_errors(tag_errors), sum_errors(data_errors), injections);
    check_misses();
    $display("[%0d] %0d misses counted, one for each DRAM read", cycle, total_misses());
    $display("[%0d] %0d requests, %0d responses, %0d DRAM reads, %0d error responses, %0d credits",
             cycle, requests, responses, dram_reads, error_responses, credit_returns);
    if (responses == 0 || error_responses == 0) fail("no responses or no error responses");
    if (dram_reads >= requests) fail("no request was served from the cache");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

  // Protocol assertions
  for (genvar p = 0; p < L2_PORTS; p++) begin : g_port_checks
    a_open_after_init :
    assert property (@(posedge clk) disable iff (!rst_n) init_done && $past(
        init_done
    ) |-> req_open[p])
    else fail($sformatf("port %0d closed after init done", p));
  end

  a_init_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else fail("init done fell without reset");

  a_sweep_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |=> !sweep_done)
  else fail("sweep done longer than one cycle");

endmodule
