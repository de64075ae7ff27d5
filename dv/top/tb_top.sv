// Inline top-level testbench

module tb_top;

  import txd_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic irq;

  txd_axis_if #(
      .DATA_W(512),
      .KEEP_W(64),
      .USER_W(28)
  ) pkt_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_axis_if #(
      .DATA_W(512),
      .KEEP_W(64),
      .USER_W(64)
  ) pkt_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_axis_if #(
      .DATA_W(128),
      .KEEP_W(1),
      .USER_W(1)
  ) ev_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_axi_if dram (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_axil_if regs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_sys_if sys (.clk(clk));

  assign rst_n = sys.rst_n;
  assign sys.irq = irq;

  // Clock of 400 MHz
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  assign ev_out.keep = 1'b1;
  assign ev_out.user = 1'b0;

  txd_inline_top u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_s_axis_tvalid  (pkt_in.valid),
      .o_s_axis_tready  (pkt_in.ready),
      .i_s_axis_tdata   (pkt_in.data),
      .i_s_axis_tkeep   (pkt_in.keep),
      .i_s_axis_tlast   (pkt_in.last),
      .i_s_axis_tuser   (pkt_in.user),
      .o_m_axis_tvalid  (pkt_out.valid),
      .i_m_axis_tready  (pkt_out.ready),
      .o_m_axis_tdata   (pkt_out.data),
      .o_m_axis_tkeep   (pkt_out.keep),
      .o_m_axis_tlast   (pkt_out.last),
      .o_m_axis_tuser   (pkt_out.user),
      .o_ev_axis_tvalid (ev_out.valid),
      .i_ev_axis_tready (ev_out.ready),
      .o_ev_axis_tdata  (ev_out.data),
      .o_ev_axis_tlast  (ev_out.last),
      .o_m_axi_awid     (dram.awid),
      .o_m_axi_awaddr   (dram.awaddr),
      .o_m_axi_awlen    (dram.awlen),
      .o_m_axi_awsize   (dram.awsize),
      .o_m_axi_awburst  (dram.awburst),
      .o_m_axi_awvalid  (dram.awvalid),
      .i_m_axi_awready  (dram.awready),
      .o_m_axi_wdata    (dram.wdata),
      .o_m_axi_wstrb    (dram.wstrb),
      .o_m_axi_wlast    (dram.wlast),
      .o_m_axi_wvalid   (dram.wvalid),
      .i_m_axi_wready   (dram.wready),
      .i_m_axi_bid      (dram.bid),
      .i_m_axi_bresp    (dram.bresp),
      .i_m_axi_bvalid   (dram.bvalid),
      .o_m_axi_bready   (dram.bready),
      .o_m_axi_arid     (dram.arid),
      .o_m_axi_araddr   (dram.araddr),
      .o_m_axi_arlen    (dram.arlen),
      .o_m_axi_arsize   (dram.arsize),
      .o_m_axi_arburst  (dram.arburst),
      .o_m_axi_arvalid  (dram.arvalid),
      .i_m_axi_arready  (dram.arready),
      .i_m_axi_rid      (dram.rid),
      .i_m_axi_rdata    (dram.rdata),
      .i_m_axi_rresp    (dram.rresp),
      .i_m_axi_rlast    (dram.rlast),
      .i_m_axi_rvalid   (dram.rvalid),
      .o_m_axi_rready   (dram.rready),
      .i_s_axil_awaddr  (regs.awaddr),
      .i_s_axil_awvalid (regs.awvalid),
      .o_s_axil_awready (regs.awready),
      .i_s_axil_wdata   (regs.wdata),
      .i_s_axil_wstrb   (regs.wstrb),
      .i_s_axil_wvalid  (regs.wvalid),
      .o_s_axil_wready  (regs.wready),
      .o_s_axil_bresp   (regs.bresp),
      .o_s_axil_bvalid  (regs.bvalid),
      .i_s_axil_bready  (regs.bready),
      .i_s_axil_araddr  (regs.araddr),
      .i_s_axil_arvalid (regs.arvalid),
      .o_s_axil_arready (regs.arready),
      .o_s_axil_rdata   (regs.rdata),
      .o_s_axil_rresp   (regs.rresp),
      .o_s_axil_rvalid  (regs.rvalid),
      .i_s_axil_rready  (regs.rready),
      .o_irq            (irq)
  );

  // Run the test selected by +TEST
  initial begin
    txd_test test;
    sys.rst_n = 1'b0;
    test = new(sys, pkt_in, pkt_out, ev_out, dram, regs);
    test.run();
    $finish;
  end

  // Nothing is offered or accepted in reset
  property p_quiet_in_reset;
    @(posedge clk) !rst_n && $past(!rst_n) |-> !(pkt_in.ready || pkt_out.valid || ev_out.valid || dram.awvalid
                                || dram.wvalid || dram.arvalid || dram.rready || dram.bready
                                || regs.awready || regs.wready || regs.arready || regs.bvalid
                                || regs.rvalid);
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else tb_error("a port offered or accepted a transfer in reset");

  // Nothing is offered or accepted after reset until the first register access is taken
  // The reset test owns this check, so that one fault there does not mask the rest of the suite.
  bit sweep_check;
  bit sweeping;
  bit sweep_reported;
  string test_name;
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    sweep_check = test_name == "reset";
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sweeping <= 1'b1;
      sweep_reported <= 1'b0;
    end else if (sweeping) begin
      if ((regs.arvalid && regs.arready) || (regs.awvalid && regs.awready)) begin
        sweeping <= 1'b0;
      end else if (sweep_check && !sweep_reported && (pkt_in.ready || pkt_out.valid || ev_out.valid
               || dram.awvalid || dram.wvalid || dram.arvalid || dram.rready || dram.bready)) begin
        sweep_reported <= 1'b1;
        tb_error($sformatf({"a port offered or accepted a transfer before the block was ready: ",
                            "TREADY %0b TVALID %0b/%0b AWVALID %0b WVALID %0b ARVALID %0b RREADY %0b BREADY %0b"},
                           pkt_in.ready, pkt_out.valid, ev_out.valid, dram.awvalid, dram.wvalid,
                           dram.arvalid, dram.rready, dram.bready));
      end
    end
  end

  // Hold output records until taken
  property p_pkt_out_stable;
    @(posedge clk) disable iff (!rst_n)
    pkt_out.valid && !pkt_out.ready |=> pkt_out.valid && $stable(
        pkt_out.data
    ) && $stable(
        pkt_out.keep
    ) && $stable(
        pkt_out.last
    ) && $stable(
        pkt_out.user
    );
  endproperty
  a_pkt_out_stable :
  assert property (p_pkt_out_stable)
  else tb_error("packet output changed before TREADY");

  property p_ev_out_stable;
    @(posedge clk) disable iff (!rst_n)
    ev_out.valid && !ev_out.ready |=> ev_out.valid && $stable(
        ev_out.data
    );
  endproperty
  a_ev_out_stable :
  assert property (p_ev_out_stable)
  else tb_error("event output changed before TREADY");

  property p_ev_last;
    @(posedge clk) disable iff (!rst_n) ev_out.valid |-> ev_out.last;
  endproperty
  a_ev_last :
  assert property (p_ev_last)
  else tb_error("event TLAST low");

  property p_irq_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(irq);
  endproperty
  a_irq_known :
  assert property (p_irq_known)
  else tb_error("o_irq unknown");

endmodule
