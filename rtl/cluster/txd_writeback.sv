// Lane write-back of steps and wakes

module txd_writeback
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input logic                    i_issue_valid,
    input logic                    i_issue_last_byte,
    input logic                    i_issue_window_last,
    input logic [STATE_BITS_W-1:0] i_issue_state_bits,

    input  logic    i_result_valid,
    input  result_t i_result,
    input  logic    i_result_held,
    output logic    o_result_valid,
    output result_t o_result,
    input  svec_t   i_s5_svec,
    output logic    o_stay,
    input  logic    i_switch_out,
    output logic    o_s6_valid,
    output entry_t  o_s6_entry,
    output logic    o_s6_stay,

    input  logic                     i_wake_load,
    input  wake_t                    i_wake_load_wake,
    output logic                     o_wake_ready,
    output logic                     o_wake_valid,
    output wake_t                    o_wake,
    input  svec_t                    i_wake_svec,
    input  logic                     i_wake_last_byte,
    input  logic                     i_wake_window_last,
    input  logic  [STATE_BITS_W-1:0] i_wake_state_bits,

    input logic [LANE_THREADS-1:0] i_reserve_busy,
    input logic                    i_shared_ok,
    input logic [             2:0] i_queue_free,

    output logic    o_s5_valid,
    output logic    o_s5_we,
    output svec_t   o_s5_wsvec,
    output logic    o_s5_to_ready,
    output logic    o_s5_to_parked,
    output logic    o_s5_to_fetch,
    output logic    o_s5_to_ending,
    output logic    o_s5_to_held,
    output logic    o_s5_reserve_set,
    output logic    o_s5_marker,
    output logic    o_s5_push,
    output accept_t o_s5_rec,
    output logic    o_s5_shared_use,
    output logic    o_s5_credit_lost,

    output logic    o_wake_fire,
    output logic    o_wake_lost,
    output svec_t   o_wake_wsvec,
    output logic    o_wake_to_fetch,
    output logic    o_wake_to_ending,
    output logic    o_wake_reserve_set,
    output logic    o_wake_marker,
    output logic    o_wake_push,
    output accept_t o_wake_rec,
    output logic    o_wake_shared_use
);

  localparam int DELAY = XPIPE_LATENCY;

  // Flags of the issued step, delayed to write-back
  logic [DELAY-1:0] valid_d_r;
  logic [DELAY-1:0] last_byte_d_r;
  logic [DELAY-1:0] window_last_d_r;
  logic [STATE_BITS_W-1:0] state_bits_d_r[DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_d_r <= '0;
    end else begin
      valid_d_r <= {valid_d_r[DELAY-2:0], i_issue_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    last_byte_d_r <= {last_byte_d_r[DELAY-2:0], i_issue_last_byte};
    window_last_d_r <= {window_last_d_r[DELAY-2:0], i_issue_window_last};
    state_bits_d_r[0] <= i_issue_state_bits;
    for (int i = 1; i < DELAY; i++) begin
      state_bits_d_r[i] <= state_bits_d_r[i-1];
    end
  end

  // Return whether a next state has bits at or above the state width
  function automatic logic table_error(input state_t next_state,
                                       input logic [STATE_BITS_W-1:0] state_bits);
    state_t low_mask;
    low_mask = (state_bits >= STATE_BITS_W'(STATE_W)) ? '1 : ((state_t'(1) << state_bits) - 1'b1);
    return |(next_state & ~low_mask);
  endfunction

  // Register the step result
  // The transition pipeline sends it a cycle early, so this flop, and not the
  // pipeline's, drives the decode below.
  logic    result_valid_r;
  result_t result_r;
  logic    result_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= i_result_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    result_r      <= i_result;
    result_held_r <= i_result_held;
  end

  assign o_result_valid = result_valid_r;
  assign o_result = result_r;

  // Decode the step result
  /* verilator lint_off UNUSEDSIGNAL */
  trans_t s5_trans;
  trans_t wake_trans;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   s5_hit;
  logic   s5_terr;
  logic   s5_done;
  logic   s5_need_rec;
  logic   s5_use_reserve;
  logic   s5_use_shared;
  logic   s5_credit_ok;
  logic   s5_taken;
  logic   s5_lost;
  logic   s5_last_window;
  entry_t s5_entry;

  assign s5_entry = result_r.entry;
  assign s5_trans = trans_t'(result_r.word);
  assign s5_hit = result_valid_r && (result_r.outcome == STEP_HIT);
  assign s5_terr = result_r.class_err || table_error(s5_trans.next_state, state_bits_d_r[DELAY-1]);
  assign s5_done = last_byte_d_r[DELAY-1] || s5_terr;
  assign s5_last_window = window_last_d_r[DELAY-1];
  assign s5_need_rec = (s5_trans.accept && !s5_terr) || s5_done;
  assign s5_use_reserve = s5_need_rec && !i_reserve_busy[s5_entry];
  assign s5_use_shared = s5_need_rec && i_reserve_busy[s5_entry] && i_shared_ok;

  // Keep one queue place free for a wake in the same cycle
  assign s5_credit_ok   = !s5_need_rec
      || ((s5_use_reserve || s5_use_shared) && (i_queue_free >= 3'd2));
  assign s5_taken = s5_hit && s5_credit_ok;
  assign s5_lost = result_valid_r && ((result_r.outcome == STEP_LOST) || (s5_hit && !s5_credit_ok));

  assign o_stay = s5_taken && !s5_done && !s5_last_window;
  assign o_s5_valid = result_valid_r;
  assign o_s5_we = s5_taken;
  // A miss that found every MSHR busy waits outside the ready FIFO
  assign o_s5_to_ready = s5_lost && !result_held_r;
  assign o_s5_to_held = s5_lost && result_held_r;
  assign o_s5_to_parked = result_valid_r && (result_r.outcome == STEP_PARKED);
  assign o_s5_to_fetch = s5_taken && !s5_done && s5_last_window;
  assign o_s5_to_ending = s5_taken && s5_done;
  assign o_s5_push = s5_taken && s5_need_rec;
  assign o_s5_reserve_set = o_s5_push && s5_use_reserve;
  assign o_s5_shared_use = o_s5_push && !s5_use_reserve;
  assign o_s5_marker = o_s5_push && s5_done;
  assign o_s5_credit_lost = s5_hit && !s5_credit_ok;

  // Hold the threads that stayed until the switch decision is known
  logic   stay_r;
  entry_t stay_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stay_r <= 1'b0;
    end else begin
      stay_r <= o_stay;
    end
  end

  always_ff @(posedge i_clk) begin
    stay_entry_r <= s5_entry;
  end

  assign o_s6_valid = stay_r && i_switch_out;
  assign o_s6_entry = stay_entry_r;
  assign o_s6_stay  = stay_r && !i_switch_out;

  // Build the next state vector and the record
  always_comb begin
    o_s5_wsvec          = i_s5_svec;
    o_s5_wsvec.state    = s5_trans.next_state;
    o_s5_wsvec.offset   = i_s5_svec.offset + 1'b1;
    o_s5_wsvec.err      = s5_terr;

    o_s5_rec            = '0;
    o_s5_rec.accept     = s5_trans.accept && !s5_terr;
    o_s5_rec.last       = s5_done;
    o_s5_rec.reserve    = s5_use_reserve;
    o_s5_rec.tid.entry  = s5_entry;
    o_s5_rec.seg_offset = o_s5_wsvec.offset;
    o_s5_rec.group      = i_s5_svec.group;
    o_s5_rec.gidx       = i_s5_svec.gidx;
    o_s5_rec.slot       = i_s5_svec.slot;
    o_s5_rec.rescan     = i_s5_svec.rescan;
    o_s5_rec.err        = s5_terr;
    o_s5_rec.state      = s5_trans.next_state;
    o_s5_rec.list       = s5_trans.list;
  end

  // Hold the lane's wake
  // The MSHR lane sends its waiter unregistered as the waiter leaves its list,
  // and this register is the lane's wake register. The wake decode below then
  // starts from a flop on this side of the pipeline's border.
  logic  wake_valid_r;
  wake_t wake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_valid_r <= 1'b0;
    end else if (i_wake_load) begin
      wake_valid_r <= 1'b1;
    end else if (o_wake_ready) begin
      wake_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wake_load) begin
      wake_r <= i_wake_load_wake;
    end
  end

  assign o_wake_valid = wake_valid_r;
  assign o_wake = wake_r;

  // Decode the wake
  logic wake_terr;
  logic wake_done;
  logic wake_need_rec;
  logic wake_use_reserve;
  logic wake_use_shared;
  logic wake_ok;

  assign wake_trans = trans_t'(wake_r.word);
  assign wake_terr = wake_r.err || table_error(wake_trans.next_state, i_wake_state_bits);
  assign wake_done = i_wake_last_byte || wake_terr;
  assign wake_need_rec = (wake_trans.accept && !wake_terr) || wake_done;
  assign wake_use_reserve = wake_need_rec && !i_reserve_busy[wake_r.entry];
  assign wake_use_shared = wake_need_rec && i_reserve_busy[wake_r.entry] && i_shared_ok;
  assign wake_ok = !wake_need_rec
      || ((wake_use_reserve || wake_use_shared) && (i_queue_free >= 3'd1));

  // Take every wake, and send one that finds no room for its record back to
  // the ready FIFO with its step not taken
  // A waiter that held its wake register for a credit would stop the MSHR's
  // wake engine and every fill after it, and with them the slowest groups
  // whose records would return the credits.
  assign o_wake_ready = i_enable;
  assign o_wake_fire = wake_valid_r && o_wake_ready && wake_ok;
  assign o_wake_lost = wake_valid_r && o_wake_ready && !wake_ok;
  assign o_wake_to_fetch = !wake_done && i_wake_window_last;
  assign o_wake_to_ending = wake_done;
  assign o_wake_push = o_wake_fire && wake_need_rec;
  assign o_wake_reserve_set = o_wake_push && wake_use_reserve;
  assign o_wake_shared_use = o_wake_push && !wake_use_reserve;
  assign o_wake_marker = o_wake_push && wake_done;

  always_comb begin
    o_wake_wsvec          = i_wake_svec;
    o_wake_wsvec.state    = wake_trans.next_state;
    o_wake_wsvec.offset   = i_wake_svec.offset + 1'b1;
    o_wake_wsvec.err      = wake_terr;

    o_wake_rec            = '0;
    o_wake_rec.accept     = wake_trans.accept && !wake_terr;
    o_wake_rec.last       = wake_done;
    o_wake_rec.reserve    = wake_use_reserve;
    o_wake_rec.tid.entry  = wake_r.entry;
    o_wake_rec.seg_offset = o_wake_wsvec.offset;
    o_wake_rec.group      = i_wake_svec.group;
    o_wake_rec.gidx       = i_wake_svec.gidx;
    o_wake_rec.slot       = i_wake_svec.slot;
    o_wake_rec.rescan     = i_wake_svec.rescan;
    o_wake_rec.err        = wake_terr;
    o_wake_rec.state      = wake_trans.next_state;
    o_wake_rec.list       = wake_trans.list;
  end

`ifndef SYNTHESIS
  a_early_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result_valid == valid_d_r[DELAY-2])
  else $error("txd_writeback: early result count differs from issue count");
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid_r == valid_d_r[DELAY-1])
  else $error("txd_writeback: result count differs from issue count");
  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid_r |-> result_r === $past(
      i_result
  ))
  else $error("txd_writeback: registered result differs from the one sent");
  a_wake_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake_load |-> !wake_valid_r || o_wake_ready)
  else $error("txd_writeback: wake loaded over one not taken");
  a_wake_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_wake_fire && o_wake_lost) && ((o_wake_fire || o_wake_lost) == (wake_valid_r && i_enable)))
  else $error("txd_writeback: wake neither taken nor sent back");
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (3'(o_s5_push) + 3'(o_wake_push)) <= i_queue_free)
  else $error("txd_writeback: record pushed into a full queue");
  a_stay_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !result_valid_r |-> !o_stay)
  else $error("txd_writeback: lane stays without a result");
`endif

endmodule
