// Register-file macro model, 64 x 64, one read and one write port

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 5:0] waddr_in,
    input  logic [ 5:0] raddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[64];

  // Write the bits under the mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word being written, and the output after an idle cycle,
  // are unknown
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
