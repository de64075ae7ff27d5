// MSHR waiters of one lane

module txd_mshr_lane
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_park,
    input  entry_t                  i_park_entry,
    input  logic   [ L1_MSHR_W-1:0] i_park_id,
    input  logic   [WORD_SEL_W-1:0] i_park_word,
    input  logic                    i_wake_active,
    input  logic   [ L1_MSHR_W-1:0] i_wake_id,
    input  logic                    i_fill_go,
    input  logic                    i_fill_err,
    input  line_t                   i_wake_data,
    output logic                    o_load,
    output entry_t                  o_load_entry,
    output wake_t                   o_load_wake,
    output logic                    o_remaining,
    input  logic                    i_wake_ready
);

  logic   [LANE_THREADS-1:0] valid_r;
  logic   [   L1_MSHR_W-1:0] id_r              [LANE_THREADS];
  logic   [  WORD_SEL_W-1:0] word_r            [LANE_THREADS];
  logic   [LANE_THREADS-1:0] match;
  logic   [LANE_THREADS-1:0] pick;
  entry_t                    pick_entry;
  logic   [  WORD_SEL_W-1:0] pick_word;
  wake_t                     load_wake;
  logic                      load;
  logic                      wake_held_r;

  (* keep *)
  logic                      wake_err_r;

  // Select the first waiter of the MSHR being woken
  always_comb begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      match[e] = valid_r[e] && (id_r[e] == i_wake_id);
    end
    pick = match & ~(match - 1'b1);
    pick_entry = '0;
    pick_word = '0;
    for (int e = 0; e < LANE_THREADS; e++) begin
      if (pick[e]) begin
        pick_entry = entry_t'(e);
        pick_word  = word_r[e];
      end
    end
  end

  assign load = i_wake_active && (match != '0) && (!wake_held_r || i_wake_ready);
  assign load_wake = '{
      entry: pick_entry,
      word: i_wake_data[pick_word*WORD_W+:WORD_W],
      err: wake_err_r
  };
  assign o_load = load;
  assign o_load_entry = pick_entry;
  assign o_load_wake = load_wake;
  assign o_remaining = (match & ~(load ? pick : '0)) != '0;

  // Copy the fill's error flag
  // Each lane holds its own copy, so that the flag crosses the pipeline's
  // border to the write-back from a flop that drives this lane alone. The keep
  // stops synthesis from joining the equal copies.
  always_ff @(posedge i_clk) begin
    if (i_fill_go) begin
      wake_err_r <= i_fill_err;
    end
  end

  // Record and retire waiters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (load) begin
        valid_r[pick_entry] <= 1'b0;
      end
      if (i_park) begin
        valid_r[i_park_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_park) begin
      id_r[i_park_entry]   <= i_park_id;
      word_r[i_park_entry] <= i_park_word;
    end
  end

  // Track the write-back's wake register
  // The write-back holds the wake itself. This flag follows its valid, so that
  // the load decision takes only the ready across the pipeline's border.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_held_r <= 1'b0;
    end else if (load) begin
      wake_held_r <= 1'b1;
    end else if (i_wake_ready) begin
      wake_held_r <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  a_park_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park |-> !valid_r[i_park_entry])
  else $error("txd_mshr_lane: entry %0d parked twice", i_park_entry);

  a_park_not_woken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_park && load |-> i_park_entry != pick_entry)
  else $error("txd_mshr_lane: entry %0d parked and woken at once", i_park_entry);
`endif

endmodule
