// Page free cursor walk

module txd_page_walk
  import txd_pkg::*;
#(
    localparam int COUNT_W = OFFSET_W - 8 + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Page links as the ingress writes them
    input logic        i_link_wr_valid,
    input pb_link_wr_t i_link_wr,

    // Free jobs, in order per segment
    input  logic                  i_job_valid,
    output logic                  o_job_ready,
    input  seg_id_t               i_job_seg,
    input  logic                  i_job_first,
    input  page_t                 i_job_first_page,
    input  logic    [COUNT_W-1:0] i_job_count,
    input  logic                  i_job_last,
    input  logic                  i_job_free_seg,

    // Frees to the ingress
    output logic    o_page_free_valid,
    input  logic    i_page_free_ready,
    output page_t   o_page_free,
    output logic    o_seg_free_valid,
    input  logic    i_seg_free_ready,
    output seg_id_t o_seg_free
);

  typedef struct packed {
    seg_id_t            seg;
    logic               first;
    page_t              first_page;
    logic [COUNT_W-1:0] count;
    logic               last;
    logic               free_seg;
  } job_t;

  // Load stage
  logic                  l_valid_r;
  job_t                  l_job_r;
  logic                  l_hit_r;
  page_t                 l_hit_page_r;
  logic                  l_move;
  page_t                 l_cursor;
  page_t                 cursor_rdata;

  // Walk stage
  logic                  a_valid_r;
  seg_id_t               a_seg_r;
  logic    [COUNT_W-1:0] a_count_r;
  logic                  a_last_r;
  logic                  a_free_seg_r;
  page_t                 a_page_r;
  logic                  a_use_link_r;
  page_t                 cur_page;
  page_t                 link_rdata;
  logic                  page_go;
  logic                  page_fire;
  logic                  a_finish;
  logic                  a_free;

  // Cursor write at the end of a job
  logic                  cursor_we;
  page_t                 cursor_wdata;

  // Own copy of the page links
  txd_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(NUM_PAGES)
  ) u_link_ram (
      .i_clk  (i_clk),
      .i_we   (i_link_wr_valid),
      .i_waddr(i_link_wr.page),
      .i_wdata(i_link_wr.next),
      .i_re   (page_fire),
      .i_raddr(cur_page),
      .o_rdata(link_rdata)
  );

  // Next page to free of every segment
  txd_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(NUM_SEGS)
  ) u_cursor_ram (
      .i_clk  (i_clk),
      .i_we   (cursor_we),
      .i_waddr(a_seg_r),
      .i_wdata(cursor_wdata),
      .i_re   (o_job_ready && i_job_valid),
      .i_raddr(i_job_seg),
      .o_rdata(cursor_rdata)
  );

  // Take a job and read its cursor
  assign a_free = !a_valid_r || a_finish;
  assign l_move = l_valid_r && a_free;
  assign o_job_ready = !l_valid_r || l_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_valid_r <= 1'b0;
    end else if (o_job_ready) begin
      l_valid_r <= i_job_valid;
    end
  end

  // A cursor written in the cycle of the read is taken from the write
  always_ff @(posedge i_clk) begin
    if (o_job_ready && i_job_valid) begin
      l_job_r.seg        <= i_job_seg;
      l_job_r.first      <= i_job_first;
      l_job_r.first_page <= i_job_first_page;
      l_job_r.count      <= i_job_count;
      l_job_r.last       <= i_job_last;
      l_job_r.free_seg   <= i_job_free_seg;
      l_hit_r            <= cursor_we && (a_seg_r == i_job_seg);
      l_hit_page_r       <= cursor_wdata;
    end
  end

  // Pick the cursor, the one being written by the walk first
  always_comb begin
    if (l_job_r.first) begin
      l_cursor = l_job_r.first_page;
    end else if (cursor_we && (a_seg_r == l_job_r.seg)) begin
      l_cursor = cursor_wdata;
    end else if (l_hit_r) begin
      l_cursor = l_hit_page_r;
    end else begin
      l_cursor = cursor_rdata;
    end
  end

  // Free one page a cycle, reading its link before it leaves
  assign cur_page = a_use_link_r ? link_rdata : a_page_r;
  assign page_go = a_valid_r && (a_count_r != '0);
  assign page_fire = page_go && i_page_free_ready;
  assign o_page_free_valid = page_go;
  assign o_page_free = cur_page;

  // Then free the descriptor if the segment is done
  assign o_seg_free_valid = a_valid_r && (a_count_r == '0) && a_free_seg_r;
  assign o_seg_free = a_seg_r;
  assign a_finish = a_valid_r && (a_count_r == '0) && (!a_free_seg_r || i_seg_free_ready);

  // Keep the cursor of a segment that has pages left
  assign cursor_we = a_finish && !a_last_r;
  assign cursor_wdata = cur_page;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r    <= 1'b0;
      a_use_link_r <= 1'b0;
      a_count_r    <= '0;
    end else if (a_free) begin
      a_valid_r    <= l_valid_r;
      a_use_link_r <= 1'b0;
      a_count_r    <= l_valid_r ? l_job_r.count : '0;
    end else begin
      a_use_link_r <= page_fire;
      if (page_fire) a_count_r <= a_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_free) begin
      a_seg_r      <= l_job_r.seg;
      a_last_r     <= l_job_r.last;
      a_free_seg_r <= l_job_r.free_seg;
      a_page_r     <= l_cursor;
    end else if (!page_fire) begin
      a_page_r <= cur_page;
    end
  end

`ifndef SYNTHESIS
  a_page_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_page_free_valid && !i_page_free_ready |=> o_page_free_valid && $stable(
      o_page_free
  ))
  else $error("txd_page_walk: page free changed while stalled");
  a_seg_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_free_valid && !i_seg_free_ready |=> o_seg_free_valid && $stable(
      o_seg_free
  ))
  else $error("txd_page_walk: descriptor free changed while stalled");
  a_job_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid |-> (i_job_count != '0) || i_job_free_seg)
  else $error("txd_page_walk: empty free job");
`endif

endmodule
