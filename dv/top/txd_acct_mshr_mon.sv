// L1 misses of one cluster for the accounting

module txd_acct_mshr_mon
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       o_free,
    input logic                       i_alloc_valid,
    input logic       [L1_MSHR_W-1:0] o_free_id,
    input line_addr_t                 i_alloc_line,
    input logic       [NUM_LANES-1:0] i_park,
    input entry_t                     i_park_entry   [NUM_LANES],
    input logic       [L1_MSHR_W-1:0] i_park_id      [NUM_LANES],
    input logic                       i_l2_req_taken,
    input l2_req_t                    o_l2_req,
    input logic                       i_l2_resp_valid,
    input logic                       o_l2_resp_ready,
    input l2_resp_t                   i_l2_resp,
    input logic       [NUM_LANES-1:0] i_wake_valid,
    input logic       [NUM_LANES-1:0] i_wake_ready,
    input wake_t                      i_wake         [NUM_LANES]
);

  // Per MSHR: its line, the time of its request, and the threads parked on it
  line_addr_t line[L1_MSHRS];
  longint unsigned requested[L1_MSHRS];
  bit in_use[L1_MSHRS];
  bit unsent[L1_MSHRS];
  bit answered_dram[L1_MSHRS];
  int unsigned waiting[L1_MSHRS][$];
  int unsigned open_count;
  int unsigned unsent_count;

  // Per thread entry of each lane: when it parked, and when its line was asked for and came
  longint unsigned parked_at[NUM_LANES][LANE_THREADS];
  longint unsigned asked_at[NUM_LANES][LANE_THREADS];
  longint unsigned taken_at[NUM_LANES][LANE_THREADS];
  longint unsigned answered_at[NUM_LANES][LANE_THREADS];
  longint unsigned filled_at[NUM_LANES][LANE_THREADS];
  bit from_dram[NUM_LANES][LANE_THREADS];

  int cluster;

  initial cluster = txd_tb_pkg::txd_acct::path_index($sformatf("%m"), "g_cluster");

  function automatic longint unsigned later(longint unsigned first, longint unsigned second);
    return first > second ? first : second;
  endfunction

  // An MSHR is counted from its allocation to its answer. It frees once its last waiter
  // moves to a wake register, which can be before that waiter's wake, so the times of a
  // waiter are copied to the thread at the answer.
  always @(posedge i_clk) begin
    automatic longint unsigned now = txd_tb_pkg::tb_cycle;
    if (!i_rst_n) begin
      foreach (in_use[id]) begin
        in_use[id] = 1'b0;
        unsent[id] = 1'b0;
        waiting[id].delete();
        txd_tb_pkg::txd_acct::l2_taken_at.delete(txd_tb_pkg::txd_acct::l2_request_key(
                                                 cluster, req_tag_t'(id)));
        txd_tb_pkg::txd_acct::l2_answered_at.delete(txd_tb_pkg::txd_acct::l2_request_key(
                                                    cluster, req_tag_t'(id)));
      end
      open_count   = 0;
      unsent_count = 0;
    end else begin
      // Sample the MSHRs open, those not yet sent to the L2, and a full file
      if (txd_tb_pkg::txd_acct::open) begin
        txd_tb_pkg::txd_acct::mshr_sum += open_count;
        txd_tb_pkg::txd_acct::mshr_unsent_sum += unsent_count;
        if (!o_free) txd_tb_pkg::txd_acct::mshr_full_cycles++;
      end

      // Open an MSHR and park its waiters
      if (i_alloc_valid) begin
        automatic int id = int'(o_free_id);
        line[id] = i_alloc_line;
        requested[id] = now;
        waiting[id].delete();
        if (!in_use[id]) open_count++;
        if (!unsent[id]) unsent_count++;
        in_use[id] = 1'b1;
        unsent[id] = 1'b1;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_park[lane]) begin
          automatic int id = int'(i_park_id[lane]);
          automatic int entry = int'(i_park_entry[lane]);
          parked_at[lane][entry] = now;

          // A thread may join an answered MSHR until its fill goes
          if (in_use[id]) begin
            waiting[id].push_back(lane * LANE_THREADS + entry);
          end else begin
            asked_at[lane][entry] = now;
            taken_at[lane][entry] = now;
            answered_at[lane][entry] = now;
            filled_at[lane][entry] = now;
            from_dram[lane][entry] = answered_dram[id];
          end
        end
      end

      // Time the request, and classify the answer by a DRAM fill of the line since then
      if (i_l2_req_taken) begin
        automatic int id = int'(o_l2_req.tag);
        requested[id] = now;
        if (unsent[id]) unsent_count--;
        unsent[id] = 1'b0;
      end
      if (i_l2_resp_valid && o_l2_resp_ready) begin
        automatic int id = int'(i_l2_resp.tag);
        automatic longint unsigned key = longint'(line[id]);
        automatic
        longint unsigned
        request = txd_tb_pkg::txd_acct::l2_request_key(
            cluster, i_l2_resp.tag
        );
        automatic longint unsigned taken = now;
        automatic longint unsigned answered = now;
        automatic
        bit
        dram = txd_tb_pkg::txd_acct::line_filled.exists(
            key
        ) && txd_tb_pkg::txd_acct::line_filled[key] >= requested[id];
        if (txd_tb_pkg::txd_acct::open) begin
          if (dram) txd_tb_pkg::txd_acct::l2_lines_dram++;
          else txd_tb_pkg::txd_acct::l2_lines_hit++;
        end

        // Take the times the bank took and answered the request, from its monitor
        if (txd_tb_pkg::txd_acct::l2_taken_at.exists(request)) begin
          taken = txd_tb_pkg::txd_acct::l2_taken_at[request];
          txd_tb_pkg::txd_acct::l2_taken_at.delete(request);
        end
        if (txd_tb_pkg::txd_acct::l2_answered_at.exists(request)) begin
          answered = txd_tb_pkg::txd_acct::l2_answered_at[request];
          txd_tb_pkg::txd_acct::l2_answered_at.delete(request);
        end
        for (int i = 0; i < waiting[id].size(); i++) begin
          automatic int lane = waiting[id][i] / LANE_THREADS;
          automatic int entry = waiting[id][i] % LANE_THREADS;
          asked_at[lane][entry] = requested[id];
          taken_at[lane][entry] = taken;
          answered_at[lane][entry] = answered;
          filled_at[lane][entry] = now;
          from_dram[lane][entry] = dram;
        end
        waiting[id].delete();
        answered_dram[id] = dram;
        if (in_use[id]) open_count--;
        in_use[id] = 1'b0;
      end

      // Time each wake from the park of its thread
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_wake_valid[lane] && i_wake_ready[lane] && txd_tb_pkg::txd_acct::open) begin
          automatic int entry = int'(i_wake[lane].entry);
          automatic int kind = from_dram[lane][entry] ? 1 : 0;
          automatic longint unsigned parked = parked_at[lane][entry];
          automatic longint unsigned asked = later(asked_at[lane][entry], parked);
          automatic longint unsigned taken = later(taken_at[lane][entry], asked);
          automatic longint unsigned answered = later(answered_at[lane][entry], taken);
          txd_tb_pkg::txd_acct::wake_count[kind]++;
          txd_tb_pkg::txd_acct::wake_total[kind] += now - parked;
          txd_tb_pkg::txd_acct::wake_to_request[kind] += asked - parked;
          txd_tb_pkg::txd_acct::wake_in_l2[kind] += filled_at[lane][entry] - asked;
          txd_tb_pkg::txd_acct::wake_l2_input[kind] += taken - asked;
          txd_tb_pkg::txd_acct::wake_l2_bank[kind] += answered - taken;
          txd_tb_pkg::txd_acct::wake_l2_return[kind] += filled_at[lane][entry] - answered;
          txd_tb_pkg::txd_acct::wake_after_fill[kind] += now - filled_at[lane][entry];
        end
      end
    end
  end

endmodule

bind txd_cluster txd_acct_mshr_mon u_acct_mshr_mon (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_free         (u_xpipe.u_mshr.o_free),
    .i_alloc_valid  (u_xpipe.u_mshr.i_alloc_valid),
    .o_free_id      (u_xpipe.u_mshr.o_free_id),
    .i_alloc_line   (u_xpipe.u_mshr.i_alloc_line),
    .i_park         (u_xpipe.u_mshr.i_park),
    .i_park_entry   (u_xpipe.u_mshr.i_park_entry),
    .i_park_id      (u_xpipe.u_mshr.i_park_id),
    .i_l2_req_taken (u_xpipe.u_mshr.o_l2_req_valid),
    .o_l2_req       (u_xpipe.u_mshr.o_l2_req),
    .i_l2_resp_valid(u_xpipe.u_mshr.i_l2_resp_valid),
    .o_l2_resp_ready(u_xpipe.u_mshr.o_l2_resp_ready),
    .i_l2_resp      (u_xpipe.u_mshr.i_l2_resp),
    .i_wake_valid   (wake_valid),
    .i_wake_ready   (wake_ready),
    .i_wake         (wake)
);
