// Register-file macro model, 32 x 46, one read and one write port

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 4:0] waddr_in,
    input  logic [ 4:0] raddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem[32];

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
