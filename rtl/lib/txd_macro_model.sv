// RAM macro model

module txd_macro_model #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 32,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             i_wclk,
    input  logic             i_rclk,
    input  logic             i_we,
    input  logic [   AW-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic [WIDTH-1:0] i_wmask,
    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write the bits under the mask
  always_ff @(posedge i_wclk) begin
    if (i_we) begin
      mem[i_waddr] <= (mem[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  // Read the addressed word
  // A read of the word being written, and the output after a cycle without
  // a read, are unknown, as the macros leave them.
  always_ff @(posedge i_rclk) begin
    if (i_re && !(i_we && i_waddr == i_raddr)) begin
      o_rdata <= mem[i_raddr];
    end else begin
      o_rdata <= 'x;
    end
  end

endmodule
