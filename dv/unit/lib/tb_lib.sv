// Library wrapper testbench

module tb_lib;

  localparam int BENCHES = 16;

  logic clk;
  logic rst_n;
  int cycles;
  int cycle;
  string unit;
  bit enable[BENCHES];
  int errors[BENCHES];
  bit covered[BENCHES];
  string names[BENCHES] = '{
      "fifo_depth1",
      "fifo_depth4",
      "fifo_depth5",
      "pipe_reg",
      "arb_n1",
      "arb_n4",
      "arb_n5",
      "ram_1rw_d16",
      "ram_1rw_d5",
      "ram_1r1w_d16",
      "ram_1r1w_d5",
      "ram_1rw_d256",
      "ram_1r1w_d256",
      "ram_1rw_d32_macro",
      "ram_1r1w_d32_macro",
      "ram_1r1w_d64_macro"
  };

  // Select the benches
  initial begin
    if (!$value$plusargs("unit=%s", unit)) begin
      unit = "all";
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    for (int i = 0; i < BENCHES; i++) begin
      enable[i] = unit == "all" || names[i].substr(0, unit.len() - 1) == unit;
    end
  end

  lib_fifo_bench #(
      .NAME ("fifo_depth1"),
      .DEPTH(1)
  ) u_fifo_depth1 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_enable (enable[0]),
      .o_errors (errors[0]),
      .o_covered(covered[0])
  );

  lib_fifo_bench #(
      .NAME ("fifo_depth4"),
      .DEPTH(4)
  ) u_fifo_depth4 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_enable (enable[1]),
      .o_errors (errors[1]),
      .o_covered(covered[1])
  );

  lib_fifo_bench #(
      .NAME ("fifo_depth5"),
      .DEPTH(5)
  ) u_fifo_depth5 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_enable (enable[2]),
      .o_errors (errors[2]),
      .o_covered(covered[2])
  );

  lib_fifo_bench #(
      .NAME("pipe_reg"),
      .PIPE(1'b1)
  ) u_pipe_reg (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_enable (enable[3]),
      .o_errors (errors[3]),
      .o_covered(covered[3])
  );

  lib_arb_bench #(
      .NAME("arb_n1"),
      .N   (1)
  ) u_arb_n1 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_enable (enable[4]),
      .o_errors (errors[4]),
      .o_covered(covered[4])
  );

  lib_arb_bench #(
      .NAME("arb_n4"),
      .N   (4)
  ) u_arb_n4 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_enable (enable[5]),
      .o_errors (errors[5]),
      .o_covered(covered[5])
  );

  lib_arb_bench #(
      .NAME("arb_n5"),
      .N   (5)
  ) u_arb_n5 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_enable (enable[6]),
      .o_errors (errors[6]),
      .o_covered(covered[6])
  );

  lib_ram_bench #(
      .NAME ("ram_1rw_d16"),
      .DEPTH(16)
  ) u_ram_1rw_d16 (
      .i_clk    (clk),
      .i_enable (enable[7]),
      .o_errors (errors[7]),
      .o_covered(covered[7])
  );

  lib_ram_bench #(
      .NAME ("ram_1rw_d5"),
      .DEPTH(5)
  ) u_ram_1rw_d5 (
      .i_clk    (clk),
      .i_enable (enable[8]),
      .o_errors (errors[8]),
      .o_covered(covered[8])
  );

  lib_ram_bench #(
      .NAME    ("ram_1r1w_d16"),
      .TWO_PORT(1'b1),
      .DEPTH   (16)
  ) u_ram_1r1w_d16 (
      .i_clk    (clk),
      .i_enable (enable[9]),
      .o_errors (errors[9]),
      .o_covered(covered[9])
  );

  lib_ram_bench #(
      .NAME    ("ram_1r1w_d5"),
      .TWO_PORT(1'b1),
      .DEPTH   (5)
  ) u_ram_1r1w_d5 (
      .i_clk    (clk),
      .i_enable (enable[10]),
      .o_errors (errors[10]),
      .o_covered(covered[10])
  );

  // These two are large enough to be built from macros
  lib_ram_bench #(
      .NAME ("ram_1rw_d256"),
      .DEPTH(256)
  ) u_ram_1rw_d256 (
      .i_clk    (clk),
      .i_enable (enable[11]),
      .o_errors (errors[11]),
      .o_covered(covered[11])
  );

  lib_ram_bench #(
      .NAME    ("ram_1r1w_d256"),
      .TWO_PORT(1'b1),
      .DEPTH   (256)
  ) u_ram_1r1w_d256 (
      .i_clk    (clk),
      .i_enable (enable[12]),
      .o_errors (errors[12]),
      .o_covered(covered[12])
  );

  // Small arrays forced into macros, as the lane storage builds them
  lib_ram_bench #(
      .NAME         ("ram_1rw_d32_macro"),
      .DEPTH        (32),
      .FLOP_MAX_BITS(0)
  ) u_ram_1rw_d32_macro (
      .i_clk    (clk),
      .i_enable (enable[13]),
      .o_errors (errors[13]),
      .o_covered(covered[13])
  );

  lib_ram_bench #(
      .NAME         ("ram_1r1w_d32_macro"),
      .TWO_PORT     (1'b1),
      .DEPTH        (32),
      .FLOP_MAX_BITS(0)
  ) u_ram_1r1w_d32_macro (
      .i_clk    (clk),
      .i_enable (enable[14]),
      .o_errors (errors[14]),
      .o_covered(covered[14])
  );

  lib_ram_bench #(
      .NAME         ("ram_1r1w_d64_macro"),
      .TWO_PORT     (1'b1),
      .DEPTH        (64),
      .FLOP_MAX_BITS(0)
  ) u_ram_1r1w_d64_macro (
      .i_clk    (clk),
      .i_enable (enable[15]),
      .o_errors (errors[15]),
      .o_covered(covered[15])
  );

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset at start and at random points in traffic
  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      repeat ($urandom_range(200, 2000)) @(posedge clk);
      rst_n <= 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // Report progress and the verdict
  initial begin
    string reason;
    int enabled;
    enabled = 0;
    reason  = "";
    #1;
    for (int i = 0; i < BENCHES; i++) begin
      enabled += int'(enable[i]);
    end
    if (enabled == 0) begin
      $display("TEST FAILED: no bench matches +unit=%s", unit);
      $finish;
    end
    $display("running %0d benches for %0d cycles", enabled, cycles);
    for (cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 5000 == 4999) begin
        $display("cycle %0d", cycle + 1);
      end
    end
    @(posedge clk);
    for (int i = 0; i < BENCHES; i++) begin
      if (enable[i] && errors[i] > 0) begin
        reason = {reason, $sformatf(" %s has %0d errors,", names[i], errors[i])};
      end else if (enable[i] && !covered[i]) begin
        reason = {reason, $sformatf(" %s missed a cover point,", names[i])};
      end
    end
    if (reason == "") begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED:%s", reason.substr(0, reason.len() - 2));
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #1;
    repeat (cycles + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", cycles + 1000);
    $finish;
  end

endmodule
