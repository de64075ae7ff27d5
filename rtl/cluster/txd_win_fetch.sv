// Window fetch ports

module txd_win_fetch
  import txd_pkg::*;
#(
    parameter bit PAGE_REPORTS = 1'b0
) (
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

    // Windows that finish a page, for the page position reports
    input  logic [WIN_PORTS-1:0] i_cross_credit,
    output logic [WIN_PORTS-1:0] o_cross_sent,
    output logic [WIN_PORTS-1:0] o_cross_valid,
    output logic [WIN_TAG_W-1:0] o_cross_tag   [WIN_PORTS],

    output logic [1:0] o_fetch_stat
);

  // Lane l uses port l mod WIN_PORTS, so a lane gets at most one window a cycle
  localparam int PORT_LANES = NUM_LANES / WIN_PORTS;
  localparam int PORT_LANE_W = (PORT_LANES > 1) ? $clog2(PORT_LANES) : 1;
  localparam logic [7:0] PAGE_LAST_WINDOW = 8'(PAGE_BYTES - WINDOW_BYTES);
  localparam int CROSS_DEPTH = 4;

  logic     [WIN_PORTS-1:0] req_valid_r;
  logic     [WIN_PORTS-1:0] req_cross_r;
  logic     [WIN_PORTS-1:0] req_fire;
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
    assign load = grant_valid && (!req_valid_r[p] || req_fire[p]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_valid_r[p] <= 1'b0;
        req_cross_r[p] <= 1'b0;
      end else if (!req_valid_r[p] || req_fire[p]) begin
        req_valid_r[p] <= grant_valid;
        req_cross_r[p] <= grant_valid && PAGE_REPORTS && (i_fetch_offset[lane] >= PAGE_LAST_WINDOW);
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

    // Hold a window that finishes a page until its report has room. The
    // credit only rises while the request waits, so the valid never falls.
    assign o_win_req_valid[p] = req_valid_r[p] && (!req_cross_r[p] || i_cross_credit[p]);
    assign o_win_req[p]       = req_r[p];
    assign req_fire[p]        = o_win_req_valid[p] && i_win_req_ready[p];
    assign o_cross_sent[p]    = req_fire[p] && req_cross_r[p];

    // Mark the responses of those windows, which return in request order
    if (PAGE_REPORTS) begin : g_cross
      logic                             cross_head;
      logic                             cross_in_ready;
      logic                             cross_out_valid;
      logic [$clog2(CROSS_DEPTH+1)-1:0] cross_level;

      txd_fifo #(
          .WIDTH(1),
          .DEPTH(CROSS_DEPTH)
      ) u_cross_fifo (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_in_valid (req_fire[p]),
          .o_in_ready (cross_in_ready),
          .i_in_data  (req_cross_r[p]),
          .o_out_valid(cross_out_valid),
          .i_out_ready(i_win_resp_valid[p]),
          .o_out_data (cross_head),
          .o_level    (cross_level)
      );

      assign o_cross_valid[p] = i_win_resp_valid[p] && cross_head;
      assign o_cross_tag[p]   = i_win_resp[p].tag;

`ifndef SYNTHESIS
      a_cross_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fire[p] |-> cross_in_ready)
      else $error("txd_win_fetch: more windows in flight than marks");
      a_cross_resp :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_win_resp_valid[p] |-> cross_out_valid && cross_level != '0)
      else $error("txd_win_fetch: window returned without a request");
`endif
    end else begin : g_no_cross
      assign o_cross_valid[p] = 1'b0;
      assign o_cross_tag[p]   = '0;
    end

`ifndef SYNTHESIS
    lane_t resp_lane;
    assign resp_lane = i_win_resp[p].tag[WIN_TAG_W-1:ENTRY_W];

    // Keep the last request by hand, because Verilator 5.052 loads the $stable
    // history of both ports from port 0
    win_req_t past_req;
    always_ff @(posedge i_clk) begin
      past_req <= req_r[p];
    end

    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_win_req_valid[p] && !i_win_req_ready[p] |=> o_win_req_valid[p] && req_r[p] === past_req)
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
  assign o_fetch_stat = 2'($countones(req_fire));

`ifndef SYNTHESIS
  initial begin
    assert (NUM_LANES % WIN_PORTS == 0)
    else $fatal(1, "txd_win_fetch: lanes must divide among the window ports");
  end
`endif

endmodule
