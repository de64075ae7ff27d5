// Window fetch operands of one lane's threads

module txd_opcoll_fetch
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic         i_create_valid,
    input entry_t       i_create_entry,
    input page_t        i_create_first_page,
    input page_t        i_create_second_page,
    input logic   [7:0] i_create_offset,

    input  logic         i_fetch_load,
    input  entry_t       i_fetch_pick,
    // The held candidate is named for the checks alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         i_fetch_valid,
    input  entry_t       i_fetch_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output page_t        o_fetch_cur_page,
    output page_t        o_fetch_next_page,
    output logic   [7:0] o_fetch_offset,

    input  logic         i_win_valid,
    input  entry_t       i_win_entry,
    input  page_t        i_win_next_link,
    output logic         o_win_bank,
    output page_t        o_win_cur_page,
    output page_t        o_win_next_page,
    output logic   [7:0] o_win_offset,

    output logic [LANE_THREADS-1:0] o_page_end
);

  localparam logic [7:0] PAGE_LAST_WINDOW = 8'(PAGE_BYTES - WINDOW_BYTES);

  page_t       cur_page_r       [LANE_THREADS];
  page_t       next_page_r      [LANE_THREADS];
  logic  [7:0] offset_r         [LANE_THREADS];
  logic        [LANE_THREADS-1:0] bank_r;
  page_t       held_cur_page_r;
  page_t       held_next_page_r;
  logic  [7:0] held_offset_r;

  // Read the candidate as the lane queue loads it
  // The fetch ports then see flops. Nothing writes the entry while it waits,
  // because creation takes a free entry and a window lands on a refilling
  // one.
  always_ff @(posedge i_clk) begin
    if (i_fetch_load) begin
      held_cur_page_r  <= cur_page_r[i_fetch_pick];
      held_next_page_r <= next_page_r[i_fetch_pick];
      held_offset_r    <= offset_r[i_fetch_pick];
    end
  end

  assign o_fetch_cur_page  = held_cur_page_r;
  assign o_fetch_next_page = held_next_page_r;
  assign o_fetch_offset    = held_offset_r;

  // Move the offset and pages on by one window
  // These stay in flops. A landing window reads and rewrites its entry in one
  // cycle while the candidate port reads another, and the four fields are
  // only 31 bits an entry.
  for (genvar e = 0; e < LANE_THREADS; e++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (i_create_valid && i_create_entry == ENTRY_W'(e)) begin
        cur_page_r[e]  <= i_create_first_page;
        next_page_r[e] <= i_create_second_page;
        offset_r[e]    <= i_create_offset;
        bank_r[e]      <= 1'b0;
      end else if (i_win_valid && i_win_entry == ENTRY_W'(e)) begin
        offset_r[e] <= offset_r[e] + 8'(WINDOW_BYTES);
        bank_r[e]   <= !bank_r[e];
        if (offset_r[e] >= PAGE_LAST_WINDOW) begin
          cur_page_r[e]  <= next_page_r[e];
          next_page_r[e] <= i_win_next_link;
        end
      end
    end
  end

  // Land windows in the two banks in turn
  // Window k of a thread goes to bank k mod 2, which is also the bit above
  // the window position in the thread's step count.
  assign o_win_bank = bank_r[i_win_entry];

  // Flag the next windows that finish a page
  always_comb begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      o_page_end[e] = offset_r[e] >= PAGE_LAST_WINDOW;
    end
  end

  // Show the landing entry to the checks
  assign o_win_cur_page  = cur_page_r[i_win_entry];
  assign o_win_next_page = next_page_r[i_win_entry];
  assign o_win_offset    = offset_r[i_win_entry];

`ifndef SYNTHESIS
  a_fetch_pick_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_load |-> !(i_create_valid && i_create_entry == i_fetch_pick)
      && !(i_win_valid && i_win_entry == i_fetch_pick))
  else $error("txd_opcoll_fetch: candidate %0d written as it loads", i_fetch_pick);
  a_fetch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_valid |-> (held_cur_page_r === cur_page_r[i_fetch_entry])
      && (held_next_page_r === next_page_r[i_fetch_entry])
      && (held_offset_r === offset_r[i_fetch_entry]))
  else $error("txd_opcoll_fetch: candidate %0d held stale pages or offset", i_fetch_entry);
`endif

endmodule
