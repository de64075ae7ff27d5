// Follow-up queue of one flow bank

module txd_match_follow
  import txd_pkg::*;
  import txd_match_pkg::*;
#(
    parameter int FOLLOW_WAIT = 16
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_push,
    input  bank_row_t i_push_row,
    output logic      o_valid,
    input  logic      i_take,
    output bank_row_t o_row,
    output logic      o_waited
);

  localparam int BUF_DEPTH = 4;
  localparam int BUF_LEVEL_W = $clog2(BUF_DEPTH + 1);
  localparam int WAIT_W = $clog2(FOLLOW_WAIT + 1);

  logic direct;
  logic spill_we;
  logic spill_re;
  logic spill_re_r;
  bank_row_t spill_rdata;
  bank_row_t spill_wptr_r;
  bank_row_t spill_rptr_r;
  logic [BANK_ROW_W:0] spill_count_r;
  logic buf_in_valid;
  bank_row_t buf_in;
  logic buf_ready;
  logic [BUF_LEVEL_W-1:0] buf_level;
  logic [WAIT_W-1:0] wait_r;

  // A flow waits here at most once, so the spill RAM holds every row of the
  // bank and never fills. Rows pass straight into the small buffer while
  // nothing has spilled behind it.
  assign direct = i_push && spill_count_r == '0 && !spill_re_r && 32'(buf_level) < BUF_DEPTH;
  assign spill_we = i_push && !direct;
  assign spill_re = spill_count_r != '0 && 32'(buf_level) + 32'(spill_re_r) < BUF_DEPTH;
  assign buf_in_valid = direct || spill_re_r;
  assign buf_in = direct ? i_push_row : spill_rdata;

  txd_ram_1r1w #(
      .WIDTH(BANK_ROW_W),
      .DEPTH(BANK_ROWS)
  ) u_spill_ram (
      .i_clk  (i_clk),
      .i_we   (spill_we),
      .i_waddr(spill_wptr_r),
      .i_wdata(i_push_row),
      .i_re   (spill_re),
      .i_raddr(spill_rptr_r),
      .o_rdata(spill_rdata)
  );

  txd_fifo #(
      .WIDTH(BANK_ROW_W),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (buf_in_valid),
      .o_in_ready (buf_ready),
      .i_in_data  (buf_in),
      .o_out_valid(o_valid),
      .i_out_ready(i_take),
      .o_out_data (o_row),
      .o_level    (buf_level)
  );

  // Count how long the head has waited
  assign o_waited = 32'(wait_r) >= FOLLOW_WAIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_wptr_r <= '0;
      spill_rptr_r <= '0;
      spill_count_r <= '0;
      spill_re_r <= 1'b0;
      wait_r <= '0;
    end else begin
      if (spill_we) spill_wptr_r <= spill_wptr_r + 1'b1;
      if (spill_re) spill_rptr_r <= spill_rptr_r + 1'b1;
      spill_count_r <= spill_count_r + (BANK_ROW_W + 1)'(spill_we) - (BANK_ROW_W + 1)'(spill_re);
      spill_re_r <= spill_re;
      if (!o_valid || i_take) begin
        wait_r <= '0;
      end else if (!o_waited) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_buf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_in_valid |-> buf_ready)
  else $error("txd_match_follow: buffer overflow");
  a_spill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spill_we |-> 32'(spill_count_r) < BANK_ROWS)
  else $error("txd_match_follow: a flow is queued twice");
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("txd_match_follow: follow-up taken from an empty queue");
`endif

endmodule
