// L1 bank arbitration with same-word broadcast

module txd_bank_arb
  import txd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [ NUM_LANES-1:0] i_valid,
    input  entry_t                      i_entry      [NUM_LANES],
    input  line_addr_t                  i_line       [NUM_LANES],
    input  logic       [WORD_SEL_W-1:0] i_word       [NUM_LANES],
    input  logic                        i_slot       [NUM_LANES],
    input  bank_hash_t                  i_bank       [NUM_LANES],
    output logic       [  L1_BANKS-1:0] o_bank_valid,
    output line_addr_t                  o_bank_line  [ L1_BANKS],
    output logic       [WORD_SEL_W-1:0] o_bank_word  [ L1_BANKS],
    output logic                        o_bank_slot  [ L1_BANKS],
    output logic       [ NUM_LANES-1:0] o_lane_valid,
    output logic       [ NUM_LANES-1:0] o_lane_served,
    output entry_t                      o_lane_entry [NUM_LANES],
    output bank_hash_t                  o_lane_bank  [NUM_LANES]
);

  logic       [ NUM_LANES-1:0] request       [ L1_BANKS];
  logic       [ NUM_LANES-1:0] grant         [ L1_BANKS];
  logic       [  L1_BANKS-1:0] bank_valid;
  logic       [ NUM_LANES-1:0] won;
  logic       [ NUM_LANES-1:0] same_word     [NUM_LANES];
  logic       [ NUM_LANES-1:0] served;

  line_addr_t                  bank_line     [ L1_BANKS];
  logic       [WORD_SEL_W-1:0] bank_word     [ L1_BANKS];
  logic                        bank_slot     [ L1_BANKS];

  logic       [  L1_BANKS-1:0] bank_valid_r;
  line_addr_t                  bank_line_r   [ L1_BANKS];
  logic       [WORD_SEL_W-1:0] bank_word_r   [ L1_BANKS];
  logic                        bank_slot_r   [ L1_BANKS];
  logic       [ NUM_LANES-1:0] lane_valid_r;
  logic       [ NUM_LANES-1:0] lane_served_r;
  entry_t                      lane_entry_r  [NUM_LANES];
  bank_hash_t                  lane_bank_r   [NUM_LANES];

  // Decode bank requests
  always_comb begin
    for (int b = 0; b < L1_BANKS; b++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        request[b][l] = i_valid[l] && (i_bank[l] == L1_BANK_W'(b));
      end
    end
  end

  // Pick one winner per bank
  for (genvar b = 0; b < L1_BANKS; b++) begin : g_bank
    logic [LANE_W-1:0] grant_idx;
    logic              grant_valid;

    txd_rr_arb #(
        .N(NUM_LANES)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (request[b]),
        .i_advance  (1'b1),
        .o_grant    (grant[b]),
        .o_grant_idx(grant_idx),
        .o_valid    (grant_valid)
    );

    assign bank_valid[b] = grant_valid;
    assign bank_line[b]  = i_line[grant_idx];
    assign bank_word[b]  = i_word[grant_idx];
    assign bank_slot[b]  = i_slot[grant_idx];
  end

  // Compare word addresses lane against lane
  // Lanes with equal word addresses are on the same bank, so a lane is served when any
  // lane that won its bank asks for the same word. This avoids a bank-to-lane mux of the
  // winner's address in this stage.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        same_word[l][k] = (i_line[l] == i_line[k]) && (i_word[l] == i_word[k])
                       && (i_slot[l] == i_slot[k]);
      end
    end
  end

  always_comb begin
    won = '0;
    for (int b = 0; b < L1_BANKS; b++) begin
      won |= grant[b];
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      served[l] = i_valid[l] && ((won & same_word[l] & i_valid) != '0);
    end
  end

  // Register bank and lane records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_valid_r  <= '0;
      lane_valid_r  <= '0;
      lane_served_r <= '0;
    end else begin
      bank_valid_r  <= bank_valid;
      lane_valid_r  <= i_valid;
      lane_served_r <= served;
    end
  end

  always_ff @(posedge i_clk) begin
    bank_line_r  <= bank_line;
    bank_word_r  <= bank_word;
    bank_slot_r  <= bank_slot;
    lane_entry_r <= i_entry;
    lane_bank_r  <= i_bank;
  end

  assign o_bank_valid  = bank_valid_r;
  assign o_bank_line   = bank_line_r;
  assign o_bank_word   = bank_word_r;
  assign o_bank_slot   = bank_slot_r;
  assign o_lane_valid  = lane_valid_r;
  assign o_lane_served = lane_served_r;
  assign o_lane_entry  = lane_entry_r;
  assign o_lane_bank   = lane_bank_r;

`ifndef SYNTHESIS
  for (genvar b = 0; b < L1_BANKS; b++) begin : g_check
    a_grant_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        grant[b]
    ) && ((grant[b] & ~request[b]) == '0))
    else $error("txd_bank_arb: bank %0d grant not one-hot or not requested", b);

    a_grant_when_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (request[b] != '0) |-> $onehot(
        grant[b]
    ))
    else $error("txd_bank_arb: bank %0d has requests and no winner", b);
  end

  // A served lane shares the word of its bank's winner
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_served_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        served[l] |-> bank_valid[i_bank[l]] && bank_line[i_bank[l]] == i_line[l]
                   && bank_word[i_bank[l]] == i_word[l] && bank_slot[i_bank[l]] == i_slot[l])
    else $error("txd_bank_arb: lane %0d served a word its bank did not win", l);

    a_loser_differs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[l] && !served[l] |-> bank_line[i_bank[l]] != i_line[l]
                                   || bank_word[i_bank[l]] != i_word[l]
                                   || bank_slot[i_bank[l]] != i_slot[l])
    else $error("txd_bank_arb: lane %0d lost although it asked for the winning word", l);
  end
`endif

endmodule
