// MSHR merging and wake-up properties

module txd_mshr_props
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic       [ NUM_LANES-1:0] i_issue_valid,
    input issue_t                      i_issue          [NUM_LANES],
    input logic       [ NUM_LANES-1:0] o_result_valid,
    input result_t                     o_result         [NUM_LANES],
    input logic       [ NUM_LANES-1:0] i_wake_ready,
    input logic       [ NUM_LANES-1:0] o_wake_load,
    input wake_t                       o_wake_load_wake [NUM_LANES],
    input logic                        o_l2_req_valid,
    input logic                        i_l2_req_open,
    input logic       [  L2_BANKS-1:0] i_l2_req_credit,
    input l2_req_t                     o_l2_req,
    input logic                        i_l2_resp_valid,
    input logic                        o_l2_resp_ready,
    input l2_resp_t                    i_l2_resp,
    input logic                        i_l1_clear,
    input logic                        i_l1_clear_slot,
    input logic       [ NUM_LANES-1:0] s2_valid,
    input entry_t                      s2_entry         [NUM_LANES],
    input line_addr_t                  s2_line          [NUM_LANES],
    input logic       [WORD_SEL_W-1:0] s2_word          [NUM_LANES],
    input logic                        s2_slot          [NUM_LANES],
    input bank_hash_t                  s2_bank          [NUM_LANES],
    input logic       [ NUM_LANES-1:0] s2_class_err,
    input logic       [ NUM_LANES-1:0] s3_valid,
    input entry_t                      s3_entry         [NUM_LANES],
    input logic       [ NUM_LANES-1:0] s4_valid,
    input logic       [ NUM_LANES-1:0] s4_park,
    input entry_t                      s4_entry         [NUM_LANES],
    input logic       [ L1_MSHR_W-1:0] s4_park_id       [NUM_LANES],
    input logic       [WORD_SEL_W-1:0] s4_park_word     [NUM_LANES],
    input logic       [ NUM_LANES-1:0] s4_conv
);

  localparam int SET_W = $clog2(L1_SETS);
  localparam int TAG_W = LINE_ADDR_W - L1_BANK_W;
  localparam logic [1:0] MSHR_PENDING = 2'd1;
  localparam logic [1:0] MSHR_WAKING = 2'd2;
  localparam logic [1:0] WAY_INVALID = 2'd0;
  localparam logic [1:0] WAY_PENDING = 2'd1;

  // Internal views of the MSHRs
  logic       [          1:0] mshr_state   [L1_MSHRS];
  line_addr_t                 mshr_line    [L1_MSHRS];
  logic                       mshr_slot    [L1_MSHRS];
  bank_hash_t                 mshr_bank    [L1_MSHRS];
  logic                       mshr_way     [L1_MSHRS];
  logic       [ L1_MSHRS-1:0] req_pending;
  logic                       req_valid;
  l2_req_t                    req;
  logic                       fill_valid;
  logic       [L1_MSHR_W-1:0] fill_id;
  logic                       fill_go;
  logic                       fill_err;
  line_t                      fill_data;
  bank_hash_t                 fill_bank;
  logic       [    SET_W-1:0] fill_set;
  logic                       fill_way;
  logic                       cap_valid;
  logic       [L1_MSHR_W-1:0] cap_id;
  l2_resp_t                   cap;
  logic       [          1:0] fill_q_valid;
  logic       [L1_MSHR_W-1:0] fill_q_id    [       2];
  logic                       fill_q_err   [       2];
  bank_hash_t                 fill_q_bank  [       2];
  logic       [    SET_W-1:0] fill_q_set   [       2];
  logic                       fill_q_way   [       2];
  line_t                      fill_q_data  [       2];
  logic                       fill_wr;
  logic                       fill_rd;
  logic                       resp_ready;
  logic                       wake_active;
  logic       [L1_MSHR_W-1:0] wake_id;
  logic       [NUM_LANES-1:0] wake_err;
  line_t                      wake_data;

  always_comb begin
    for (int m = 0; m < L1_MSHRS; m++) begin
      mshr_state[m] = u_mshr.state_r[m];
      mshr_line[m]  = u_mshr.line_r[m];
      mshr_slot[m]  = u_mshr.slot_r[m];
      mshr_bank[m]  = u_mshr.bank_r[m];
      mshr_way[m]   = u_mshr.way_r[m];
    end
    req_pending = u_mshr.req_pending_r;
    req_valid   = u_mshr.req_valid_r;
    req         = u_mshr.req_r;
    fill_valid  = u_mshr.fill_valid;
    fill_id     = u_mshr.fill.id;
    fill_go     = u_mshr.fill_go;
    fill_err    = u_mshr.fill.err;
    fill_data   = u_mshr.fill_data;
    fill_bank   = u_mshr.fill.bank;
    fill_set    = u_mshr.fill.set;
    fill_way    = u_mshr.fill.way;
    cap_valid   = u_mshr.cap_valid_r;
    cap_id      = u_mshr.cap_id;
    cap         = u_mshr.cap_r;
    fill_wr     = u_mshr.fill_wr_r;
    fill_rd     = u_mshr.fill_rd_r;
    resp_ready  = u_mshr.resp_ready_r;
    for (int k = 0; k < 2; k++) begin
      fill_q_valid[k] = u_mshr.fill_q_valid_r[k];
      fill_q_id[k]    = u_mshr.fill_q_r[k].id;
      fill_q_err[k]   = u_mshr.fill_q_r[k].err;
      fill_q_bank[k]  = u_mshr.fill_q_r[k].bank;
      fill_q_set[k]   = u_mshr.fill_q_r[k].set;
      fill_q_way[k]   = u_mshr.fill_q_r[k].way;
      fill_q_data[k]  = u_mshr.fill_q_data_r[k];
    end
    wake_active = u_mshr.wake_active_r;
    wake_id     = u_mshr.wake_id_r;
    wake_data   = u_mshr.wake_data_r;
  end

  // Internal views of the waiter lists
  logic  [LANE_THREADS-1:0] lane_valid      [NUM_LANES];
  logic  [   L1_MSHR_W-1:0] lane_id         [NUM_LANES] [LANE_THREADS];
  logic  [  WORD_SEL_W-1:0] lane_word       [NUM_LANES] [LANE_THREADS];
  logic  [   NUM_LANES-1:0] lane_held;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_view
    always_comb begin
      lane_valid[l] = u_mshr.g_lane[l].u_lane.valid_r;
      for (int e = 0; e < LANE_THREADS; e++) begin
        lane_id[l][e]   = u_mshr.g_lane[l].u_lane.id_r[e];
        lane_word[l][e] = u_mshr.g_lane[l].u_lane.word_r[e];
      end
      lane_held[l] = u_mshr.g_lane[l].u_lane.wake_held_r;
      wake_err[l]  = u_mshr.g_lane[l].u_lane.wake_err_r;
    end
  end

  // Hold each lane's wake as its write-back does
  logic  [NUM_LANES-1:0] lane_wake_valid;
  wake_t [NUM_LANES-1:0] lane_wake;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_wake_valid <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (o_wake_load[l]) begin
          lane_wake_valid[l] <= 1'b1;
        end else if (i_wake_ready[l]) begin
          lane_wake_valid[l] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (o_wake_load[l]) lane_wake[l] <= o_wake_load_wake[l];
    end
  end

  // Internal views of the L1 ways
  logic [          1:0] way_state[L1_BANKS][L1_SETS][L1_WAYS];
  logic                 way_slot [L1_BANKS][L1_SETS][L1_WAYS];
  logic [    TAG_W-1:0] way_tag  [L1_BANKS][L1_SETS][L1_WAYS];
  logic [L1_MSHR_W-1:0] way_mshr [L1_BANKS][L1_SETS][L1_WAYS];

  for (genvar b = 0; b < L1_BANKS; b++) begin : g_bank_view
    always_comb begin
      for (int s = 0; s < L1_SETS; s++) begin
        for (int w = 0; w < L1_WAYS; w++) begin
          way_state[b][s][w] = u_l1.g_bank[b].u_bank.state_r[s][w];
          way_slot[b][s][w]  = u_l1.g_bank[b].u_bank.tag_r[s][w].slot;
          way_tag[b][s][w]   = u_l1.g_bank[b].u_bank.tag_r[s][w].tag;
          way_mshr[b][s][w]  = u_l1.g_bank[b].u_bank.tag_r[s][w].mshr_id;
        end
      end
    end
  end

  // Transfers
  logic                 req_take;
  logic [L1_MSHR_W-1:0] req_id;
  logic                 resp_take;
  logic [L1_MSHR_W-1:0] resp_id;
  logic [NUM_LANES-1:0] wake_take;

  assign req_take  = o_l2_req_valid;
  assign req_id    = L1_MSHR_W'(o_l2_req.tag);
  assign resp_take = i_l2_resp_valid && o_l2_resp_ready;
  assign resp_id   = L1_MSHR_W'(i_l2_resp.tag);
  assign wake_take = lane_wake_valid & i_wake_ready;

  // Register the results as each lane's write-back does
  logic    [NUM_LANES-1:0] result_valid_r;
  result_t                 result_r       [NUM_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= '0;
    end else begin
      result_valid_r <= o_result_valid;
    end
    result_r <= o_result;
  end

  // Track the front: entries in flight or parked
  logic [LANE_THREADS-1:0] busy_r  [NUM_LANES];
  logic [LANE_THREADS-1:0] slot_r  [NUM_LANES];
  logic [LANE_THREADS-1:0] waiter_r[NUM_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        busy_r[l]   <= '0;
        waiter_r[l] <= '0;
      end
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (result_valid_r[l] && result_r[l].outcome != STEP_PARKED) begin
          busy_r[l][result_r[l].entry] <= 1'b0;
        end
        if (wake_take[l]) begin
          busy_r[l][lane_wake[l].entry]   <= 1'b0;
          waiter_r[l][lane_wake[l].entry] <= 1'b0;
        end
        if (s4_park[l]) begin
          waiter_r[l][s4_entry[l]] <= 1'b1;
        end
        if (i_issue_valid[l]) begin
          busy_r[l][i_issue[l].entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_issue_valid[l]) begin
        slot_r[l][i_issue[l].entry] <= i_issue[l].svec.slot;
      end
    end
  end

  // Track the L2: requests out and their lines
  logic       [L1_MSHRS-1:0] out_r;
  line_addr_t                out_line_r[L1_MSHRS];
  logic                      out_slot_r[L1_MSHRS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else begin
      if (resp_take) begin
        out_r[resp_id] <= 1'b0;
      end
      if (req_take) begin
        out_r[req_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      out_line_r[req_id] <= o_l2_req.line;
      out_slot_r[req_id] <= o_l2_req.slot;
    end
  end

  // Check the environment
  // The address stage guarantees the bank hash of its line, given tables aligned to
  // their size, and the formal script may cut that stage free. A step whose class is
  // beyond its row reads no bank, so its line is not checked.
  logic [NUM_LANES-1:0] env_issue_ok;
  logic [NUM_LANES-1:0] env_line_ok;
  logic                 env_resp_ok;
  logic                 env_clear_ok;
  logic                 env_credit_ok;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      env_issue_ok[l] = !i_issue_valid[l] || !busy_r[l][i_issue[l].entry];
      env_line_ok[l] = !s2_valid[l] || s2_class_err[l] ||
          (s2_bank[l] == line_hash(s2_line[l]) && s2_slot[l] == slot_r[l][s2_entry[l]]);
    end
    env_resp_ok   = !i_l2_resp_valid || ((int'(i_l2_resp.tag) < L1_MSHRS) && out_r[resp_id]);
    // A bank returns only credits that were spent
    env_credit_ok = 1'b1;
    for (int b = 0; b < L2_BANKS; b++) begin
      if (i_l2_req_credit[b] && int'(u_mshr.u_credits.count_r[b])
          + int'(u_mshr.u_credits.credit_r[b]) >= L2_IN_DEPTH) begin
        env_credit_ok = 1'b0;
      end
    end
    env_clear_ok = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int e = 0; e < LANE_THREADS; e++) begin
        if (i_l1_clear && busy_r[l][e] && slot_r[l][e] == i_l1_clear_slot) env_clear_ok = 1'b0;
      end
    end
  end

  // No two pending MSHRs for one line and slot
  logic unique_ok;

  always_comb begin
    unique_ok = 1'b1;
    for (int i = 0; i < L1_MSHRS; i++) begin
      for (int j = i + 1; j < L1_MSHRS; j++) begin
        if (mshr_state[i] == MSHR_PENDING && mshr_state[j] == MSHR_PENDING
            && mshr_line[i] == mshr_line[j] && mshr_slot[i] == mshr_slot[j]) begin
          unique_ok = 1'b0;
        end
      end
    end
  end

  // Every recorded waiter sits in exactly one place, and its MSHR is not free
  logic [LANE_THREADS-1:0] waiter_place_ok  [NUM_LANES];
  logic [LANE_THREADS-1:0] waiter_mshr_ok   [NUM_LANES];
  logic [   NUM_LANES-1:0] wake_recorded_ok;
  logic                    place_ok;
  logic                    held_ok;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int e = 0; e < LANE_THREADS; e++) begin
        logic in_wake;
        in_wake = lane_wake_valid[l] && lane_wake[l].entry == ENTRY_W'(e);
        waiter_place_ok[l][e] = waiter_r[l][e] ? (lane_valid[l][e] != in_wake && busy_r[l][e])
                                               : (!lane_valid[l][e] && !in_wake);
        waiter_mshr_ok[l][e] = !lane_valid[l][e]
            || (mshr_state[lane_id[l][e]] == MSHR_PENDING)
            || (mshr_state[lane_id[l][e]] == MSHR_WAKING);
      end
      wake_recorded_ok[l] = !wake_take[l] || waiter_r[l][lane_wake[l].entry];
    end
    place_ok = 1'b1;
    held_ok  = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      place_ok &= &waiter_place_ok[l];
      held_ok &= &waiter_mshr_ok[l];
    end
  end

  // Steps in flight belong to busy entries, once each
  logic [NUM_LANES-1:0] flight_ok;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic   [3:0] stage_valid;
      entry_t       stage_entry [4];
      stage_valid = {result_valid_r[l], s4_valid[l], s3_valid[l], s2_valid[l]};
      stage_entry[0] = s2_entry[l];
      stage_entry[1] = s3_entry[l];
      stage_entry[2] = s4_entry[l];
      stage_entry[3] = result_r[l].entry;
      flight_ok[l] = 1'b1;
      for (int k = 0; k < 4; k++) begin
        if (stage_valid[k]) begin
          if (!busy_r[l][stage_entry[k]]) flight_ok[l] = 1'b0;
          if (k < 3 && waiter_r[l][stage_entry[k]]) flight_ok[l] = 1'b0;
          if (k == 3 && waiter_r[l][stage_entry[k]] != (result_r[l].outcome == STEP_PARKED)) begin
            flight_ok[l] = 1'b0;
          end
          for (int j = k + 1; j < 4; j++) begin
            if (stage_valid[j] && stage_entry[j] == stage_entry[k]) flight_ok[l] = 1'b0;
          end
        end
      end
    end
  end

  // Invariants that tie the MSHRs to the L1 ways and the line request path
  logic [L1_MSHRS-1:0] mshr_way_ok;
  logic [L1_MSHRS-1:0] mshr_path_ok;
  logic                way_ok;
  logic                fill_ok;
  logic                req_ok;

  always_comb begin
    for (int m = 0; m < L1_MSHRS; m++) begin
      logic [SET_W-1:0] set;
      int paths;
      set = mshr_line[m][SET_W-1:0];
      mshr_way_ok[m] = (mshr_state[m] != MSHR_PENDING) ||
          (mshr_bank[m] == line_hash(mshr_line[m]) && way_state[mshr_bank[m]][set][mshr_way[m]] ==
           WAY_PENDING && way_tag[mshr_bank[m]][set][mshr_way[m]] ==
           mshr_line[m][LINE_ADDR_W-1:L1_BANK_W] && way_slot[mshr_bank[m]][set][mshr_way[m]] ==
           mshr_slot[m] && way_mshr[mshr_bank[m]][set][mshr_way[m]] == L1_MSHR_W'(m));
      paths = int'(req_pending[m]) + int'(req_valid && req.tag == req_tag_t'(m))
            + int'(out_r[m]) + int'(cap_valid && cap_id == L1_MSHR_W'(m))
            + int'(fill_q_valid[0] && fill_q_id[0] == L1_MSHR_W'(m))
            + int'(fill_q_valid[1] && fill_q_id[1] == L1_MSHR_W'(m));
      mshr_path_ok[m] = (mshr_state[m] == MSHR_PENDING) ? (paths == 1) : (paths == 0);
      if (mshr_state[m] == MSHR_WAKING && !(wake_active && wake_id == L1_MSHR_W'(m))) begin
        mshr_path_ok[m] = 1'b0;
      end
      if (mshr_state[m] > MSHR_WAKING) mshr_path_ok[m] = 1'b0;
      if (out_r[m] && (out_line_r[m] != mshr_line[m] || out_slot_r[m] != mshr_slot[m])) begin
        mshr_path_ok[m] = 1'b0;
      end
    end
    way_ok = 1'b1;
    for (int b = 0; b < L1_BANKS; b++) begin
      for (int s = 0; s < L1_SETS; s++) begin
        for (int w = 0; w < L1_WAYS; w++) begin
          logic [L1_MSHR_W-1:0] m;
          m = way_mshr[b][s][w];
          if (way_state[b][s][w] == 2'd3) way_ok = 1'b0;
          if (way_state[b][s][w] == WAY_PENDING
              && !(mshr_state[m] == MSHR_PENDING && mshr_bank[m] == bank_hash_t'(b)
                   && mshr_line[m][SET_W-1:0] == SET_W'(s) && mshr_way[m] == w[0])) begin
            way_ok = 1'b0;
          end
        end
        if (way_state[b][s][0] != WAY_INVALID && way_state[b][s][1] != WAY_INVALID
            && way_tag[b][s][0] == way_tag[b][s][1] && way_slot[b][s][0] == way_slot[b][s][1]) begin
          way_ok = 1'b0;
        end
      end
    end
    if (wake_active && mshr_state[wake_id] != MSHR_WAKING) way_ok = 1'b0;
    fill_ok = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (fill_q_valid[k] && !(mshr_state[fill_q_id[k]] == MSHR_PENDING
          && fill_q_bank[k] == mshr_bank[fill_q_id[k]]
          && fill_q_set[k] == mshr_line[fill_q_id[k]][SET_W-1:0]
          && fill_q_way[k] == mshr_way[fill_q_id[k]])) begin
        fill_ok = 1'b0;
      end
    end
    if (cap_valid && mshr_state[cap_id] != MSHR_PENDING) fill_ok = 1'b0;
    // The queue pointers agree with the valid bits, and the ready leaves room
    if (fill_wr == fill_rd ? fill_q_valid[0] != fill_q_valid[1]
                           : !fill_q_valid[fill_rd] || fill_q_valid[fill_wr]) begin
      fill_ok = 1'b0;
    end
    if (int'(cap_valid) + int'(fill_q_valid[0]) + int'(fill_q_valid[1]) > 2) fill_ok = 1'b0;
    if (resp_ready && int'(cap_valid) + int'(fill_q_valid[0]) + int'(fill_q_valid[1]) > 1) begin
      fill_ok = 1'b0;
    end
    req_ok = !req_valid
        || (int'(req.tag) < L1_MSHRS && req.line == mshr_line[L1_MSHR_W'(req.tag)]
            && req.slot == mshr_slot[L1_MSHR_W'(req.tag)]);
  end

`ifdef FORMAL
  localparam int OPP_W = $clog2(LANE_THREADS + 2);

  // Hold reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Free symbolic choices
  // The watch input is left undriven, so the proof script turns it into a free input.
  logic       watch;
  line_addr_t watch_line_r;
  logic       watch_slot_r;
  line_t      watch_data_r;
  logic       watch_err_r;
  lane_t      watch_lane_r;

  always_ff @(posedge i_clk) begin
    watch_line_r <= watch_line_r;
    watch_slot_r <= watch_slot_r;
    watch_data_r <= watch_data_r;
    watch_err_r  <= watch_err_r;
    watch_lane_r <= watch_lane_r;
  end

  // Constrain the environment
  always_comb begin
    if (init_r) assume (!i_rst_n);
    for (int l = 0; l < NUM_LANES; l++) begin
      assume (env_issue_ok[l]);
      assume (env_line_ok[l]);
    end
    assume (env_resp_ok);
    assume (env_credit_ok);
    assume (env_clear_ok);
    assume (int'(watch_lane_r) < NUM_LANES);
    if (i_l2_resp_valid && out_line_r[resp_id] == watch_line_r
        && out_slot_r[resp_id] == watch_slot_r) begin
      assume (i_l2_resp.data == watch_data_r && i_l2_resp.err == watch_err_r);
    end
  end

  // Follow one step of the watched line from issue to wake
  typedef enum logic [1:0] {
    TRACK_IDLE   = 2'd0,
    TRACK_FLIGHT = 2'd1,
    TRACK_PARKED = 2'd2
  } track_state_e;

  track_state_e                  track_r;
  logic         [           2:0] track_age_r;
  entry_t                        track_entry_r;
  logic         [WORD_SEL_W-1:0] track_word_r;
  logic                          track_parked_r;
  logic         [ L1_MSHR_W-1:0] track_mshr_r;
  logic                          track_filled_r;
  logic         [     OPP_W-1:0] track_opp_r;

  logic                          track_start;
  logic                          track_park;
  logic                          track_wake;
  logic                          track_opp;
  word_t                         watch_word;

  assign track_start = (track_r == TRACK_IDLE) && watch && s2_valid[watch_lane_r]
      && s2_line[watch_lane_r] == watch_line_r && s2_slot[watch_lane_r] == watch_slot_r;
  assign track_park = (track_r == TRACK_FLIGHT) && (track_age_r == 3'd2) && s4_park[watch_lane_r];
  assign track_wake = (track_r == TRACK_PARKED) && wake_take[watch_lane_r]
      && lane_wake[watch_lane_r].entry == track_entry_r;
  assign track_opp = wake_active && wake_id == track_mshr_r
      && (!lane_wake_valid[watch_lane_r] || i_wake_ready[watch_lane_r]);
  assign watch_word = watch_data_r[track_word_r*WORD_W+:WORD_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= TRACK_IDLE;
      track_age_r <= '0;
      track_parked_r <= 1'b0;
      track_filled_r <= 1'b0;
      track_opp_r <= '0;
    end else begin
      case (track_r)
        TRACK_IDLE: begin
          if (track_start) begin
            track_r <= TRACK_FLIGHT;
            track_age_r <= 3'd1;
            track_parked_r <= 1'b0;
          end
        end
        TRACK_FLIGHT: begin
          track_age_r <= track_age_r + 1'b1;
          if (track_park) begin
            track_parked_r <= 1'b1;
          end
          if (track_age_r == 3'(XPIPE_LATENCY - 1)) begin
            track_r <= track_parked_r ? TRACK_PARKED : TRACK_IDLE;
          end
        end
        default: begin
          if (track_wake) begin
            track_r <= TRACK_IDLE;
            track_parked_r <= 1'b0;
          end
        end
      endcase
      if (track_park) begin
        track_filled_r <= fill_go && fill_id == s4_park_id[watch_lane_r];
        track_opp_r <= '0;
      end else if (track_wake) begin
        track_filled_r <= 1'b0;
        track_opp_r <= '0;
      end else if (track_parked_r) begin
        if (fill_go && fill_id == track_mshr_r) begin
          track_filled_r <= 1'b1;
        end
        if (track_filled_r && track_opp && !track_wake) begin
          track_opp_r <= track_opp_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      track_entry_r <= s2_entry[watch_lane_r];
      track_word_r  <= s2_word[watch_lane_r];
    end
    if (track_park) begin
      track_mshr_r <= s4_park_id[watch_lane_r];
    end
  end

  // Watched waiter state
  logic track_in_list;
  logic track_in_wake;
  logic track_held_ok;
  logic track_result_ok;
  logic track_park_ok;
  logic track_order_ok;
  logic watch_data_ok;

  always_comb begin
    track_in_list = lane_valid[watch_lane_r][track_entry_r]
        && lane_id[watch_lane_r][track_entry_r] == track_mshr_r
        && lane_word[watch_lane_r][track_entry_r] == track_word_r;
    track_in_wake = lane_wake_valid[watch_lane_r] && lane_wake[watch_lane_r].entry == track_entry_r;
    track_held_ok = !track_parked_r
        || (track_in_list && mshr_line[track_mshr_r] == watch_line_r
            && mshr_slot[track_mshr_r] == watch_slot_r
            && (mshr_state[track_mshr_r] == MSHR_PENDING) == !track_filled_r)
        || (track_in_wake && lane_wake[watch_lane_r].word == watch_word
            && lane_wake[watch_lane_r].err == watch_err_r && track_filled_r);
    track_result_ok = !(track_r == TRACK_FLIGHT && track_age_r == 3'(XPIPE_LATENCY - 1))
        || (result_valid_r[watch_lane_r] && result_r[watch_lane_r].entry == track_entry_r
            && (result_r[watch_lane_r].outcome == STEP_PARKED) == track_parked_r);
    track_park_ok = !track_park || s4_entry[watch_lane_r] == track_entry_r;
    if (track_r == TRACK_FLIGHT) begin
      case (track_age_r)
        3'd1:
        track_park_ok &= s3_valid[watch_lane_r] && s3_entry[watch_lane_r] == track_entry_r
                               && !track_parked_r;
        3'd2:
        track_park_ok &= s4_valid[watch_lane_r] && s4_entry[watch_lane_r] == track_entry_r
                               && !track_parked_r;
        3'd3: track_park_ok &= 1'b1;
        default: track_park_ok = 1'b0;
      endcase
    end
    if (!track_filled_r && track_opp_r != '0) track_park_ok = 1'b0;
    if (track_r == TRACK_IDLE && (track_parked_r || track_filled_r || track_opp_r != '0)) begin
      track_park_ok = 1'b0;
    end
    if (track_r == TRACK_PARKED && !track_parked_r) track_park_ok = 1'b0;
    track_order_ok = 1'b1;
    if (track_parked_r && track_in_list) begin
      int ahead;
      ahead = 0;
      for (int e = 0; e < LANE_THREADS; e++) begin
        if (e <= int'(track_entry_r) && lane_valid[watch_lane_r][e]
            && lane_id[watch_lane_r][e] == track_mshr_r) begin
          ahead++;
        end
      end
      if (int'(track_opp_r) + ahead > LANE_THREADS) track_order_ok = 1'b0;
    end
    if (track_r == 2'd3) track_park_ok = 1'b0;
    watch_data_ok = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (fill_q_valid[k] && mshr_line[fill_q_id[k]] == watch_line_r
          && mshr_slot[fill_q_id[k]] == watch_slot_r
          && (fill_q_data[k] != watch_data_r || fill_q_err[k] != watch_err_r)) begin
        watch_data_ok = 1'b0;
      end
    end
    if (cap_valid && mshr_line[cap_id] == watch_line_r && mshr_slot[cap_id] == watch_slot_r
        && (cap.data != watch_data_r || cap.err != watch_err_r)) begin
      watch_data_ok = 1'b0;
    end
    if (wake_active && mshr_line[wake_id] == watch_line_r && mshr_slot[wake_id] == watch_slot_r
        && (wake_data != watch_data_r || wake_err != {NUM_LANES{watch_err_r}})) begin
      watch_data_ok = 1'b0;
    end
  end

  // Proof properties
  a_unique_line :
  assert property (@(posedge i_clk) !i_rst_n || unique_ok);
  a_waiter_place :
  assert property (@(posedge i_clk) !i_rst_n || place_ok);
  a_mshr_held :
  assert property (@(posedge i_clk) !i_rst_n || held_ok);
  a_wake_recorded :
  assert property (@(posedge i_clk) !i_rst_n || wake_recorded_ok == '1);
  a_flight :
  assert property (@(posedge i_clk) !i_rst_n || flight_ok == '1);
  a_wake_held :
  assert property (@(posedge i_clk) !i_rst_n || lane_held == lane_wake_valid);
  a_wake_word :
  assert property (@(posedge i_clk) !i_rst_n || !track_wake
                   || (lane_wake[watch_lane_r].word == watch_word
                       && lane_wake[watch_lane_r].err == watch_err_r));
  a_wake_bound :
  assert property (@(posedge i_clk) !i_rst_n || track_r != TRACK_PARKED
                   || int'(track_opp_r) <= LANE_THREADS);
  a_wake_order :
  assert property (@(posedge i_clk) !i_rst_n || track_order_ok);
  a_watch_held :
  assert property (@(posedge i_clk) !i_rst_n || track_held_ok);
  a_watch_result :
  assert property (@(posedge i_clk) !i_rst_n || (track_result_ok && track_park_ok));

  // Inductive strengthening
  a_mshr_way :
  assert property (@(posedge i_clk) !i_rst_n || mshr_way_ok == '1);
  a_mshr_path :
  assert property (@(posedge i_clk) !i_rst_n || mshr_path_ok == '1);
  a_way :
  assert property (@(posedge i_clk) !i_rst_n || way_ok);
  a_fill :
  assert property (@(posedge i_clk) !i_rst_n || (fill_ok && req_ok));
  a_watch_data :
  assert property (@(posedge i_clk) !i_rst_n || watch_data_ok);

  // Reachability
  c_merge :
  cover property (@(posedge i_clk) i_rst_n && s4_park == '1 && s4_park_id[0] == s4_park_id[1]);
  c_watch_woken :
  cover property (@(posedge i_clk) i_rst_n && track_wake && track_opp_r != '0);

  // Parity conversions: one word failing for two lanes, and in one lane a
  // conversion followed by a tag-compare join and by a second conversion of the line
  c_conv_merge :
  cover property (@(posedge i_clk) i_rst_n && s4_conv == '1 && s4_park_id[0] == s4_park_id[1]);
  c_conv_then_join :
  cover property (@(posedge i_clk) i_rst_n && $past(i_rst_n) && $past(s4_conv[0])
                                   && s4_park[0] && !s4_conv[0]
                                   && s4_park_id[0] == $past(s4_park_id[0]));
  c_conv_twice :
  cover property (@(posedge i_clk) i_rst_n && $past(i_rst_n) && $past(s4_conv[0])
                                   && s4_conv[0] && s4_park_id[0] == $past(s4_park_id[0]));

`else
  // Expected word of every waiter, and the fill it waits for
  line_addr_t                    line_pipe_r[NUM_LANES] [           2];
  logic                          slot_pipe_r[NUM_LANES] [           2];
  logic       [  WORD_SEL_W-1:0] word_pipe_r[NUM_LANES] [           2];
  line_addr_t                    park_line_r[NUM_LANES] [LANE_THREADS];
  logic                          park_slot_r[NUM_LANES] [LANE_THREADS];
  logic       [   L1_MSHR_W-1:0] park_mshr_r[NUM_LANES] [LANE_THREADS];
  logic       [  WORD_SEL_W-1:0] park_word_r[NUM_LANES] [LANE_THREADS];
  logic       [LANE_THREADS-1:0] filled_r   [NUM_LANES];
  int                            opp_r      [NUM_LANES] [LANE_THREADS];
  line_t                         resp_data_r[ L1_MSHRS];
  logic                          resp_err_r [ L1_MSHRS];
  line_addr_t                    resp_line_r[ L1_MSHRS];
  logic                          resp_slot_r[ L1_MSHRS];
  word_t                         wake_word_r[NUM_LANES] [LANE_THREADS];
  logic                          wake_err_r [NUM_LANES] [LANE_THREADS];
  logic                          wake_ok_r  [NUM_LANES] [LANE_THREADS];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      line_pipe_r[l][0] <= s2_line[l];
      slot_pipe_r[l][0] <= s2_slot[l];
      word_pipe_r[l][0] <= s2_word[l];
      for (int k = 1; k < 2; k++) begin
        line_pipe_r[l][k] <= line_pipe_r[l][k-1];
        slot_pipe_r[l][k] <= slot_pipe_r[l][k-1];
        word_pipe_r[l][k] <= word_pipe_r[l][k-1];
      end
      if (s4_park[l]) begin
        park_line_r[l][s4_entry[l]] <= line_pipe_r[l][1];
        park_slot_r[l][s4_entry[l]] <= slot_pipe_r[l][1];
        park_mshr_r[l][s4_entry[l]] <= s4_park_id[l];
        park_word_r[l][s4_entry[l]] <= s4_park_word[l];
      end
    end

    // Latch the expected wake while the waiter is still listed
    // The MSHR frees as its last waiter moves to the wake register and can take a new
    // line before the front takes that wake, so the per-MSHR record is read here.
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int e = 0; e < LANE_THREADS; e++) begin
        if (lane_valid[l][e]) begin
          wake_word_r[l][e] <= resp_data_r[park_mshr_r[l][e]][park_word_r[l][e]*WORD_W+:WORD_W];
          wake_err_r[l][e] <= resp_err_r[park_mshr_r[l][e]];
          wake_ok_r[l][e] <= filled_r[l][e] && wake_active && wake_id == park_mshr_r[l][e]
              && resp_line_r[park_mshr_r[l][e]] == park_line_r[l][e]
              && resp_slot_r[park_mshr_r[l][e]] == park_slot_r[l][e];
        end
      end
    end

    if (resp_take) begin
      resp_data_r[resp_id] <= i_l2_resp.data;
      resp_err_r[resp_id]  <= i_l2_resp.err;
      resp_line_r[resp_id] <= out_line_r[resp_id];
      resp_slot_r[resp_id] <= out_slot_r[resp_id];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        filled_r[l] <= '0;
        for (int e = 0; e < LANE_THREADS; e++) begin
          opp_r[l][e] <= 0;
        end
      end
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int e = 0; e < LANE_THREADS; e++) begin
          if (waiter_r[l][e] && fill_go && fill_id == park_mshr_r[l][e]) begin
            filled_r[l][e] <= 1'b1;
          end
          if (waiter_r[l][e] && filled_r[l][e] && wake_active && wake_id == park_mshr_r[l][e]
              && (!lane_wake_valid[l] || i_wake_ready[l])
              && !(wake_take[l] && lane_wake[l].entry == ENTRY_W'(e))) begin
            opp_r[l][e] <= opp_r[l][e] + 1;
          end
          if (s4_park[l] && s4_entry[l] == ENTRY_W'(e)) begin
            filled_r[l][e] <= fill_go && fill_id == s4_park_id[l];
            opp_r[l][e] <= 0;
          end
        end
      end
    end
  end

  // Concurrent properties
  a_env_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_l2_resp_valid |-> env_resp_ok)
  else $error("txd_mshr_props: line response for a tag with no request out");
  a_env_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_l1_clear |-> env_clear_ok)
  else $error("txd_mshr_props: L1 clear while a thread of the slot is in flight");

  a_unique_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unique_ok)
  else $error("txd_mshr_props: two pending MSHRs hold one line");
  a_mshr_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mshr_way_ok == '1)
  else $error("txd_mshr_props: pending MSHR without its pending L1 way");
  a_mshr_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mshr_path_ok == '1)
  else $error("txd_mshr_props: pending MSHR lost its line request or fill");
  a_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) way_ok)
  else $error("txd_mshr_props: pending L1 way without its MSHR, or a line held twice");
  a_fill_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid |-> fill_ok)
  else $error("txd_mshr_props: fill register names an MSHR that is not pending");
  a_fill_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_valid |-> fill_data == resp_data_r[fill_id] && fill_err == resp_err_r[fill_id])
  else $error("txd_mshr_props: fill register holds another line");
  a_fill_queue_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!fill_q_valid[0] || (fill_q_data[0] == resp_data_r[fill_q_id[0]]
                            && fill_q_err[0] == resp_err_r[fill_q_id[0]]))
      && (!fill_q_valid[1] || (fill_q_data[1] == resp_data_r[fill_q_id[1]]
                               && fill_q_err[1] == resp_err_r[fill_q_id[1]]))
      && (!cap_valid || (cap.data == resp_data_r[cap_id] && cap.err == resp_err_r[cap_id])))
  else $error("txd_mshr_props: fill queue holds another line");
  a_env_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) env_credit_ok)
  else $error("txd_mshr_props: credit returned for a bank with none spent");
  a_wake_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wake_active |-> wake_data == resp_data_r[wake_id]
                      && wake_err == {NUM_LANES{resp_err_r[wake_id]}})
  else $error("txd_mshr_props: wake engine holds another line");
  a_req_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid |-> req_ok)
  else $error("txd_mshr_props: line request disagrees with its MSHR");

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_env_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid[l] |-> env_issue_ok[l])
    else $error("txd_mshr_props: lane %0d issued an entry that is in flight or parked", l);

    a_env_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid[l] |-> env_line_ok[l])
    else $error("txd_mshr_props: lane %0d bank hash or slot disagrees with its line", l);

    a_park_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s4_park[l] |-> s4_park_word[l] == word_pipe_r[l][1])
    else $error("txd_mshr_props: lane %0d parked with another word", l);

    a_wake_recorded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_take[l] |-> wake_recorded_ok[l])
    else
      $error("txd_mshr_props: lane %0d woke entry %0d that is not parked", l,
             $sampled(lane_wake[l].entry));

    a_wake_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wake_take[l] |-> wake_ok_r[l][lane_wake[l].entry]
        && lane_wake[l].word == wake_word_r[l][lane_wake[l].entry]
        && lane_wake[l].err == wake_err_r[l][lane_wake[l].entry])
    else
      $error("txd_mshr_props: lane %0d woke entry %0d with another line", l,
             $sampled(lane_wake[l].entry));

    a_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_ok[l])
    else $error("txd_mshr_props: lane %0d has a step in flight for an idle or parked entry", l);

    a_wake_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_held[l] == lane_wake_valid[l])
    else $error("txd_mshr_props: lane %0d wake flag disagrees with the write-back's register", l);

    for (genvar e = 0; e < LANE_THREADS; e++) begin : g_entry_check
      a_waiter_place :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) waiter_place_ok[l][e])
      else $error("txd_mshr_props: lane %0d entry %0d waiter lost or held twice", l, e);

      a_mshr_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          lane_valid[l][e] |-> waiter_mshr_ok[l][e] && lane_word[l][e] == park_word_r[l][e])
      else $error("txd_mshr_props: lane %0d entry %0d waits on a free MSHR", l, e);

      a_wake_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          waiter_r[l][e] |-> opp_r[l][e] <= LANE_THREADS)
      else $error("txd_mshr_props: lane %0d entry %0d not woken in time", l, e);
    end
  end
