// Read-tag monitor of the DRAM master

module txd_cnt_axi_mon
  import txd_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic               [L2_BANKS-1:0] i_l2_rd_valid,
    input logic               [L2_BANKS-1:0] o_l2_rd_ready,
    input mem_rd_req_t                        i_l2_rd           [L2_BANKS],
    input logic               [L2_BANKS-1:0] o_l2_rd_resp_valid,
    input logic               [L2_BANKS-1:0] i_l2_rd_resp_ready,
    input logic                               i_ctx_rd_valid,
    input logic                               o_ctx_rd_ready,
    input mem_rd_req_t                        i_ctx_rd,
    input logic                               o_ctx_rd_resp_valid,
    input logic                               i_ctx_rd_resp_ready,
    input logic               [AXI_ID_W-1:0] o_m_axi_arid,
    input logic               [  ADDR_W-1:0] o_m_axi_araddr,
    input logic                               o_m_axi_arvalid,
    input logic                               i_m_axi_arready,
    input logic               [AXI_ID_W-1:0] i_m_axi_rid,
    input logic                               i_m_axi_rvalid,
    input logic                               o_m_axi_rready,
    input logic                               i_m_axi_rlast
);

  localparam int L2_READ = 0;
  localparam int CTX_READ = 1;
  localparam int NO_READ = 2;

  // A tag may return to the pool in the cycle after its line is handed back
  localparam int RELEASE_LAG = 2;

  // Reads taken at the request ports and not yet on AR, by line
  int unsigned to_issue[2][longint];
  int unsigned to_issue_count[2];

  // Reads on the AXI port by ID, and reads taken and not yet handed back
  int unsigned id_kind[int unsigned];
  int unsigned on_axi[2];
  int unsigned taken[2];
  longint unsigned now;
  longint unsigned released_at[$];
  bit unknown_reported;

  function automatic int kind_of(logic [ADDR_W-1:0] addr);
    longint line = longint'(addr >> LINE_OFFSET_W);
    if (to_issue[L2_READ].exists(line)) return L2_READ;
    if (to_issue[CTX_READ].exists(line)) return CTX_READ;
    return NO_READ;
  endfunction

  function automatic void take(int kind, line_addr_t line);
    longint key = longint'(line);
    to_issue[kind][key] = to_issue[kind].exists(key) ? to_issue[kind][key] + 1 : 1;
    to_issue_count[kind]++;
    taken[kind]++;
  endfunction

  function automatic void hand_back(int kind);
    if (taken[kind] == 0) begin
      txd_tb_pkg::tb_error($sformatf("%m: a %s read answered that was never taken", kind == L2_READ ? "L2" : "context"));
    end else begin
      taken[kind]--;
    end
    released_at.push_back(now);
  endfunction

  always @(posedge i_clk) begin
    now++;
    if (!i_rst_n) begin
      foreach (to_issue[k]) to_issue[k].delete();
      to_issue_count = '{0, 0};
      id_kind.delete();
      on_axi = '{0, 0};
      taken = '{0, 0};
      released_at.delete();
    end else begin
      int ar_kind;
      int unsigned l2_sure;
      int unsigned ctx_sure;
      int unsigned shared_sure;
      int unsigned may_use;
      bit l2_pending;
      bit ctx_pending;

      // Tags that are in use for certain: a tag is taken before ARVALID and freed after the read data
      ar_kind = o_m_axi_arvalid ? kind_of(o_m_axi_araddr) : NO_READ;
      l2_sure = on_axi[L2_READ] + (ar_kind == L2_READ);
      ctx_sure = on_axi[CTX_READ] + (ar_kind == CTX_READ);
      shared_sure = l2_sure + (ctx_sure > AXI_CTX_TAGS ? ctx_sure - AXI_CTX_TAGS : 0);

      // Tags that may be in use: every read taken and not yet handed back, or handed back just now
      while (released_at.size() > 0 && now - released_at[0] > RELEASE_LAG) void'(released_at.pop_front());
      may_use = taken[L2_READ] + taken[CTX_READ] + released_at.size();
      l2_pending = |i_l2_rd_valid || to_issue_count[L2_READ] > 0;
      ctx_pending = i_ctx_rd_valid || to_issue_count[CTX_READ] > 0;
      txd_tb_pkg::txd_cnt_probe::axi_cycle(l2_sure, ctx_sure,
                                           (|i_l2_rd_valid && shared_sure >= AXI_READ_TAGS - AXI_CTX_TAGS)
                                           || ((|i_l2_rd_valid || i_ctx_rd_valid)
                                               && l2_sure + ctx_sure >= AXI_READ_TAGS),
                                           (l2_pending && may_use >= AXI_READ_TAGS - AXI_CTX_TAGS)
                                           || (ctx_pending && may_use >= AXI_READ_TAGS));

      // Take new reads at the request ports
      for (int b = 0; b < L2_BANKS; b++) begin
        if (i_l2_rd_valid[b] && o_l2_rd_ready[b]) take(L2_READ, i_l2_rd[b].line);
      end
      if (i_ctx_rd_valid && o_ctx_rd_ready) take(CTX_READ, i_ctx_rd.line);

      // Move an issued read onto the AXI port
      if (o_m_axi_arvalid && i_m_axi_arready) begin
        if (ar_kind == NO_READ) begin
          if (!unknown_reported) begin
            txd_tb_pkg::tb_error($sformatf("%m: read of 0x%0h issued that no request port asked for", o_m_axi_araddr));
          end
          unknown_reported = 1'b1;
        end else begin
          longint line = longint'(o_m_axi_araddr >> LINE_OFFSET_W);
          if (--to_issue[ar_kind][line] == 0) to_issue[ar_kind].delete(line);
          to_issue_count[ar_kind]--;
          on_axi[ar_kind]++;
          id_kind[o_m_axi_arid] = ar_kind;
        end
      end
      if (i_m_axi_rvalid && o_m_axi_rready && i_m_axi_rlast) begin
        if (!id_kind.exists(i_m_axi_rid)) begin
          txd_tb_pkg::tb_error($sformatf("%m: read data for ID %0d with no read outstanding", i_m_axi_rid));
        end else begin
          on_axi[id_kind[i_m_axi_rid]]--;
          id_kind.delete(i_m_axi_rid);
        end
      end
      if (on_axi[L2_READ] + on_axi[CTX_READ] > AXI_READ_TAGS) begin
        txd_tb_pkg::tb_error($sformatf("%m: %0d reads outstanding, above the %0d read tags",
                                       on_axi[L2_READ] + on_axi[CTX_READ], AXI_READ_TAGS));
      end
      if (on_axi[L2_READ] > AXI_READ_TAGS - AXI_CTX_TAGS) begin
        txd_tb_pkg::tb_error($sformatf("%m: %0d L2 reads outstanding, above the %0d tags they may use",
                                       on_axi[L2_READ], AXI_READ_TAGS - AXI_CTX_TAGS));
      end

      // Hand lines back to the banks and the context manager
      for (int b = 0; b < L2_BANKS; b++) begin
        if (o_l2_rd_resp_valid[b] && i_l2_rd_resp_ready[b]) hand_back(L2_READ);
      end
      if (o_ctx_rd_resp_valid && i_ctx_rd_resp_ready) hand_back(CTX_READ);
    end
  end

