// L1 transition cache

module txd_l1
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    localparam int SET_W = $clog2(L1_SETS),
    localparam int WAY_W = $clog2(L1_WAYS),
    localparam int RAM_AW = SET_W + WAY_W
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [  L1_BANKS-1:0] i_bank_valid,
    input  line_addr_t                     i_bank_line   [L1_BANKS],
    input  logic          [WORD_SEL_W-1:0] i_bank_word   [L1_BANKS],
    input  logic                           i_bank_slot   [L1_BANKS],
    input  logic                           i_mshr_free,
    input  logic          [ L1_MSHR_W-1:0] i_mshr_free_id,
    output logic                           o_alloc_valid,
    output line_addr_t                     o_alloc_line,
    output logic                           o_alloc_slot,
    output bank_hash_t                     o_alloc_bank,
    output logic          [     WAY_W-1:0] o_alloc_way,
    input  logic                           i_fill_valid,
    input  bank_hash_t                     i_fill_bank,
    input  logic          [     SET_W-1:0] i_fill_set,
    input  logic          [     WAY_W-1:0] i_fill_way,
    input  logic                           i_fill_err,
    input  line_t                          i_fill_data,
    input  logic                           i_fill_flip,
    input  logic          [WORD_SEL_W-1:0] i_fill_flip_word,
    input  logic                           i_clear,
    input  logic                           i_clear_slot,
    output logic          [  L1_BANKS-1:0] o_par_err,
    output logic          [    RAM_AW-1:0] o_par_addr    [L1_BANKS],
    output step_outcome_e                  o_outcome     [L1_BANKS],
    output logic          [ L1_MSHR_W-1:0] o_mshr_id     [L1_BANKS],
    output logic          [WORD_SEL_W-1:0] o_word_sel    [L1_BANKS],
    output word_t                          o_word        [L1_BANKS],
    output logic          [  L1_BANKS-1:0] o_bank_full,
    output logic                           o_mshr_full
);

  logic       [L1_BANKS-1:0] miss;
  logic       [L1_BANKS-1:0] alloc_req;
  logic       [L1_BANKS-1:0] alloc_grant;
  logic       [L1_BANKS-1:0] alloc_taken;
  logic       [   WAY_W-1:0] victim_way  [L1_BANKS];
  bank_hash_t                alloc_bank;
  logic                      alloc_any;
  logic       [L1_BANKS-1:0] fill_bank;
  logic                      mshr_full_r;
  logic       [L1_BANKS-1:0] bank_full;

  // Parity conversions
  logic       [L1_BANKS-1:0] conv_req;
  logic       [L1_BANKS-1:0] conv_grant;
  line_addr_t                conv_line   [L1_BANKS];
  logic                      conv_slot   [L1_BANKS];
  logic       [   WAY_W-1:0] conv_way    [L1_BANKS];
  logic                      conv_any;
  bank_hash_t                conv_bank;
  logic                      alloc_open;

  // Decode the fill bank
  always_comb begin
    for (int b = 0; b < L1_BANKS; b++) begin
      fill_bank[b] = i_fill_valid && (i_fill_bank == L1_BANK_W'(b));
    end
  end

  // Banks
  // The bank is an XOR fold of the line address, so the bank and line[33:6] fix
  // line[5:0]. The tag is therefore line[33:6], and the set is line[2:0].
  for (genvar b = 0; b < L1_BANKS; b++) begin : g_bank
    txd_l1_bank #(
        .BANK(b)
    ) u_bank (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_valid      (i_bank_valid[b]),
        .i_set        (i_bank_line[b][SET_W-1:0]),
        .i_tag        (i_bank_line[b][LINE_ADDR_W-1:L1_BANK_W]),
        .i_word       (i_bank_word[b]),
        .i_slot       (i_bank_slot[b]),
        .o_miss       (miss[b]),
        .o_alloc_req  (alloc_req[b]),
        .o_victim_way (victim_way[b]),
        .i_alloc_grant(alloc_taken[b]),
        .i_alloc_id   (i_mshr_free_id),
        .i_fill       (fill_bank[b]),
        .i_fill_set   (i_fill_set),
        .i_fill_way   (i_fill_way),
        .i_fill_err   (i_fill_err),
        .i_fill_data  (i_fill_data),
        .i_fill_flip  (i_fill_flip),
        .i_fill_flip_word(i_fill_flip_word),
        .i_clear      (i_clear),
        .i_clear_slot (i_clear_slot),
        .o_conv_req   (conv_req[b]),
        .o_conv_line  (conv_line[b]),
        .o_conv_slot  (conv_slot[b]),
        .o_conv_way   (conv_way[b]),
        .i_conv_grant (conv_grant[b]),
        .i_mshr_free  (i_mshr_free),
        .o_par_err    (o_par_err[b]),
        .o_par_addr   (o_par_addr[b]),
        .o_full       (bank_full[b]),
        .o_outcome    (o_outcome[b]),
        .o_mshr_id    (o_mshr_id[b]),
        .o_word_sel   (o_word_sel[b]),
        .o_word       (o_word[b])
    );
  end

  // Grant a conversion first, lowest bank
  // A conversion is a step of the response stage that has already read its word, so
  // it goes ahead of the tag misses of the cycle behind it. It is rare, and a bank
  // that is not granted drops its line and replays, so a fixed order is enough.
  always_comb begin
    conv_any   = 1'b0;
    conv_bank  = '0;
    conv_grant = '0;
    for (int b = L1_BANKS - 1; b >= 0; b--) begin
      if (conv_req[b]) begin
        conv_any  = 1'b1;
        conv_bank = L1_BANK_W'(b);
      end
    end
    if (conv_any && i_mshr_free) conv_grant[conv_bank] = 1'b1;
  end

  // Allocate at most one MSHR per cycle
  // One allocation a cycle matches the single line request the L2 port takes a cycle.
  // Other misses of the cycle lose and retry.
  assign alloc_open = i_mshr_free && !conv_any;

  txd_rr_arb #(
      .N(L1_BANKS)
  ) u_alloc_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (alloc_req),
      .i_advance  (alloc_open),
      .o_grant    (alloc_grant),
      .o_grant_idx(alloc_bank),
      .o_valid    (alloc_any)
  );

  assign alloc_taken = alloc_open ? alloc_grant : '0;

  always_comb begin
    o_alloc_valid = alloc_any && alloc_open;
    o_alloc_line  = i_bank_line[alloc_bank];
    o_alloc_slot  = i_bank_slot[alloc_bank];
    o_alloc_bank  = alloc_bank;
    o_alloc_way   = victim_way[alloc_bank];
    if (conv_any) begin
      o_alloc_valid = i_mshr_free;
      o_alloc_line  = conv_line[conv_bank];
      o_alloc_slot  = conv_slot[conv_bank];
      o_alloc_bank  = conv_bank;
      o_alloc_way   = conv_way[conv_bank];
    end
  end

  // Flag misses that found no MSHR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_full_r <= 1'b0;
    end else begin
      mshr_full_r <= (miss & ~alloc_taken) != '0;
    end
  end

  assign o_mshr_full = mshr_full_r;

  assign o_bank_full = bank_full;

`ifndef SYNTHESIS
  a_alloc_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(alloc_taken))
  else $error("txd_l1: more than one allocation in a cycle");

  a_alloc_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && !conv_any |-> alloc_req[alloc_bank] && i_bank_valid[alloc_bank])
  else $error("txd_l1: allocation for a bank without a miss");

  for (genvar b = 0; b < L1_BANKS; b++) begin : g_full_check
    a_full_lost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_full[b] |-> o_outcome[b] == STEP_LOST)
    else $error("txd_l1: bank %0d flagged a full miss that did not lose", b);
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(alloc_taken | conv_grant)
                                                           && !(alloc_taken != '0 && conv_any))
  else $error("txd_l1: a conversion and a miss allocated in one cycle");

  a_fill_bank_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fill_bank))
  else $error("txd_l1: fill decoded to more than one bank");
`endif

endmodule
