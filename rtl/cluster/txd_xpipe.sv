// Transition pipeline

module txd_xpipe
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    parameter int CLUSTER_ID = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [NUM_LANES-1:0] i_s0_valid,
    input  issue_t                    i_s0_issue       [ NUM_LANES],
    input  class_t                    i_issue_cls      [ NUM_LANES],
    input  logic      [NUM_LANES-1:0] i_issue_cls_hold,
    input  logic      [NUM_LANES-1:0] i_issue_cls_fail,
    input  hot_desc_t                 i_hot_desc       [NUM_VSLOTS][NUM_GROUPS],
    input  logic      [HOT_DEPTH-1:0] i_hot_invalid,
    output logic      [NUM_LANES-1:0] o_hot_valid,
    output class_t                    o_hot_bank       [ NUM_LANES],
    output hot_addr_t                 o_hot_addr       [ NUM_LANES],
    input  logic      [NUM_LANES-1:0] i_hot_served,
    input  word_t                     i_hot_word       [ NUM_LANES],
    input  logic      [NUM_LANES-1:0] i_hot_err,
    output logic      [NUM_LANES-1:0] o_result_valid,
    output result_t                   o_result         [ NUM_LANES],
    output logic      [NUM_LANES-1:0] o_result_held,
    output logic                      o_mshr_avail,
    input  logic      [NUM_LANES-1:0] i_wake_ready,
    output logic      [NUM_LANES-1:0] o_wake_load,
    output entry_t                    o_wake_load_entry[ NUM_LANES],
    output wake_t                     o_wake_load_wake [ NUM_LANES],
    output logic                      o_l2_req_valid,
    output l2_req_t                   o_l2_req,
    input  logic                      i_l2_req_open,
    input  logic      [ L2_BANKS-1:0] i_l2_req_credit,
    input  logic                      i_l2_resp_valid,
    output logic                      o_l2_resp_ready,
    input  l2_resp_t                  i_l2_resp,
    input  logic                      i_l1_clear,
    input  logic                      i_l1_clear_slot,
    input  logic                      i_l1_inject,
    // The index is zero above the fields of this kind
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [PAR_INDEX_W-1:0] i_l1_inject_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_l1_injected,
    output par_report_t               o_par_l1_report,
    output logic      [          7:0] o_stat_losers,
    output logic      [          7:0] o_stat_misses,
    output logic                      o_stat_mshr_full
);

  localparam int SET_W = $clog2(L1_SETS);
  localparam int WAY_W = $clog2(L1_WAYS);
  localparam int STAT_W = 8;
  localparam int RAM_AW = SET_W + WAY_W;

  // Count failed reads, saturating
  function automatic logic [PAR_COUNT_W-1:0] par_count(input logic [L1_BANKS-1:0] err);
    int n;
    n = $countones(err);
    return (n >= (1 << PAR_COUNT_W)) ? '1 : PAR_COUNT_W'(n);
  endfunction

  // Issue stage
  hot_desc_t                      hot_desc_r      [NUM_VSLOTS] [NUM_GROUPS];
  logic          [ NUM_LANES-1:0] s1_valid_r;
  issue_t                         s1_issue_r      [NUM_LANES];
  issue_t                         s1_issue        [NUM_LANES];

  // Address stage outputs
  logic          [ NUM_LANES-1:0] s2_valid;
  entry_t                         s2_entry        [NUM_LANES];
  line_addr_t                     s2_line         [NUM_LANES];
  logic          [WORD_SEL_W-1:0] s2_word         [NUM_LANES];
  logic                           s2_slot         [NUM_LANES];
  bank_hash_t                     s2_bank         [NUM_LANES];
  logic          [ NUM_LANES-1:0] s2_hot;
  logic          [ NUM_LANES-1:0] s2_class_err;
  logic          [ NUM_LANES-1:0] s2_cls_hold;
  logic          [ NUM_LANES-1:0] s2_l1_valid;

  // Arbitration stage outputs
  logic          [  L1_BANKS-1:0] s3_bank_valid;
  line_addr_t                     s3_bank_line    [ L1_BANKS];
  logic          [WORD_SEL_W-1:0] s3_bank_word    [ L1_BANKS];
  logic                           s3_bank_slot    [ L1_BANKS];
  logic          [ NUM_LANES-1:0] s3_l1_valid;
  logic          [ NUM_LANES-1:0] s3_valid;
  logic          [ NUM_LANES-1:0] s3_hot_r;
  logic          [ NUM_LANES-1:0] s3_class_err_r;
  logic          [ NUM_LANES-1:0] s3_cls_hold_r;
  logic          [ NUM_LANES-1:0] s3_served;
  logic          [ NUM_LANES-1:0] s3_hot_served_r;
  entry_t                         s3_entry        [NUM_LANES];
  bank_hash_t                     s3_bank         [NUM_LANES];

  // Response stage
  logic          [ NUM_LANES-1:0] s4_valid_r;
  logic          [ NUM_LANES-1:0] s4_served_r;
  logic          [ NUM_LANES-1:0] s4_hot_r;
  logic          [ NUM_LANES-1:0] s4_hot_served_r;
  logic          [ NUM_LANES-1:0] s4_class_err_r;
  logic          [ NUM_LANES-1:0] s4_cls_hold_r;
  logic          [  L1_BANKS-1:0] s4_bank_par_err;
  logic          [    RAM_AW-1:0] s4_bank_par_addr[ L1_BANKS];
  logic          [ NUM_LANES-1:0] s4_l1_par_err;
  word_t                          s4_word         [NUM_LANES];
  entry_t                         s4_entry_r      [NUM_LANES];
  bank_hash_t                     s4_bank_r       [NUM_LANES];
  step_outcome_e                  s4_bank_outcome [ L1_BANKS];
  logic          [ L1_MSHR_W-1:0] s4_bank_mshr    [ L1_BANKS];
  logic          [WORD_SEL_W-1:0] s4_bank_sel     [ L1_BANKS];
  word_t                          s4_bank_word    [ L1_BANKS];
  step_outcome_e                  s4_outcome      [NUM_LANES];
  logic          [ NUM_LANES-1:0] s4_park;
  logic          [ NUM_LANES-1:0] s4_lost;
  logic          [  L1_BANKS-1:0] s4_bank_full;
  logic          [ NUM_LANES-1:0] s4_held;
  logic                           mshr_avail_r;
  logic          [ L1_MSHR_W-1:0] s4_park_id      [NUM_LANES];
  logic          [WORD_SEL_W-1:0] s4_park_word    [NUM_LANES];

  logic          [    STAT_W-1:0] losers_r;
  logic          [    STAT_W-1:0] misses_r;

  // MSHR and fill wiring
  logic                           mshr_free;
  logic          [ L1_MSHR_W-1:0] mshr_free_id;
  logic                           alloc_valid;
  line_addr_t                     alloc_line;
  logic                           alloc_slot;
  bank_hash_t                     alloc_bank;
  logic          [     WAY_W-1:0] alloc_way;
  logic                           fill_valid;
  bank_hash_t                     fill_bank;
  logic          [     SET_W-1:0] fill_set;
  logic          [     WAY_W-1:0] fill_way;
  logic                           fill_err;
  line_t                          fill_data;
  logic                           fill_flip;
  logic                           mshr_full;

  // Register the lane steps on this side of the cluster
  // Each collector sends its step from S0, so the wire from the lane gets a
  // whole cycle. The class follows a cycle later on its own port and replaces
  // the empty class field of the record. Fields that no stage reads are left
  // to synthesis to drop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= '0;
    end else begin
      s1_valid_r <= i_s0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_issue_r <= i_s0_issue;
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      s1_issue[l]     = s1_issue_r[l];
      s1_issue[l].cls = i_issue_cls[l];
    end
  end

  // Copy the hot states and keys of every group
  // The copy is one cycle behind the descriptors, which change only while
  // their slot is free. It sits here, beside the lanes that read it, so
  // that only the descriptor wires cross the border.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          hot_desc_r[s][g] <= '0;
        end
      end
    end else begin
      hot_desc_r <= i_hot_desc;
    end
  end

  // Address generation
  txd_xpipe_addr u_addr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue_valid(s1_valid_r),
      .i_issue      (s1_issue),
      .i_hot_desc   (hot_desc_r),
      .i_hot_invalid(i_hot_invalid),
      .i_cls_hold   (i_issue_cls_hold),
      .i_cls_fail   (i_issue_cls_fail),
      .o_valid      (s2_valid),
      .o_entry      (s2_entry),
      .o_line       (s2_line),
      .o_word       (s2_word),
      .o_slot       (s2_slot),
      .o_bank       (s2_bank),
      .o_hot        (s2_hot),
      .o_hot_bank   (o_hot_bank),
      .o_hot_addr   (o_hot_addr),
      .o_class_err  (s2_class_err),
      .o_cls_hold   (s2_cls_hold)
  );

  // Split the lanes between the hot-row table and the L1
  // A class beyond its row goes to neither, because its entry is not part of the table.
  assign s2_l1_valid = s2_valid & ~s2_hot & ~s2_class_err & ~s2_cls_hold;
  assign o_hot_valid = s2_hot;

  // Bank arbitration
  txd_bank_arb u_bank_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (s2_l1_valid),
      .i_entry      (s2_entry),
      .i_line       (s2_line),
      .i_word       (s2_word),
      .i_slot       (s2_slot),
      .i_bank       (s2_bank),
      .o_bank_valid (s3_bank_valid),
      .o_bank_line  (s3_bank_line),
      .o_bank_word  (s3_bank_word),
      .o_bank_slot  (s3_bank_slot),
      .o_lane_valid (s3_l1_valid),
      .o_lane_served(s3_served),
      .o_lane_entry (s3_entry),
      .o_lane_bank  (s3_bank)
  );

  // Tag compare and data read
  txd_l1 u_l1 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bank_valid  (s3_bank_valid),
      .i_bank_line   (s3_bank_line),
      .i_bank_word   (s3_bank_word),
      .i_bank_slot   (s3_bank_slot),
      .i_mshr_free   (mshr_free),
      .i_mshr_free_id(mshr_free_id),
      .o_alloc_valid (alloc_valid),
      .o_alloc_line  (alloc_line),
      .o_alloc_slot  (alloc_slot),
      .o_alloc_bank  (alloc_bank),
      .o_alloc_way   (alloc_way),
      .i_fill_valid  (fill_valid),
      .i_fill_bank   (fill_bank),
      .i_fill_set    (fill_set),
      .i_fill_way    (fill_way),
      .i_fill_err    (fill_err),
      .i_fill_data   (fill_data),
      .i_fill_flip   (fill_flip),
      .i_fill_flip_word(i_l1_inject_index[WORD_SEL_W-1:0]),
      .i_clear       (i_l1_clear),
      .i_clear_slot  (i_l1_clear_slot),
      .o_par_err     (s4_bank_par_err),
      .o_par_addr    (s4_bank_par_addr),
      .o_outcome     (s4_bank_outcome),
      .o_mshr_id     (s4_bank_mshr),
      .o_word_sel    (s4_bank_sel),
      .o_word        (s4_bank_word),
      .o_bank_full   (s4_bank_full),
      .o_mshr_full   (mshr_full)
  );

  // Carry lane records through arbitration and into the response stage
  // The hot-row arbiter sends its served flags unregistered in S2, and this
  // side holds them for S3 and S4.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid        <= '0;
      s3_hot_r        <= '0;
      s3_class_err_r  <= '0;
      s3_cls_hold_r   <= '0;
      s4_valid_r      <= '0;
      s4_served_r     <= '0;
      s4_hot_r        <= '0;
      s4_hot_served_r <= '0;
      s4_class_err_r  <= '0;
      s4_cls_hold_r   <= '0;
    end else begin
      s3_valid        <= s2_valid;
      s3_hot_r        <= s2_hot;
      s3_class_err_r  <= s2_class_err;
      s3_cls_hold_r   <= s2_cls_hold;
      s4_valid_r      <= s3_valid;
      s4_served_r     <= s3_served;
      s4_hot_r        <= s3_hot_r;
      s4_hot_served_r <= s3_hot_served_r;
      s4_class_err_r  <= s3_class_err_r;
      s4_cls_hold_r   <= s3_cls_hold_r;
    end
  end

  // Take the served flags without a reset gate, which would sit on a border
  // path that synthesis leaves almost no time. A served flag is read only
  // beside the hot flag of its stage, which is reset.
  always_ff @(posedge i_clk) begin
    s3_hot_served_r <= i_hot_served;
  end

  always_ff @(posedge i_clk) begin
    s4_entry_r <= s3_entry;
    s4_bank_r  <= s3_bank;
  end

  // Route bank responses to lanes
  // A class error completes without a read, and the write-back ends its thread.
  // A class that failed its parity check loses and waits for its reload, and a
  // hot-row word that failed loses as a bank loser does.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (s4_class_err_r[l]) begin
        s4_outcome[l] = STEP_HIT;
        s4_word[l] = '0;
      end else if (s4_cls_hold_r[l]) begin
        s4_outcome[l] = STEP_LOST;
        s4_word[l] = '0;
      end else if (s4_hot_r[l]) begin
        s4_outcome[l] = (s4_hot_served_r[l] && !i_hot_err[l]) ? STEP_HIT : STEP_LOST;
        s4_word[l] = i_hot_word[l];
      end else begin
        s4_outcome[l] = s4_served_r[l] ? s4_bank_outcome[s4_bank_r[l]] : STEP_LOST;
        s4_word[l] = s4_bank_word[s4_bank_r[l]];
      end

      s4_park[l] = s4_valid_r[l] && (s4_outcome[l] == STEP_PARKED);
      s4_lost[l] = s4_valid_r[l] && (s4_outcome[l] == STEP_LOST);
      s4_park_id[l] = s4_bank_mshr[s4_bank_r[l]];
      s4_park_word[l] = s4_bank_sel[s4_bank_r[l]];
      s4_held[l] = s4_valid_r[l] && (s4_cls_hold_r[l] || (!s4_class_err_r[l] && !s4_hot_r[l]
          && s4_served_r[l] && s4_bank_full[s4_bank_r[l]]));
      s4_l1_par_err[l] = s4_valid_r[l] && !s4_class_err_r[l] && !s4_cls_hold_r[l]
          && !s4_hot_r[l] && s4_served_r[l] && s4_bank_par_err[s4_bank_r[l]];
    end
  end

  // Store wrong parity in the named entry of the next fill of the named way
  assign fill_flip = i_l1_inject && fill_valid && !fill_err
      && ({fill_bank, fill_set, fill_way} == i_l1_inject_index[WORD_SEL_W+:L1_BANK_W+RAM_AW]);
  assign o_l1_injected = fill_flip;

  // Report the failed reads, one per bank, first by lane
  always_comb begin
    o_par_l1_report = '0;
    o_par_l1_report.corrected = par_count(s4_bank_par_err);
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (s4_l1_par_err[l]) begin
        o_par_l1_report.first_valid = 1'b1;
        o_par_l1_report.first.kind = PAR_L1_DATA;
        o_par_l1_report.first.unit = PAR_UNIT_W'(CLUSTER_ID);
        o_par_l1_report.first.lane = PAR_LANE_W'(l);
        o_par_l1_report.first.index = PAR_INDEX_W'({
          s4_bank_r[l], s4_bank_par_addr[s4_bank_r[l]], s4_bank_sel[s4_bank_r[l]]
        });
      end
    end
  end

  // Register the counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      losers_r <= '0;
      misses_r <= '0;
    end else begin
      losers_r <= STAT_W'($countones(s4_lost));
      misses_r <= STAT_W'($countones(s4_park));
    end
  end

  // Send the results to the write-back
  // They leave unregistered, and each lane's write-back registers its own.
  // The flop that drives the wide result decode is then placed beside it.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_result[l] = '{
          entry: s4_entry_r[l],
          outcome: s4_outcome[l],
          class_err: s4_class_err_r[l],
          word: s4_word[l]
      };
    end
  end

  assign o_result_valid = s4_valid_r;
  assign o_result_held  = s4_held;

  // Tell the lanes that an MSHR is free, so that held misses retry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_avail_r <= 1'b0;
    end else begin
      mshr_avail_r <= mshr_free;
    end
  end

  assign o_mshr_avail = mshr_avail_r;
  assign o_stat_losers = losers_r;
  assign o_stat_misses = misses_r;
  assign o_stat_mshr_full = mshr_full;

  // Miss handling
  txd_mshr u_mshr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_free           (mshr_free),
      .o_free_id        (mshr_free_id),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_line     (alloc_line),
      .i_alloc_slot     (alloc_slot),
      .i_alloc_bank     (alloc_bank),
      .i_alloc_way      (alloc_way),
      .i_park           (s4_park),
      .i_park_entry     (s4_entry_r),
      .i_park_id        (s4_park_id),
      .i_park_word      (s4_park_word),
      .o_l2_req_valid   (o_l2_req_valid),
      .o_l2_req         (o_l2_req),
      .i_l2_req_open    (i_l2_req_open),
      .i_l2_req_credit  (i_l2_req_credit),
      .i_l2_resp_valid  (i_l2_resp_valid),
      .o_l2_resp_ready  (o_l2_resp_ready),
      .i_l2_resp        (i_l2_resp),
      .o_fill_valid     (fill_valid),
      .o_fill_bank      (fill_bank),
      .o_fill_set       (fill_set),
      .o_fill_way       (fill_way),
      .o_fill_err       (fill_err),
      .o_fill_data      (fill_data),
      .i_wake_ready     (i_wake_ready),
      .o_wake_load      (o_wake_load),
      .o_wake_load_entry(o_wake_load_entry),
      .o_wake_load_wake (o_wake_load_wake)
  );

