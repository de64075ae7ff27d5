// Shared L2 with request and response crossbars

module txd_l2
  import txd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic         [L2_PORTS-1:0] i_req_valid,
    input  l2_req_t                     i_req              [L2_PORTS],
    output logic         [L2_PORTS-1:0] o_req_open,
    output logic         [L2_BANKS-1:0] o_req_credit       [L2_PORTS],
    output logic         [L2_PORTS-1:0] o_resp_valid,
    input  logic         [L2_PORTS-1:0] i_resp_ready,
    output l2_resp_t                    o_resp             [L2_PORTS],
    output logic         [L2_BANKS-1:0] o_mem_rd_valid,
    input  logic         [L2_BANKS-1:0] i_mem_rd_ready,
    output mem_rd_req_t                 o_mem_rd           [L2_BANKS],
    input  logic         [L2_BANKS-1:0] i_mem_rd_resp_valid,
    output logic         [L2_BANKS-1:0] o_mem_rd_resp_ready,
    input  mem_rd_resp_t                i_mem_rd_resp      [L2_BANKS],
    input  logic                        i_sweep,
    input  logic                        i_sweep_slot,
    output logic                        o_sweep_done,
    output logic                        o_init_done,
    output logic         [L2_BANKS-1:0] o_stat_miss,
    output logic         [L2_BANKS-1:0] o_stat_mshr_full,
    input  par_inject_t                 i_par_inject,
    output logic                        o_par_injected,
    output par_report_t                 o_par_tag_report   [L2_BANKS],
    output par_report_t                 o_par_data_report  [L2_BANKS]
);

  localparam int PORT_W = $clog2(L2_PORTS);
  localparam int RESP_Q_DEPTH = 2;

  typedef logic [PORT_W-1:0] port_idx_t;
  typedef logic [L2_BANK_W-1:0] bank_idx_t;

  // Input queues, one per requester and bank
  bank_idx_t in_bank[L2_PORTS];
  logic [L2_PORTS-1:0] in_push[L2_BANKS];
  logic [L2_PORTS-1:0] in_room[L2_BANKS];
  logic [L2_PORTS-1:0] in_valid[L2_BANKS];
  logic [L2_PORTS-1:0] in_pop[L2_BANKS];
  l2_req_t in_head[L2_BANKS][L2_PORTS];

  // Bank side of the crossbars
  logic [L2_PORTS-1:0] bank_port_grant[L2_BANKS];
  port_idx_t bank_port_idx[L2_BANKS];
  logic [L2_BANKS-1:0] bank_req_valid;
  logic [L2_BANKS-1:0] bank_req_ready;
  l2_req_t bank_req[L2_BANKS];
  logic [L2_BANKS-1:0] bank_resp_valid;
  logic [L2_BANKS-1:0] bank_resp_ready;
  l2_resp_t bank_resp[L2_BANKS];
  port_idx_t bank_resp_port[L2_BANKS];
  logic [L2_BANKS-1:0] bank_init_done;
  logic [L2_BANKS-1:0] bank_sweep_done;
  logic [L2_BANKS-1:0] bank_injected;

  // Response queues, one per bank and requester
  logic [L2_PORTS-1:0] resp_sel[L2_BANKS];
  logic [L2_PORTS-1:0] out_push[L2_BANKS];
  logic [L2_PORTS-1:0] out_room[L2_BANKS];
  logic [L2_BANKS-1:0] out_valid[L2_PORTS];
  logic [L2_BANKS-1:0] out_pop[L2_PORTS];
  l2_resp_t out_head[L2_PORTS][L2_BANKS];

  // Port side of the response crossbar
  logic [L2_BANKS-1:0] port_bank_grant[L2_PORTS];
  bank_idx_t port_bank_idx[L2_PORTS];
  logic [L2_PORTS-1:0] port_any;
  logic [L2_PORTS-1:0] port_ready;
  l2_resp_t port_resp[L2_PORTS];

  logic init_done_r;
  logic sweep_wait_r;
  logic [L2_BANKS-1:0] sweep_seen_r;
  logic sweep_all;
  logic sweep_done_r;

  // Steer each request into the queue of its bank
  for (genvar p = 0; p < L2_PORTS; p++) begin : g_port
    assign in_bank[p] = l2_bank_of(i_req[p].line);

    for (genvar b = 0; b < L2_BANKS; b++) begin : g_in
      assign in_push[b][p] = i_req_valid[p] && in_bank[p] == bank_idx_t'(b);

      // The queue level is not needed
      // verilator lint_off PINCONNECTEMPTY
      txd_fifo #(
          .WIDTH($bits(l2_req_t)),
          .DEPTH(L2_IN_DEPTH)
      ) u_in_q (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_in_valid (in_push[b][p]),
          .o_in_ready (in_room[b][p]),
          .i_in_data  (i_req[p]),
          .o_out_valid(in_valid[b][p]),
          .i_out_ready(in_pop[b][p]),
          .o_out_data (in_head[b][p]),
          .o_level    ()
      );
      // verilator lint_on PINCONNECTEMPTY
    end

    assign o_req_open[p] = init_done_r;

    // Return a credit when the bank takes the request from its queue
    always_comb begin
      for (int b = 0; b < L2_BANKS; b++) begin
        o_req_credit[p][b] = in_pop[b][p];
      end
    end
  end

  for (genvar b = 0; b < L2_BANKS; b++) begin : g_bank
    // Take one request a cycle, rotating over the requesters
    txd_rr_arb #(
        .N(L2_PORTS)
    ) u_req_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (in_valid[b]),
        .i_advance  (bank_req_ready[b]),
        .o_grant    (bank_port_grant[b]),
        .o_grant_idx(bank_port_idx[b]),
        .o_valid    (bank_req_valid[b])
    );

    assign in_pop[b] = bank_req_ready[b] ? bank_port_grant[b] : '0;

    always_comb begin
      bank_req[b] = '0;
      for (int p = 0; p < L2_PORTS; p++) begin
        if (bank_port_grant[b][p]) bank_req[b] = in_head[b][p];
      end
    end

    txd_l2_bank #(
        .PORT_W(PORT_W),
        .BANK  (b)
    ) u_bank (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_req_valid        (bank_req_valid[b]),
        .o_req_ready        (bank_req_ready[b]),
        .i_req              (bank_req[b]),
        .i_req_port         (bank_port_idx[b]),
        .o_resp_valid       (bank_resp_valid[b]),
        .i_resp_ready       (bank_resp_ready[b]),
        .o_resp             (bank_resp[b]),
        .o_resp_port        (bank_resp_port[b]),
        .o_mem_rd_valid     (o_mem_rd_valid[b]),
        .i_mem_rd_ready     (i_mem_rd_ready[b]),
        .o_mem_rd           (o_mem_rd[b]),
        .i_mem_rd_resp_valid(i_mem_rd_resp_valid[b]),
        .o_mem_rd_resp_ready(o_mem_rd_resp_ready[b]),
        .i_mem_rd_resp      (i_mem_rd_resp[b]),
        .i_sweep            (i_sweep),
        .i_sweep_slot       (i_sweep_slot),
        .o_init_done        (bank_init_done[b]),
        .o_sweep_done       (bank_sweep_done[b]),
        .o_stat_miss        (o_stat_miss[b]),
        .o_stat_mshr_full   (o_stat_mshr_full[b]),
        .i_par_inject       (i_par_inject),
        .o_par_injected     (bank_injected[b]),
        .o_par_tag_report   (o_par_tag_report[b]),
        .o_par_data_report  (o_par_data_report[b])
    );

    // Queue each response by requester
    // A requester that holds its ready low fills only its own queues, so the
    // bank goes on answering the other requesters until two of its responses
    // for the stalled one are waiting.
    assign bank_resp_ready[b] = |(out_room[b] & resp_sel[b]);

    for (genvar p = 0; p < L2_PORTS; p++) begin : g_out_q
      assign resp_sel[b][p] = bank_resp_port[b] == port_idx_t'(p);
      assign out_push[b][p] = bank_resp_valid[b] && resp_sel[b][p];

      // verilator lint_off PINCONNECTEMPTY
      txd_fifo #(
          .WIDTH($bits(l2_resp_t)),
          .DEPTH(RESP_Q_DEPTH)
      ) u_out_q (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_in_valid (out_push[b][p]),
          .o_in_ready (out_room[b][p]),
          .i_in_data  (bank_resp[b]),
          .o_out_valid(out_valid[p][b]),
          .i_out_ready(out_pop[p][b]),
          .o_out_data (out_head[p][b]),
          .o_level    ()
      );
      // verilator lint_on PINCONNECTEMPTY
    end
  end

  // Response crossbar: one rotating grant per requester
  for (genvar p = 0; p < L2_PORTS; p++) begin : g_out
    txd_rr_arb #(
        .N(L2_BANKS)
    ) u_resp_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (out_valid[p]),
        .i_advance  (port_ready[p]),
        .o_grant    (port_bank_grant[p]),
        .o_grant_idx(port_bank_idx[p]),
        .o_valid    (port_any[p])
    );

    assign out_pop[p]   = port_ready[p] ? port_bank_grant[p] : '0;
    assign port_resp[p] = out_head[p][port_bank_idx[p]];

    // Register the response of each port
    txd_pipe_reg #(
        .WIDTH($bits(l2_resp_t))
    ) u_out_reg (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (port_any[p]),
        .o_in_ready (port_ready[p]),
        .i_in_data  (port_resp[p]),
        .o_out_valid(o_resp_valid[p]),
        .i_out_ready(i_resp_ready[p]),
        .o_out_data (o_resp[p])
    );
  end

  // Open the request ports once every bank has walked its tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= bank_init_done == '1;
    end
  end

  // Report the sweep once every bank has finished its walk
  assign sweep_all = (sweep_seen_r | bank_sweep_done) == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_wait_r <= 1'b0;
      sweep_seen_r <= '0;
      sweep_done_r <= 1'b0;
    end else begin
      sweep_done_r <= sweep_wait_r && sweep_all && !i_sweep;
      if (i_sweep) begin
        sweep_wait_r <= 1'b1;
        sweep_seen_r <= '0;
      end else if (sweep_wait_r && sweep_all) begin
        sweep_wait_r <= 1'b0;
        sweep_seen_r <= '0;
      end else if (sweep_wait_r) begin
        sweep_seen_r <= sweep_seen_r | bank_sweep_done;
      end
    end
  end

  assign o_init_done = init_done_r;
  assign o_sweep_done = sweep_done_r;

  // Only the named bank writes the injected word
  assign o_par_injected = bank_injected != '0;

