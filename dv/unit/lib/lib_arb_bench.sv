// Round-robin arbiter bench

module lib_arb_bench #(
    parameter string NAME = "arb",
    parameter int N = 4
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_enable,
    output int   o_errors,
    output bit   o_covered
);

  localparam int IW = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic [IW-1:0] grant_idx;
  logic valid;

  txd_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_advance  (advance),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (valid)
  );

  bit known;
  int pointer;
  int req_rate;
  int advance_rate;
  int phase_left;
  int waited[N];
  int grants[N];
  int most_waited;
  int full_rounds;

  initial begin
    req = '0;
    advance = 1'b0;
    o_errors = 0;
    o_covered = 1'b0;
    known = 1'b0;
    pointer = 0;
    phase_left = 0;
    most_waited = 0;
    full_rounds = 0;
    for (int i = 0; i < N; i++) begin
      waited[i] = 0;
      grants[i] = 0;
    end
  end

  function automatic void fail(string what);
    o_errors++;
    if (o_errors <= 10) begin
      $error("%s: %s (requests %b, pointer %0d)", NAME, what, req, pointer);
    end
  endfunction

  // Find the first requester at or after the pointer
  function automatic int expected_winner();
    for (int step = 0; step < N; step++) begin
      if (req[(pointer+step)%N]) begin
        return (pointer + step) % N;
      end
    end
    return -1;
  endfunction

  always @(posedge i_clk) begin
    if (i_enable) begin
      int winner;
      winner = expected_winner();

      // Check the grant against the model
      if (known) begin
        if (valid !== (req != '0)) begin
          fail($sformatf("valid %b", valid));
        end
        if (winner < 0 && grant !== '0) begin
          fail($sformatf("grant %b without requests", grant));
        end
        if (winner >= 0 && grant !== N'(1) << winner) begin
          fail($sformatf("grant %b, expected requester %0d", grant, winner));
        end
        if (winner >= 0 && grant_idx !== IW'(winner)) begin
          fail($sformatf("grant index %0d, expected %0d", grant_idx, winner));
        end
      end

      // Count how long each requester waits
      if (known && i_rst_n && advance && winner >= 0) begin
        for (int i = 0; i < N; i++) begin
          if (i == winner) begin
            grants[i]++;
            waited[i] = 0;
          end else if (req[i]) begin
            waited[i]++;
            if (waited[i] >= N) begin
              fail($sformatf("requester %0d passed over %0d times", i, waited[i]));
            end
            if (waited[i] > most_waited) begin
              most_waited = waited[i];
            end
          end else begin
            waited[i] = 0;
          end
        end
        if (req == '1 && winner == N - 1) begin
          full_rounds++;
        end
      end

      // Update the model
      if (!i_rst_n) begin
        pointer = 0;
        known   = 1'b1;
        for (int i = 0; i < N; i++) begin
          waited[i] = 0;
        end
      end else if (known && advance && winner >= 0) begin
        pointer = (winner + 1) % N;
      end

      // Drive the next cycle
      if (phase_left == 0) begin
        req_rate = ($urandom_range(3) == 0) ? 100 : $urandom_range(10, 90);
        advance_rate = ($urandom_range(1) == 0) ? 100 : $urandom_range(20, 90);
        phase_left = $urandom_range(16, 256);
      end
      phase_left--;
      for (int i = 0; i < N; i++) begin
        req[i] <= ($urandom_range(99) < req_rate);
      end
      advance   <= ($urandom_range(99) < advance_rate);
      o_covered <= full_rounds > 0 && most_waited == N - 1;
    end
  end

  // Report the counts at the end
  final begin
    if (i_enable) begin
      $write("%s: grants", NAME);
      for (int i = 0; i < N; i++) begin
        $write(" %0d", grants[i]);
      end
      $display(", longest wait %0d grants", most_waited);
    end
  end

endmodule