`ifndef SYNTHESIS
  // Keep the entries issued in the last XPIPE_LATENCY cycles by hand, because
  // $past in Verilator 5.052 loads the history of every lane from lane 0
  entry_t past_issue_entry[XPIPE_LATENCY][NUM_LANES];
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      past_issue_entry[0][l] <= i_s0_issue[l].entry;
    end
    for (int d = 1; d < XPIPE_LATENCY; d++) begin
      past_issue_entry[d] <= past_issue_entry[d-1];
    end
  end

  // Every issued lane gets its result one cycle before its write-back
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_result_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_s0_valid[l] |-> ##XPIPE_LATENCY o_result_valid[l]
                          && o_result[l].entry == past_issue_entry[XPIPE_LATENCY-1][l])
    else
      $error("txd_xpipe: cluster %0d lane %0d result missing or for another entry", CLUSTER_ID, l);

    a_no_spurious_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid[l] |-> $past(
        i_s0_valid[l], XPIPE_LATENCY
    ))
    else $error("txd_xpipe: lane %0d result without an issue", l);

    a_served_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_served_r[l] |-> s4_valid_r[l])
    else $error("txd_xpipe: lane %0d served without a request", l);

    a_one_path :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid[l] |-> $onehot(
        {s3_l1_valid[l], s3_hot_r[l], s3_class_err_r[l], s3_cls_hold_r[l]}
    ))
    else $error("txd_xpipe: lane %0d step not on exactly one path", l);

    a_hot_served_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hot_served[l] |-> s2_hot[l])
    else $error("txd_xpipe: lane %0d served by the hot-row table without asking", l);

    a_hot_never_parks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s4_hot_r[l] || s4_class_err_r[l] || s4_cls_hold_r[l] |-> !s4_park[l])
    else $error("txd_xpipe: lane %0d parked a hot-row or class-error step", l);
  end

  // Every bank whose read failed served at least one lane
  for (genvar b = 0; b < L1_BANKS; b++) begin : g_par_check
    a_par_err_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s4_bank_par_err[b] |-> s4_bank_outcome[b] != STEP_HIT)
    else $error("txd_xpipe: bank %0d returned a word that failed its parity check", b);
  end

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_l2_req_valid && o_result_valid == '0
                                                 && o_wake_load == '0)
  else $error("txd_xpipe: output valid during reset");
`endif

endmodule
