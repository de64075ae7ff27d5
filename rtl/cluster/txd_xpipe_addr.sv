// Transition pipeline address stage

module txd_xpipe_addr
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [ NUM_LANES-1:0] i_issue_valid,
    input  issue_t                      i_issue      [NUM_LANES],
    input  hot_desc_t                   i_hot_desc   [NUM_VSLOTS][NUM_GROUPS],
    input  logic       [HOT_DEPTH-1:0]  i_hot_invalid,
    input  logic       [ NUM_LANES-1:0] i_cls_hold,
    input  logic       [ NUM_LANES-1:0] i_cls_fail,
    output logic       [ NUM_LANES-1:0] o_valid,
    output entry_t                      o_entry      [NUM_LANES],
    output line_addr_t                  o_line       [NUM_LANES],
    output logic       [WORD_SEL_W-1:0] o_word       [NUM_LANES],
    output logic                        o_slot       [NUM_LANES],
    output bank_hash_t                  o_bank       [NUM_LANES],
    output logic       [ NUM_LANES-1:0] o_hot,
    output class_t                      o_hot_bank   [NUM_LANES],
    output hot_addr_t                   o_hot_addr   [NUM_LANES],
    output logic       [ NUM_LANES-1:0] o_class_err,
    output logic       [ NUM_LANES-1:0] o_cls_hold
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

  hot_desc_t                   desc      [NUM_LANES];
  logic       [  HOT_ROWS-1:0] row_match [NUM_LANES];
  hot_row_t                    row       [NUM_LANES];
  logic       [ NUM_LANES-1:0] hot;
  logic       [ NUM_LANES-1:0] class_err;
  logic       [ NUM_LANES-1:0] hot_r;
  class_t                      hot_bank_r[NUM_LANES];
  hot_addr_t                   hot_addr_r[NUM_LANES];
  logic       [ NUM_LANES-1:0] class_err_r;
  logic       [ NUM_LANES-1:0] cls_hold_r;
  hot_addr_t                   hot_addr  [NUM_LANES];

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

  // Compare the state with the hot states of its group
  // The lowest matching row wins, so a named state equal to the start state is harmless.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      desc[l] = i_hot_desc[i_issue[l].svec.slot][i_issue[l].svec.group];
      row[l] = '0;
      for (int r = 0; r < HOT_ROWS; r++) begin
        row_match[l][r] = desc[l].valid[r] && (desc[l].state[r] == i_issue[l].svec.state);
      end
      for (int r = HOT_ROWS - 1; r >= 0; r--) begin
        if (row_match[l][r]) row[l] = hot_row_t'(r);
      end
      hot_addr[l] = {i_issue[l].svec.slot, i_issue[l].svec.group, row[l]};
      class_err[l] = class_beyond_row(i_issue[l].cls, i_issue[l].row_shift) || i_cls_fail[l];
      hot[l] = (row_match[l] != '0) && !i_hot_invalid[hot_addr[l]] && !class_err[l]
          && !i_cls_hold[l];
    end
  end

  // Register the lane requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      hot_r       <= '0;
      class_err_r <= '0;
      cls_hold_r  <= '0;
    end else begin
      valid_r     <= i_issue_valid;
      hot_r       <= i_issue_valid & hot;
      class_err_r <= i_issue_valid & class_err & ~i_cls_hold;
      cls_hold_r  <= i_issue_valid & i_cls_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      entry_r[l] <= i_issue[l].entry;
      line_r[l]  <= entry_addr[l][ADDR_W-1:LINE_OFFSET_W];
      word_r[l]  <= entry_addr[l][LINE_OFFSET_W-1:2];
      slot_r[l]  <= i_issue[l].svec.slot;
      bank_r[l]  <= bank[l];
      hot_bank_r[l] <= hot_bank(i_issue[l].cls, desc[l].key[row[l]]);
      hot_addr_r[l] <= hot_addr[l];
    end
  end

  assign o_valid = valid_r;
  assign o_entry = entry_r;
  assign o_line  = line_r;
  assign o_word  = word_r;
  assign o_slot  = slot_r;
  assign o_bank  = bank_r;
  assign o_hot = hot_r;
  assign o_hot_bank = hot_bank_r;
  assign o_hot_addr = hot_addr_r;
  assign o_class_err = class_err_r;
  assign o_cls_hold = cls_hold_r;

`ifndef SYNTHESIS
  // The field hashes must agree with the hash of the whole line
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_check
    a_bank_hash :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[l] && !class_err_r[l] && !cls_hold_r[l] |-> bank_r[l] == line_hash(
        line_r[l]
    ))
    else $error("txd_xpipe_addr: lane %0d bank hash disagrees with its line", l);

    a_fields_disjoint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_issue_valid[l] && !class_err[l] && !i_cls_hold[l]
        |-> ((i_issue[l].table_base & (state_part[l] | class_part[l])) == '0)
            && ((state_part[l] & class_part[l]) == '0))
    else $error("txd_xpipe_addr: lane %0d table base not aligned to its table", l);

    a_hold_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cls_hold_r[l] |-> valid_r[l] && !hot_r[l] && !class_err_r[l])
    else $error("txd_xpipe_addr: lane %0d held for its class and sent on", l);

    a_hot_or_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hot_r[l] && class_err_r[l])
                                                             && (hot_r[l] -> valid_r[l])
                                                             && (class_err_r[l] -> valid_r[l]))
    else $error("txd_xpipe_addr: lane %0d hot and in error, or flagged without a step", l);
  end
`endif

endmodule
