// Flow context cache

module txd_ctx_cache
  import txd_pkg::*;
  import txd_fcm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_ready,
    input  logic                           i_sweep,
    input  logic         [SWEEP_ROW_W-1:0] i_sweep_row,
    input  logic                           i_start_valid,
    output logic                           o_start_ready,
    input  seg_desc_t                      i_start,
    output logic                           o_hit_valid,
    input  logic                           i_hit_ready,
    output ctx_hit_t                       o_hit,
    input  logic                           i_commit_req,
    output logic                           o_commit_gnt,
    input  ctx_commit_t                    i_commit,
    input  logic                           i_save_valid,
    input  ctx_idx_t                       i_save_idx,
    input  gidx_t                          i_save_gidx,
    input  state_t                         i_save_state,
    input  ctx_idx_t                       i_close_idx,
    input  logic                           i_idle_valid,
    input  logic                           i_seg_drained_valid,
    input  ctx_idx_t                       i_seg_drained,
    output logic                           o_ctx_rd_valid,
    input  logic                           i_ctx_rd_ready,
    output mem_rd_req_t                    o_ctx_rd,
    input  logic                           i_ctx_rd_resp_valid,
    output logic                           o_ctx_rd_resp_ready,
    input  mem_rd_resp_t                   i_ctx_rd_resp,
    output logic                           o_ctx_wr_valid,
    input  logic                           i_ctx_wr_ready,
    output mem_wr_req_t                    o_ctx_wr,
    input  logic                           i_ctx_wr_resp_valid,
    output logic                           o_ctx_wr_resp_ready,
    input  mem_wr_resp_t                   i_ctx_wr_resp,
    input  addr_t                          i_ctx_base,
    input  logic         [            4:0] i_ctx_flows,
    input  logic                           i_ctx_clear_start,
    output logic                           o_ctx_clear_done,
    output logic                           o_miss,
    output logic                           o_writeback,
    output logic                           o_read_err,
    output flow_id_t                       o_read_err_flow,
    output logic                           o_write_err
);

  localparam int HIT_DEPTH = 8;
  localparam int HIT_LEVEL_W = $clog2(HIT_DEPTH + 1);
  localparam int RDQ_LEVEL_W = $clog2(CTX_MISSES + 1);
  localparam int BODY_W = $bits(ctx_body_t);

  // Lookup results
  logic look_re;
  set_t look_set;
  freed_row_t look_freed;
  cleared_row_t look_cleared;
  logic s1_valid;
  logic found;
  logic found_read;
  seg_desc_t found_desc;
  ctx_idx_t found_idx;
  logic found_read_err;
  logic found_write_err;
  logic found_failed;
  logic install;
  miss_id_t install_id;
  logic writeback;
  ctx_idx_t writeback_idx;
  flow_id_t writeback_flow;
  logic misses_busy;
  logic hit_room;
  line_addr_t base_line;

  // Read stages
  logic s2_valid_r;
  logic s2_read_r;
  seg_desc_t s2_desc_r;
  logic s2_read_err_r;
  logic s2_write_err_r;
  ctx_idx_t s2_idx_r;
  logic s2_failed_r;
  logic s3_valid_r;
  seg_desc_t s3_desc_r;
  logic s3_read_err_r;
  logic s3_write_err_r;
  ctx_idx_t s3_idx_r;
  logic s3_failed_r;

  // Write-back side
  logic wb_free_any;
  logic wb_req;
  logic wb_rd;
  ctx_idx_t wb_rd_idx;
  logic wb_starved_r;
  logic wb_resp_valid;
  logic wb_resp_take;
  wb_resp_t wb_resp;

  // RAM ports
  logic ram_re;
  ctx_idx_t ram_raddr;
  ctx_body_t body_rdata;
  state_list_t states_rdata;
  logic body_we;
  ctx_idx_t body_waddr;
  ctx_body_t body_wdata;
  logic [MAX_FLOW_GROUPS-1:0] state_we;
  ctx_idx_t state_waddr[MAX_FLOW_GROUPS];
  state_list_t state_wdata;

  // Queues
  logic hit_in_ready;
  logic [HIT_LEVEL_W-1:0] hit_level;
  ctx_hit_t hit_in;
  logic rdq_in_ready;
  logic [RDQ_LEVEL_W-1:0] rdq_level;
  mem_rd_req_t rdq_in;

  // Fill and write responses
  logic fill;
  miss_id_t fill_id;
  ctx_idx_t fill_idx;
  flow_id_t fill_flow;
  // The reserved fields of the DRAM format are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t fill_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign base_line = i_ctx_base[ADDR_W-1:LINE_OFFSET_W];

  // The lookup never stalls, so selection waits for room at the far end instead
  assign hit_room = (32'(hit_level) + 32'(s1_valid) + 32'(s2_valid_r) + 32'(s3_valid_r)) <
      HIT_DEPTH;

  txd_ctx_lookup u_lookup (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_run            (i_ready),
      .i_sweep          (i_sweep),
      .i_sweep_row      (i_sweep_row),
      .i_start_valid    (i_start_valid),
      .o_start_ready    (o_start_ready),
      .i_start          (i_start),
      .i_hit_room       (hit_room),
      .i_hold           (wb_starved_r),
      .i_wb_resp_valid  (wb_resp_valid),
      .o_wb_resp_take   (wb_resp_take),
      .i_wb_resp        (wb_resp),
      .i_wb_free_any    (wb_free_any),
      .i_drained_valid  (i_seg_drained_valid),
      .i_drained        (i_seg_drained),
      .i_look_freed     (look_freed),
      .i_look_cleared   (look_cleared),
      .o_look_re        (look_re),
      .o_look_set       (look_set),
      .o_s1_valid       (s1_valid),
      .o_found          (found),
      .o_found_read     (found_read),
      .o_found_desc     (found_desc),
      .o_found_idx      (found_idx),
      .o_found_read_err (found_read_err),
      .o_found_write_err(found_write_err),
      .o_found_failed   (found_failed),
      .o_install        (install),
      .o_install_id     (install_id),
      .o_writeback      (writeback),
      .o_writeback_idx  (writeback_idx),
      .o_writeback_flow (writeback_flow),
      .i_fill           (fill),
      .i_fill_id        (fill_id),
      .i_fill_err       (i_ctx_rd_resp.err),
      .o_fill_idx       (fill_idx),
      .o_fill_flow      (fill_flow),
      .o_misses_busy    (misses_busy)
  );

  txd_ctx_pins u_pins (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sweep        (i_sweep),
      .i_sweep_row    (i_sweep_row),
      .i_drained_valid(i_seg_drained_valid),
      .i_drained      (i_seg_drained),
      .i_idle_valid   (i_idle_valid),
      .i_idle_idx     (i_close_idx),
      .i_look_re      (look_re),
      .i_look_set     (look_set),
      .o_look_freed   (look_freed),
      .o_look_cleared (look_cleared)
  );

  // Register the read stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_starved_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s2_read_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      wb_starved_r <= wb_req && !wb_rd && !wb_starved_r;
      s2_valid_r <= found;
      s2_read_r <= found_read;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (found) begin
      s2_desc_r <= found_desc;
      s2_read_err_r <= found_read_err;
      s2_write_err_r <= found_write_err;
      s2_idx_r <= found_idx;
      s2_failed_r <= found_failed;
    end
    if (s2_valid_r) begin
      s3_desc_r <= s2_desc_r;
      s3_read_err_r <= s2_read_err_r;
      s3_write_err_r <= s2_write_err_r;
      s3_idx_r <= s2_idx_r;
      s3_failed_r <= s2_failed_r;
    end
  end

  // Read the context RAMs a cycle after the lookup, which keeps the tag compare
  // off the RAM address. Write-backs take the port when the lookup leaves it idle.
  assign wb_rd = wb_req && !s2_read_r;
  assign ram_re = wb_rd || s2_read_r;
  assign ram_raddr = s2_read_r ? s2_idx_r : wb_rd_idx;

  txd_ram_1r1w #(
      .WIDTH(BODY_W),
      .DEPTH(CTX_ENTRIES)
  ) u_body_ram (
      .i_clk  (i_clk),
      .i_we   (body_we),
      .i_waddr(body_waddr),
      .i_wdata(body_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(body_rdata)
  );

  for (genvar g = 0; g < MAX_FLOW_GROUPS; g++) begin : g_state_ram
    txd_ram_1r1w #(
        .WIDTH(STATE_W),
        .DEPTH(CTX_ENTRIES)
    ) u_state_ram (
        .i_clk  (i_clk),
        .i_we   (state_we[g]),
        .i_waddr(state_waddr[g]),
        .i_wdata(state_wdata[g]),
        .i_re   (ram_re),
        .i_raddr(ram_raddr),
        .o_rdata(states_rdata[g])
    );
  end

  // Fill from DRAM, taking the half of the line that holds the flow
  assign fill_id = miss_id_t'(i_ctx_rd_resp.tag);
  assign o_ctx_rd_resp_ready = i_ready && !i_save_valid;
  assign fill = i_ctx_rd_resp_valid && o_ctx_rd_resp_ready;

  always_comb begin
    fill_ctx = fill_flow[0] ? i_ctx_rd_resp.data[LINE_W-1:CTX_W] : i_ctx_rd_resp.data[CTX_W-1:0];
    if (i_ctx_rd_resp.err) begin
      fill_ctx = '0;
    end
  end

  // Arbitrate the write ports: saves, then fills, then commits
  assign o_commit_gnt = !fill && !(i_commit.write_states && i_save_valid);
  assign body_we = fill || (i_commit_req && o_commit_gnt);
  assign body_waddr = fill ? fill_idx : i_commit.ctx_idx;

  always_comb begin
    body_wdata = i_commit.body;
    if (fill) begin
      body_wdata.groups = fill_ctx.groups;
      body_wdata.flow_offset = fill_ctx.flow_offset;
      body_wdata.bound_bytes = fill_ctx.bound_bytes;
      body_wdata.seq = fill_ctx.seq;
      body_wdata.group_count = fill_ctx.group_count;
      body_wdata.svc = fill_ctx.svc;
      body_wdata.err = fill_ctx.err;
      body_wdata.rescan = fill_ctx.rescan;
      body_wdata.slot = fill_ctx.slot;
      body_wdata.live = fill_ctx.valid;
    end
  end

  always_comb begin
    for (int g = 0; g < MAX_FLOW_GROUPS; g++) begin
      if (i_save_valid && i_save_gidx == gidx_t'(g)) begin
        state_we[g] = 1'b1;
        state_waddr[g] = i_save_idx;
        state_wdata[g] = i_save_state;
      end else if (fill) begin
        state_we[g] = 1'b1;
        state_waddr[g] = fill_idx;
        state_wdata[g] = fill_ctx.states[g];
      end else begin
        state_we[g] = i_commit_req && o_commit_gnt && i_commit.write_states;
        state_waddr[g] = i_commit.ctx_idx;
        state_wdata[g] = i_commit.states[g];
      end
    end
  end

  // Pass the looked-up context on
  always_comb begin
    hit_in.desc = s3_desc_r;
    hit_in.ctx_idx = s3_idx_r;
    hit_in.live = body_rdata.live && !s3_failed_r;
    hit_in.read_err = s3_read_err_r;
    hit_in.write_err = s3_write_err_r && !s3_failed_r;
    hit_in.set_failed = s3_failed_r;
    hit_in.body = body_rdata;
    hit_in.states = states_rdata;
  end

  txd_fifo #(
      .WIDTH($bits(ctx_hit_t)),
      .DEPTH(HIT_DEPTH)
  ) u_hit_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (s3_valid_r),
      .o_in_ready (hit_in_ready),
      .i_in_data  (hit_in),
      .o_out_valid(o_hit_valid),
      .i_out_ready(i_hit_ready),
      .o_out_data (o_hit),
      .o_level    (hit_level)
  );

  // Queue context reads
  assign rdq_in.line = ctx_line(base_line, found_desc.flow_id[FLOW_ID_W-1:1]);
  assign rdq_in.tag  = req_tag_t'(install_id);

  txd_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(CTX_MISSES)
  ) u_rd_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (install),
      .o_in_ready (rdq_in_ready),
      .i_in_data  (rdq_in),
      .o_out_valid(o_ctx_rd_valid),
      .i_out_ready(i_ctx_rd_ready),
      .o_out_data (o_ctx_rd),
      .o_level    (rdq_level)
  );

  // Write back victims and clear the context array
  txd_ctx_writer u_writer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ready            (i_ready),
      .i_alloc            (writeback),
      .i_alloc_idx        (writeback_idx),
      .i_alloc_flow       (writeback_flow),
      .o_free_any         (wb_free_any),
      .o_rd_req           (wb_req),
      .i_rd_gnt           (wb_rd),
      .o_rd_idx           (wb_rd_idx),
      .i_body             (body_rdata),
      .i_states           (states_rdata),
      .o_resp_valid       (wb_resp_valid),
      .i_resp_take        (wb_resp_take),
      .o_resp             (wb_resp),
      .o_write_err        (o_write_err),
      .o_ctx_wr_valid     (o_ctx_wr_valid),
      .i_ctx_wr_ready     (i_ctx_wr_ready),
      .o_ctx_wr           (o_ctx_wr),
      .i_ctx_wr_resp_valid(i_ctx_wr_resp_valid),
      .o_ctx_wr_resp_ready(o_ctx_wr_resp_ready),
      .i_ctx_wr_resp      (i_ctx_wr_resp),
      .i_base_line        (base_line),
      .i_ctx_flows        (i_ctx_flows),
      .i_ctx_clear_start  (i_ctx_clear_start),
      .o_ctx_clear_done   (o_ctx_clear_done)
  );

  // Pulse statistics and errors
  assign o_miss = install;
  assign o_writeback = writeback;
  assign o_read_err = fill && i_ctx_rd_resp.err;
  assign o_read_err_flow = fill_flow;

`ifndef SYNTHESIS
  a_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      i_start
  ))
  else $error("txd_ctx_cache: start changed while stalled");
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_rd_valid && !i_ctx_rd_ready |=> o_ctx_rd_valid && $stable(
      o_ctx_rd
  ))
  else $error("txd_ctx_cache: context read changed while stalled");
  a_queues_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_valid_r -> hit_in_ready) && (install -> rdq_in_ready))
  else $error("txd_ctx_cache: internal queue overflow");
  a_base_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_base[LINE_OFFSET_W-1:0] == '0)
  else $error("txd_ctx_cache: context base not line aligned");
  a_reads_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rdq_level != '0 |-> misses_busy)
  else $error("txd_ctx_cache: queued read without a miss entry");
  a_closed_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_ready |-> !o_start_ready && !o_ctx_rd_resp_ready && !o_ctx_wr_resp_ready)
  else $error("txd_ctx_cache: transfer taken before the sweep finished");
`endif

endmodule
