// Shadow of one lane's thread table, for the checks

module txd_opcoll_shadow
  import txd_pkg::*;
  import txd_cluster_pkg::*;
#(
    localparam int POS_W = $clog2(WINDOW_BYTES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_create_valid,
    input entry_t         i_create_entry,
    // The shadow keeps only the fields that the operand collector reads
    /* verilator lint_off UNUSEDSIGNAL */
    input thread_create_t i_create,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic   i_s5_we,
    input entry_t i_s5_entry,
    input svec_t  i_s5_wsvec,
    input logic   i_wake_we,
    input entry_t i_wake_entry,
    input svec_t  i_wake_wsvec,

    input logic                  i_win_valid,
    input entry_t                i_win_entry,
    input logic   [WINDOW_W-1:0] i_win_data,
    input page_t                 i_win_next_link,

    input logic                       i_s0_issue,
    input entry_t                     i_s0_entry,
    input svec_t                      i_s0_svec,
    input logic    [    WINDOW_W-1:0] i_s0_window,
    input logic    [       POS_W-1:0] i_s0_pos,
    input offset_t                    i_s0_len,
    input logic    [STATE_BITS_W-1:0] i_s0_state_bits,

    input entry_t                       i_issue_entry,
    input addr_t                        i_s0_table_base,
    input logic       [ROW_SHIFT_W-1:0] i_s0_row_shift,
    input bank_hash_t                   i_s0_base_hash,

    input svec_t i_s5_svec,

    input svec_t                    i_wake_svec,
    input logic                     i_wake_last_byte,
    input logic                     i_wake_window_last,
    input logic  [STATE_BITS_W-1:0] i_wake_state_bits,

    input page_t       i_win_cur_page,
    input page_t       i_win_next_page,
    input logic  [7:0] i_win_offset
);

  localparam logic [7:0] PAGE_LAST_WINDOW = 8'(PAGE_BYTES - WINDOW_BYTES);

  // Table fields of the address stage
  typedef struct packed {
    addr_t                  table_base;
    logic [ROW_SHIFT_W-1:0] row_shift;
    bank_hash_t             base_hash;
  } table_t;

  // Every read from the register files is checked against the newest write,
  // so a missing bypass or a stale bank shows at the read. The checks use
  // case equality because a page link past the end of a segment is unknown
  // in both copies.
  svec_t                      svec_r        [ LANE_THREADS];
  offset_t                    first_r       [ LANE_THREADS];
  logic    [    WINDOW_W-1:0] window_r      [ LANE_THREADS] [2];
  offset_t                    landed_r      [ LANE_THREADS];
  logic    [             7:0] fetch_offset_r[ LANE_THREADS];
  logic                       park_last_r   [ LANE_THREADS];
  offset_t                    len_r         [ LANE_THREADS];
  logic    [STATE_BITS_W-1:0] state_bits_r  [ LANE_THREADS];
  table_t                     table_r       [ LANE_THREADS];
  page_t                      cur_page_r    [ LANE_THREADS];
  page_t                      next_page_r   [ LANE_THREADS];
  logic    [ XPIPE_LATENCY:0] carry_valid_r;
  entry_t                     carry_entry_r [XPIPE_LATENCY];
  table_t                     s0_table;

  assign s0_table = '{
          table_base: i_s0_table_base,
          row_shift: i_s0_row_shift,
          base_hash: i_s0_base_hash
      };

  // Return the window index, bank and position of an entry's next step
  function automatic offset_t window_index(input entry_t e);
    offset_t steps;
    steps = svec_r[e].offset - first_r[e];
    return steps >> POS_W;
  endfunction

  function automatic logic window_bank(input entry_t e);
    logic [POS_W:0] steps;
    steps = svec_r[e].offset[POS_W:0] - first_r[e][POS_W:0];
    return steps[POS_W];
  endfunction

  function automatic logic [POS_W-1:0] window_pos(input entry_t e);
    return svec_r[e].offset[POS_W-1:0] - first_r[e][POS_W-1:0];
  endfunction

  // Follow the writes
  // A window that lands is the next one after those already landed, and
  // may land beside a step of its thread.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      if (i_win_valid && i_win_entry == ENTRY_W'(e)) begin
        window_r[e][landed_r[e][0]] <= i_win_data;
        landed_r[e] <= landed_r[e] + 1'b1;
        fetch_offset_r[e] <= fetch_offset_r[e] + 8'(WINDOW_BYTES);
        if (fetch_offset_r[e] >= PAGE_LAST_WINDOW) begin
          cur_page_r[e]  <= next_page_r[e];
          next_page_r[e] <= i_win_next_link;
        end
      end
      if (i_create_valid && i_create_entry == ENTRY_W'(e)) begin
        svec_r[e] <= i_create.svec;
        first_r[e] <= i_create.svec.offset;
        landed_r[e] <= '0;
        fetch_offset_r[e] <= i_create.svec.offset[7:0];
        len_r[e] <= i_create.len;
        state_bits_r[e] <= i_create.state_bits;
        table_r[e] <= '{
            table_base: i_create.table_base,
            row_shift: i_create.row_shift,
            base_hash: i_create.base_hash
        };
        cur_page_r[e] <= i_create.first_page;
        next_page_r[e] <= i_create.second_page;
      end else if (i_s5_we && i_s5_entry == ENTRY_W'(e)) begin
        svec_r[e]          <= i_s5_wsvec;
        svec_r[e].reserved <= svec_r[e].reserved;
      end else if (i_wake_we && i_wake_entry == ENTRY_W'(e)) begin
        svec_r[e]          <= i_wake_wsvec;
        svec_r[e].reserved <= svec_r[e].reserved;
      end
    end
  end

  // Note whether each issued step ends its window with the next not yet in
  always_ff @(posedge i_clk) begin
    if (carry_valid_r[0]) begin
      park_last_r[i_issue_entry] <= (window_pos(i_issue_entry) == POS_W'(WINDOW_BYTES - 1))
          && (landed_r[i_issue_entry] != window_index(i_issue_entry) + offset_t'(2));
    end
  end

  // Follow each issued step to its write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_valid_r <= '0;
    end else begin
      carry_valid_r <= {carry_valid_r[XPIPE_LATENCY-1:0], i_s0_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    carry_entry_r[0] <= i_issue_entry;
    for (int i = 1; i < XPIPE_LATENCY; i++) begin
      carry_entry_r[i] <= carry_entry_r[i-1];
    end
  end

  // Clear the fields that the write-back does not read
  function automatic svec_t kept(input svec_t value);
    svec_t result;
    result          = value;
    result.state    = '0;
    result.err      = 1'b0;
    result.reserved = '0;
    return result;
  endfunction

  a_s0_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s0_issue |-> (i_s0_svec === svec_r[i_s0_entry])
      && (landed_r[i_s0_entry] > window_index(i_s0_entry))
      && (i_s0_window === window_r[i_s0_entry][window_bank(i_s0_entry)])
      && (i_s0_pos === window_pos(i_s0_entry))
      && (i_s0_len === len_r[i_s0_entry])
      && (i_s0_state_bits === state_bits_r[i_s0_entry]))
  else $error("txd_opcoll: entry %0d read older than its last write", i_s0_entry);
  a_s0_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s0_issue |-> s0_table === table_r[i_s0_entry])
  else $error("txd_opcoll: entry %0d issued with stale table fields", i_s0_entry);
  a_s5_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s5_we |-> carry_valid_r[XPIPE_LATENCY] && (i_s5_entry == carry_entry_r[XPIPE_LATENCY-1])
      && (i_s5_svec === kept(
      svec_r[i_s5_entry]
  )))
  else $error("txd_opcoll: write-back of entry %0d read a stale state vector", i_s5_entry);
  a_wake_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wake_we |-> (i_wake_svec === kept(
      svec_r[i_wake_entry]
  )) && (i_wake_state_bits === state_bits_r[i_wake_entry]) &&
      (i_wake_window_last === park_last_r[i_wake_entry]) &&
      (i_wake_last_byte === ((svec_r[i_wake_entry].offset + 1'b1) == len_r[i_wake_entry])))
  else $error("txd_opcoll: wake of entry %0d read stale operands", i_wake_entry);
  a_win_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid |-> landed_r[i_win_entry] <= window_index(i_win_entry) + 1'b1)
  else $error("txd_opcoll: window of entry %0d lands over one not yet used", i_win_entry);
  a_win_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid |-> (i_win_offset === fetch_offset_r[i_win_entry])
      && (i_win_cur_page === cur_page_r[i_win_entry])
      && (i_win_next_page === next_page_r[i_win_entry]))
  else $error("txd_opcoll: window of entry %0d fetched with stale pages or offset", i_win_entry);

endmodule
