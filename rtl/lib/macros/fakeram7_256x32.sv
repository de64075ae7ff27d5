// Single-port SRAM macro model, 256 x 32

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  txd_macro_model #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_model (
      .i_wclk (clk),
      .i_rclk (clk),
      .i_we   (ce_in && we_in),
      .i_waddr(addr_in),
      .i_wdata(wd_in),
      .i_wmask('1),
      .i_re   (ce_in && !we_in),
      .i_raddr(addr_in),
      .o_rdata(rd_out)
  );

endmodule