`endif

endmodule

bind txd_xpipe txd_mshr_props u_mshr_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_issue_valid    (s1_valid_r),
    .i_issue          (s1_issue),
    .o_result_valid   (o_result_valid),
    .o_result         (o_result),
    .i_wake_ready     (i_wake_ready),
    .o_wake_load      (o_wake_load),
    .o_wake_load_wake (o_wake_load_wake),
    .o_l2_req_valid   (o_l2_req_valid),
    .i_l2_req_open    (i_l2_req_open),
    .i_l2_req_credit  (i_l2_req_credit),
    .o_l2_req         (o_l2_req),
    .i_l2_resp_valid  (i_l2_resp_valid),
    .o_l2_resp_ready  (o_l2_resp_ready),
    .i_l2_resp        (i_l2_resp),
    .i_l1_clear       (i_l1_clear),
    .i_l1_clear_slot  (i_l1_clear_slot),
    .s2_valid         (s2_valid),
    .s2_entry         (s2_entry),
    .s2_line          (s2_line),
    .s2_word          (s2_word),
    .s2_slot          (s2_slot),
    .s2_bank          (s2_bank),
    .s2_class_err     (s2_class_err),
    .s3_valid         (s3_valid),
    .s3_entry         (s3_entry),
    .s4_valid         (s4_valid_r),
    .s4_park          (s4_park),
    .s4_entry         (s4_entry_r),
    .s4_park_id       (s4_park_id),
    .s4_park_word     (s4_park_word),
    .s4_conv          (s4_l1_par_err & s4_park)
);
