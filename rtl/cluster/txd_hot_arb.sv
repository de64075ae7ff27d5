// Hot-row bank arbitration with same-word broadcast

module txd_hot_arb
  import txd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [NUM_LANES-1:0] i_valid,
    input  class_t                    i_bank       [NUM_LANES],
    input  hot_addr_t                 i_addr       [NUM_LANES],
    output logic      [HOT_BANKS-1:0] o_bank_valid,
    output hot_addr_t                 o_bank_addr  [HOT_BANKS],
    output logic      [NUM_LANES-1:0] o_lane_served,
    output logic      [NUM_LANES-1:0] o_lane_served_nxt,
    output class_t                    o_lane_bank  [NUM_LANES]
);

  logic      [NUM_LANES-1:0] request       [HOT_BANKS];
  logic      [NUM_LANES-1:0] grant         [HOT_BANKS];
  logic      [HOT_BANKS-1:0] bank_valid;
  logic      [NUM_LANES-1:0] won;
  logic      [NUM_LANES-1:0] same_word     [NUM_LANES];
  logic      [NUM_LANES-1:0] served;

  logic      [   LANE_W-1:0] grant_idx     [HOT_BANKS];

  logic      [HOT_BANKS-1:0] bank_valid_r;
  logic      [   LANE_W-1:0] grant_idx_r   [HOT_BANKS];
  hot_addr_t                 lane_addr_r   [NUM_LANES];
  logic      [NUM_LANES-1:0] lane_served_r;
  class_t                    lane_bank_r   [NUM_LANES];

  // Decode bank requests
  always_comb begin
    for (int b = 0; b < HOT_BANKS; b++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        request[b][l] = i_valid[l] && (i_bank[l] == CLASS_W'(b));
      end
    end
  end

  // Pick one winner per bank
  for (genvar b = 0; b < HOT_BANKS; b++) begin : g_bank
    logic grant_valid;

    txd_rr_arb #(
        .N(NUM_LANES)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (request[b]),
        .i_advance  (1'b1),
        .o_grant    (grant[b]),
        .o_grant_idx(grant_idx[b]),
        .o_valid    (grant_valid)
    );

    assign bank_valid[b] = grant_valid;
  end

  // Serve every lane that asks for a winner's word
  // Bank and entry together name one word, so a lane is served when a winning lane
  // has both equal. The winner's address is not muxed back to the lanes here.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        same_word[l][k] = (i_bank[l] == i_bank[k]) && (i_addr[l] == i_addr[k]);
      end
    end
  end

  always_comb begin
    won = '0;
    for (int b = 0; b < HOT_BANKS; b++) begin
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
      lane_served_r <= '0;
    end else begin
      bank_valid_r  <= bank_valid;
      lane_served_r <= served;
    end
  end

  // Select each bank's address after the register
  // The lane addresses arrive from the address stage of the transition
  // pipeline and already fan out to the same-word compare, so the winner's
  // address is picked from a registered copy and each lane drives one more
  // flop instead of a mux leaf in every bank.
  always_ff @(posedge i_clk) begin
    grant_idx_r <= grant_idx;
    lane_addr_r <= i_addr;
    lane_bank_r <= i_bank;
  end

  always_comb begin
    for (int b = 0; b < HOT_BANKS; b++) begin
      o_bank_addr[b] = lane_addr_r[grant_idx_r[b]];
    end
  end

  assign o_bank_valid      = bank_valid_r;
  assign o_lane_served     = lane_served_r;
  assign o_lane_served_nxt = served;
  assign o_lane_bank       = lane_bank_r;

`ifndef SYNTHESIS
  hot_addr_t bank_addr[HOT_BANKS];

  // Take the winners' addresses of this cycle for the checks
  always_comb begin
    for (int b = 0; b < HOT_BANKS; b++) begin
      bank_addr[b] = i_addr[grant_idx[b]];
    end
  end

  for (genvar b = 0; b < HOT_BANKS; b++) begin : g_check
    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        grant[b]
    ) && ((grant[b] & ~request[b]) == '0))
    else $error("txd_hot_arb: bank %0d has more than one winner or an unrequested one", b);

    a_winner_when_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (request[b] != '0) |-> $onehot(
        grant[b]
    ))
    else $error("txd_hot_arb: bank %0d has requests and no winner", b);
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_served_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        served[l] |-> bank_valid[i_bank[l]] && bank_addr[i_bank[l]] == i_addr[l])
    else $error("txd_hot_arb: lane %0d served a word its bank did not win", l);

    a_loser_differs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[l] && !served[l] |-> bank_addr[i_bank[l]] != i_addr[l])
    else $error("txd_hot_arb: lane %0d lost although it asked for the winning word", l);
  end
`endif

endmodule
