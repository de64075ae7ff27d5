// Transition pipeline address stage

module txd_xpipe_addr
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [ NUM_LANES-1:0] i_issue_valid,
    input  issue_t                      i_issue      [NUM_LANES],
    output logic       [ NUM_LANES-1:0] o_valid,
    output entry_t                      o_entry      [NUM_LANES],
    output line_addr_t                  o_line       [NUM_LANES],
    output logic       [WORD_SEL_W-1:0] o_word       [NUM_LANES],
    output logic                        o_slot       [NUM_LANES],
    output bank_hash_t                  o_bank       [NUM_LANES]
);

  addr_t                       state_part[NUM_LANES];
  addr_t                       class_part[NUM_LANES];
  addr_t                       entry_addr[NUM_LANES];
  bank_hash_t                  bank      [NUM_LANES];

  logic       [ NUM_LANES-1:0] valid_r;
  entry_t                      entry_r   [NUM_LANES];
  line_addr_t                  line_r    [NUM_LANES];
  logic       [WORD_SEL_W-1:0] word_r    [NUM_LANES];
  logic                        slot_r    [NUM_LANES];
  bank_hash_t                  bank_r    [NUM_LANES];

  // Form the entry address and bank hash
  // The base is aligned to the table size, so the three fields are disjoint: the OR
  // needs no adder, and the hash of the line is the XOR of the hashes of its fields.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      state_part[l] = addr_t'(i_issue[l].svec.state) << (int'(i_issue[l].row_shift) + 2);
      class_part[l] = addr_t'(i_issue[l].cls) << 2;
      entry_addr[l] = i_issue[l].table_base | state_part[l] | class_part[l];
      bank[l] = i_issue[l].base_hash ^ line_hash(state_part[l][ADDR_W-1:LINE_OFFSET_W]) ^
          line_hash(class_part[l][ADDR_W-1:LINE_OFFSET_W]);
    end
  end

  // Register the lane requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= i_issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      entry_r[l] <= i_issue[l].entry;
      line_r[l]  <= entry_addr[l][ADDR_W-1:LINE_OFFSET_W];
      word_r[l]  <= entry_addr[l][LINE_OFFSET_W-1:2];
      slot_r[l]  <= i_issue[l].svec.slot;
      bank_r[l]  <= bank[l];
    end
  end

  assign o_valid = valid_r;
  assign o_entry = entry_r;
  assign o_line  = line_r;
  assign o_word  = word_r;
  assign o_slot  = slot_r;
  assign o_bank  = bank_r;

`ifndef SYNTHESIS
  // The field hashes must agree with the hash of the whole line
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_check
    a_bank_hash :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[l] |-> bank_r[l] == line_hash(
        line_r[l]
    ))
    else $error("txd_xpipe_addr: lane %0d bank hash disagrees with its line", l);

    a_fields_disjoint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_issue_valid[l] |-> ((i_issue[l].table_base & (state_part[l] | class_part[l])) == '0)
                          && ((state_part[l] & class_part[l]) == '0))
    else $error("txd_xpipe_addr: lane %0d table base not aligned to its table", l);
  end
`endif

endmodule
