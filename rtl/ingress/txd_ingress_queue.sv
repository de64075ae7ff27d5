// RAM-backed queue for free lists, starts and done tokens

module txd_ingress_queue #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 2048,
    parameter bit INIT_FILL = 1'b0,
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
    output logic             o_init_done
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);

  logic              init_done_r;
  logic [    AW-1:0] wptr_r;
  logic [    AW-1:0] rptr_r;
  logic [    CW-1:0] ram_count_r;
  logic [    CW-1:0] total_r;
  logic              read_pending_r;
  logic              ram_we;
  logic [    AW-1:0] ram_waddr;
  logic [ WIDTH-1:0] ram_wdata;
  logic              ram_re;
  logic [ WIDTH-1:0] ram_rdata;
  logic              push;
  logic              pop;
  logic              out_in_ready;
  logic [OUT_CW-1:0] out_level;
  logic              last_fill;

  // Fill with 0 .. DEPTH-1 after reset when asked to
  assign last_fill = (wptr_r == AW'(DEPTH - 1));
  assign o_init_done = init_done_r;
  assign o_in_ready = init_done_r && (total_r != CW'(DEPTH));
  assign push = i_in_valid && o_in_ready;
  assign pop = o_out_valid && i_out_ready;

  // Write side
  always_comb begin
    ram_we = push;
    ram_waddr = wptr_r;
    ram_wdata = i_in_data;
    if (!init_done_r) begin
      ram_we = INIT_FILL && i_rst_n;
      ram_wdata = WIDTH'(wptr_r);
    end
  end

  // Prefetch into the output stage while it has room
  assign ram_re = init_done_r && (ram_count_r != '0) &&
      ((32'(out_level) + 32'(read_pending_r)) < OUT_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= !INIT_FILL;
      wptr_r <= '0;
      rptr_r <= '0;
      ram_count_r <= '0;
      total_r <= '0;
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= ram_re;
      if (ram_we) begin
        wptr_r <= last_fill ? '0 : wptr_r + 1'b1;
      end
      if (ram_re) begin
        rptr_r <= (rptr_r == AW'(DEPTH - 1)) ? '0 : rptr_r + 1'b1;
      end
      if (!init_done_r) begin
        if (last_fill) begin
          init_done_r <= 1'b1;
          ram_count_r <= CW'(DEPTH);
          total_r <= CW'(DEPTH);
        end
      end else begin
        ram_count_r <= ram_count_r + CW'(push) - CW'(ram_re);
        total_r <= total_r + CW'(push) - CW'(pop);
      end
    end
  end

  txd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(rptr_r),
      .o_rdata(ram_rdata)
  );

  txd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (read_pending_r),
      .o_in_ready (out_in_ready),
      .i_in_data  (ram_rdata),
      .o_out_valid(o_out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (o_out_data),
      .o_level    (out_level)
  );

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> out_in_ready)
  else $error("txd_ingress_queue: prefetch without room");
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ram_count_r <= total_r) && (total_r <= CW'(DEPTH)))
  else $error("txd_ingress_queue: count out of range");
  a_no_push_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !o_out_valid)
  else $error("txd_ingress_queue: output before init");
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ))
  else $error("txd_ingress_queue: head changed while stalled");
`endif

endmodule
