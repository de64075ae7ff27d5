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

  txd_macro_model #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_model (
      .i_wclk (wclk),
      .i_rclk (rclk),
      .i_we   (wen_in),
      .i_waddr(waddr_in),
      .i_wdata(wdata_in),
      .i_wmask(wmask_in),
      .i_re   (ren_in),
      .i_raddr(raddr_in),
      .o_rdata(rdata_out)
  );

endmodule
