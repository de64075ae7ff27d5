// Payload buffer: 16 banks of 64-byte rows and the page links

module txd_payload_buf
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Ingress rows and links
    input logic i_pb_wr_valid,
    output logic o_pb_wr_ready,
    input pb_wr_t i_pb_wr,
    input logic i_pb_link_wr_valid,
    input pb_link_wr_t i_pb_link_wr,
    // Egress row reads
    input logic i_rd_req_valid,
    output logic o_rd_req_ready,
    input pb_rd_req_t i_rd_req,
    output logic o_rd_resp_valid,
    output pb_rd_resp_t o_rd_resp,
    // Window fetch, per cluster and port
    input logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] i_win_req_valid,
    output logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] o_win_req_ready,
    input win_req_t i_win_req[NUM_CLUSTERS][WIN_PORTS],
    output logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] o_win_resp_valid,
    output win_resp_t o_win_resp[NUM_CLUSTERS][WIN_PORTS]
);

  // Every response leaves exactly three cycles after its request is taken:
  // arbitration, bank access, then row select and byte alignment.

  localparam int BANK_ROWS = NUM_PAGES * ROWS_PER_PAGE / PB_BANKS;
  localparam int BANK_ADDR_W = PAGE_W - 2;
  localparam int BANK_W = $clog2(PB_BANKS);
  localparam int NUM_WIN = NUM_CLUSTERS * WIN_PORTS;
  localparam int WIN_IDX_W = (NUM_WIN > 1) ? $clog2(NUM_WIN) : 1;
  localparam int BYTE_SEL_W = $clog2(ROW_BYTES);
  localparam int CROSS_START = ROW_BYTES - WINDOW_BYTES;
  localparam int STREAM_HOLD_AFTER = 4;
  localparam int WAIT_W = $clog2(STREAM_HOLD_AFTER + 1);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [PB_BANKS-1:0] bank_mask_t;
  typedef logic [ROW_BYTES*8-1:0] row_t;

  typedef struct packed {
    logic                  valid;
    bank_t                 bank0;
    bank_t                 bank1;
    logic [BYTE_SEL_W-1:0] byte_sel;
    logic [WIN_TAG_W-1:0]  tag;
  } win_meta_t;

  typedef struct packed {
    logic  valid;
    bank_t bank;
  } rd_meta_t;

  logic                       ready_r;

  // Request decode
  bank_t                      wr_bank;
  bank_t                      rd_bank;
  logic                       rd_grant;
  bank_mask_t                 stream_mask;
  win_req_t                   win_req     [ NUM_WIN];
  logic       [  NUM_WIN-1:0] win_valid;
  bank_t                      win_bank0   [ NUM_WIN];
  bank_t                      win_bank1   [ NUM_WIN];
  bank_addr_t                 win_addr0   [ NUM_WIN];
  bank_addr_t                 win_addr1   [ NUM_WIN];
  bank_mask_t                 win_mask    [ NUM_WIN];
  logic       [  NUM_WIN-1:0] win_grant;
  logic       [  NUM_WIN-1:0] win_higher  [ NUM_WIN];
  logic       [WIN_IDX_W-1:0] top_r;
  logic       [   WAIT_W-1:0] top_wait_r;
  logic                       stream_hold;

  // Bank commands
  logic       [ PB_BANKS-1:0] bank_en;
  logic       [ PB_BANKS-1:0] bank_we;
  bank_addr_t                 bank_addr   [PB_BANKS];
  logic       [ PB_BANKS-1:0] bank_en_r;
  logic       [ PB_BANKS-1:0] bank_we_r;
  bank_addr_t                 bank_addr_r [PB_BANKS];
  row_t                       wr_data_r;
  row_t                       bank_rdata  [PB_BANKS];

  // Response pipeline
  rd_meta_t                   rd_meta_r;
  rd_meta_t                   rd_meta_rr;
  page_t                      rd_page_r;
  win_meta_t                  win_meta_r  [ NUM_WIN];
  win_meta_t                  win_meta_rr [ NUM_WIN];
  page_t                      win_next_r  [ NUM_WIN];
  page_t                      win_link    [ NUM_WIN];
  page_t                      rd_link;

  assign o_pb_wr_ready = ready_r && !stream_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Stream ports come first: the ingress write, then the egress read. A
  // stream moves to another bank every row, so a window usually gets its
  // bank within a few cycles, and the streams keep 64 bytes a cycle each.
  assign wr_bank = pb_bank(i_pb_wr.page, i_pb_wr.row);
  assign rd_bank = pb_bank(i_rd_req.page, i_rd_req.row);
  assign o_rd_req_ready = ready_r && !stream_hold && !(i_pb_wr_valid && (wr_bank == rd_bank));
  assign rd_grant = i_rd_req_valid && o_rd_req_ready;

  always_comb begin
    stream_mask = '0;
    if (i_pb_wr_valid && o_pb_wr_ready) stream_mask[wr_bank] = 1'b1;
    if (rd_grant) stream_mask[rd_bank] = 1'b1;
  end

  // Window banks: the second row is the next row, or row 0 of the next page
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_win_flat
    for (genvar p = 0; p < WIN_PORTS; p++) begin : g_port
      assign win_req[c*WIN_PORTS+p] = i_win_req[c][p];
      assign win_valid[c*WIN_PORTS+p] = i_win_req_valid[c][p];
      assign o_win_req_ready[c][p] = win_grant[c*WIN_PORTS+p];
    end
  end

  for (genvar q = 0; q < NUM_WIN; q++) begin : g_win_decode
    logic  [ROW_W-1:0] row0;
    logic              crossing;
    page_t             page1;
    logic  [ROW_W-1:0] row1;

    assign row0 = win_req[q].offset[7:BYTE_SEL_W];
    assign crossing = (win_req[q].offset[BYTE_SEL_W-1:0] > BYTE_SEL_W'(CROSS_START));
    assign page1 = (row0 == '1) ? win_req[q].next_page : win_req[q].cur_page;
    assign row1 = row0 + 1'b1;
    assign win_bank0[q] = pb_bank(win_req[q].cur_page, row0);
    assign win_bank1[q] = pb_bank(page1, row1);
    assign win_addr0[q] = win_req[q].cur_page[PAGE_W-1:2];
    assign win_addr1[q] = page1[PAGE_W-1:2];

    always_comb begin
      win_mask[q] = '0;
      win_mask[q][win_bank0[q]] = 1'b1;
      if (crossing) win_mask[q][win_bank1[q]] = 1'b1;
    end
  end

  // Rotating order among window ports, starting at top_r
  always_comb begin
    for (int q = 0; q < NUM_WIN; q++) begin
      for (int j = 0; j < NUM_WIN; j++) begin
        int rank_q;
        int rank_j;
        rank_q = (q >= int'(top_r)) ? q - int'(top_r) : q + NUM_WIN - int'(top_r);
        rank_j = (j >= int'(top_r)) ? j - int'(top_r) : j + NUM_WIN - int'(top_r);
        win_higher[q][j] = (rank_j < rank_q);
      end
    end
  end

  // A window loses to any higher requester on one of its banks, granted or not
  always_comb begin
    for (int q = 0; q < NUM_WIN; q++) begin
      logic blocked;
      blocked = ((win_mask[q] & stream_mask) != '0);
      for (int j = 0; j < NUM_WIN; j++) begin
        if (win_higher[q][j] && win_valid[j] && ((win_mask[q] & win_mask[j]) != '0)) begin
          blocked = 1'b1;
        end
      end
      win_grant[q] = ready_r && win_valid[q] && !blocked;
    end
  end

  // Move the top past a served or idle port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_r <= '0;
    end else if (win_grant[top_r] || !win_valid[top_r]) begin
      top_r <= (top_r == WIN_IDX_W'(NUM_WIN - 1)) ? '0 : top_r + 1'b1;
    end
  end

  // Hold both stream ports for a cycle once the top window has waited
  // STREAM_HOLD_AFTER cycles. Short packets keep the streams on the row-0
  // banks, which could otherwise shut a window out for as long as they last.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_wait_r <= '0;
    end else if (win_valid[top_r] && !win_grant[top_r]) begin
      top_wait_r <= stream_hold ? top_wait_r : top_wait_r + 1'b1;
    end else begin
      top_wait_r <= '0;
    end
  end

  assign stream_hold = (top_wait_r == WAIT_W'(STREAM_HOLD_AFTER));

  // Bank commands from the grants
  always_comb begin
    for (int b = 0; b < PB_BANKS; b++) begin
      bank_en[b]   = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = '0;
      if (i_pb_wr_valid && o_pb_wr_ready && (wr_bank == bank_t'(b))) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = bank_addr[b] | i_pb_wr.page[PAGE_W-1:2];
      end
      if (rd_grant && (rd_bank == bank_t'(b))) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = bank_addr[b] | i_rd_req.page[PAGE_W-1:2];
      end
      for (int q = 0; q < NUM_WIN; q++) begin
        if (win_grant[q] && win_mask[q][b]) begin
          bank_en[b] = 1'b1;
          bank_addr[b] = bank_addr[b] | ((win_bank0[q] == bank_t'(b)) ? win_addr0[q] : win_addr1[q]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_en_r <= '0;
      bank_we_r <= '0;
    end else begin
      bank_en_r <= bank_en;
      bank_we_r <= bank_we;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < PB_BANKS; b++) begin
      bank_addr_r[b] <= bank_addr[b];
    end
    if (i_pb_wr_valid && o_pb_wr_ready) begin
      wr_data_r <= i_pb_wr.data;
    end
  end

  // Banks
  for (genvar b = 0; b < PB_BANKS; b++) begin : g_bank
    txd_ram_1rw #(
        .WIDTH(ROW_BYTES * 8),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en_r[b]),
        .i_we   (bank_we_r[b]),
        .i_addr (bank_addr_r[b]),
        .i_wdata(wr_data_r),
        .o_rdata(bank_rdata[b])
    );
  end

  // Link table, one copy per reader. The ingress writes a link before the
  // segment is handed out, so no read ever meets the write of its own page.
  for (genvar q = 0; q < NUM_WIN; q++) begin : g_win_link
    txd_ram_1r1w #(
        .WIDTH(PAGE_W),
        .DEPTH(NUM_PAGES)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_pb_link_wr_valid),
        .i_waddr(i_pb_link_wr.page),
        .i_wdata(i_pb_link_wr.next),
        .i_re   (win_meta_r[q].valid),
        .i_raddr(win_next_r[q]),
        .o_rdata(win_link[q])
    );
  end

  txd_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(NUM_PAGES)
  ) u_rd_link_ram (
      .i_clk  (i_clk),
      .i_we   (i_pb_link_wr_valid),
      .i_waddr(i_pb_link_wr.page),
      .i_wdata(i_pb_link_wr.next),
      .i_re   (rd_meta_r.valid),
      .i_raddr(rd_page_r),
      .o_rdata(rd_link)
  );

  // Request metadata through the bank access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_meta_r  <= '0;
      rd_meta_rr <= '0;
      for (int q = 0; q < NUM_WIN; q++) begin
        win_meta_r[q]  <= '0;
        win_meta_rr[q] <= '0;
      end
    end else begin
      rd_meta_r  <= '{valid: rd_grant, bank: rd_bank};
      rd_meta_rr <= rd_meta_r;
      for (int q = 0; q < NUM_WIN; q++) begin
        win_meta_r[q] <= '{
            valid: win_grant[q],
            bank0: win_bank0[q],
            bank1: win_bank1[q],
            byte_sel: win_req[q].offset[BYTE_SEL_W-1:0],
            tag: win_req[q].tag
        };
        win_meta_rr[q] <= win_meta_r[q];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_page_r <= i_rd_req.page;
    for (int q = 0; q < NUM_WIN; q++) begin
      win_next_r[q] <= win_req[q].next_page;
    end
  end

  // Row select and window alignment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_resp_valid <= 1'b0;
    end else begin
      o_rd_resp_valid <= rd_meta_rr.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_rd_resp.data <= bank_rdata[rd_meta_rr.bank];
    o_rd_resp.link <= rd_link;
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_win_resp
    for (genvar p = 0; p < WIN_PORTS; p++) begin : g_port
      localparam int Q = c * WIN_PORTS + p;
      logic [2*ROW_BYTES*8-1:0] pair;

      assign pair = {bank_rdata[win_meta_rr[Q].bank1], bank_rdata[win_meta_rr[Q].bank0]};

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          o_win_resp_valid[c][p] <= 1'b0;
        end else begin
          o_win_resp_valid[c][p] <= win_meta_rr[Q].valid;
        end
      end

      always_ff @(posedge i_clk) begin
        o_win_resp[c][p].tag <= win_meta_rr[Q].tag;
        o_win_resp[c][p].data <= WINDOW_W'(pair >> (8 * win_meta_rr[Q].byte_sel));
        o_win_resp[c][p].next_link <= win_link[Q];
      end
    end
  end

`ifndef SYNTHESIS
  // Count accesses per bank
  logic [PB_BANKS-1:0] bank_multi;
  always_comb begin
    for (int b = 0; b < PB_BANKS; b++) begin
      int users;
      users = 0;
      if (i_pb_wr_valid && o_pb_wr_ready && (wr_bank == bank_t'(b))) users++;
      if (rd_grant && (rd_bank == bank_t'(b))) users++;
      for (int q = 0; q < NUM_WIN; q++) begin
        if (win_grant[q] && win_mask[q][b]) users++;
      end
      bank_multi[b] = (users > 1);
    end
  end

  a_bank_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_multi == '0)
  else $error("txd_payload_buf: two accesses granted on one bank");
  a_wr_always_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pb_wr_valid && !stream_hold |-> o_pb_wr_ready)
  else $error("txd_payload_buf: row write refused");
  a_hold_serves_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_hold && ready_r |-> win_grant[top_r])
  else $error("txd_payload_buf: stream hold did not serve the top window");
  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_req_valid && !o_rd_req_ready |=> i_rd_req_valid && $stable(
      i_rd_req
  ))
  else $error("txd_payload_buf: egress read changed while stalled");

  a_top_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) top_wait_r <= WAIT_W'(STREAM_HOLD_AFTER))
  else $error("txd_payload_buf: top window port starved");

  // Keep the last window requests by hand, because Verilator 5.052 loads the
  // $stable history of every window port from port 0
  win_req_t past_win_req[NUM_WIN];
  always_ff @(posedge i_clk) begin
    past_win_req <= win_req;
  end

  for (genvar q = 0; q < NUM_WIN; q++) begin : g_win_assert
    a_win_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        win_valid[q] && !win_grant[q] |=> win_valid[q] && win_req[q] === past_win_req[q])
    else $error("txd_payload_buf: window request changed while stalled");
  end
`endif

endmodule
