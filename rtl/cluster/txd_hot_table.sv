// Hot-row table

module txd_hot_table
  import txd_pkg::*;
#(
    parameter int CLUSTER_ID = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [NUM_LANES-1:0] i_valid,
    input  class_t                    i_bank    [NUM_LANES],
    input  hot_addr_t                 i_addr    [NUM_LANES],
    output logic      [NUM_LANES-1:0] o_served,
    output word_t                     o_word    [NUM_LANES],
    input  logic                      i_wr_valid,
    input  hot_wr_t                   i_wr,
    input  logic                      i_inject,
    // The index is zero above the fields of this kind
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [PAR_INDEX_W-1:0] i_inject_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_injected,
    output logic      [NUM_LANES-1:0] o_err,
    output logic      [HOT_DEPTH-1:0] o_invalid,
    output logic      [HOT_DEPTH-1:0] o_reload_req,
    input  logic                      i_reload_take,
    input  hot_addr_t                 i_reload_addr,
    output par_report_t               o_par_report
);

  localparam int WORD_HIGH_W = CLASS_W - WORD_SEL_W;

  logic      [HOT_BANKS-1:0] s3_bank_valid;
  hot_addr_t                 s3_bank_addr  [HOT_BANKS];
  logic      [NUM_LANES-1:0] s3_served;
  class_t                    s3_lane_bank  [NUM_LANES];
  class_t                    s4_lane_bank_r[NUM_LANES];
  word_t                     bank_word     [HOT_BANKS];

  logic                      wr_valid_r;
  hot_wr_t                   wr_r;

  // Parity check and row marks
  logic      [HOT_BANKS-1:0] bank_par;
  logic      [HOT_BANKS-1:0] bank_flip;
  logic      [HOT_BANKS-1:0] s4_bank_valid_r;
  hot_addr_t                 s4_bank_addr_r[HOT_BANKS];
  logic      [NUM_LANES-1:0] s4_served_r;
  logic      [HOT_BANKS-1:0] bank_err;
  logic      [HOT_DEPTH-1:0] row_err;
  logic      [HOT_DEPTH-1:0] row_written;
  logic      [HOT_DEPTH-1:0] invalid_r;
  logic      [HOT_DEPTH-1:0] reload_r;
  logic      [HOT_BANKS-1:0] bank_wr_en;
  class_t                    row_err_bank  [HOT_DEPTH];
  class_t                    fail_bank_r   [HOT_DEPTH];

  // Arbitration
  txd_hot_arb u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_bank       (i_bank),
      .i_addr       (i_addr),
      .o_bank_valid (s3_bank_valid),
      .o_bank_addr  (s3_bank_addr),
      .o_lane_served(s3_served),
      .o_lane_bank  (s3_lane_bank)
  );

  // Register the broadcast row write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      wr_r <= i_wr;
    end
  end

  // Banks
  // Bank b holds class b ^ key of every row. A line write carries 16 classes, one part
  // of the row, so each bank takes at most one word of it.
  for (genvar b = 0; b < HOT_BANKS; b++) begin : g_bank
    class_t                  wr_class;
    logic                    wr_en;
    logic   [WORD_SEL_W-1:0] wr_word;

    assign wr_class = hot_bank(CLASS_W'(b), wr_r.key);
    assign wr_en = wr_valid_r && (wr_class[CLASS_W-1-:WORD_HIGH_W] == wr_r.part);
    assign wr_word = wr_r.word_offset | wr_class[WORD_SEL_W-1:0];
    assign bank_wr_en[b] = wr_en;

    // Store even parity of the word, inverted once for an injection
    assign bank_flip[b] = i_inject && wr_en
        && ({CLASS_W'(b), wr_r.slot, wr_r.group, wr_r.row} == i_inject_index[CLASS_W+HOT_ADDR_W-1:0]);

    txd_ram_1r1w #(
        .WIDTH(WORD_W + 1),
        .DEPTH(HOT_DEPTH),
        .FLOP_MAX_BITS(0)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (wr_en),
        .i_waddr({wr_r.slot, wr_r.group, wr_r.row}),
        .i_wdata({(^wr_r.data[WORD_W*wr_word+:WORD_W]) ^ bank_flip[b], wr_r.data[WORD_W*wr_word+:WORD_W]}),
        .i_re   (s3_bank_valid[b]),
        .i_raddr(s3_bank_addr[b]),
        .o_rdata({bank_par[b], bank_word[b]})
    );

`ifndef SYNTHESIS
    // A slot is loaded only while none of its steps run
    a_no_read_of_written_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(wr_en && s3_bank_valid[b] && s3_bank_addr[b] == {wr_r.slot, wr_r.group, wr_r.row}))
    else $error("txd_hot_table: bank %0d read a row while it is loaded", b);
`endif
  end

  // Carry the lane banks into the response stage
  always_ff @(posedge i_clk) begin
    s4_lane_bank_r <= s3_lane_bank;
    s4_bank_addr_r <= s3_bank_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_bank_valid_r <= '0;
      s4_served_r     <= '0;
    end else begin
      s4_bank_valid_r <= s3_bank_valid;
      s4_served_r     <= s3_served;
    end
  end

  assign o_injected = bank_flip != '0;

  // Check the parity of every word read
  always_comb begin
    row_err = '0;
    for (int r = 0; r < HOT_DEPTH; r++) begin
      row_err_bank[r] = '0;
    end
    for (int b = HOT_BANKS - 1; b >= 0; b--) begin
      bank_err[b] = s4_bank_valid_r[b] && (^{bank_par[b], bank_word[b]});
      if (bank_err[b]) begin
        row_err[s4_bank_addr_r[b]] = 1'b1;
        row_err_bank[s4_bank_addr_r[b]] = CLASS_W'(b);
      end
    end
  end

  // Mark failed rows invalid until the failed word is written again
  // A row of up to 16 entries is loaded as one part, so the mark waits for the
  // part that holds the failed bank, whichever the row's length. The parts of a
  // reload may arrive in any order.
  always_comb begin
    row_written = '0;
    for (int r = 0; r < HOT_DEPTH; r++) begin
      row_written[r] = wr_valid_r && ({wr_r.slot, wr_r.group, wr_r.row} == HOT_ADDR_W'(r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      invalid_r <= '0;
      reload_r  <= '0;
    end else begin
      for (int r = 0; r < HOT_DEPTH; r++) begin
        if (row_err[r] && !invalid_r[r]) begin
          invalid_r[r] <= 1'b1;
          reload_r[r]  <= 1'b1;
        end else if (invalid_r[r] && row_written[r] && bank_wr_en[fail_bank_r[r]]) begin
          invalid_r[r] <= 1'b0;
          reload_r[r]  <= 1'b0;
        end
        if (i_reload_take && i_reload_addr == HOT_ADDR_W'(r)) reload_r[r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < HOT_DEPTH; r++) begin
      if (row_err[r] && !invalid_r[r]) fail_bank_r[r] <= row_err_bank[r];
    end
  end

  assign o_invalid = invalid_r;
  assign o_reload_req = reload_r;

  // Route the check to the lanes and report it, one per bank, first by lane
  always_comb begin
    int n;
    n = $countones(bank_err);
    o_par_report = '0;
    o_par_report.corrected = (n >= (1 << PAR_COUNT_W)) ? '1 : PAR_COUNT_W'(n);
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      o_err[l] = bank_err[s4_lane_bank_r[l]];
      if (s4_served_r[l] && o_err[l]) begin
        o_par_report.first_valid = 1'b1;
        o_par_report.first.kind = PAR_HOT_ROW;
        o_par_report.first.unit = PAR_UNIT_W'(CLUSTER_ID);
        o_par_report.first.lane = PAR_LANE_W'(l);
        o_par_report.first.index = PAR_INDEX_W'({
          s4_lane_bank_r[l], s4_bank_addr_r[s4_lane_bank_r[l]]
        });
      end
    end
  end

  // Route bank words to lanes
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_word[l] = bank_word[s4_lane_bank_r[l]];
    end
  end

  // Send the served flags a stage early
  // They fan out to all 32 lanes of the transition pipeline, which registers
  // them on its own side of the border for the response stage.
  assign o_served = s3_served;

`ifndef SYNTHESIS
  a_reload_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (reload_r & ~invalid_r) == '0)
  else $error("txd_hot_table: reload asked for a row that is not marked");

  a_err_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_err & ~s4_bank_valid_r) == '0)
  else $error("txd_hot_table: parity error on a bank that was not read");

  a_part_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r |-> 32'(wr_r.part) < ROW_PARTS)
  else $error("txd_hot_table: row write past the last part");
`endif

endmodule
