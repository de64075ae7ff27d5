// Cover points of a cluster

module txd_cover_cluster
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_LANES-1:0] i_create_fire,
    input entry_t i_free_entry[NUM_LANES],
    input thread_create_t i_create,
    input group_desc_t i_group_desc[NUM_VSLOTS][NUM_GROUPS],
    input logic [LANE_THREADS-1:0] i_parked[NUM_LANES],

    input logic [NUM_LANES-1:0] i_s5_we,
    input result_t i_result[NUM_LANES],
    input svec_t i_s5_wsvec[NUM_LANES],
    input logic [NUM_LANES-1:0] i_s5_push,
    input accept_t i_s5_rec[NUM_LANES],

    input logic [NUM_LANES-1:0] i_wake_fire,
    input wake_t i_wake[NUM_LANES],
    input svec_t i_wake_wsvec[NUM_LANES],
    input logic [NUM_LANES-1:0] i_wake_push,
    input accept_t i_wake_rec[NUM_LANES]
);

  // Thread bookkeeping, by lane and entry
  flow_id_t entry_flow[NUM_LANES][LANE_THREADS];
  logic entry_slot[NUM_LANES][LANE_THREADS];
  group_t entry_group[NUM_LANES][LANE_THREADS];
  bit carried[NUM_LANES][LANE_THREADS];
  logic [LANE_THREADS-1:0] parked_r[NUM_LANES];
  bit straddle_step;

  function automatic bit at_start(int lane, int entry, state_t state);
    return state == i_group_desc[entry_slot[lane][entry]][entry_group[lane][entry]].start_state;
  endfunction

  // Follow each thread from its creation, and flag a step that accepts before the
  // walk has come back to the start state of a thread that resumed mid-match
  always @(posedge i_clk) begin
    straddle_step <= 1'b0;
    if (!i_rst_n) begin
      foreach (parked_r[l]) parked_r[l] <= '0;
      foreach (carried[l, e]) carried[l][e] = 1'b0;
      txd_cover_pkg::clear_parked();
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (i_s5_push[l] && i_s5_rec[l].accept && carried[l][i_result[l].entry]) straddle_step <= 1'b1;
        if (i_wake_push[l] && i_wake_rec[l].accept && carried[l][i_wake[l].entry]) straddle_step <= 1'b1;
        if (i_s5_we[l] && at_start(l, i_result[l].entry, i_s5_wsvec[l].state)) begin
          carried[l][i_result[l].entry] = 1'b0;
        end
        if (i_wake_fire[l] && at_start(l, i_wake[l].entry, i_wake_wsvec[l].state)) begin
          carried[l][i_wake[l].entry] = 1'b0;
        end
        if (i_create_fire[l]) begin
          entry_flow[l][i_free_entry[l]] = i_create.flow_id;
          entry_slot[l][i_free_entry[l]] = i_create.svec.slot;
          entry_group[l][i_free_entry[l]] = i_create.svec.group;
          carried[l][i_free_entry[l]] = !at_start(l, i_free_entry[l], i_create.svec.state);
        end

        // Count the threads of each flow that park and wake
        if (i_parked[l] != parked_r[l]) begin
          for (int e = 0; e < LANE_THREADS; e++) begin
            if (i_parked[l][e] && !parked_r[l][e]) txd_cover_pkg::park(entry_flow[l][e]);
            if (!i_parked[l][e] && parked_r[l][e]) txd_cover_pkg::unpark(entry_flow[l][e]);
          end
        end
        parked_r[l] <= i_parked[l];
      end
    end
  end

  cp_match_straddles_segments :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) straddle_step);

endmodule
