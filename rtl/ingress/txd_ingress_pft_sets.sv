// Pending-flow table set store

module txd_ingress_pft_sets #(
    parameter  int SETS   = 64,
    parameter  int BANKS  = 4,
    parameter  int WAYS   = 4,
    parameter  int WORD_W = 32,
    localparam int SET_W  = $clog2(SETS),
    localparam int WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int PATHS  = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Set reads, main path and finish path
    input  logic                         i_main_re,
    input  logic [SET_W-1:0]             i_main_set,
    input  logic                         i_finish_re,
    input  logic [SET_W-1:0]             i_finish_set,
    // Set of each path in the cycle after its read, main path first
    input  logic [PATHS-1:0][ SET_W-1:0] i_path_set,
    output logic [PATHS-1:0][WORD_W-1:0] o_path_cur,
    output logic [PATHS-1:0][  WAYS-1:0] o_path_valid,
    // Write-back of each path's set
    input  logic [PATHS-1:0]             i_path_we,
    input  logic [PATHS-1:0][WORD_W-1:0] i_path_wdata,
    // Way valid updates
    input  logic                         i_valid_set,
    input  logic [WAY_W-1:0]             i_valid_set_way,
    input  logic                         i_valid_clear,
    input  logic [WAY_W-1:0]             i_valid_clear_way
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_SETS = SETS / BANKS;
  localparam int BANK_ADDR_W = SET_W - BANK_W;
  localparam int PATH_MAIN = 0;
  localparam int PATH_FINISH = 1;

  typedef logic [SET_W-1:0] set_idx_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [WORD_W-1:0] set_word_t;

  logic       [ WAYS-1:0] valid_r         [ SETS];
  logic       [PATHS-1:0] set_fwd_valid_r;
  set_idx_t               set_fwd_idx_r   [PATHS];
  set_word_t              set_fwd_data_r  [PATHS];

  bank_t                  main_bank;
  bank_t                  finish_bank;
  logic       [BANKS-1:0] bank_re;
  bank_addr_t             bank_raddr      [BANKS];
  logic       [BANKS-1:0] bank_we;
  bank_addr_t             bank_waddr      [BANKS];
  set_word_t              bank_wdata      [BANKS];
  set_word_t              bank_rdata      [BANKS];

  assign main_bank   = i_main_set[BANK_W-1:0];
  assign finish_bank = i_finish_set[BANK_W-1:0];

  // Route each path to the bank of its set
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_re[b] = 1'b0;
      bank_raddr[b] = i_finish_set[SET_W-1:BANK_W];
      if (i_finish_re && (finish_bank == bank_t'(b))) begin
        bank_re[b] = 1'b1;
      end
      if (i_main_re && (main_bank == bank_t'(b))) begin
        bank_re[b] = 1'b1;
        bank_raddr[b] = i_main_set[SET_W-1:BANK_W];
      end

      bank_we[b] = 1'b0;
      bank_waddr[b] = i_path_set[PATH_FINISH][SET_W-1:BANK_W];
      bank_wdata[b] = i_path_wdata[PATH_FINISH];
      if (i_path_we[PATH_FINISH] && (i_path_set[PATH_FINISH][BANK_W-1:0] == bank_t'(b))) begin
        bank_we[b] = 1'b1;
      end
      if (i_path_we[PATH_MAIN] && (i_path_set[PATH_MAIN][BANK_W-1:0] == bank_t'(b))) begin
        bank_we[b] = 1'b1;
        bank_waddr[b] = i_path_set[PATH_MAIN][SET_W-1:BANK_W];
        bank_wdata[b] = i_path_wdata[PATH_MAIN];
      end
    end
  end

  // Set tags and list pointers, banked by the low set bits
  for (genvar b = 0; b < BANKS; b++) begin : g_set_bank
    txd_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_SETS)
    ) u_set_ram (
        .i_clk  (i_clk),
        .i_we   (bank_we[b]),
        .i_waddr(bank_waddr[b]),
        .i_wdata(bank_wdata[b]),
        .i_re   (bank_re[b]),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Take last cycle's writes of either path over the RAM words
  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      o_path_cur[p] = bank_rdata[i_path_set[p][BANK_W-1:0]];
      for (int q = 0; q < PATHS; q++) begin
        if (set_fwd_valid_r[q] && (set_fwd_idx_r[q] == i_path_set[p])) begin
          o_path_cur[p] = set_fwd_data_r[q];
        end
      end
      o_path_valid[p] = valid_r[i_path_set[p]];
    end
  end

  // Keep the way valid bits and last cycle's writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SETS; s++) begin
        valid_r[s] <= '0;
      end
      set_fwd_valid_r <= '0;
      for (int p = 0; p < PATHS; p++) begin
        set_fwd_idx_r[p]  <= '0;
        set_fwd_data_r[p] <= '0;
      end
    end else begin
      if (i_valid_set) valid_r[i_path_set[PATH_MAIN]][i_valid_set_way] <= 1'b1;
      if (i_valid_clear) valid_r[i_path_set[PATH_FINISH]][i_valid_clear_way] <= 1'b0;
      set_fwd_valid_r <= i_path_we;
      for (int p = 0; p < PATHS; p++) begin
        set_fwd_idx_r[p]  <= i_path_set[p];
        set_fwd_data_r[p] <= i_path_wdata[p];
      end
    end
  end

`ifndef SYNTHESIS
  a_pair_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_main_re && i_finish_re |-> (main_bank != finish_bank))
  else $error("txd_ingress_pft_sets: two reads of one set bank");
  a_forward_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (set_fwd_valid_r == '1) |-> (set_fwd_idx_r[PATH_MAIN] != set_fwd_idx_r[PATH_FINISH]))
  else $error("txd_ingress_pft_sets: both paths wrote one set");
`endif

endmodule
