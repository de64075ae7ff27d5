// Banked set RAM cleared by a sweep

module txd_ctx_sweep_ram
  import txd_pkg::*;
  import txd_fcm_pkg::*;
#(
    parameter int WIDTH = 16,
    parameter logic [WIDTH-1:0] INIT = '0
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_sweep,
    input  logic [SWEEP_ROW_W-1:0] i_sweep_row,
    input  logic                   i_we,
    input  set_t                   i_waddr,
    input  logic [      WIDTH-1:0] i_wdata,
    input  logic                   i_re,
    input  set_t                   i_raddr,
    output logic [      WIDTH-1:0] o_rdata
);

  localparam int BANK_W = (SWEEP_BANKS > 1) ? $clog2(SWEEP_BANKS) : 1;

  logic [BANK_W-1:0] wbank;
  logic [BANK_W-1:0] rbank;
  logic [BANK_W-1:0] rbank_r;
  logic [SWEEP_ROW_W-1:0] wrow;
  logic [SWEEP_ROW_W-1:0] rrow;
  logic [WIDTH-1:0] bank_rdata[SWEEP_BANKS];

  // Split the set into bank and row, low bits first
  if (SWEEP_BANKS > 1) begin : g_banked
    assign wbank = i_waddr[BANK_W-1:0];
    assign rbank = i_raddr[BANK_W-1:0];
  end else begin : g_single
    assign wbank = '0;
    assign rbank = '0;
  end

  if (SWEEP_ROWS > 1) begin : g_rows
    assign wrow = SWEEP_ROW_W'(i_waddr >> BANK_W);
    assign rrow = SWEEP_ROW_W'(i_raddr >> BANK_W);
  end else begin : g_one_row
    assign wrow = '0;
    assign rrow = '0;
  end

  for (genvar b = 0; b < SWEEP_BANKS; b++) begin : g_bank
    txd_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(SWEEP_ROWS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_sweep || (i_we && wbank == BANK_W'(b))),
        .i_waddr(i_sweep ? i_sweep_row : wrow),
        .i_wdata(i_sweep ? INIT : i_wdata),
        .i_re   (i_re && rbank == BANK_W'(b)),
        .i_raddr(rrow),
        .o_rdata(bank_rdata[b])
    );
  end

  // Pick the bank that was read
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rbank_r <= rbank;
    end
  end

  assign o_rdata = bank_rdata[rbank_r];

`ifndef SYNTHESIS
  a_no_write_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_sweep && i_we))
  else $error("txd_ctx_sweep_ram: write during the sweep");
`endif

endmodule
