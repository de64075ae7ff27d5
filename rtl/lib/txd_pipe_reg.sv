// Valid-ready pipeline register with a skid entry

module txd_pipe_reg #(
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_in_valid,
    output logic             o_in_ready,
    input  logic [WIDTH-1:0] i_in_data,
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [WIDTH-1:0] o_out_data
);

  logic             valid_r;
  logic [WIDTH-1:0] data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;

  // Ready is a register, so the upstream path is cut
  assign o_in_ready = !skid_valid_r;
  assign o_out_valid = valid_r;
  assign o_out_data = data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!valid_r || i_out_ready) begin
        valid_r <= skid_valid_r || i_in_valid;
      end
      if (valid_r && !i_out_ready && i_in_valid && o_in_ready) begin
        skid_valid_r <= 1'b1;
      end else if (i_out_ready) begin
        skid_valid_r <= 1'b0;
      end
    end
  end

  // Data path
  always_ff @(posedge i_clk) begin
    if (!valid_r || i_out_ready) begin
      data_r <= skid_valid_r ? skid_data_r : i_in_data;
    end
    if (valid_r && !i_out_ready && i_in_valid && o_in_ready) begin
      skid_data_r <= i_in_data;
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_out_valid && !i_out_ready |=> o_out_valid && $stable(o_out_data))
  else $error("txd_pipe_reg: output changed while stalled");
`endif

endmodule
