// Step operands kept for the write-back and the wake of one lane

module txd_opcoll_wake
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_issue_valid,
    input entry_t                    i_issue_entry,
    // The write-back replaces the state and the error flag, and the reserved
    // bits are kept from creation
    /* verilator lint_off UNUSEDSIGNAL */
    input svec_t                     i_issue_svec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      i_issue_last_byte,
    input logic                      i_issue_window_last,
    input logic   [STATE_BITS_W-1:0] i_issue_state_bits,

    output svec_t o_s5_svec,

    input  logic                      i_wake_load,
    input  entry_t                    i_wake_pick,
    output svec_t                     o_wake_svec,
    output logic                      o_wake_last_byte,
    output logic                      o_wake_window_last,
    output logic   [STATE_BITS_W-1:0] o_wake_state_bits
);

  // Operands of a step that a wake completes
  typedef struct packed {
    logic                    rescan;
    logic                    slot;
    gidx_t                   gidx;
    group_t                  group;
    offset_t                 offset;
    logic [STATE_BITS_W-1:0] state_bits;
    logic                    last_byte;
    logic                    window_last;
  } parked_t;

  svec_t   carry_svec;
  svec_t   carry_r   [XPIPE_LATENCY];
  parked_t park_data;
  parked_t wake_data;

  // Carry the operands of each step to its write-back
  // The fields that the write-back does not read are not carried and read as
  // zero.
  always_comb begin
    carry_svec        = '0;
    carry_svec.rescan = i_issue_svec.rescan;
    carry_svec.slot   = i_issue_svec.slot;
    carry_svec.gidx   = i_issue_svec.gidx;
    carry_svec.group  = i_issue_svec.group;
    carry_svec.offset = i_issue_svec.offset;
  end

  always_ff @(posedge i_clk) begin
    carry_r[0] <= carry_svec;
    for (int i = 1; i < XPIPE_LATENCY; i++) begin
      carry_r[i] <= carry_r[i-1];
    end
  end

  assign o_s5_svec = carry_r[XPIPE_LATENCY-1];

  // Keep the operands of every issued step for its wake
  always_comb begin
    park_data.rescan      = i_issue_svec.rescan;
    park_data.slot        = i_issue_svec.slot;
    park_data.gidx        = i_issue_svec.gidx;
    park_data.group       = i_issue_svec.group;
    park_data.offset      = i_issue_svec.offset;
    park_data.state_bits  = i_issue_state_bits;
    park_data.last_byte   = i_issue_last_byte;
    park_data.window_last = i_issue_window_last;
  end

  // Read them as the waiter moves into its wake register
  // The wake write-back then starts from flops. The entry is parked, so it is
  // not issued and its word is not written while it is read. These records
  // stay in flops, because a macro's clock-to-output time would leave the
  // wake write-back too little of its cycle past the border.
  txd_ram_1r1w #(
      .WIDTH($bits(parked_t)),
      .DEPTH(LANE_THREADS)
  ) u_parked_ram (
      .i_clk  (i_clk),
      .i_we   (i_issue_valid),
      .i_waddr(i_issue_entry),
      .i_wdata(park_data),
      .i_re   (i_wake_load),
      .i_raddr(i_wake_pick),
      .o_rdata(wake_data)
  );

  always_comb begin
    o_wake_svec        = '0;
    o_wake_svec.rescan = wake_data.rescan;
    o_wake_svec.slot   = wake_data.slot;
    o_wake_svec.gidx   = wake_data.gidx;
    o_wake_svec.group  = wake_data.group;
    o_wake_svec.offset = wake_data.offset;
  end

  assign o_wake_last_byte   = wake_data.last_byte;
  assign o_wake_window_last = wake_data.window_last;
  assign o_wake_state_bits  = wake_data.state_bits;

`ifndef SYNTHESIS
  a_wake_pick_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake_load |-> !(i_issue_valid && i_issue_entry == i_wake_pick))
  else $error("txd_opcoll_wake: waiter %0d issued as its wake loads", i_wake_pick);
`endif

endmodule
