// Cover points of the L1 MSHRs

module txd_cover_mshr
  import txd_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_LANES-1:0] i_park,
    input logic [L1_MSHR_W-1:0] i_park_id [NUM_LANES],
    input logic                 i_alloc_valid,
    input logic [L1_MSHR_W-1:0] i_free_id,
    input logic                 i_freeing,
    input logic [L1_MSHR_W-1:0] i_freeing_id
);

  logic all_lanes_one_mshr;
  logic freed_r;
  logic [L1_MSHR_W-1:0] freed_id_r;

  // Check that every lane parks on the first lane's MSHR
  always_comb begin
    all_lanes_one_mshr = i_park == '1;
    for (int l = 1; l < NUM_LANES; l++) begin
      if (i_park_id[l] != i_park_id[0]) all_lanes_one_mshr = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= 1'b0;
      freed_id_r <= '0;
    end else begin
      freed_r <= i_freeing;
      freed_id_r <= i_freeing_id;
    end
  end

  cp_all_lanes_miss_one_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) all_lanes_one_mshr);

  // A miss takes the MSHR that freed in the cycle before
  cp_miss_takes_freed_mshr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && freed_r && i_free_id == freed_id_r);

endmodule
