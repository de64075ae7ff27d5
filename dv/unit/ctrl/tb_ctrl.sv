// Control unit testbench

module tb_ctrl;
  import txd_pkg::*;
  import txd_regs_pkg::*;

  localparam int L2_LATENCY = 6;
  localparam int CLEAR_DELAY = 20;
  localparam int TIMEOUT = 20000;
  localparam int WATCHDOG = 2000000;
  localparam addr_t TABLE_BASE = 40'h10_0000;
  localparam addr_t MAP_BASE = 40'h80_0000;
  localparam int REPORTS = 3 * NUM_CLUSTERS + 2 * L2_BANKS;

  typedef struct {
    line_addr_t line;
    req_tag_t   tag;
    longint     due;
  } pending_t;

  typedef struct {
    logic [2:0]  kind;
    logic [2:0]  unit;
    logic [4:0]  lane;
    logic [15:0] index;
  } tuple_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int checks;
  string first_error;
  string mode;

  // AXI4-Lite
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [AXIL_DATA_W/8-1:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic irq;

  // L2 port
  logic l2_req_valid;
  l2_req_t l2_req;
  logic [L2_BANKS-1:0] l2_req_credit;
  logic l2_resp_valid;
  logic l2_resp_ready;
  l2_resp_t l2_resp;

  // Loads and retirement
  logic class_wr_valid;
  class_wr_t class_wr;
  logic hot_wr_valid;
  hot_wr_t hot_wr;
  logic ctx_clear_start;
  logic ctx_clear_done;
  logic l1_clear;
  logic l1_clear_slot;
  logic l2_sweep;
  logic l2_sweep_slot;
  logic l2_sweep_done;
  group_desc_t group_desc[NUM_VSLOTS][NUM_GROUPS];
  profile_t profile[NUM_VSLOTS][NUM_PROFILES];
  logic active_valid;
  logic active_slot;
  epoch_t slot_epoch[NUM_VSLOTS];
  logic [31:0] byte_limit;
  logic [5:0] warp_threshold;
  logic [15:0] oldest_bound;
  addr_t ctx_base;
  logic [4:0] ctx_flows;
  logic input_open;
  logic ready;

  // Parity
  par_inject_t par_inject;
  logic [NUM_CLUSTERS-1:0] cluster_injected;
  logic l2_injected;
  logic l2_injected_any;
  par_report_t l1_report[NUM_CLUSTERS];
  par_report_t hot_report[NUM_CLUSTERS];
  par_report_t class_report[NUM_CLUSTERS];
  par_report_t tag_report[L2_BANKS];
  par_report_t data_report[L2_BANKS];
  logic [NUM_CLUSTERS-1:0] reload_valid;
  par_reload_t reload[NUM_CLUSTERS];
  logic [NUM_CLUSTERS-1:0] reload_ready;

  // Testbench controls
  int l2_latency;
  int sweep_delay;
  bit pulse_on_write;
  bit err_line[line_addr_t];
  pending_t l2_pending[$];
  class_wr_t class_seen[$];
  hot_wr_t hot_seen[$];
  longint first_commit_req;
  longint last_class_write;
  longint last_hot_write;
  longint sweep_cycle;
  int commit_rows;
  longint commit_done_cycle;
  int reload_requests;
  err_pulse_t err_in;

  txd_ctrl u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_units_init_done     (1'b1),
      .o_ready               (ready),
      .i_s_axil_awaddr       (awaddr),
      .i_s_axil_awvalid      (awvalid),
      .o_s_axil_awready      (awready),
      .i_s_axil_wdata        (wdata),
      .i_s_axil_wstrb        (wstrb),
      .i_s_axil_wvalid       (wvalid),
      .o_s_axil_wready       (wready),
      .o_s_axil_bresp        (bresp),
      .o_s_axil_bvalid       (bvalid),
      .i_s_axil_bready       (bready),
      .i_s_axil_araddr       (araddr),
      .i_s_axil_arvalid      (arvalid),
      .o_s_axil_arready      (arready),
      .o_s_axil_rdata        (rdata),
      .o_s_axil_rresp        (rresp),
      .o_s_axil_rvalid       (rvalid),
      .i_s_axil_rready       (rready),
      .o_irq                 (irq),
      .o_ext_wr_valid        (),
      .o_ext_wr_addr         (),
      .o_ext_wr_data         (),
      .o_ext_wr_strb         (),
      .i_ext_wr_ok           (1'b0),
      .o_ext_rd_valid        (),
      .o_ext_rd_addr         (),
      .i_ext_rd_mapped       (1'b0),
      .i_ext_rd_data         ('0),
      .i_ext_int_set         ('0),
      .o_group_desc          (group_desc),
      .o_profile             (profile),
      .o_active_valid        (active_valid),
      .o_active_slot         (active_slot),
      .o_slot_epoch          (slot_epoch),
      .o_byte_limit          (byte_limit),
      .o_warp_threshold      (warp_threshold),
      .o_oldest_bound        (oldest_bound),
      .o_ctx_base            (ctx_base),
      .o_ctx_flows           (ctx_flows),
      .o_input_open          (input_open),
      .o_ctx_clear_start     (ctx_clear_start),
      .i_ctx_clear_done      (ctx_clear_done),
      .o_l2_req_valid        (l2_req_valid),
      .o_l2_req              (l2_req),
      .i_l2_req_open         (1'b1),
      .i_l2_req_credit       (l2_req_credit),
      .i_l2_resp_valid       (l2_resp_valid),
      .o_l2_resp_ready       (l2_resp_ready),
      .i_l2_resp             (l2_resp),
      .o_class_wr_valid      (class_wr_valid),
      .o_class_wr            (class_wr),
      .o_hot_wr_valid        (hot_wr_valid),
      .o_hot_wr              (hot_wr),
      .i_vcount              ('0),
      .i_seg_released        (1'b0),
      .i_seg_released_slot   (1'b0),
      .o_l1_clear            (l1_clear),
      .o_l1_clear_slot       (l1_clear_slot),
      .o_l2_sweep            (l2_sweep),
      .o_l2_sweep_slot       (l2_sweep_slot),
      .i_l2_sweep_done       (l2_sweep_done),
      .i_err                 (err_in),
      .i_cluster_stats       ('{default: '0}),
      .i_stat_seg_in         (1'b0),
      .i_stat_bytes_in       ('0),
      .i_stat_event          (1'b0),
      .i_stat_in_stall       (1'b0),
      .i_stat_l2_miss        ('0),
      .i_stat_ctx_miss       (1'b0),
      .i_stat_ctx_writeback  (1'b0),
      .i_stat_rebind         (1'b0),
      .i_cluster_hot_hits    ('{default: '0}),
      .i_cluster_no_warp     ('0),
      .i_stat_out_held       (1'b0),
      .i_stat_l2_mshr_full   ('0),
      .i_stat_tags_full      (1'b0),
      .o_par_inject          (par_inject),
      .i_par_cluster_injected(cluster_injected),
      .i_par_l2_injected     (l2_injected_any),
      .i_par_l1_report       (l1_report),
      .i_par_hot_report      (hot_report),
      .i_par_class_report    (class_report),
      .i_par_tag_report      (tag_report),
      .i_par_data_report     (data_report),
      .i_reload_valid        (reload_valid),
      .i_reload              (reload),
      .o_reload_ready        (reload_ready)
  );

  // Pulse the L2's injected output in the cycle of a register write when asked
  assign l2_injected_any = l2_injected || (pulse_on_write && u_dut.par_inject_wr);

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors == 1) first_error = what;
    $display("[%0d] mismatch: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Memory image: every line holds a fixed pattern of its address
  function automatic word_t mem_word(line_addr_t line, int word);
    return 32'(line) * 32'h9E37_79B1 ^ 32'(word) * 32'h0100_0193 ^ 32'h5A5A_0000;
  endfunction

  function automatic line_t mem_line(line_addr_t line);
    line_t data;
    for (int w = 0; w < LINE_WORDS; w++) data[WORD_W*w+:WORD_W] = mem_word(line, w);
    return data;
  endfunction

  // L2 model: a credit back a cycle after each request, the answer some cycles later
  always @(posedge clk) begin
    if (!rst_n) begin
      l2_req_credit <= '0;
      l2_pending.delete();
    end else begin
      l2_req_credit <= '0;
      if (l2_req_valid) begin
        pending_t p;
        l2_req_credit[l2_bank_of(l2_req.line)] <= 1'b1;
        p.line = l2_req.line;
        p.tag  = l2_req.tag;
        p.due  = cycle + l2_latency + $urandom_range(3);
        l2_pending.push_back(p);
        if (first_commit_req < 0 && !u_dut.reload_busy) begin
          first_commit_req = cycle;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      l2_resp_valid <= 1'b0;
    end else begin
      if (l2_resp_valid && l2_resp_ready) l2_resp_valid <= 1'b0;
      if ((!l2_resp_valid || l2_resp_ready) && l2_pending.size() > 0 && l2_pending[0].due <= cycle) begin
        pending_t p;
        p = l2_pending.pop_front();
        l2_resp_valid <= 1'b1;
        l2_resp.tag   <= p.tag;
        l2_resp.err   <= err_line.exists(p.line);
        l2_resp.data  <= mem_line(p.line);
      end
    end
  end

  // Context clear and L2 sweep answers
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_clear_done <= 1'b0;
    end else begin
      ctx_clear_done <= 1'b0;
      if (ctx_clear_start) begin
        fork
          begin
            repeat (CLEAR_DELAY) @(posedge clk);
            ctx_clear_done <= 1'b1;
          end
        join_none
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      l2_sweep_done <= 1'b0;
    end else begin
      l2_sweep_done <= 1'b0;
      if (l2_sweep) begin
        sweep_cycle = cycle;
        fork
          begin
            repeat (sweep_delay) @(posedge clk);
            l2_sweep_done <= 1'b1;
          end
        join_none
      end
    end
  end

  // Record the class and hot-row writes
  always @(posedge clk) begin
    if (rst_n && class_wr_valid) begin
      if (class_wr.reload) begin
        class_seen.push_back(class_wr);
        last_class_write = cycle;
      end else begin
        commit_rows++;
      end
    end
    if (rst_n && hot_wr_valid && hot_wr.reload) begin
      hot_seen.push_back(hot_wr);
      last_hot_write = cycle;
    end
    if (rst_n && u_dut.commit_done) commit_done_cycle = cycle;
    if (rst_n && l2_req_valid && u_dut.reload_busy) begin
      reload_requests++;
    end
  end

  // AXI4-Lite accesses
  task automatic reg_write_strb(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                output logic [1:0] resp);
    int waited = 0;
    awaddr  <= addr;
    wdata   <= data;
    wstrb   <= strb;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        $display("TEST FAILED: write of 0x%04h not accepted", addr);
        $finish;
      end
    end while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    logic [1:0] resp;
    reg_write_strb(addr, data, 4'hF, resp);
    check(resp == 2'b00, $sformatf("write of 0x%08h to 0x%04h answered %0d", data, addr, resp));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int waited = 0;
    araddr  <= addr;
    arvalid <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        $display("TEST FAILED: read of 0x%04h not accepted", addr);
        $finish;
      end
    end while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic expect_reg(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(addr, data, resp);
    check(resp == 2'b00 && (data & mask) == (value & mask), $sformatf(
          "%s: 0x%04h reads 0x%08h (response %0d), expected 0x%08h under 0x%08h", what, addr, data, resp,
          value, mask));
  endtask

  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset();
    rst_n <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    bready <= 1'b0;
    arvalid <= 1'b0;
    rready <= 1'b0;
    cluster_injected <= '0;
    l2_injected <= 1'b0;
    pulse_on_write = 1'b0;
    err_in <= '0;
    reload_valid <= '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      l1_report[c] <= '0;
      hot_report[c] <= '0;
      class_report[c] <= '0;
      reload[c] <= '0;
    end
    for (int b = 0; b < L2_BANKS; b++) begin
      tag_report[b]  <= '0;
      data_report[b] <= '0;
    end
    clocks(5);
    rst_n <= 1'b1;
    do @(posedge clk); while (!ready);
  endtask

  // Injection register, armed bit and done bit
  task automatic run_inject();
    logic [31:0] word;
    logic [1:0] resp;
    $display("[%0d] injection register", cycle);
    word = (32'(PAR_L2_DATA) << PAR_KIND_LSB) | (32'd5 << PAR_UNIT_LSB) | (32'd9 << PAR_LANE_LSB) | 32'h2A7C;
    check(!par_inject.armed, "injection armed after reset");
    reg_write(REG_PAR_INJECT, 32'h8000_0000 | word);
    check(par_inject.armed && 32'(par_inject.word) == word, $sformatf(
          "port after arming: armed %b word 0x%07h, expected 0x%07h", par_inject.armed, par_inject.word, word));
    clocks(20);
    check(par_inject.armed, "armed bit cleared with no injection");

    // A pulse from a unit clears armed on the next edge and sets done
    @(negedge clk);
    l2_injected = 1'b1;
    @(posedge clk);
    #0.1;
    l2_injected = 1'b0;
    check(!par_inject.armed, "armed still set a cycle after the injected pulse");
    expect_reg(REG_PAR_INJECT, '1, 32'h4000_0000 | word, "PAR_INJECT after the injection");

    // A cluster's pulse does the same
    reg_write(REG_PAR_INJECT, 32'h8200_0011);
    @(negedge clk);
    cluster_injected[NUM_CLUSTERS-1] = 1'b1;
    @(negedge clk);
    cluster_injected[NUM_CLUSTERS-1] = 1'b0;
    expect_reg(REG_PAR_INJECT, '1, 32'h4200_0011, "PAR_INJECT after a cluster's injection");
    reg_write(REG_PAR_INJECT, 32'h8000_0000 | word);
    @(negedge clk);
    l2_injected = 1'b1;
    @(negedge clk);
    l2_injected = 1'b0;

    // The next accepted write clears done
    reg_write(REG_PAR_INJECT, word);
    expect_reg(REG_PAR_INJECT, '1, word, "PAR_INJECT after a write with armed clear");

    // Arming while armed is refused and leaves the register
    reg_write(REG_PAR_INJECT, 32'h8000_0000 | word);
    reg_write_strb(REG_PAR_INJECT, 32'h8100_0001, 4'hF, resp);
    check(resp == 2'b10, "arming while armed was not refused");
    reg_write_strb(REG_PAR_INJECT, 32'h0000_0001, 4'b0001, resp);
    check(resp == 2'b10, "index write while armed was not refused");
    expect_reg(REG_PAR_INJECT, '1, 32'h8000_0000 | word, "PAR_INJECT after refused writes");
    expect_reg(REG_INT_STATUS, 32'h1 << INT_REG_ERR, 32'h1 << INT_REG_ERR, "reg_err after refused writes");
    reg_write(REG_INT_STATUS, 32'h1 << INT_REG_ERR);

    // A cancel in the cycle of the injected pulse: the injection took place
    pulse_on_write = 1'b1;
    reg_write(REG_PAR_INJECT, 32'h0100_0003);
    pulse_on_write = 1'b0;
    expect_reg(REG_PAR_INJECT, '1, 32'h4100_0003, "PAR_INJECT after a cancel that met the pulse");

    // A plain cancel
    reg_write(REG_PAR_INJECT, 32'h8100_0003);
    reg_write(REG_PAR_INJECT, 32'h0100_0004);
    expect_reg(REG_PAR_INJECT, '1, 32'h0100_0004, "PAR_INJECT after a cancel");
    check(!par_inject.armed, "armed at the port after a cancel");

    // Kinds above 4 are never armed
    for (int k = 5; k < 8; k++) begin
      reg_write_strb(REG_PAR_INJECT, 32'h8000_0000 | (32'(k) << PAR_KIND_LSB), 4'hF, resp);
      check(resp == 2'b10, $sformatf("arming kind %0d was not refused", k));
    end
    expect_reg(REG_PAR_INJECT, '1, 32'h0100_0004, "PAR_INJECT after arming kinds above 4");
  endtask

  // Drive one cycle of reports and keep the expected counts and first error
  int unsigned expected_count[NUM_PAR_COUNTERS];
  bit capture_valid;
  tuple_t capture;

  function automatic bit tuple_less(tuple_t a, tuple_t b);
    if (a.kind != b.kind) return a.kind < b.kind;
    if (a.unit != b.unit) return a.unit < b.unit;
    if (a.lane != b.lane) return a.lane < b.lane;
    return a.index < b.index;
  endfunction

  task automatic drive_reports(int count);
    bit     used[REPORTS];
    bit     found = 1'b0;
    tuple_t lowest;
    @(negedge clk);
    for (int n = 0; n < count; n++) begin
      int r = $urandom_range(REPORTS - 1);
      int kind;
      int unit;
      par_report_t report;
      if (used[r]) continue;
      used[r] = 1'b1;
      if (r < 3 * NUM_CLUSTERS) begin
        kind = r / NUM_CLUSTERS;
        unit = r % NUM_CLUSTERS;
      end else begin
        kind = 3 + (r - 3 * NUM_CLUSTERS) / L2_BANKS;
        unit = (r - 3 * NUM_CLUSTERS) % L2_BANKS;
      end
      report.corrected         = PAR_COUNT_W'($urandom_range(1, 40));
      report.uncorrected       = (kind == 2 && $urandom_range(1) == 1) ? PAR_COUNT_W'($urandom_range(1, 20)) : '0;
      report.first_valid       = 1'b1;
      report.first.kind        = par_kind_e'(kind);
      report.first.unit        = PAR_UNIT_W'(unit);
      report.first.lane        = (kind <= 2) ? PAR_LANE_W'($urandom_range(3)) : '0;
      report.first.index       = PAR_INDEX_W'($urandom_range(7));
      expected_count[2*kind]   += report.corrected;
      expected_count[2*kind+1] += report.uncorrected;
      if (!found || tuple_less('{report.first.kind, report.first.unit, report.first.lane, report.first.index},
                               lowest)) begin
        lowest = '{report.first.kind, report.first.unit, report.first.lane, report.first.index};
      end
      found = 1'b1;
      case (kind)
        0: l1_report[unit] = report;
        1: hot_report[unit] = report;
        2: class_report[unit] = report;
        3: tag_report[unit] = report;
        default: data_report[unit] = report;
      endcase
    end
    if (found && !capture_valid) begin
      capture_valid = 1'b1;
      capture = lowest;
    end
    @(negedge clk);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      l1_report[c] = '0;
      hot_report[c] = '0;
      class_report[c] = '0;
    end
    for (int b = 0; b < L2_BANKS; b++) begin
      tag_report[b]  = '0;
      data_report[b] = '0;
    end
  endtask

  task automatic check_log(string what);
    logic [31:0] value;
    clocks(10);
    for (int n = 0; n < NUM_PAR_COUNTERS; n++) begin
      expect_reg(REG_PCNT_BASE + 16'(4 * n), '1, expected_count[n], $sformatf("%s: PCNT[%0d][%0d]", what, n / 2,
                 n % 2));
    end
    value = capture_valid ? {1'b1, 4'd0, capture.kind, capture.unit, capture.lane, capture.index} : 32'h0;
    expect_reg(REG_PAR_CAPTURE, '1, value, {what, ": PAR_CAPTURE"});
  endtask

  // Counters, capture order, write-one-to-clear and the masked interrupt
  task automatic run_log(int rounds);
    logic [1:0] resp;
    $display("[%0d] parity log, %0d rounds", cycle, rounds);
    check_log("after reset");
    expect_reg(REG_INT_STATUS, 32'h1 << INT_PARITY, 32'h0, "parity interrupt after reset");

    // One error sets the status; the line follows the enable
    drive_reports(1);
    check_log("one report");
    expect_reg(REG_INT_STATUS, 32'h1 << INT_PARITY, 32'h1 << INT_PARITY, "parity interrupt after one error");
    check(!irq, "interrupt line high with parity masked");
    reg_write(REG_INT_ENABLE, 32'h1 << INT_PARITY);
    clocks(2);
    check(irq, "interrupt line low with parity set and enabled");
    reg_write(REG_INT_STATUS, 32'h1 << INT_PARITY);
    clocks(2);
    check(!irq, "interrupt line high after parity was cleared");
    expect_reg(REG_INT_STATUS, 32'h1 << INT_PARITY, 32'h0, "parity interrupt after its clear");

    // Writes without bit 31, or without its byte, leave the capture
    reg_write(REG_PAR_CAPTURE, 32'h7FFF_FFFF);
    reg_write_strb(REG_PAR_CAPTURE, 32'hFFFF_FFFF, 4'b0111, resp);
    check(resp == 2'b00, "PAR_CAPTURE write without byte 3 refused");
    check_log("writes that do not clear");

    for (int i = 0; i < rounds; i++) begin
      if ($urandom_range(2) == 0) begin
        reg_write(REG_PAR_CAPTURE, 32'h8000_0000);
        capture_valid = 1'b0;
        check_log($sformatf("round %0d, clear", i));
      end
      drive_reports($urandom_range(1, 8));
      if ($urandom_range(1) == 0) drive_reports($urandom_range(1, 4));
      check_log($sformatf("round %0d", i));
    end
    expect_reg(REG_INT_STATUS, 32'h1 << INT_PARITY, 32'h1 << INT_PARITY, "parity interrupt after the rounds");
    check(irq, "interrupt line low with parity set and enabled");
    reg_write(REG_INT_ENABLE, 32'h0);
    clocks(2);
    check(!irq, "interrupt line high with parity disabled");
  endtask

  // Group descriptors: group 1 has rows of 64 entries (four lines), group 2 of 8 entries
  function automatic int group_row_shift(int group);
    return (group == 1) ? 6 : (group == 2) ? 3 : 4;
  endfunction

  function automatic addr_t group_table(int slot, int group);
    return TABLE_BASE + addr_t'((slot * NUM_GROUPS + group) * 32'h1_0000);
  endfunction

  function automatic addr_t group_map(int slot, int group);
    return MAP_BASE + addr_t'((slot * NUM_GROUPS + group) * 256);
  endfunction

  function automatic state_t group_state(int group, int row);
    return state_t'(3 + 5 * group + 11 * row);
  endfunction

  task automatic program_slot(int slot);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [15:0] base = REG_GROUP_BASE + 16'(slot * GROUP_SLOT_STRIDE + g * GROUP_STRIDE);
      addr_t table_base = group_table(slot, g);
      addr_t map = group_map(slot, g);
      reg_write(base + GD_TBL_BASE_LO, table_base[31:0]);
      reg_write(base + GD_TBL_BASE_HI, 32'(table_base[ADDR_W-1:32]));
      reg_write(base + GD_TBL_CFG, (32'(group_row_shift(g)) << 8) | 32'd7);
      reg_write(base + GD_START_STATE, 32'(group_state(g, 0)));
      reg_write(base + GD_CLASS_MAP_LO, map[31:0]);
      reg_write(base + GD_CLASS_MAP_HI, 32'(map[ADDR_W-1:32]));
      reg_write(base + GD_HOT_STATE, 32'h8000_0000 | 32'(group_state(g, 1)));
    end
  endtask

  task automatic commit(int slot);
    reg_write(REG_COMMIT, 32'(slot));
    wait_commit(slot);
  endtask

  task automatic wait_commit(int slot);
    logic [31:0] data;
    logic [1:0] resp;
    for (int waited = 0; ; waited++) begin
      reg_read(REG_STATUS, data, resp);
      if (!data[ST_COMMIT_BUSY]) break;
      if (waited > TIMEOUT) begin
        $display("TEST FAILED: COMMIT of slot %0d does not finish", slot);
        $finish;
      end
    end
    check(!data[ST_COMMIT_ERR], $sformatf("COMMIT of slot %0d failed", slot));
  endtask

  task automatic wait_reloads();
    logic [31:0] data;
    logic [1:0] resp;
    for (int waited = 0; ; waited++) begin
      reg_read(REG_STATUS, data, resp);
      if (!data[ST_RELOAD_BUSY] && reload_valid == '0) break;
      if (waited > TIMEOUT) begin
        $display("TEST FAILED: reloads do not finish");
        $finish;
      end
    end
    clocks(4);
  endtask

  // Offer a reload request from a cluster and hold it until it is taken
  task automatic request(int cluster, bit is_class, int slot, int group, int row, int lane, int byte_value);
    par_reload_t r;
    r.is_class = is_class;
    r.slot = 1'(slot);
    r.group = group_t'(group);
    r.row = hot_row_t'(row);
    r.cluster = cluster_t'(cluster);
    r.lane = lane_t'(lane);
    r.byte_value = 8'(byte_value);
    fork
      begin
        @(negedge clk);
        reload_valid[cluster] = 1'b1;
        reload[cluster] = r;
        do @(posedge clk); while (!reload_ready[cluster]);
        @(negedge clk);
        reload_valid[cluster] = 1'b0;
      end
    join_none
    @(posedge clk);
  endtask

  // Expected reload writes, from the memory image and the descriptors the test wrote
  // The write carries the byte's class of every group of the slot
  function automatic class_t expected_class(int slot, int group, int byte_value);
    line_addr_t line = line_addr_t'(group_map(slot, group) >> LINE_OFFSET_W) + line_addr_t'(byte_value / 64);
    return class_t'(mem_word(line, (byte_value % 64) / 4) >> (8 * (byte_value % 4)));
  endfunction

  task automatic expect_class_write(int cluster, int slot, int group, int lane, int byte_value, bit err);
    class_wr_t w;
    if (class_seen.size() == 0) begin
      fail($sformatf("no class reload write for cluster %0d lane %0d byte 0x%02h", cluster, lane, byte_value));
      return;
    end
    w = class_seen.pop_front();
    check(w.cluster == cluster_t'(cluster) && w.lane == lane_t'(lane) && w.slot == 1'(slot) &&
          w.row == 8'(byte_value) && w.group_en == NUM_GROUPS'(1) << group && w.err == err, $sformatf(
          "class reload write: cluster %0d lane %0d slot %0d row 0x%02h groups 0x%04h err %b", w.cluster,
          w.lane, w.slot, w.row, w.group_en, w.err));
    if (!err) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        check(w.classes[CLASS_W*g+:CLASS_W] == expected_class(slot, g, byte_value), $sformatf(
              "class reload of byte 0x%02h, group %0d: class %0d, expected %0d", byte_value, g,
              w.classes[CLASS_W*g+:CLASS_W], expected_class(slot, g, byte_value)));
      end
    end
  endtask

  task automatic expect_hot_writes(int cluster, int slot, int group, int row, int bad_part);
    int rs = group_row_shift(group);
    int parts = (rs <= WORD_SEL_W) ? 1 : 1 << (rs - WORD_SEL_W);
    addr_t row_addr = group_table(slot, group) | (addr_t'(group_state(group, row)) << (rs + 2));
    bit seen[4];
    int done_count = 0;
    int writes = (bad_part >= 0 && bad_part < parts) ? parts - 1 : parts;
    if (hot_seen.size() != writes) begin
      fail($sformatf("hot-row reload of group %0d row %0d: %0d writes, expected %0d", group, row,
                     hot_seen.size(), writes));
    end
    for (int n = 0; n < writes && hot_seen.size() > 0; n++) begin
      hot_wr_t w = hot_seen.pop_front();
      int part = int'(w.part);
      line_addr_t line = line_addr_t'((row_addr >> LINE_OFFSET_W) + addr_t'(part));
      check(w.cluster == cluster_t'(cluster) && w.slot == 1'(slot) && w.group == group_t'(group) &&
            w.row == hot_row_t'(row) && part < parts && part != bad_part && !seen[part], $sformatf(
            "hot-row reload write: cluster %0d slot %0d group %0d row %0d part %0d", w.cluster, w.slot,
            w.group, w.row, part));
      seen[part] = 1'b1;
      check(w.data == mem_line(line), $sformatf("hot-row reload data of part %0d", part));
      check(w.word_offset == WORD_SEL_W'(row_addr >> 2), $sformatf(
            "hot-row word offset %0d, expected %0d", w.word_offset, WORD_SEL_W'(row_addr >> 2)));
      check(w.key == class_t'(4 * group + 2 * row + slot), $sformatf("hot-row key %0d", w.key));
      if (w.row_done) begin
        done_count++;
        check(n == writes - 1, "row_done before the last write of the row");
      end
    end
    check(done_count == ((bad_part >= 0) ? 0 : 1), $sformatf("hot-row reload marked done %0d times", done_count));
  endtask

  // Reload path, its order against COMMIT and retirement
  task automatic run_reload();
    logic [31:0] data;
    logic [1:0] resp;
    int requests_before;
    $display("[%0d] reloads: first COMMIT", cycle);
    l2_latency = L2_LATENCY;
    sweep_delay = 40;
    program_slot(0);
    program_slot(1);
    commit(0);

    // Class reloads of two clusters, and a hot row of four lines
    $display("[%0d] reloads of class entries and hot rows", cycle);
    request(2, 1'b1, 0, 5, 0, 17, 8'h41);
    request(0, 1'b1, 0, 0, 0, 3, 8'hC5);
    wait_reloads();
    if (class_seen.size() == 2 && class_seen[0].cluster == 0) begin
      class_wr_t first = class_seen.pop_front();
      class_seen.push_back(first);
    end
    expect_class_write(2, 0, 5, 17, 8'h41, 1'b0);
    expect_class_write(0, 0, 0, 3, 8'hC5, 1'b0);
    request(1, 1'b0, 0, 1, 1, 0, 0);
    wait_reloads();
    expect_hot_writes(1, 0, 1, 1, -1);
    request(3, 1'b0, 0, 2, 0, 0, 0);
    wait_reloads();
    expect_hot_writes(3, 0, 2, 0, -1);

    // Read errors: the class write carries err, the hot row is left undone
    $display("[%0d] reloads with read errors", cycle);
    err_line[line_addr_t'(group_map(0, 7) >> LINE_OFFSET_W) + 2] = 1'b1;
    request(1, 1'b1, 0, 7, 0, 9, 8'h80);
    wait_reloads();
    expect_class_write(1, 0, 7, 9, 8'h80, 1'b1);
    err_line[line_addr_t'((group_table(0, 1) | (addr_t'(group_state(1, 0)) << 8)) >> LINE_OFFSET_W) + 2] = 1'b1;
    request(0, 1'b0, 0, 1, 0, 0, 0);
    wait_reloads();
    expect_hot_writes(0, 0, 1, 0, 2);
    err_line.delete();
    check(class_seen.size() == 0 && hot_seen.size() == 0, "reload writes left over");

    // A COMMIT written during a reload waits for it
    $display("[%0d] COMMIT during a reload", cycle);
    l2_latency = 200;
    request(2, 1'b0, 0, 1, 0, 0, 0);
    clocks(30);
    first_commit_req = -1;
    reg_write_strb(REG_COMMIT, 32'h1, 4'hF, resp);
    check(resp == 2'b00, "COMMIT during a reload refused");
    expect_reg(REG_STATUS, (32'h1 << ST_COMMIT_BUSY) | (32'h1 << ST_RELOAD_BUSY),
               (32'h1 << ST_COMMIT_BUSY) | (32'h1 << ST_RELOAD_BUSY), "STATUS during the reload");
    l2_latency = L2_LATENCY;

    // A reload requested during the COMMIT waits for the COMMIT, and holds slot 0's retirement
    wait (first_commit_req >= 0);
    check(first_commit_req >= last_hot_write, $sformatf(
          "COMMIT read its first line at cycle %0d, before the reload's last write at %0d", first_commit_req,
          last_hot_write));
    expect_hot_writes(2, 0, 1, 0, -1);
    clocks(20);
    requests_before = reload_requests;
    request(3, 1'b1, 0, 4, 0, 30, 8'h20);
    wait_commit(1);
    wait_reloads();
    expect_class_write(3, 0, 4, 30, 8'h20, 1'b0);
    check(reload_requests == requests_before + NUM_GROUPS, $sformatf(
          "reload during the COMMIT read %0d lines, expected %0d", reload_requests - requests_before, NUM_GROUPS));
    check(sweep_cycle > last_class_write, $sformatf(
          "sweep of slot 0 at cycle %0d, before its reload's write at %0d", sweep_cycle, last_class_write));
    check(last_class_write > commit_done_cycle, $sformatf(
          "reload written at cycle %0d, before the COMMIT ended at %0d", last_class_write, commit_done_cycle));
    clocks(sweep_delay + 10);

    // A reload of a slot whose retirement has begun is dropped, and the slot turns FREE after it
    $display("[%0d] reload dropped during retirement", cycle);
    sweep_delay = 300;
    commit(0);
    clocks(5);
    reg_read(REG_STATUS, data, resp);
    check(data[ST_SLOT1_STATE+:2] == 2'(SLOT_RETIRING), $sformatf("slot 1 state %0d during its sweep",
                                                                   data[ST_SLOT1_STATE+:2]));
    requests_before = reload_requests;
    request(0, 1'b1, 1, 3, 0, 1, 8'h10);
    request(1, 1'b0, 1, 2, 1, 0, 0);
    wait_reloads();
    check(reload_requests == requests_before && class_seen.size() == 0 && hot_seen.size() == 0,
          "reload of a retiring slot was run");
    clocks(sweep_delay);
    expect_reg(REG_STATUS, 32'h3 << ST_SLOT1_STATE, 32'(SLOT_FREE) << ST_SLOT1_STATE, "slot 1 after its sweep");

    // A reload of a slot that is FREE is dropped too
    request(2, 1'b1, 1, 3, 0, 1, 8'h10);
    wait_reloads();
    check(reload_requests == requests_before && class_seen.size() == 0, "reload of a free slot was run");
  endtask

  // Error pulses: each sets only its own INT_STATUS cause and bumps only its own counter
  typedef struct {
    string name;
    int    interrupt;
    int    counter;
  } err_case_t;

  task automatic pulse_err(string name);
    @(negedge clk);
    case (name)
      "table_read_err": err_in.table_read_err = 1'b1;
      "table_err": err_in.table_err = 1'b1;
      "ctx_read_err": begin
        err_in.ctx_read_err = 1'b1;
        err_in.ctx_read_err_flow = flow_id_t'(20'h5A3C1);
      end
      "ctx_write_err": err_in.ctx_write_err = 1'b1;
      "malformed": err_in.malformed = 1'b1;
      "oversize": err_in.oversize = 1'b1;
      "zero_len": err_in.zero_len = 1'b1;
      "invalid_ctx_start": err_in.invalid_ctx_start = 1'b1;
      default: fail({"unknown error pulse ", name});
    endcase
    @(negedge clk);
    err_in = '0;
  endtask

  localparam int ERR_COUNTERS[8] = '{
      CNT_TABLE_READ_ERR,
      CNT_TABLE_ERR,
      CNT_CTX_READ_ERR,
      CNT_CTX_WRITE_ERR,
      CNT_MALFORMED,
      CNT_OVERSIZE,
      CNT_ZERO_LEN,
      CNT_INVALID_CTX
  };

  task automatic run_errors();
    err_case_t cases[$];
    logic [31:0] count_before[8];
    logic [31:0] value;
    logic [1:0] resp;
    $display("[%0d] error pulses, interrupt causes and counters", cycle);
    cases.push_back('{"table_read_err", INT_TABLE_READ_ERR, CNT_TABLE_READ_ERR});
    cases.push_back('{"table_err", INT_TABLE_ERR, CNT_TABLE_ERR});
    cases.push_back('{"ctx_read_err", INT_CTX_READ_ERR, CNT_CTX_READ_ERR});
    cases.push_back('{"ctx_write_err", INT_CTX_WRITE_ERR, CNT_CTX_WRITE_ERR});
    cases.push_back('{"malformed", INT_MALFORMED, CNT_MALFORMED});
    cases.push_back('{"oversize", -1, CNT_OVERSIZE});
    cases.push_back('{"zero_len", -1, CNT_ZERO_LEN});
    cases.push_back('{"invalid_ctx_start", INT_INVALID_CTX, CNT_INVALID_CTX});
    reg_write(REG_INT_ENABLE, '1);

    foreach (cases[i]) begin
      logic [31:0] want_int;
      want_int = (cases[i].interrupt < 0) ? 32'h0 : 32'h1 << cases[i].interrupt;
      $display("[%0d] pulse %s", cycle, cases[i].name);
      reg_write(REG_INT_STATUS, '1);
      for (int n = 0; n < 8; n++) begin
        reg_read(REG_CNT_BASE + 16'(4 * ERR_COUNTERS[n]), count_before[n], resp);
      end
      pulse_err(cases[i].name);
      clocks(10);
      expect_reg(REG_INT_STATUS, '1, want_int, {"INT_STATUS after ", cases[i].name});
      check(irq == (want_int != 0), $sformatf("interrupt line %b after %s", irq, cases[i].name));
      for (int n = 0; n < 8; n++) begin
        logic [31:0] want = count_before[n] + ((ERR_COUNTERS[n] == cases[i].counter) ? 32'd1 : 32'd0);
        expect_reg(REG_CNT_BASE + 16'(4 * ERR_COUNTERS[n]), '1, want, $sformatf(
                   "CNT[%0d] after %s", ERR_COUNTERS[n], cases[i].name));
      end
      if (cases[i].name == "ctx_read_err") begin
        expect_reg(REG_ERR_FLOW, 32'hF_FFFF, 32'h5_A3C1, "ERR_FLOW after a context read error");
      end
    end

    // Oversize and zero-length together raise no cause
    reg_write(REG_INT_STATUS, '1);
    @(negedge clk);
    err_in.oversize = 1'b1;
    err_in.zero_len = 1'b1;
    @(negedge clk);
    err_in = '0;
    clocks(10);
    reg_read(REG_INT_STATUS, value, resp);
    check(resp == 2'b00 && value == 32'h0, $sformatf("INT_STATUS 0x%08h after oversize and zero-length", value));
    reg_write(REG_INT_ENABLE, 32'h0);
  endtask

  initial begin
    int rounds;
    cycle = 0;
    errors = 0;
    checks = 0;
    first_commit_req = -1;
    last_class_write = -1;
    last_hot_write = -1;
    sweep_cycle = -1;
    l2_latency = L2_LATENCY;
    sweep_delay = 40;
    if (!$value$plusargs("mode=%s", mode)) mode = "all";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    reset();
    if (mode == "inject" || mode == "all") run_inject();
    if (mode == "log" || mode == "all") run_log(rounds);
    if (mode == "reload" || mode == "all") run_reload();
    if (mode == "errors" || mode == "all") run_errors();
    clocks(20);
    $display("[%0d] %0d checks", cycle, checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d mismatches)", first_error, errors);
    $finish;
  end

endmodule
