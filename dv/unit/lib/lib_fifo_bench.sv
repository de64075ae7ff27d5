// FIFO and pipeline register bench

module lib_fifo_bench #(
    parameter string NAME = "fifo",
    parameter bit PIPE = 1'b0,
    parameter int DEPTH = 4
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_enable,
    output int   o_errors,
    output bit   o_covered
);

  localparam int WIDTH = 16;
  localparam int CAPACITY = PIPE ? 2 : DEPTH;
  localparam int CW = $clog2(DEPTH + 1);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CW-1:0] level;

  if (PIPE) begin : g_pipe
    txd_pipe_reg #(
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (in_valid),
        .o_in_ready (in_ready),
        .i_in_data  (in_data),
        .o_out_valid(out_valid),
        .i_out_ready(out_ready),
        .o_out_data (out_data)
    );
    assign level = '0;
  end else begin : g_fifo
    txd_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (in_valid),
        .o_in_ready (in_ready),
        .i_in_data  (in_data),
        .o_out_valid(out_valid),
        .i_out_ready(out_ready),
        .o_out_data (out_data),
        .o_level    (level)
    );
  end

  logic [WIDTH-1:0] model[$];
  bit known;
  bit after_reset;
  int push_rate;
  int pop_rate;
  int phase_left;
  int pushes;
  int pops;
  int full_cycles;
  int empty_cycles;
  int both_cycles;
  int resets_seen;
  int first_cycle_pushes;

  initial begin
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    o_errors = 0;
    o_covered = 1'b0;
    known = 1'b0;
    after_reset = 1'b0;
    phase_left = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    empty_cycles = 0;
    both_cycles = 0;
    resets_seen = 0;
    first_cycle_pushes = 0;
  end

  function automatic void fail(string what);
    o_errors++;
    if (o_errors <= 10) begin
      $error("%s: %s (model holds %0d)", NAME, what, model.size());
    end
  endfunction

  // Draw a new traffic mix now and then
  function automatic int draw_rate();
    int pick = $urandom_range(3);
    case (pick)
      0: return 10;
      1: return 50;
      2: return 90;
      default: return 100;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (i_enable) begin
      // Check outputs against the queue model
      if (known) begin
        if (in_ready !== (model.size() < CAPACITY)) begin
          fail($sformatf("ready %b", in_ready));
        end
        if (out_valid !== (model.size() > 0)) begin
          fail($sformatf("valid %b", out_valid));
        end
        if (!PIPE && level !== CW'(model.size())) begin
          fail($sformatf("level %0d", level));
        end
        if (model.size() > 0 && out_data !== model[0]) begin
          fail($sformatf("head %h, expected %h", out_data, model[0]));
        end
      end

      // Update the model
      if (!i_rst_n) begin
        if (model.size() > 0) begin
          resets_seen++;
        end
        model.delete();
        known = 1'b1;
        after_reset = 1'b1;
      end else if (known) begin
        if (model.size() == CAPACITY) begin
          full_cycles++;
        end
        if (model.size() == 0) begin
          empty_cycles++;
        end
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes++;
          if (after_reset) begin
            first_cycle_pushes++;
          end
          if (out_valid && out_ready) begin
            both_cycles++;
          end
        end
        after_reset = 1'b0;
      end

      // Drive the next cycle
      if (phase_left == 0) begin
        push_rate  = draw_rate();
        pop_rate   = draw_rate();
        phase_left = $urandom_range(16, 256);
      end
      phase_left--;
      in_valid <= ($urandom_range(99) < push_rate);
      in_data <= WIDTH'($urandom);
      out_ready <= ($urandom_range(99) < pop_rate);
      o_covered <= full_cycles > 0 && empty_cycles > 0 && resets_seen > 0 &&
          first_cycle_pushes > 0 && (CAPACITY == 1 || both_cycles > 0);
    end
  end

  // Report the counts at the end
  final begin
    if (i_enable) begin
      $display("%s: %0d pushes, %0d pops, %0d full and %0d empty cycles, %0d resets with data",
               NAME, pushes, pops, full_cycles, empty_cycles, resets_seen);
    end
  end

endmodule
