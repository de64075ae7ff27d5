// $past inside a generate loop

module past_in_generate;

  localparam int COUNTERS = 4;
  localparam int CYCLES = 64;
  localparam int COUNT_W = 32;
  localparam int STEP_W = 4;

  logic clk;
  logic rst_n;
  int cycle;

  logic [STEP_W-1:0] step_in[COUNTERS];
  logic [STEP_W-1:0] step_r[COUNTERS];
  logic [COUNT_W-1:0] count_r[COUNTERS];

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("past_in_generate: %0d cycles, counters %0d %0d %0d %0d", CYCLES, count_r[0],
             count_r[1], count_r[2], count_r[3]);
    $finish;
  end

  // Give every counter its own step
  for (genvar i = 0; i < COUNTERS; i++) begin : g_step
    assign step_in[i] = STEP_W'((cycle + i) % (i + 2));
  end

  // Register the steps, then add them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < COUNTERS; i++) begin
        step_r[i]  <= '0;
        count_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        step_r[i]  <= step_in[i];
        count_r[i] <= count_r[i] + COUNT_W'(step_r[i]);
      end
    end
  end

  // Check each counter against its own past value
  for (genvar i = 0; i < COUNTERS; i++) begin : g_check
    logic [COUNT_W-1:0] count;
    logic [ STEP_W-1:0] step;
    logic               rst_n_d;
    logic [COUNT_W-1:0] count_d;
    logic [ STEP_W-1:0] step_d;
    assign count = count_r[i];
    assign step  = step_r[i];

    // Keep the last values by hand as well, for the message and a second check
    always_ff @(posedge clk) begin
      rst_n_d <= rst_n;
      count_d <= count;
      step_d  <= step;
    end

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> count == $past(
        count
    ) + COUNT_W'($past(
        step
    )))
    else
      $error(
          "past_in_generate: counter %0d is %0d, expected %0d", i, count, count_d + COUNT_W'(step_d)
      );

    a_count_step_by_hand :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_d |-> count == count_d + COUNT_W'(step_d))
    else
      $error(
          "past_in_generate: counter %0d is %0d, expected %0d", i, count, count_d + COUNT_W'(step_d)
      );
  end

  // Check again in reverse order, with nets of the same names
  for (genvar i = 0; i < COUNTERS; i++) begin : g_again
    logic [COUNT_W-1:0] count;
    logic [ STEP_W-1:0] step;
    assign count = count_r[COUNTERS-1-i];
    assign step  = step_r[COUNTERS-1-i];

    a_count_step_again :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> count == $past(
        count
    ) + COUNT_W'($past(
        step
    )))
    else
      $error(
          "past_in_generate: counter %0d is %0d, expected %0d",
          COUNTERS - 1 - i,
          count,
          g_check[COUNTERS-1-i].count_d + COUNT_W'(g_check[COUNTERS-1-i].step_d)
      );
  end

endmodule
