// Hot-row table

module txd_hot_table
  import txd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [NUM_LANES-1:0] i_valid,
    input  class_t                    i_bank    [NUM_LANES],
    input  hot_addr_t                 i_addr    [NUM_LANES],
    output logic      [NUM_LANES-1:0] o_served,
    output logic      [NUM_LANES-1:0] o_served_nxt,
    output word_t                     o_word    [NUM_LANES],
    input  logic                      i_wr_valid,
    input  hot_wr_t                   i_wr
);

  localparam int WORD_HIGH_W = CLASS_W - WORD_SEL_W;

  logic      [HOT_BANKS-1:0] s3_bank_valid;
  hot_addr_t                 s3_bank_addr  [HOT_BANKS];
  logic      [NUM_LANES-1:0] s3_served;
  logic      [NUM_LANES-1:0] s2_served;
  class_t                    s3_lane_bank  [NUM_LANES];
  class_t                    s4_lane_bank_r[NUM_LANES];
  word_t                     bank_word     [HOT_BANKS];

  logic                      wr_valid_r;
  hot_wr_t                   wr_r;

  // Arbitration
  txd_hot_arb u_arb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (i_valid),
      .i_bank           (i_bank),
      .i_addr           (i_addr),
      .o_bank_valid     (s3_bank_valid),
      .o_bank_addr      (s3_bank_addr),
      .o_lane_served    (s3_served),
      .o_lane_served_nxt(s2_served),
      .o_lane_bank      (s3_lane_bank)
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

    txd_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(HOT_DEPTH),
        .FLOP_MAX_BITS(0)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (wr_en),
        .i_waddr({wr_r.slot, wr_r.group, wr_r.row}),
        .i_wdata(wr_r.data[WORD_W*wr_word+:WORD_W]),
        .i_re   (s3_bank_valid[b]),
        .i_raddr(s3_bank_addr[b]),
        .o_rdata(bank_word[b])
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
  end

  // Route bank words to lanes
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_word[l] = bank_word[s4_lane_bank_r[l]];
    end
  end

  // Send the served flags twice
  // The transition pipeline takes them unregistered from the arbiter and
  // holds its own copy, so that no flop of this side drives its border. The
  // registered flags stay here for the hit count.
  assign o_served     = s3_served;
  assign o_served_nxt = s2_served;

`ifndef SYNTHESIS
  a_part_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r |-> 32'(wr_r.part) < ROW_PARTS)
  else $error("txd_hot_table: row write past the last part");
`endif

endmodule
