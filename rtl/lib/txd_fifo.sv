// Synchronous FIFO with first-word fall-through

module txd_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_in_valid,
    output logic             o_in_ready,
    input  logic [WIDTH-1:0] i_in_data,
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [WIDTH-1:0] o_out_data,
    output logic [   CW-1:0] o_level
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [AW-1:0] wptr_r;
  logic [AW-1:0] rptr_r;
  logic [CW-1:0] level_r;
  logic push;
  logic pop;

  assign o_in_ready = (level_r != CW'(DEPTH));
  assign o_out_valid = (level_r != '0);
  assign o_out_data = mem_r[rptr_r];
  assign o_level = level_r;
  assign push = i_in_valid && o_in_ready;
  assign pop = o_out_valid && i_out_ready;

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wptr_r] <= i_in_data;
    end
  end

  // Pointers and level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r  <= '0;
      rptr_r  <= '0;
      level_r <= '0;
    end else begin
      if (push) begin
        wptr_r <= (wptr_r == AW'(DEPTH - 1)) ? '0 : wptr_r + 1'b1;
      end
      if (pop) begin
        rptr_r <= (rptr_r == AW'(DEPTH - 1)) ? '0 : rptr_r + 1'b1;
      end
      level_r <= level_r + CW'(push) - CW'(pop);
    end
  end

`ifndef SYNTHESIS
  if (DEPTH + 1 < 2 ** CW) begin : g_level_check
    a_level_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= CW'(DEPTH))
    else $error("txd_fifo: level past depth");
  end
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_out_valid && !i_out_ready |=> o_out_valid && $stable(o_out_data))
  else $error("txd_fifo: head changed while stalled");
`endif

endmodule