`ifndef SYNTHESIS
  for (genvar p = 0; p < L2_PORTS; p++) begin : g_assert
    l2_resp_t resp_last_r;
    always_ff @(posedge i_clk) resp_last_r <= o_resp[p];
    a_resp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_resp_valid[p] && !i_resp_ready[p] |=> o_resp_valid[p] && o_resp[p] == resp_last_r)
    else $error("txd_l2: response changed while stalled");

    a_req_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid[p] |-> init_done_r)
    else $error("txd_l2: request of port %0d before the L2 is open", p);

    a_req_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[p] |-> in_room[in_bank[p]][p])
    else $error("txd_l2: request of port %0d to bank %0d without a credit", p, in_bank[p]);
  end

  for (genvar b = 0; b < L2_BANKS; b++) begin : g_bank_assert
    a_resp_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_resp_valid[b] && bank_resp_ready[b] |-> $onehot(
        out_push[b]
    ))
    else $error("txd_l2: response of bank %0d for no requester", b);
  end

  a_not_open_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_req_open == '0)
  else $error("txd_l2: request port open after reset");

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_mem_rd_resp_ready == '0)
  else $error("txd_l2: read response ready in reset");

  a_sweep_done_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sweep_done |-> !sweep_wait_r)
  else $error("txd_l2: sweep reported twice");
`endif

endmodule
