// Match pool storage and free list

module txd_match_pool
  import txd_pkg::*;
  import txd_match_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_alloc_valid,
    output pool_idx_t                  o_alloc_idx,
    input  logic                       i_alloc,
    input  logic                       i_free,
    input  pool_idx_t                  i_free_idx,
    input  logic                       i_item_we,
    input  pool_idx_t                  i_item_waddr,
    input  item_t                      i_item_wdata,
    input  logic                       i_item_re,
    input  pool_idx_t                  i_item_raddr,
    output item_t                      o_item_rdata,
    input  logic                       i_link_we,
    input  pool_idx_t                  i_link_waddr,
    input  link_t                      i_link_wdata,
    input  logic      [LINK_PORTS-1:0] i_link_re,
    input  pool_idx_t                  i_link_raddr [LINK_PORTS],
    output link_t                      o_link_rdata [LINK_PORTS],
    output logic      [      POOL_W:0] o_used
);

  localparam int BUF_DEPTH = 4;
  localparam int BUF_LEVEL_W = $clog2(BUF_DEPTH + 1);

  // Entries never used since reset are handed out from a counter, so the
  // free list needs no sweep after reset.
  logic [POOL_W:0] fresh_r;
  logic fresh_avail;

  // Free list in RAM with a small prefetch queue
  pool_idx_t free_wptr_r;
  pool_idx_t free_rptr_r;
  logic [POOL_W:0] free_count_r;
  logic free_read;
  logic free_read_r;
  pool_idx_t free_rdata;
  logic buf_valid;
  logic buf_ready;
  pool_idx_t buf_idx;
  logic [BUF_LEVEL_W-1:0] buf_level;
  logic buf_pop;
  logic [POOL_W:0] used_r;

  assign fresh_avail = fresh_r < (POOL_W + 1)'(POOL_ENTRIES);
  assign o_alloc_valid = fresh_avail || buf_valid;
  assign o_alloc_idx = fresh_avail ? pool_idx_t'(fresh_r) : buf_idx;
  assign buf_pop = i_alloc && !fresh_avail;
  assign free_read = (free_count_r != '0) && ((32'(buf_level) + 32'(free_read_r)) < BUF_DEPTH);
  assign o_used = used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
      free_wptr_r <= '0;
      free_rptr_r <= '0;
      free_count_r <= '0;
      free_read_r <= 1'b0;
      used_r <= '0;
    end else begin
      if (i_alloc && fresh_avail) fresh_r <= fresh_r + 1'b1;
      if (i_free) begin
        free_wptr_r <= (free_wptr_r == pool_idx_t'(POOL_ENTRIES - 1)) ? '0 : free_wptr_r + 1'b1;
      end
      if (free_read) begin
        free_rptr_r <= (free_rptr_r == pool_idx_t'(POOL_ENTRIES - 1)) ? '0 : free_rptr_r + 1'b1;
      end
      free_count_r <= free_count_r + (POOL_W + 1)'(i_free) - (POOL_W + 1)'(free_read);
      free_read_r <= free_read;
      used_r <= used_r + (POOL_W + 1)'(i_alloc) - (POOL_W + 1)'(i_free);
    end
  end

  txd_ram_1r1w #(
      .WIDTH(POOL_W),
      .DEPTH(POOL_ENTRIES)
  ) u_free_ram (
      .i_clk  (i_clk),
      .i_we   (i_free),
      .i_waddr(free_wptr_r),
      .i_wdata(i_free_idx),
      .i_re   (free_read),
      .i_raddr(free_rptr_r),
      .o_rdata(free_rdata)
  );

  txd_fifo #(
      .WIDTH(POOL_W),
      .DEPTH(BUF_DEPTH)
  ) u_free_buf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (free_read_r),
      .o_in_ready (buf_ready),
      .i_in_data  (free_rdata),
      .o_out_valid(buf_valid),
      .i_out_ready(buf_pop),
      .o_out_data (buf_idx),
      .o_level    (buf_level)
  );

  // Items and links
  txd_ram_1r1w #(
      .WIDTH($bits(item_t)),
      .DEPTH(POOL_ENTRIES)
  ) u_item_ram (
      .i_clk  (i_clk),
      .i_we   (i_item_we),
      .i_waddr(i_item_waddr),
      .i_wdata(i_item_wdata),
      .i_re   (i_item_re),
      .i_raddr(i_item_raddr),
      .o_rdata(o_item_rdata)
  );

  // Keep one copy of the links per read port, so every lane of every bank
  // can refill a list head in the same cycle
  for (genvar b = 0; b < LINK_PORTS; b++) begin : g_link
    txd_ram_1r1w #(
        .WIDTH($bits(link_t)),
        .DEPTH(POOL_ENTRIES)
    ) u_link_ram (
        .i_clk  (i_clk),
        .i_we   (i_link_we),
        .i_waddr(i_link_waddr),
        .i_wdata(i_link_wdata),
        .i_re   (i_link_re[b]),
        .i_raddr(i_link_raddr[b]),
        .o_rdata(o_link_rdata[b])
    );
  end

`ifndef SYNTHESIS
  a_alloc_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_valid)
  else $error("txd_match_pool: allocation with no free entry");
  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= POOL_ENTRIES)
  else $error("txd_match_pool: pool over-allocated");
  a_free_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> used_r != '0 || i_alloc)
  else $error("txd_match_pool: entry freed with none in use");
  a_buf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_read_r |-> buf_ready)
  else $error("txd_match_pool: prefetch queue overflow");
`endif

endmodule
