// Window fetch ports

module txd_win_fetch
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic   [NUM_LANES-1:0] i_fetch_valid,
    input  entry_t                 i_fetch_entry    [NUM_LANES],
    input  page_t                  i_fetch_cur_page [NUM_LANES],
    input  page_t                  i_fetch_next_page[NUM_LANES],
    input  logic   [          7:0] i_fetch_offset   [NUM_LANES],
    output logic   [NUM_LANES-1:0] o_fetch_taken,

    output logic      [WIN_PORTS-1:0] o_win_req_valid,
    input  logic      [WIN_PORTS-1:0] i_win_req_ready,
    output win_req_t                  o_win_req       [WIN_PORTS],
    input  logic      [WIN_PORTS-1:0] i_win_resp_valid,
    input  win_resp_t                 i_win_resp      [WIN_PORTS],

    output logic   [NUM_LANES-1:0] o_win_valid,
    output entry_t                 o_win_entry    [NUM_LANES],
    output logic   [ WINDOW_W-1:0] o_win_data     [NUM_LANES],
    output page_t                  o_win_next_link[NUM_LANES],

    output logic [1:0] o_fetch_stat
);

  // Lane l uses port l mod WIN_PORTS, so a lane gets at most one window a cycle
  localparam int PORT_LANES = NUM_LANES / WIN_PORTS;
  localparam int PORT_LANE_W = (PORT_LANES > 1) ? $clog2(PORT_LANES) : 1;

  logic     [WIN_PORTS-1:0] req_valid_r;
  win_req_t                 req_r       [WIN_PORTS];

  for (genvar p = 0; p < WIN_PORTS; p++) begin : g_port
    logic  [ PORT_LANES-1:0] lane_req;
    logic  [ PORT_LANES-1:0] grant;
    logic  [PORT_LANE_W-1:0] grant_idx;
    logic                    grant_valid;
    logic                    load;
    lane_t                   lane;

    for (genvar i = 0; i < PORT_LANES; i++) begin : g_lane
      assign lane_req[i] = i_fetch_valid[i*WIN_PORTS+p];
      assign o_fetch_taken[i*WIN_PORTS+p] = load && grant[i];
    end

    // Pick a lane in rotation whenever the request register frees
    txd_rr_arb #(
        .N(PORT_LANES)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (lane_req),
        .i_advance  (load),
        .o_grant    (grant),
        .o_grant_idx(grant_idx),
        .o_valid    (grant_valid)
    );

    assign lane = LANE_W'(int'(grant_idx) * WIN_PORTS + p);
    assign load = grant_valid && (!req_valid_r[p] || i_win_req_ready[p]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_valid_r[p] <= 1'b0;
      end else if (!req_valid_r[p] || i_win_req_ready[p]) begin
        req_valid_r[p] <= grant_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (load) begin
        req_r[p].cur_page  <= i_fetch_cur_page[lane];
        req_r[p].next_page <= i_fetch_next_page[lane];
        req_r[p].offset    <= i_fetch_offset[lane];
        req_r[p].tag       <= {lane, i_fetch_entry[lane]};
      end
    end

    assign o_win_req_valid[p] = req_valid_r[p];
    assign o_win_req[p]       = req_r[p];

`ifndef SYNTHESIS
    win_req_t req_data;
    lane_t    resp_lane;
    assign req_data  = req_r[p];
    assign resp_lane = i_win_resp[p].tag[WIN_TAG_W-1:ENTRY_W];

    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_valid_r[p] && !i_win_req_ready[p] |=> req_valid_r[p] && $stable(
        req_data
    ))
    else $error("txd_win_fetch: request changed while stalled");

    a_resp_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_win_resp_valid[p] |-> (int'(resp_lane) & (WIN_PORTS - 1)) == p)
    else $error("txd_win_fetch: window returned on the wrong port");
`endif
  end

  // Route each window to its lane
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_resp
    localparam int P = l % WIN_PORTS;
    assign o_win_valid[l] = i_win_resp_valid[P]
        && (i_win_resp[P].tag[WIN_TAG_W-1:ENTRY_W] == LANE_W'(l));
    assign o_win_entry[l] = i_win_resp[P].tag[ENTRY_W-1:0];
    assign o_win_data[l] = i_win_resp[P].data;
    assign o_win_next_link[l] = i_win_resp[P].next_link;
  end

  // Count both ports, which can start a fetch in the same cycle
  assign o_fetch_stat = 2'($countones(o_win_req_valid & i_win_req_ready));

`ifndef SYNTHESIS
  initial begin
    assert (NUM_LANES % WIN_PORTS == 0)
    else $fatal(1, "txd_win_fetch: lanes must divide among the window ports");
  end
`endif

endmodule
