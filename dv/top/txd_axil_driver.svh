// AXI4-Lite register driver

class txd_axil_driver;

  virtual txd_axil_if vif;
  int unsigned skew_max = 3;
  int unsigned ready_delay_max = 2;
  int unsigned timeout = 20000;
  longint unsigned accesses;

  // Accesses from the test and from the lookaside agent take turns
  semaphore lock;

  function new(virtual txd_axil_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  // End the run on a register access time-out, because every later access would
  // wait out the same time-out and the run would pass the wall-clock limit instead
  function void stop(string message);
    tb_error(message);
    $display("TEST FAILED: %s (%0d errors)", tb_first_error, tb_errors);
    $error("test failed");
    $finish;
  endfunction

  task idle();
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
    vif.awaddr <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.araddr <= '0;
  endtask

  // Write one register, address and data offered with a random skew
  task write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp);
    int unsigned aw_delay = $urandom_range(skew_max);
    int unsigned w_delay = $urandom_range(skew_max);
    int unsigned b_delay = $urandom_range(ready_delay_max);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int unsigned waited = 0;
    resp = 2'b11;
    lock.get(1);
    while (!(aw_done && w_done)) begin
      vif.awvalid <= !aw_done && aw_delay == 0;
      vif.awaddr <= addr;
      vif.wvalid <= !w_done && w_delay == 0;
      vif.wdata <= data;
      vif.wstrb <= 4'hF;
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) aw_done = 1'b1;
      if (vif.wvalid && vif.wready) w_done = 1'b1;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (++waited > timeout) begin
        stop($sformatf("AXI4-Lite: write 0x%04h not accepted in %0d cycles", addr, timeout));
      end
    end
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    waited = 0;
    forever begin
      vif.bready <= b_delay == 0;
      @(posedge vif.clk);
      if (vif.bvalid && vif.bready) break;
      if (b_delay > 0) b_delay--;
      if (++waited > timeout) begin
        stop($sformatf("AXI4-Lite: no write response for 0x%04h", addr));
      end
    end
    resp = vif.bresp;
    vif.bready <= 1'b0;
    accesses++;
    lock.put(1);
  endtask

  task read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned r_delay = $urandom_range(ready_delay_max);
    int unsigned waited = 0;
    data = '0;
    resp = 2'b11;
    lock.get(1);
    vif.arvalid <= 1'b1;
    vif.araddr <= addr;
    forever begin
      @(posedge vif.clk);
      if (vif.arvalid && vif.arready) break;
      if (++waited > timeout) begin
        stop($sformatf("AXI4-Lite: read 0x%04h not accepted in %0d cycles", addr, timeout));
      end
    end
    vif.arvalid <= 1'b0;
    waited = 0;
    forever begin
      vif.rready <= r_delay == 0;
      @(posedge vif.clk);
      if (vif.rvalid && vif.rready) break;
      if (r_delay > 0) r_delay--;
      if (++waited > timeout) begin
        stop($sformatf("AXI4-Lite: no read data for 0x%04h", addr));
      end
    end
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
    accesses++;
    lock.put(1);
  endtask

endclass
