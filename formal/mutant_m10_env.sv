// MSHR proof environment

module txd_mshr_m10_env
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    localparam int SET_W = $clog2(L1_SETS),
    localparam int WAY_W = $clog2(L1_WAYS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    output logic                        o_free,
    output logic       [ L1_MSHR_W-1:0] o_free_id,
    input  logic                        i_alloc_valid,
    input  line_addr_t                  i_alloc_line,
    input  logic                        i_alloc_slot,
    input  bank_hash_t                  i_alloc_bank,
    input  logic       [     WAY_W-1:0] i_alloc_way,
    input  logic       [ NUM_LANES-1:0] i_park,
    input  entry_t                      i_park_entry     [NUM_LANES],
    input  logic       [ L1_MSHR_W-1:0] i_park_id        [NUM_LANES],
    input  logic       [WORD_SEL_W-1:0] i_park_word      [NUM_LANES],
    output logic                        o_l2_req_valid,
    output l2_req_t                     o_l2_req,
    input  logic                        i_l2_req_open,
    input  logic       [  L2_BANKS-1:0] i_l2_req_credit,
    input  logic                        i_l2_resp_valid,
    output logic                        o_l2_resp_ready,
    input  l2_resp_t                    i_l2_resp,
    output logic                        o_fill_valid,
    output bank_hash_t                  o_fill_bank,
    output logic       [     SET_W-1:0] o_fill_set,
    output logic       [     WAY_W-1:0] o_fill_way,
    output logic                        o_fill_err,
    output line_t                       o_fill_data,
    input  logic       [ NUM_LANES-1:0] i_wake_ready,
    output logic       [ NUM_LANES-1:0] o_wake_load,
    output entry_t                      o_wake_load_entry[NUM_LANES],
    output wake_t                       o_wake_load_wake [NUM_LANES]
);

  logic started_r = 1'b0;
  logic reset_seen_r = 1'b1;
  logic rst_n;
  logic alloc_valid;

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    reset_seen_r <= !rst_n;
  end

  assign rst_n = i_rst_n && started_r;

  // Drop an allocation in the cycle after a reset cycle. The transition pipeline
  // never allocates then (txd_xpipe_alloc.sby), so the gated input still covers
  // every sequence it can drive.
  assign alloc_valid = i_alloc_valid && !reset_seen_r;

  txd_mshr u_mshr (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .o_free           (o_free),
      .o_free_id        (o_free_id),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_line     (i_alloc_line),
      .i_alloc_slot     (i_alloc_slot),
      .i_alloc_bank     (i_alloc_bank),
      .i_alloc_way      (i_alloc_way),
      .i_park           (i_park),
      .i_park_entry     (i_park_entry),
      .i_park_id        (i_park_id),
      .i_park_word      (i_park_word),
      .o_l2_req_valid   (o_l2_req_valid),
      .o_l2_req         (o_l2_req),
      .i_l2_req_open    (i_l2_req_open),
      .i_l2_req_credit  (i_l2_req_credit),
      .i_l2_resp_valid  (i_l2_resp_valid),
      .o_l2_resp_ready  (o_l2_resp_ready),
      .i_l2_resp        (i_l2_resp),
      .o_fill_valid     (o_fill_valid),
      .o_fill_bank      (o_fill_bank),
      .o_fill_set       (o_fill_set),
      .o_fill_way       (o_fill_way),
      .o_fill_err       (o_fill_err),
      .o_fill_data      (o_fill_data),
      .i_wake_ready     (i_wake_ready),
      .o_wake_load      (o_wake_load),
      .o_wake_load_entry(o_wake_load_entry),
      .o_wake_load_wake (o_wake_load_wake)
  );

endmodule
