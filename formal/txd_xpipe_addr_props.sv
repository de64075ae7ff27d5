// Address stage bank hash property

module txd_xpipe_addr_props
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic       [ NUM_LANES-1:0] i_issue_valid,
    input issue_t                      i_issue      [NUM_LANES],
    input logic       [ NUM_LANES-1:0] o_valid,
    input line_addr_t                  o_line       [NUM_LANES],
    input logic       [WORD_SEL_W-1:0] o_word       [NUM_LANES],
    input bank_hash_t                  o_bank       [NUM_LANES],
    input logic       [ NUM_LANES-1:0] o_class_err,
    input logic       [ NUM_LANES-1:0] o_cls_hold
);

  // Check the issue contract: tables aligned to their size, base hash from the base
  logic  [NUM_LANES-1:0] env_ok;
  addr_t                 addr   [NUM_LANES];
  addr_t                 addr_r [NUM_LANES];
  logic  [NUM_LANES-1:0] out_ok;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      addr_t state_part;
      addr_t class_part;
      state_part = addr_t'(i_issue[l].svec.state) << (int'(i_issue[l].row_shift) + 2);
      class_part = addr_t'(i_issue[l].cls) << 2;
      addr[l] = trans_addr(i_issue[l].table_base, i_issue[l].svec.state, i_issue[l].row_shift,
                           i_issue[l].cls);
      env_ok[l] = !i_issue_valid[l] || class_beyond_row(i_issue[l].cls, i_issue[l].row_shift)
          || (((i_issue[l].table_base & (state_part | class_part)) == '0)
              && ((state_part & class_part) == '0)
              && i_issue[l].base_hash == line_hash(i_issue[l].table_base[ADDR_W-1:LINE_OFFSET_W]));
    end
  end

  // Compare the registered line and bank with the entry address of the issue
  always_ff @(posedge i_clk) begin
    addr_r <= addr;
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      out_ok[l] = !o_valid[l] || o_class_err[l] || o_cls_hold[l]
          || (o_line[l] == addr_r[l][ADDR_W-1:LINE_OFFSET_W]
              && o_word[l] == addr_r[l][LINE_OFFSET_W-1:2]
              && o_bank[l] == line_hash(o_line[l]));
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (env_ok == '1);
  end

  a_line_bank :
  assert property (@(posedge i_clk) !i_rst_n || out_ok == '1);

`else
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_env_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid[l] |-> env_ok[l])
    else $error("txd_xpipe_addr_props: lane %0d table not aligned or base hash wrong", l);

    a_line_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[l] |-> out_ok[l])
    else $error("txd_xpipe_addr_props: lane %0d line or bank disagrees with its issue", l);
  end
`endif

endmodule

bind txd_xpipe_addr txd_xpipe_addr_props u_xpipe_addr_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_issue_valid(i_issue_valid),
    .i_issue      (i_issue),
    .o_valid      (o_valid),
    .o_line       (o_line),
    .o_word       (o_word),
    .o_bank       (o_bank),
    .o_class_err  (o_class_err),
    .o_cls_hold   (o_cls_hold)
);
