// Context release counts

module txd_ctx_pins
  import txd_pkg::*;
  import txd_fcm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_sweep,
    input  logic         [SWEEP_ROW_W-1:0] i_sweep_row,
    input  logic                           i_drained_valid,
    input  ctx_idx_t                       i_drained,
    input  logic                           i_idle_valid,
    input  ctx_idx_t                       i_idle_idx,
    input  logic                           i_look_re,
    input  set_t                           i_look_set,
    output freed_row_t                     o_look_freed,
    output cleared_row_t                   o_look_cleared
);

  localparam int FREED_W = $bits(freed_row_t);
  localparam int CLEARED_W = $bits(cleared_row_t);

  // Drain stage
  logic drain_valid_r;
  ctx_idx_t drain_idx_r;
  freed_row_t drain_rdata;
  freed_row_t drain_cur;
  freed_row_t drain_new;
  logic drain_last_valid_r;
  set_t drain_last_set_r;
  freed_row_t drain_last_row_r;

  // Idle stage
  logic idle_valid_r;
  ctx_idx_t idle_idx_r;
  cleared_row_t idle_rdata;
  cleared_row_t idle_cur;
  cleared_row_t idle_new;
  logic idle_last_valid_r;
  set_t idle_last_set_r;
  cleared_row_t idle_last_row_r;

  // Register the requests while their rows are read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_valid_r <= 1'b0;
      idle_valid_r <= 1'b0;
      drain_last_valid_r <= 1'b0;
      idle_last_valid_r <= 1'b0;
    end else begin
      drain_valid_r <= i_drained_valid;
      idle_valid_r <= i_idle_valid;
      drain_last_valid_r <= drain_valid_r;
      idle_last_valid_r <= idle_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_drained_valid) begin
      drain_idx_r <= i_drained;
    end
    if (i_idle_valid) begin
      idle_idx_r <= i_idle_idx;
    end
    if (drain_valid_r) begin
      drain_last_set_r <= idx_set(drain_idx_r);
      drain_last_row_r <= drain_new;
    end
    if (idle_valid_r) begin
      idle_last_set_r <= idx_set(idle_idx_r);
      idle_last_row_r <= idle_new;
    end
  end

  // Count a drain on its way. The row written in the previous cycle is
  // forwarded because the RAM read in that cycle returned the old row.
  always_comb begin
    drain_cur = drain_rdata;
    if (drain_last_valid_r && drain_last_set_r == idx_set(drain_idx_r)) begin
      drain_cur = drain_last_row_r;
    end
    drain_new = drain_cur;
    drain_new[idx_way(drain_idx_r)] = drain_cur[idx_way(drain_idx_r)] + 1'b1;
  end

  // Toggle the finish parity of the way
  always_comb begin
    idle_cur = idle_rdata;
    if (idle_last_valid_r && idle_last_set_r == idx_set(idle_idx_r)) begin
      idle_cur = idle_last_row_r;
    end
    idle_new = idle_cur;
    idle_new[idx_way(idle_idx_r)] = !idle_cur[idx_way(idle_idx_r)];
  end

  // Own copies for the read-modify-write, lookup copies for the tag stage
  txd_ctx_sweep_ram #(
      .WIDTH(FREED_W)
  ) u_freed_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sweep    (i_sweep),
      .i_sweep_row(i_sweep_row),
      .i_we       (drain_valid_r),
      .i_waddr    (idx_set(drain_idx_r)),
      .i_wdata    (drain_new),
      .i_re       (i_drained_valid),
      .i_raddr    (idx_set(i_drained)),
      .o_rdata    (drain_rdata)
  );

  txd_ctx_sweep_ram #(
      .WIDTH(FREED_W)
  ) u_freed_look_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sweep    (i_sweep),
      .i_sweep_row(i_sweep_row),
      .i_we       (drain_valid_r),
      .i_waddr    (idx_set(drain_idx_r)),
      .i_wdata    (drain_new),
      .i_re       (i_look_re),
      .i_raddr    (i_look_set),
      .o_rdata    (o_look_freed)
  );

  txd_ctx_sweep_ram #(
      .WIDTH(CLEARED_W)
  ) u_cleared_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sweep    (i_sweep),
      .i_sweep_row(i_sweep_row),
      .i_we       (idle_valid_r),
      .i_waddr    (idx_set(idle_idx_r)),
      .i_wdata    (idle_new),
      .i_re       (i_idle_valid),
      .i_raddr    (idx_set(i_idle_idx)),
      .o_rdata    (idle_rdata)
  );

  txd_ctx_sweep_ram #(
      .WIDTH(CLEARED_W)
  ) u_cleared_look_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sweep    (i_sweep),
      .i_sweep_row(i_sweep_row),
      .i_we       (idle_valid_r),
      .i_waddr    (idx_set(idle_idx_r)),
      .i_wdata    (idle_new),
      .i_re       (i_look_re),
      .i_raddr    (i_look_set),
      .o_rdata    (o_look_cleared)
  );

`ifndef SYNTHESIS
  a_quiet_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sweep |-> !i_drained_valid && !i_idle_valid && !drain_valid_r && !idle_valid_r)
  else $error("txd_ctx_pins: release during the sweep");
`endif

endmodule
