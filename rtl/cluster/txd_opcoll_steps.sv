// Step fields of one lane's threads

module txd_opcoll_steps
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_create_valid,
    input entry_t i_create_entry,

    input logic   i_pick,
    input entry_t i_pick_entry,
    input logic   i_s0_again,

    input  logic    i_first_err,
    input  offset_t i_first_offset,
    input  state_t  i_first_state,
    output logic    o_s0_err,
    output offset_t o_s0_offset,
    output state_t  o_s0_state,

    input logic   i_s5_we,
    input entry_t i_s5_entry,
    // Only the step fields are written here
    /* verilator lint_off UNUSEDSIGNAL */
    input svec_t  i_s5_wsvec,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic   i_wake_we,
    input entry_t i_wake_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    input svec_t  i_wake_wsvec
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Fields that every step rewrites
  typedef struct packed {
    logic    err;
    offset_t offset;
    state_t  state;
  } step_t;

  // Writer of the newest step fields of an entry
  typedef enum logic [1:0] {
    SRC_CREATE = 2'd0,
    SRC_STEP   = 2'd1,
    SRC_WAKE   = 2'd2
  } step_src_e;

  step_src_e src_r         [LANE_THREADS];
  step_src_e s0_src_r;
  step_t     s5_step;
  step_t     wake_step;
  step_t     s5_step_r;
  step_t     step_ram;
  step_t     wake_step_ram;
  step_t     s0_step;

  assign s5_step = '{err: i_s5_wsvec.err, offset: i_s5_wsvec.offset, state: i_s5_wsvec.state};
  assign wake_step = '{
          err: i_wake_wsvec.err,
          offset: i_wake_wsvec.offset,
          state: i_wake_wsvec.state
      };

  // One bank per writer
  // A hit and a wake can write two entries of the lane in one cycle, so each
  // has its own bank, and a two-bit source per entry names the bank that
  // holds the newest word.
  txd_ram_1r1w #(
      .WIDTH        ($bits(step_t)),
      .DEPTH        (LANE_THREADS),
      .FLOP_MAX_BITS(0)
  ) u_step_ram (
      .i_clk  (i_clk),
      .i_we   (i_s5_we),
      .i_waddr(i_s5_entry),
      .i_wdata(s5_step),
      .i_re   (i_pick),
      .i_raddr(i_pick_entry),
      .o_rdata(step_ram)
  );

  txd_ram_1r1w #(
      .WIDTH        ($bits(step_t)),
      .DEPTH        (LANE_THREADS),
      .FLOP_MAX_BITS(0)
  ) u_wake_step_ram (
      .i_clk  (i_clk),
      .i_we   (i_wake_we),
      .i_waddr(i_wake_entry),
      .i_wdata(wake_step),
      .i_re   (i_pick),
      .i_raddr(i_pick_entry),
      .o_rdata(wake_step_ram)
  );

  // Track the writer of each entry
  // Creation, write-back and wake always address different entries, because
  // each acts on one thread state.
  for (genvar e = 0; e < LANE_THREADS; e++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        src_r[e] <= SRC_CREATE;
      end else if (i_create_valid && i_create_entry == ENTRY_W'(e)) begin
        src_r[e] <= SRC_CREATE;
      end else if (i_s5_we && i_s5_entry == ENTRY_W'(e)) begin
        src_r[e] <= SRC_STEP;
      end else if (i_wake_we && i_wake_entry == ENTRY_W'(e)) begin
        src_r[e] <= SRC_WAKE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pick) begin
      s0_src_r <= src_r[i_pick_entry];
    end
  end

  always_ff @(posedge i_clk) begin
    s5_step_r <= s5_step;
  end

  // Select the newest step fields
  // A lane picked again in its write-back cycle read its entry before that
  // write landed, so it takes the registered write-back word instead.
  always_comb begin
    case (s0_src_r)
      SRC_STEP: s0_step = step_ram;
      SRC_WAKE: s0_step = wake_step_ram;
      default:  s0_step = '{err: i_first_err, offset: i_first_offset, state: i_first_state};
    endcase
    if (i_s0_again) s0_step = s5_step_r;
  end

  assign o_s0_err    = s0_step.err;
  assign o_s0_offset = s0_step.offset;
  assign o_s0_state  = s0_step.state;

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_s5_we && i_wake_we && (i_s5_entry == i_wake_entry)))
  else $error("txd_opcoll_steps: write-back and wake write one entry");
`endif

endmodule
