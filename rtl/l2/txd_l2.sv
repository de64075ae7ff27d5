// Shared L2 with request and response crossbars

module txd_l2
  import txd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic         [L2_PORTS-1:0] i_req_valid,
    output logic         [L2_PORTS-1:0] o_req_ready,
    input  l2_req_t                     i_req              [L2_PORTS],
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
    output logic         [L2_BANKS-1:0] o_stat_mshr_full
);

  localparam int PORT_W = $clog2(L2_PORTS);
  localparam int BANK_IDX_W = $clog2(L2_BANKS);

  typedef logic [PORT_W-1:0] port_idx_t;
  typedef logic [BANK_IDX_W-1:0] bank_idx_t;

  // Fold a line address into the bank number
  function automatic bank_idx_t bank_of(input line_addr_t line);
    bank_idx_t bank;
    bank = '0;
    for (int i = 0; i < LINE_ADDR_W; i += BANK_IDX_W) begin
      for (int b = 0; b < BANK_IDX_W; b++) begin
        if (i + b < LINE_ADDR_W) bank[b] ^= line[i+b];
      end
    end
    return bank;
  endfunction

  // Port input registers
  logic [L2_PORTS-1:0] in_valid;
  logic [L2_PORTS-1:0] in_ready;
  l2_req_t in_req[L2_PORTS];
  bank_idx_t in_bank[L2_PORTS];
  logic [L2_PORTS-1:0] in_take;

  // Bank side of the crossbars
  logic [L2_PORTS-1:0] bank_port_req[L2_BANKS];
  logic [L2_PORTS-1:0] bank_port_grant[L2_BANKS];
  port_idx_t bank_port_idx[L2_BANKS];
  logic [L2_BANKS-1:0] bank_req_valid;
  logic [L2_BANKS-1:0] bank_req_ready;
  l2_req_t bank_req[L2_BANKS];
  logic [L2_BANKS-1:0] bank_resp_valid;
  logic [L2_BANKS-1:0] bank_resp_ready;
  l2_resp_t bank_resp[L2_BANKS];
  port_idx_t bank_resp_port[L2_BANKS];

  // Port side of the response crossbar
  logic [L2_BANKS-1:0] port_bank_req[L2_PORTS];
  logic [L2_BANKS-1:0] port_bank_grant[L2_PORTS];
  bank_idx_t port_bank_idx[L2_PORTS];
  logic [L2_PORTS-1:0] port_any;
  logic [L2_PORTS-1:0] port_ready;
  l2_resp_t port_resp[L2_PORTS];

  logic init_done_r;
  logic sweep_done_r;

  for (genvar p = 0; p < L2_PORTS; p++) begin : g_in
    txd_pipe_reg #(
        .WIDTH($bits(l2_req_t))
    ) u_in_reg (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (i_req_valid[p] && init_done_r && i_rst_n),
        .o_in_ready (in_ready[p]),
        .i_in_data  (i_req[p]),
        .o_out_valid(in_valid[p]),
        .i_out_ready(in_take[p]),
        .o_out_data (in_req[p])
    );
    assign o_req_ready[p] = in_ready[p] && init_done_r && i_rst_n;
    assign in_bank[p] = bank_of(in_req[p].line);
  end

  // Take a port's request when its bank accepts it
  always_comb begin
    for (int p = 0; p < L2_PORTS; p++) begin
      in_take[p] = 1'b0;
      for (int b = 0; b < L2_BANKS; b++) begin
        if (bank_port_grant[b][p] && bank_req_ready[b]) in_take[p] = 1'b1;
      end
    end
  end

  // Request crossbar: one rotating grant per bank
  for (genvar b = 0; b < L2_BANKS; b++) begin : g_bank
    always_comb begin
      for (int p = 0; p < L2_PORTS; p++) begin
        bank_port_req[b][p] = in_valid[p] && in_bank[p] == bank_idx_t'(b);
      end
    end

    txd_rr_arb #(
        .N(L2_PORTS)
    ) u_req_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (bank_port_req[b]),
        .i_advance  (bank_req_ready[b]),
        .o_grant    (bank_port_grant[b]),
        .o_grant_idx(bank_port_idx[b]),
        .o_valid    (bank_req_valid[b])
    );

    always_comb begin
      bank_req[b] = '0;
      for (int p = 0; p < L2_PORTS; p++) begin
        if (bank_port_grant[b][p]) bank_req[b] = in_req[p];
      end
    end

    txd_l2_bank #(
        .PORT_W(PORT_W)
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
        .o_stat_miss        (o_stat_miss[b]),
        .o_stat_mshr_full   (o_stat_mshr_full[b])
    );
  end

  // Response crossbar: the grant holds while the port stalls
  for (genvar p = 0; p < L2_PORTS; p++) begin : g_out
    always_comb begin
      for (int b = 0; b < L2_BANKS; b++) begin
        port_bank_req[p][b] = bank_resp_valid[b] && bank_resp_port[b] == port_idx_t'(p);
      end
    end

    txd_rr_arb #(
        .N(L2_BANKS)
    ) u_resp_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (port_bank_req[p]),
        .i_advance  (port_any[p] && port_ready[p]),
        .o_grant    (port_bank_grant[p]),
        .o_grant_idx(port_bank_idx[p]),
        .o_valid    (port_any[p])
    );

    assign port_resp[p] = bank_resp[port_bank_idx[p]];

    // Register the response of each port. The crossbar of eight banks and the
    // wires to the cluster each take most of a cycle at full size.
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

  always_comb begin
    for (int b = 0; b < L2_BANKS; b++) begin
      bank_resp_ready[b] = 1'b0;
      for (int p = 0; p < L2_PORTS; p++) begin
        if (port_bank_grant[p][b] && port_ready[p]) bank_resp_ready[b] = 1'b1;
      end
    end
  end

  // Ready one cycle after reset, because line state is held in flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      sweep_done_r <= 1'b0;
    end else begin
      init_done_r  <= 1'b1;
      sweep_done_r <= i_sweep;
    end
  end

  assign o_init_done  = init_done_r;
  assign o_sweep_done = sweep_done_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < L2_PORTS; p++) begin : g_assert
    l2_resp_t resp_last_r;
    always_ff @(posedge i_clk) resp_last_r <= o_resp[p];
    a_resp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_resp_valid[p] && !i_resp_ready[p] |=> o_resp_valid[p] && o_resp[p] == resp_last_r)
    else $error("txd_l2: response changed while stalled");
    a_pick_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_any[p] |-> |(port_bank_grant[p] & port_bank_req[p]))
    else $error("txd_l2: response taken from an empty bank");
  end
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_req_ready == '0 && o_mem_rd_resp_ready == '0)
  else $error("txd_l2: request ready in reset");
  a_sweep_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |=> o_sweep_done)
  else $error("txd_l2: sweep not acknowledged");
`endif

endmodule