endmodule

bind txd_axi_master txd_cnt_axi_mon u_cnt_axi_mon (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_l2_rd_valid      (i_l2_rd_valid),
    .o_l2_rd_ready      (o_l2_rd_ready),
    .i_l2_rd            (i_l2_rd),
    .o_l2_rd_resp_valid (o_l2_rd_resp_valid),
    .i_l2_rd_resp_ready (i_l2_rd_resp_ready),
    .i_ctx_rd_valid     (i_ctx_rd_valid),
    .o_ctx_rd_ready     (o_ctx_rd_ready),
    .i_ctx_rd           (i_ctx_rd),
    .o_ctx_rd_resp_valid(o_ctx_rd_resp_valid),
    .i_ctx_rd_resp_ready(i_ctx_rd_resp_ready),
    .o_m_axi_arid       (o_m_axi_arid),
    .o_m_axi_araddr     (o_m_axi_araddr),
    .o_m_axi_arvalid    (o_m_axi_arvalid),
    .i_m_axi_arready    (i_m_axi_arready),
    .i_m_axi_rid        (i_m_axi_rid),
    .i_m_axi_rvalid     (i_m_axi_rvalid),
    .o_m_axi_rready     (o_m_axi_rready),
    .i_m_axi_rlast      (i_m_axi_rlast)
);
