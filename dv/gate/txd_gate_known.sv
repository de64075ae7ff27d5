// Known control outputs after reset

module txd_gate_known #(
    parameter int CONTROL_W = 1
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [CONTROL_W-1:0] i_control
);

  logic reset_seen;
  logic reported;

  // Start checking one edge after reset was first sampled
  initial begin
    reset_seen = 1'b0;
    reported   = 1'b0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Report once at the release of reset
  always @(posedge i_clk) begin
    if (reset_seen && i_rst_n && !reported) begin
      reported <= 1'b1;
      $display("gate: reset released at %0t, control outputs %b", $time, i_control);
    end
  end

  a_control_known :
  assert property (@(posedge i_clk) reset_seen |-> !$isunknown(i_control))
  else $error("gate: control outputs unknown after reset: %b", i_control);

endmodule

bind txd_inline_top txd_gate_known #(
    .CONTROL_W(14)
) u_gate_known (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_control({
      o_s_axis_tready,
      o_m_axis_tvalid,
      o_ev_axis_tvalid,
      o_m_axi_awvalid,
      o_m_axi_wvalid,
      o_m_axi_bready,
      o_m_axi_arvalid,
      o_m_axi_rready,
      o_s_axil_awready,
      o_s_axil_wready,
      o_s_axil_bvalid,
      o_s_axil_arready,
      o_s_axil_rvalid,
      o_irq
    })
);
