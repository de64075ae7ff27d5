// Dual-port RAM wrapper, one read and one write port

module txd_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_we,
    input  logic [   AW-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Read returns the old word when it meets a write to the same address
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH))
  else $error("txd_ram_1r1w: write address out of range");
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH))
  else $error("txd_ram_1r1w: read address out of range");
`endif

endmodule
