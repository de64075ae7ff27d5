// Lookaside top-level testbench

module tb_lookaside;

  import txd_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic irq;
  logic [5:0] dma_awid;
  logic [5:0] dma_arid;

  // Stream interfaces stay idle, the environment only needs their handles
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

  txd_axi_if dma (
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
  assign dma.awid = {1'b0, dma_awid};
  assign dma.arid = {1'b0, dma_arid};

  // Clock of 400 MHz
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  txd_lookaside_top u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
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
      .o_m_dma_awid     (dma_awid),
      .o_m_dma_awaddr   (dma.awaddr),
      .o_m_dma_awlen    (dma.awlen),
      .o_m_dma_awsize   (dma.awsize),
      .o_m_dma_awburst  (dma.awburst),
      .o_m_dma_awvalid  (dma.awvalid),
      .i_m_dma_awready  (dma.awready),
      .o_m_dma_wdata    (dma.wdata),
      .o_m_dma_wstrb    (dma.wstrb),
      .o_m_dma_wlast    (dma.wlast),
      .o_m_dma_wvalid   (dma.wvalid),
      .i_m_dma_wready   (dma.wready),
      .i_m_dma_bid      (dma.bid[5:0]),
      .i_m_dma_bresp    (dma.bresp),
      .i_m_dma_bvalid   (dma.bvalid),
      .o_m_dma_bready   (dma.bready),
      .o_m_dma_arid     (dma_arid),
      .o_m_dma_araddr   (dma.araddr),
      .o_m_dma_arlen    (dma.arlen),
      .o_m_dma_arsize   (dma.arsize),
      .o_m_dma_arburst  (dma.arburst),
      .o_m_dma_arvalid  (dma.arvalid),
      .i_m_dma_arready  (dma.arready),
      .i_m_dma_rid      (dma.rid[5:0]),
      .i_m_dma_rdata    (dma.rdata),
      .i_m_dma_rresp    (dma.rresp),
      .i_m_dma_rlast    (dma.rlast),
      .i_m_dma_rvalid   (dma.rvalid),
      .o_m_dma_rready   (dma.rready),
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
    test.env.attach_lookaside(dma);
    test.run();
    $finish;
  end

  // Nothing is offered or accepted in reset
  property p_quiet_in_reset;
    @(posedge clk) !rst_n && $past(!rst_n) |-> !(dram.awvalid || dram.wvalid || dram.arvalid || dram.rready
                                || dram.bready || dma.awvalid || dma.wvalid || dma.arvalid || dma.rready
                                || dma.bready || regs.awready || regs.wready || regs.arready || regs.bvalid
                                || regs.rvalid);
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else tb_error("a port offered or accepted a transfer in reset");

  // Nothing is offered or accepted after reset until the first register access is taken
  // As on the inline top, the reset test owns this check.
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
      end else if (sweep_check && !sweep_reported && (dram.awvalid || dram.wvalid || dram.arvalid || dram.rready || dram.bready
               || dma.awvalid || dma.wvalid || dma.arvalid || dma.rready || dma.bready)) begin
        sweep_reported <= 1'b1;
        tb_error($sformatf({"a port offered or accepted a transfer before the block was ready: ",
                            "DRAM AW %0b W %0b AR %0b R %0b B %0b, DMA AW %0b W %0b AR %0b R %0b B %0b"},
                           dram.awvalid, dram.wvalid, dram.arvalid, dram.rready, dram.bready, dma.awvalid,
                           dma.wvalid, dma.arvalid, dma.rready, dma.bready));
      end
    end
  end

  // Hold DMA requests until taken
  property p_dma_ar_stable;
    @(posedge clk) disable iff (!rst_n)
    dma.arvalid && !dma.arready |=> dma.arvalid && $stable(dma.arid) && $stable(dma.araddr) && $stable(dma.arlen);
  endproperty
  a_dma_ar_stable :
  assert property (p_dma_ar_stable)
  else tb_error("DMA AR changed before ARREADY");

  property p_dma_w_stable;
    @(posedge clk) disable iff (!rst_n)
    dma.wvalid && !dma.wready |=> dma.wvalid && $stable(dma.wdata) && $stable(dma.wstrb) && $stable(dma.wlast);
  endproperty
  a_dma_w_stable :
  assert property (p_dma_w_stable)
  else tb_error("DMA W changed before WREADY");

  property p_irq_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(irq);
  endproperty
  a_irq_known :
  assert property (p_irq_known)
  else tb_error("o_irq unknown");

endmodule
