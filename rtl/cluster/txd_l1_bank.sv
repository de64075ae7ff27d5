// L1 bank: tags, replacement and data RAM

module txd_l1_bank
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    parameter int BANK = 0,
    localparam int SET_W = $clog2(L1_SETS),
    localparam int WAY_W = $clog2(L1_WAYS),
    localparam int TAG_W = LINE_ADDR_W - L1_BANK_W,
    localparam int RAM_AW = $clog2(L1_SETS * L1_WAYS)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic          [     SET_W-1:0] i_set,
    input  logic          [     TAG_W-1:0] i_tag,
    input  logic          [WORD_SEL_W-1:0] i_word,
    input  logic                           i_slot,
    output logic                           o_miss,
    output logic                           o_alloc_req,
    output logic          [     WAY_W-1:0] o_victim_way,
    input  logic                           i_alloc_grant,
    input  logic          [ L1_MSHR_W-1:0] i_alloc_id,
    input  logic                           i_fill,
    input  logic          [     SET_W-1:0] i_fill_set,
    input  logic          [     WAY_W-1:0] i_fill_way,
    input  logic                           i_fill_err,
    input  line_t                          i_fill_data,
    input  logic                           i_fill_flip,
    input  logic          [WORD_SEL_W-1:0] i_fill_flip_word,
    input  logic                           i_clear,
    input  logic                           i_clear_slot,
    output logic                           o_conv_req,
    output line_addr_t                     o_conv_line,
    output logic                           o_conv_slot,
    output logic          [     WAY_W-1:0] o_conv_way,
    input  logic                           i_conv_grant,
    input  logic                           i_mshr_free,
    output logic                           o_par_err,
    output logic          [    RAM_AW-1:0] o_par_addr,
    output logic                           o_full,
    output step_outcome_e                  o_outcome,
    output logic          [ L1_MSHR_W-1:0] o_mshr_id,
    output logic          [WORD_SEL_W-1:0] o_word_sel,
    output word_t                          o_word
);

  localparam int RAM_DEPTH = L1_SETS * L1_WAYS;
  localparam int PAR_W = LINE_WORDS;

  typedef enum logic [1:0] {
    WAY_INVALID = 2'd0,
    WAY_PENDING = 2'd1,
    WAY_VALID   = 2'd2
  } way_state_e;

  typedef struct packed {
    logic                 slot;
    logic [TAG_W-1:0]     tag;
    logic [L1_MSHR_W-1:0] mshr_id;
  } way_tag_t;

  way_state_e                     state_r     [L1_SETS][L1_WAYS];
  way_tag_t                       tag_r       [L1_SETS][L1_WAYS];
  logic          [   L1_SETS-1:0] lru_r;

  logic          [   L1_WAYS-1:0] way_match;
  logic          [   L1_WAYS-1:0] way_hit;
  logic          [   L1_WAYS-1:0] way_pending;
  logic          [     WAY_W-1:0] hit_way;
  logic          [     WAY_W-1:0] pending_way;
  logic                           hit;
  logic                           join_mshr;
  logic                           miss;
  logic                           victim_ok;
  logic          [     WAY_W-1:0] victim_way;
  logic                           ram_en;
  logic                           ram_we;
  logic          [    RAM_AW-1:0] ram_addr;
  line_t                          ram_rdata;
  logic          [     PAR_W-1:0] ram_rpar;
  logic          [     PAR_W-1:0] fill_par;
  step_outcome_e                  outcome;
  logic          [ L1_MSHR_W-1:0] mshr_id;

  step_outcome_e                  outcome_r;
  logic          [ L1_MSHR_W-1:0] mshr_id_r;
  logic          [WORD_SEL_W-1:0] word_r;
  logic                           full_r;

  // Read stage, for the parity check
  logic                           hit_r;
  logic          [     SET_W-1:0] hit_set_r;
  logic          [     WAY_W-1:0] hit_way_r;
  logic                           par_err;
  way_state_e                     conv_state;
  logic                           conv_alloc;
  logic                           conv_join;
  logic                           conv_drop;

  // Compare tags of the set
  always_comb begin
    for (int w = 0; w < L1_WAYS; w++) begin
      way_match[w] = (state_r[i_set][w] != WAY_INVALID) && (tag_r[i_set][w].tag == i_tag)
                  && (tag_r[i_set][w].slot == i_slot);
      way_hit[w] = way_match[w] && (state_r[i_set][w] == WAY_VALID);
      way_pending[w] = way_match[w] && (state_r[i_set][w] == WAY_PENDING);
    end
    hit_way = '0;
    pending_way = '0;
    for (int w = 0; w < L1_WAYS; w++) begin
      if (way_hit[w]) hit_way = WAY_W'(w);
      if (way_pending[w]) pending_way = WAY_W'(w);
    end
  end

  // Classify the access
  // A fill owns the bank for its cycle, so the read it displaces is lost. This also
  // keeps a join from landing in the cycle that ends the line's pending state.
  assign hit = i_valid && !i_fill && (way_hit != '0);
  assign join_mshr = i_valid && !i_fill && (way_pending != '0);
  assign miss = i_valid && !i_fill && (way_match == '0);

  // Choose a victim
  // An invalid way first, then the least recently used, and never a pending way.
  always_comb begin
    victim_ok  = 1'b1;
    victim_way = lru_r[i_set];
    if (state_r[i_set][0] == WAY_INVALID) begin
      victim_way = 1'b0;
    end else if (state_r[i_set][1] == WAY_INVALID) begin
      victim_way = 1'b1;
    end else if (state_r[i_set][lru_r[i_set]] == WAY_VALID) begin
      victim_way = lru_r[i_set];
    end else if (state_r[i_set][!lru_r[i_set]] == WAY_VALID) begin
      victim_way = !lru_r[i_set];
    end else begin
      victim_ok = 1'b0;
    end
  end

  // Hold back a new allocation while a conversion owns the bank's tags
  assign o_miss = miss;
  assign o_alloc_req = miss && victim_ok && !par_err;
  assign o_victim_way = victim_way;

  // Resolve the outcome
  always_comb begin
    outcome = STEP_LOST;
    mshr_id = i_alloc_id;
    if (hit) begin
      outcome = STEP_HIT;
    end else if (join_mshr) begin
      outcome = STEP_PARKED;
      mshr_id = tag_r[i_set][pending_way].mshr_id;
    end else if (miss && i_alloc_grant) begin
      outcome = STEP_PARKED;
    end
  end

  // Update tags and replacement state
  // A clear only drops valid lines, because the slot being cleared has no pending miss.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < L1_SETS; s++) begin
        for (int w = 0; w < L1_WAYS; w++) begin
          state_r[s][w] <= WAY_INVALID;
        end
      end
      lru_r <= '0;
    end else begin
      if (i_clear) begin
        for (int s = 0; s < L1_SETS; s++) begin
          for (int w = 0; w < L1_WAYS; w++) begin
            if (state_r[s][w] == WAY_VALID && tag_r[s][w].slot == i_clear_slot) begin
              state_r[s][w] <= WAY_INVALID;
            end
          end
        end
      end
      if (i_fill) begin
        state_r[i_fill_set][i_fill_way] <= i_fill_err ? WAY_INVALID : WAY_VALID;
      end
      if (hit) begin
        lru_r[i_set] <= !hit_way;
      end
      if (miss && i_alloc_grant) begin
        state_r[i_set][victim_way] <= WAY_PENDING;
        lru_r[i_set] <= !victim_way;
      end
      if (conv_alloc && i_conv_grant) begin
        state_r[hit_set_r][hit_way_r] <= WAY_PENDING;
      end else if (conv_drop) begin
        state_r[hit_set_r][hit_way_r] <= WAY_INVALID;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (miss && i_alloc_grant) begin
      tag_r[i_set][victim_way] <= '{slot: i_slot, tag: i_tag, mshr_id: i_alloc_id};
    end
    if (conv_alloc && i_conv_grant) begin
      tag_r[hit_set_r][hit_way_r].mshr_id <= i_alloc_id;
    end
  end

  // Access the data RAM
  assign ram_en   = (i_fill && !i_fill_err) || hit;
  assign ram_we   = i_fill;
  assign ram_addr = i_fill ? {i_fill_set, i_fill_way} : {i_set, hit_way};

  // Generate one even parity bit per entry from the fill data
  // An armed injection inverts the bit of its entry in this one write.
  always_comb begin
    for (int w = 0; w < PAR_W; w++) begin
      fill_par[w] = ^i_fill_data[w*WORD_W+:WORD_W];
      if (i_fill_flip && i_fill_flip_word == WORD_SEL_W'(w)) fill_par[w] = !fill_par[w];
    end
  end

  txd_ram_1rw #(
      .WIDTH(LINE_W + PAR_W),
      .DEPTH(RAM_DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata({fill_par, i_fill_data}),
      .o_rdata({ram_rpar, ram_rdata})
  );

  // Register the outcome for the response stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outcome_r <= STEP_LOST;
      hit_r     <= 1'b0;
    end else begin
      outcome_r <= outcome;
      hit_r     <= hit;
    end
  end

  always_ff @(posedge i_clk) begin
    mshr_id_r <= mshr_id;
    word_r    <= i_word;
    hit_set_r <= i_set;
    hit_way_r <= hit_way;
  end

  // Check the parity of the word read
  assign par_err = hit_r && (^{ram_rpar[word_r], ram_rdata[word_r*WORD_W+:WORD_W]});

  // Convert a failed hit into a miss
  // Only this bank's own S3 access could have written the way's tag since the read,
  // and that access was the hit, so the tag still names the line. A way that is still
  // valid takes a new MSHR and is refetched in place, a way that an earlier conversion
  // made pending is joined, and anything else loses and replays.
  assign conv_state = state_r[hit_set_r][hit_way_r];
  assign conv_alloc = par_err && (conv_state == WAY_VALID);
  assign conv_join = par_err && (conv_state == WAY_PENDING);
  assign conv_drop = conv_alloc && !i_conv_grant;

  assign o_conv_req = conv_alloc;
  assign o_conv_slot = tag_r[hit_set_r][hit_way_r].slot;
  assign o_conv_way = hit_way_r;
  assign o_conv_line = {
    tag_r[hit_set_r][hit_way_r].tag,
    L1_BANK_W'(BANK) ^ line_hash({tag_r[hit_set_r][hit_way_r].tag, L1_BANK_W'(0)})
  };

  always_comb begin
    o_outcome = outcome_r;
    o_mshr_id = mshr_id_r;
    o_full = full_r;
    if (par_err) begin
      o_outcome = STEP_LOST;
      o_full = conv_alloc && !i_mshr_free;
      if (conv_alloc && i_conv_grant) begin
        o_outcome = STEP_PARKED;
        o_mshr_id = i_alloc_id;
      end else if (conv_join) begin
        o_outcome = STEP_PARKED;
        o_mshr_id = tag_r[hit_set_r][hit_way_r].mshr_id;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 1'b0;
    end else begin
      full_r <= miss && !i_mshr_free;
    end
  end

  // Select the word of the line
  assign o_word_sel = word_r;
  assign o_word = ram_rdata[word_r*WORD_W+:WORD_W];
  assign o_par_err = par_err;
  assign o_par_addr = {hit_set_r, hit_way_r};

`ifndef SYNTHESIS
  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill |-> state_r[i_fill_set][i_fill_way] == WAY_PENDING)
  else $error("txd_l1_bank: fill into a way that is not pending");

  a_grant_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_grant |-> miss && victim_ok)
  else $error("txd_l1_bank: allocation granted without a miss");

  a_single_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(way_match))
  else $error("txd_l1_bank: a line is present in two ways");

  logic clear_slot_pending;

  always_comb begin
    clear_slot_pending = 1'b0;
    for (int s = 0; s < L1_SETS; s++) begin
      for (int w = 0; w < L1_WAYS; w++) begin
        if (state_r[s][w] == WAY_PENDING && tag_r[s][w].slot == i_clear_slot) begin
          clear_slot_pending = 1'b1;
        end
      end
    end
  end

  a_clear_no_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !clear_slot_pending)
  else $error("txd_l1_bank: slot cleared while a line of it is pending");

  a_conv_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      conv_alloc |-> line_hash(o_conv_line) == L1_BANK_W'(BANK)
                     && o_conv_line[SET_W-1:0] == hit_set_r)
  else $error("txd_l1_bank: conversion rebuilt a line of another bank or set");

  a_conv_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_conv_grant |-> conv_alloc)
  else $error("txd_l1_bank: conversion granted without a request");

  a_conv_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_conv_grant && i_alloc_grant))
  else $error("txd_l1_bank: conversion and miss allocated in one cycle");

  a_hit_excludes_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hit && join_mshr))
  else $error("txd_l1_bank: hit and join at once");
`endif

endmodule
