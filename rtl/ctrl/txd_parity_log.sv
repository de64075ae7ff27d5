// Parity error log and injection

module txd_parity_log
  import txd_pkg::*;
  import txd_regs_pkg::*;
  import txd_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Reports of the clusters and L2 banks
    input par_report_t i_l1_report   [NUM_CLUSTERS],
    input par_report_t i_hot_report  [NUM_CLUSTERS],
    input par_report_t i_class_report[NUM_CLUSTERS],
    input par_report_t i_tag_report  [    L2_BANKS],
    input par_report_t i_data_report [    L2_BANKS],

    // Injection done pulses of the clusters and the L2
    input logic [NUM_CLUSTERS-1:0] i_cluster_injected,
    input logic                    i_l2_injected,

    // Register writes, already decoded and accepted
    input logic                     i_capture_clear,
    input logic                     i_inject_wr,
    input logic [AXIL_DATA_W-1:0]   i_inject_data,

    output par_inject_t o_inject,
    output logic        o_inject_done,
    output logic        o_capture_valid,
    output par_word_t   o_capture,
    output cnt_t        o_counters   [NUM_PAR_COUNTERS],
    output logic        o_error
);

  localparam int REPORTS = 3 * NUM_CLUSTERS + 2 * L2_BANKS;
  localparam int UNITS_MAX = (NUM_CLUSTERS > L2_BANKS) ? NUM_CLUSTERS : L2_BANKS;
  localparam int KIND_INC_W = PAR_COUNT_W + $clog2(UNITS_MAX) + 1;

  typedef logic [KIND_INC_W-1:0] kind_inc_t;

  par_report_t               report      [REPORTS];
  par_kind_e                 report_kind [REPORTS];
  logic        [PAR_UNIT_W-1:0] report_unit[REPORTS];
  par_report_t               report_r    [REPORTS];
  logic                      error_r;

  kind_inc_t                 kind_corrected  [PAR_KINDS];
  kind_inc_t                 kind_uncorrected[PAR_KINDS];
  logic      [PAR_KINDS-1:0] kind_valid;
  par_word_t                 kind_first      [PAR_KINDS];
  kind_inc_t                 corrected_r  [PAR_KINDS];
  kind_inc_t                 uncorrected_r[PAR_KINDS];
  logic      [PAR_KINDS-1:0] kind_valid_r;
  par_word_t                 kind_first_r [PAR_KINDS];
  cnt_t                      count_r      [NUM_PAR_COUNTERS];

  logic                      capture_valid_r;
  par_word_t                 capture_r;
  logic                      first_valid;
  par_word_t                 first;

  logic                      armed_r;
  logic                      done_r;
  par_word_t                 inject_word_r;
  logic                      injected;

  // Lay the reports out in capture order: kind, then unit
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      report[c]                      = i_l1_report[c];
      report[NUM_CLUSTERS+c]         = i_hot_report[c];
      report[2*NUM_CLUSTERS+c]       = i_class_report[c];
      report_kind[c]                 = PAR_L1_DATA;
      report_kind[NUM_CLUSTERS+c]    = PAR_HOT_ROW;
      report_kind[2*NUM_CLUSTERS+c]  = PAR_CLASS;
      report_unit[c]                 = PAR_UNIT_W'(c);
      report_unit[NUM_CLUSTERS+c]    = PAR_UNIT_W'(c);
      report_unit[2*NUM_CLUSTERS+c]  = PAR_UNIT_W'(c);
    end
    for (int b = 0; b < L2_BANKS; b++) begin
      report[3*NUM_CLUSTERS+b]              = i_tag_report[b];
      report[3*NUM_CLUSTERS+L2_BANKS+b]     = i_data_report[b];
      report_kind[3*NUM_CLUSTERS+b]         = PAR_L2_TAG;
      report_kind[3*NUM_CLUSTERS+L2_BANKS+b] = PAR_L2_DATA;
      report_unit[3*NUM_CLUSTERS+b]         = PAR_UNIT_W'(b);
      report_unit[3*NUM_CLUSTERS+L2_BANKS+b] = PAR_UNIT_W'(b);
    end
  end

  // Register every report on arrival
  // The kind and unit of a word follow from the report's place, so they are
  // set here and not taken from the unit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < REPORTS; r++) begin
        report_r[r] <= '0;
      end
      error_r <= 1'b0;
    end else begin
      error_r <= 1'b0;
      for (int r = 0; r < REPORTS; r++) begin
        report_r[r]            <= report[r];
        report_r[r].first.kind <= report_kind[r];
        report_r[r].first.unit <= report_unit[r];
        if (report[r].corrected != '0 || report[r].uncorrected != '0) error_r <= 1'b1;
      end
    end
  end

  assign o_error = error_r;

  // Sum each kind and pick its first reporting unit
  function automatic int kind_base(input int kind);
    return (kind < 3) ? kind * NUM_CLUSTERS : 3 * NUM_CLUSTERS + (kind - 3) * L2_BANKS;
  endfunction

  function automatic int kind_units(input int kind);
    return (kind < 3) ? NUM_CLUSTERS : L2_BANKS;
  endfunction

  always_comb begin
    for (int k = 0; k < PAR_KINDS; k++) begin
      kind_corrected[k]   = '0;
      kind_uncorrected[k] = '0;
      kind_valid[k]       = 1'b0;
      kind_first[k]       = '0;
      for (int u = UNITS_MAX - 1; u >= 0; u--) begin
        if (u < kind_units(k)) begin
          kind_corrected[k]   = kind_corrected[k] + kind_inc_t'(report_r[kind_base(k)+u].corrected);
          kind_uncorrected[k] = kind_uncorrected[k] + kind_inc_t'(report_r[kind_base(k)+u].uncorrected);
          if (report_r[kind_base(k)+u].first_valid) begin
            kind_valid[k] = 1'b1;
            kind_first[k] = report_r[kind_base(k)+u].first;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < PAR_KINDS; k++) begin
        corrected_r[k]   <= '0;
        uncorrected_r[k] <= '0;
        kind_first_r[k]  <= '0;
      end
      kind_valid_r <= '0;
    end else begin
      corrected_r   <= kind_corrected;
      uncorrected_r <= kind_uncorrected;
      kind_valid_r  <= kind_valid;
      kind_first_r  <= kind_first;
    end
  end

  // Count each kind
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_PAR_COUNTERS; n++) begin
        count_r[n] <= '0;
      end
    end else begin
      for (int k = 0; k < PAR_KINDS; k++) begin
        count_r[2*k+PCNT_CORRECTED]   <= count_r[2*k+PCNT_CORRECTED] + cnt_t'(corrected_r[k]);
        count_r[2*k+PCNT_UNCORRECTED] <= count_r[2*k+PCNT_UNCORRECTED] + cnt_t'(uncorrected_r[k]);
      end
    end
  end

  assign o_counters = count_r;

  // Take the lowest kind of the cycle
  always_comb begin
    first_valid = 1'b0;
    first       = '0;
    for (int k = PAR_KINDS - 1; k >= 0; k--) begin
      if (kind_valid_r[k]) begin
        first_valid = 1'b1;
        first       = kind_first_r[k];
      end
    end
  end

  // Capture the first error; a new error wins over a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r <= 1'b0;
      capture_r       <= '0;
    end else begin
      if (i_capture_clear) begin
        capture_valid_r <= 1'b0;
        capture_r       <= '0;
      end
      if (first_valid && (!capture_valid_r || i_capture_clear)) begin
        capture_valid_r <= 1'b1;
        capture_r       <= first;
      end
    end
  end

  assign o_capture_valid = capture_valid_r;
  assign o_capture = capture_r;

  // Injection register
  // The unit that takes the injection pulses in the cycle of its RAM write, so
  // clearing armed on the next edge keeps a later write of the word clean.
  assign injected = armed_r && ((i_cluster_injected != '0) || i_l2_injected);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r       <= 1'b0;
      done_r        <= 1'b0;
      inject_word_r <= '0;
    end else begin
      if (i_inject_wr) begin
        armed_r       <= i_inject_data[PAR_INJECT_ARMED];
        done_r        <= 1'b0;
        inject_word_r <= par_word_t'(i_inject_data[PAR_WORD_BITS-1:0]);
      end
      if (injected) begin
        armed_r <= 1'b0;
        done_r  <= 1'b1;
      end
    end
  end

  assign o_inject.armed = armed_r;
  assign o_inject.word = inject_word_r;
  assign o_inject_done = done_r;

`ifndef SYNTHESIS
  // Reports name their own kind and unit
  for (genvar r = 0; r < REPORTS; r++) begin : g_report
    a_report_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        report[r].first_valid |-> report[r].first.kind == report_kind[r] &&
                                  report[r].first.unit == report_unit[r])
    else $error("txd_parity_log: report %0d names another kind or unit", r);
    a_report_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        report[r].first_valid == (report[r].corrected != '0 || report[r].uncorrected != '0))
    else $error("txd_parity_log: report %0d has counts without a first word, or the reverse", r);
  end

  // At most one unit takes an injection
  a_one_injected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({i_cluster_injected, i_l2_injected}))
  else $error("txd_parity_log: two units took one injection");
  a_injected_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_cluster_injected != '0) || i_l2_injected) |-> armed_r)
  else $error("txd_parity_log: injection taken while not armed");
  a_capture_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_valid_r |-> 32'(capture_r.kind) < PAR_KINDS)
  else $error("txd_parity_log: captured kind out of range");
`endif

endmodule
