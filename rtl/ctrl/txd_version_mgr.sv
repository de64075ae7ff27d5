// Version slot manager

module txd_version_mgr
  import txd_pkg::*;
  import txd_regs_pkg::*;
  import txd_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Commit steps
    input logic i_commit_start,
    input logic i_commit_slot,
    input logic i_commit_done,
    input logic i_commit_fail,

    // Count updates
    input vcount_t i_vcount,
    input logic    i_seg_released,
    input logic    i_seg_released_slot,
    input logic    i_flow_adj,
    input logic    i_flow_adj_slot,

    // Retirement
    output logic o_l1_clear,
    output logic o_l1_clear_slot,
    output logic o_l2_sweep,
    output logic o_l2_sweep_slot,
    input  logic i_l2_sweep_done,
    output logic o_retire,

    // Parity reloads hold a slot's retirement
    input  logic [NUM_VSLOTS-1:0] i_reload_pending,
    output logic                  o_sweeping,
    output logic                  o_sweep_slot,

    // State
    output slot_state_e o_slot_state  [NUM_VSLOTS],
    output logic        o_active_valid,
    output logic        o_active_slot,
    output epoch_t      o_epoch,
    output epoch_t      o_slot_epoch  [NUM_VSLOTS],
    output flow_cnt_t   o_slot_flows  [NUM_VSLOTS],
    output seg_cnt_t    o_slot_segs   [NUM_VSLOTS]
);

  slot_state_e                  state_r        [NUM_VSLOTS];
  logic                         loading_slot_r;
  logic                         active_valid_r;
  logic                         active_slot_r;
  epoch_t                       epoch_r;
  epoch_t                       slot_epoch_r   [NUM_VSLOTS];
  flow_cnt_t                    flows_r        [NUM_VSLOTS];
  seg_cnt_t                     segs_r         [NUM_VSLOTS];

  logic        [NUM_VSLOTS-1:0] flow_inc;
  logic        [NUM_VSLOTS-1:0] flow_dec;
  logic        [NUM_VSLOTS-1:0] flow_adj;
  logic        [NUM_VSLOTS-1:0] seg_inc;
  logic        [NUM_VSLOTS-1:0] seg_dec;
  flow_cnt_t                    flows_nxt      [NUM_VSLOTS];
  seg_cnt_t                     segs_nxt       [NUM_VSLOTS];

  logic                         sweeping_r;
  logic                         swept_r;
  logic                         retire_end;
  logic                         sweep_slot_r;
  logic                         l1_clear_r;
  logic                         l2_sweep_r;
  logic                         retire_r;
  logic                         retire_slot;
  logic                         retire_start;

  // Decode count pulses per slot
  always_comb begin
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      flow_inc[s] = i_vcount.bind_valid && (i_vcount.bind_slot == 1'(s));
      flow_dec[s] = i_vcount.unbind_valid && (i_vcount.unbind_slot == 1'(s));
      flow_adj[s] = i_flow_adj && (i_flow_adj_slot == 1'(s));
      seg_inc[s]  = i_vcount.seg_start_valid && (i_vcount.seg_start_slot == 1'(s));
      seg_dec[s]  = i_seg_released && (i_seg_released_slot == 1'(s));
    end
  end

  // Count flows and segments; a correction never takes a count below zero
  always_comb begin
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      flows_nxt[s] = flows_r[s] + flow_cnt_t'(flow_inc[s]) - flow_cnt_t'(flow_dec[s]);
      if (flow_adj[s] && flows_nxt[s] != '0) begin
        flows_nxt[s] = flows_nxt[s] - 1'b1;
      end
      segs_nxt[s] = segs_r[s] + seg_cnt_t'(seg_inc[s]) - seg_cnt_t'(seg_dec[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        flows_r[s] <= '0;
        segs_r[s]  <= '0;
      end
    end else begin
      flows_r <= flows_nxt;
      segs_r  <= segs_nxt;
    end
  end

  // Retire the slot that is not active once it is idle
  // A parity reload of the slot must not fetch into the L2 behind the sweep,
  // so the sweep waits for the slot's reloads, and the slot turns FREE only
  // once the requests that arrived meanwhile have been dropped.
  assign retire_slot = !active_slot_r;
  assign retire_start = active_valid_r && !sweeping_r &&
      state_r[retire_slot] == SLOT_RETIRING &&
      flows_r[retire_slot] == '0 && segs_r[retire_slot] == '0 &&
      !flow_inc[retire_slot] && !seg_inc[retire_slot] && !i_reload_pending[retire_slot];
  assign retire_end = sweeping_r && (swept_r || i_l2_sweep_done) && !i_reload_pending[sweep_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweeping_r   <= 1'b0;
      swept_r      <= 1'b0;
      sweep_slot_r <= 1'b0;
      l1_clear_r   <= 1'b0;
      l2_sweep_r   <= 1'b0;
      retire_r     <= 1'b0;
    end else begin
      l1_clear_r <= retire_start;
      l2_sweep_r <= retire_start;
      retire_r   <= retire_end;
      if (retire_start) begin
        sweeping_r   <= 1'b1;
        sweep_slot_r <= retire_slot;
      end else if (retire_end) begin
        sweeping_r <= 1'b0;
      end
      if (sweeping_r && i_l2_sweep_done) begin
        swept_r <= 1'b1;
      end
      if (retire_end) begin
        swept_r <= 1'b0;
      end
    end
  end

  // Slot states, active slot and epochs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        state_r[s]      <= SLOT_FREE;
        slot_epoch_r[s] <= '0;
      end
      loading_slot_r <= 1'b0;
      active_valid_r <= 1'b0;
      active_slot_r  <= 1'b0;
      epoch_r        <= '0;
    end else begin
      if (i_commit_start) begin
        state_r[i_commit_slot] <= SLOT_LOADING;
        loading_slot_r         <= i_commit_slot;
      end
      if (i_commit_done) begin
        state_r[loading_slot_r]      <= SLOT_ACTIVE;
        slot_epoch_r[loading_slot_r] <= epoch_r + 1'b1;
        epoch_r                      <= epoch_r + 1'b1;
        active_valid_r               <= 1'b1;
        active_slot_r                <= loading_slot_r;
        if (active_valid_r) begin
          state_r[active_slot_r] <= SLOT_RETIRING;
        end
      end
      if (i_commit_fail) begin
        state_r[loading_slot_r] <= SLOT_FREE;
      end
      if (retire_end) begin
        state_r[sweep_slot_r] <= SLOT_FREE;
      end
    end
  end

  assign o_l1_clear = l1_clear_r;
  assign o_l1_clear_slot = sweep_slot_r;
  assign o_l2_sweep = l2_sweep_r;
  assign o_l2_sweep_slot = sweep_slot_r;
  assign o_retire = retire_r;
  assign o_sweeping = sweeping_r;
  assign o_sweep_slot = sweep_slot_r;
  assign o_slot_state = state_r;
  assign o_active_valid = active_valid_r;
  assign o_active_slot = active_slot_r;
  assign o_epoch = epoch_r;
  assign o_slot_epoch = slot_epoch_r;
  assign o_slot_flows = flows_r;
  assign o_slot_segs = segs_r;

`ifndef SYNTHESIS
  slot_state_e state0;
  slot_state_e state1;
  flow_cnt_t flows0;
  flow_cnt_t flows1;
  seg_cnt_t segs0;
  seg_cnt_t segs1;
  assign state0 = state_r[0];
  assign state1 = state_r[1];
  assign flows0 = flows_r[0];
  assign flows1 = flows_r[1];
  assign segs0  = segs_r[0];
  assign segs1  = segs_r[1];

  // Slot state legality
  a_one_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state0 == SLOT_ACTIVE && state1 == SLOT_ACTIVE))
  else $error("txd_version_mgr: both slots active");
  a_one_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state0 == SLOT_LOADING && state1 == SLOT_LOADING))
  else $error("txd_version_mgr: both slots loading");
  a_active_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_valid_r |-> (active_slot_r ? state1 : state0) == SLOT_ACTIVE)
  else $error("txd_version_mgr: active slot not in the active state");
  a_retiring_not_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state0 == SLOT_RETIRING || state1 == SLOT_RETIRING) |-> active_valid_r)
  else $error("txd_version_mgr: retiring slot with no active slot");
  a_commit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_start |-> (i_commit_slot ? state1 : state0) == SLOT_FREE)
  else $error("txd_version_mgr: commit of a slot that is not free");
  a_commit_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit_done || i_commit_fail) |->
      (loading_slot_r ? state1 : state0) == SLOT_LOADING && !(i_commit_done && i_commit_fail))
  else $error("txd_version_mgr: commit ended with no slot loading");

  // Counts stay consistent
  a_no_bind_retiring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vcount.bind_valid |-> (i_vcount.bind_slot ? state1 : state0) == SLOT_ACTIVE)
  else $error("txd_version_mgr: flow bound to a slot that is not active");
  a_flow_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(flows0 == '0 && flow_dec[0] && !flow_inc[0]) &&
      !(flows1 == '0 && flow_dec[1] && !flow_inc[1]))
  else $error("txd_version_mgr: flow count below zero");
  a_seg_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(segs0 == '0 && seg_dec[0] && !seg_inc[0]) && !(segs1 == '0 && seg_dec[1] && !seg_inc[1]))
  else $error("txd_version_mgr: segment count below zero");
  a_free_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state0 == SLOT_FREE || state0 == SLOT_LOADING) |-> flows0 == '0 && segs0 == '0)
  else $error("txd_version_mgr: slot 0 holds flows while free");
  a_free_idle1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state1 == SLOT_FREE || state1 == SLOT_LOADING) |-> flows1 == '0 && segs1 == '0)
  else $error("txd_version_mgr: slot 1 holds flows while free");
  a_sweep_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_l2_sweep_done |-> sweeping_r && !swept_r)
  else $error("txd_version_mgr: sweep done with no sweep running");
`endif

endmodule
