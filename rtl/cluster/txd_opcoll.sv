// Operand collector, one lane

module txd_opcoll
  import txd_pkg::*;
  import txd_cluster_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_create_valid,
    input entry_t i_create_entry,
    // Only the operand fields of the record are kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input thread_create_t i_create,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic      i_class_wr_valid,
    input class_wr_t i_class_wr,

    input  logic                      i_pick_valid,
    input  logic                      i_pick_again,
    input  entry_t                    i_pick_entry,
    input  logic                      i_s0_stay,
    output logic                      o_issue_valid,
    output issue_t                    o_issue,
    output logic                      o_issue_last_byte,
    output logic                      o_issue_window_last,
    output logic   [STATE_BITS_W-1:0] o_issue_state_bits,

    input  entry_t i_s5_entry,
    output svec_t  o_s5_svec,
    input  logic   i_s5_we,
    input  svec_t  i_s5_wsvec,

    input  entry_t                    i_wake_entry,
    output svec_t                     o_wake_svec,
    output logic                      o_wake_last_byte,
    output logic                      o_wake_window_last,
    output logic   [STATE_BITS_W-1:0] o_wake_state_bits,
    input  logic                      i_wake_we,
    input  svec_t                     i_wake_wsvec,

    input  entry_t       i_fetch_entry,
    output page_t        o_fetch_cur_page,
    output page_t        o_fetch_next_page,
    output logic   [7:0] o_fetch_offset,

    input logic                  i_win_valid,
    input entry_t                i_win_entry,
    input logic   [WINDOW_W-1:0] i_win_data,
    input page_t                 i_win_next_link
);

  localparam int POS_W = $clog2(WINDOW_BYTES);
  localparam int CLASS_ROW_W = NUM_GROUPS * CLASS_W;
  localparam logic [7:0] PAGE_LAST_WINDOW = 8'(PAGE_BYTES - WINDOW_BYTES);

  // Thread table and state register file
  svec_t                         svec_r              [LANE_THREADS];
  logic       [    WINDOW_W-1:0] window_r            [LANE_THREADS];
  logic       [       POS_W-1:0] pos_r               [LANE_THREADS];
  page_t                         cur_page_r          [LANE_THREADS];
  page_t                         next_page_r         [LANE_THREADS];
  offset_t                       len_r               [LANE_THREADS];
  addr_t                         table_base_r        [LANE_THREADS];
  logic       [ ROW_SHIFT_W-1:0] row_shift_r         [LANE_THREADS];
  bank_hash_t                    base_hash_r         [LANE_THREADS];
  logic       [STATE_BITS_W-1:0] state_bits_r        [LANE_THREADS];

  // S0 stage
  logic                          s0_valid_r;
  logic                          s0_again_r;
  svec_t                         s5_wsvec_r;
  entry_t                        s0_entry_r;
  svec_t                         s0_svec_r;
  addr_t                         s0_table_base_r;
  logic       [ ROW_SHIFT_W-1:0] s0_row_shift_r;
  bank_hash_t                    s0_base_hash_r;
  logic                          s0_last_byte_r;
  logic                          s0_window_last_r;
  logic       [STATE_BITS_W-1:0] s0_state_bits_r;

  // S0 output flops
  logic                          issue_valid_r;
  issue_t                        issue_r;
  logic                          issue_last_byte_r;
  logic                          issue_window_last_r;
  logic       [STATE_BITS_W-1:0] issue_state_bits_r;

  logic                          pick_any;
  logic       [       POS_W-1:0] pick_pos;
  offset_t                       pick_offset;
  svec_t                         s0_svec;
  logic                          s0_issue;
  svec_t                         pick_svec;
  logic       [             7:0] pick_byte;
  logic       [    WINDOW_W-1:0] pick_window;
  logic       [ CLASS_ROW_W-1:0] class_row           [  NUM_VSLOTS];
  logic       [ CLASS_ROW_W-1:0] s0_class_row;
  logic       [  NUM_VSLOTS-1:0] class_re;
  logic       [  NUM_VSLOTS-1:0] class_we;

  // Select the byte under the window position. A lane picked again in its
  // write-back cycle is read one byte ahead, because it issues only if that
  // step is taken and the position then moves on by one.
  assign pick_any    = i_pick_valid || i_pick_again;
  assign pick_svec   = svec_r[i_pick_entry];
  assign pick_window = window_r[i_pick_entry];
  assign pick_pos    = pos_r[i_pick_entry] + POS_W'(i_pick_again);
  assign pick_offset = pick_svec.offset + offset_t'(i_pick_again);
  assign pick_byte   = pick_window[8*pick_pos+:8];

  // Class RAMs, one per version slot
  for (genvar v = 0; v < NUM_VSLOTS; v++) begin : g_class
    assign class_re[v] = pick_any && (pick_svec.slot == 1'(v));
    assign class_we[v] = i_class_wr_valid && (i_class_wr.slot == 1'(v));

    txd_ram_1r1w #(
        .WIDTH(CLASS_ROW_W),
        .DEPTH(256)
    ) u_class_ram (
        .i_clk  (i_clk),
        .i_we   (class_we[v]),
        .i_waddr(i_class_wr.row),
        .i_wdata(i_class_wr.classes),
        .i_re   (class_re[v]),
        .i_raddr(pick_byte),
        .o_rdata(class_row[v])
    );
  end

  // Register the operands of the picked entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
      s0_again_r <= 1'b0;
    end else begin
      s0_valid_r <= pick_any;
      s0_again_r <= i_pick_again;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_any) begin
      s0_entry_r       <= i_pick_entry;
      s0_svec_r        <= pick_svec;
      s0_table_base_r  <= table_base_r[i_pick_entry];
      s0_row_shift_r   <= row_shift_r[i_pick_entry];
      s0_base_hash_r   <= base_hash_r[i_pick_entry];
      s0_last_byte_r   <= (pick_offset + 1'b1) == len_r[i_pick_entry];
      s0_window_last_r <= pick_pos == POS_W'(WINDOW_BYTES - 1);
      s0_state_bits_r  <= state_bits_r[i_pick_entry];
    end
  end

  // Bypass the state written back in the pick cycle
  always_ff @(posedge i_clk) begin
    s5_wsvec_r <= i_s5_wsvec;
  end

  assign s0_svec  = s0_again_r ? s5_wsvec_r : s0_svec_r;
  assign s0_issue = s0_valid_r && (!s0_again_r || i_s0_stay);

  // Select the group's class from the row
  assign s0_class_row = class_row[s0_svec_r.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= s0_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_issue) begin
      issue_r.entry       <= s0_entry_r;
      issue_r.svec        <= s0_svec;
      issue_r.cls         <= s0_class_row[CLASS_W*s0_svec_r.group+:CLASS_W];
      issue_r.table_base  <= s0_table_base_r;
      issue_r.row_shift   <= s0_row_shift_r;
      issue_r.base_hash   <= s0_base_hash_r;
      issue_last_byte_r   <= s0_last_byte_r;
      issue_window_last_r <= s0_window_last_r;
      issue_state_bits_r  <= s0_state_bits_r;
    end
  end

  assign o_issue_valid       = issue_valid_r;
  assign o_issue             = issue_r;
  assign o_issue_last_byte   = issue_last_byte_r;
  assign o_issue_window_last = issue_window_last_r;
  assign o_issue_state_bits  = issue_state_bits_r;

  // Read ports of the write-back
  assign o_s5_svec           = svec_r[i_s5_entry];
  assign o_wake_svec         = svec_r[i_wake_entry];
  assign o_wake_last_byte    = (svec_r[i_wake_entry].offset + 1'b1) == len_r[i_wake_entry];
  assign o_wake_window_last  = pos_r[i_wake_entry] == POS_W'(WINDOW_BYTES - 1);
  assign o_wake_state_bits   = state_bits_r[i_wake_entry];

  // Read port of the window fetch
  assign o_fetch_cur_page    = cur_page_r[i_fetch_entry];
  assign o_fetch_next_page   = next_page_r[i_fetch_entry];
  assign o_fetch_offset      = svec_r[i_fetch_entry].offset[7:0];

  // Update the entries. Creation, write-back, wake and window writes
  // always address different entries, because each acts on one thread state.
  for (genvar e = 0; e < LANE_THREADS; e++) begin : g_entry
    logic create_hit;
    logic s5_hit;
    logic wake_hit;
    logic win_hit;

    assign create_hit = i_create_valid && (i_create_entry == ENTRY_W'(e));
    assign s5_hit     = i_s5_we && (i_s5_entry == ENTRY_W'(e));
    assign wake_hit   = i_wake_we && (i_wake_entry == ENTRY_W'(e));
    assign win_hit    = i_win_valid && (i_win_entry == ENTRY_W'(e));

    always_ff @(posedge i_clk) begin
      if (create_hit) begin
        svec_r[e]       <= i_create.svec;
        pos_r[e]        <= '0;
        cur_page_r[e]   <= i_create.first_page;
        next_page_r[e]  <= i_create.second_page;
        len_r[e]        <= i_create.len;
        table_base_r[e] <= i_create.table_base;
        row_shift_r[e]  <= i_create.row_shift;
        base_hash_r[e]  <= i_create.base_hash;
        state_bits_r[e] <= i_create.state_bits;
      end else if (s5_hit) begin
        svec_r[e] <= i_s5_wsvec;
        pos_r[e]  <= pos_r[e] + 1'b1;
      end else if (wake_hit) begin
        svec_r[e] <= i_wake_wsvec;
        pos_r[e]  <= pos_r[e] + 1'b1;
      end else if (win_hit) begin
        window_r[e] <= i_win_data;
        pos_r[e]    <= '0;
        if (svec_r[e].offset[7:0] >= PAGE_LAST_WINDOW) begin
          cur_page_r[e]  <= next_page_r[e];
          next_page_r[e] <= i_win_next_link;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_s5_we && i_wake_we && (i_s5_entry == i_wake_entry)))
  else $error("txd_opcoll: write-back and wake write one entry");
  a_create_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_create_valid |-> !(i_s5_we && i_s5_entry == i_create_entry)
      && !(i_wake_we && i_wake_entry == i_create_entry)
      && !(i_win_valid && i_win_entry == i_create_entry))
  else $error("txd_opcoll: creation meets another write");
  a_win_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid |-> !(i_s5_we && i_s5_entry == i_win_entry)
      && !(i_wake_we && i_wake_entry == i_win_entry))
  else $error("txd_opcoll: window meets a write-back");
  a_pick_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_valid |-> !(i_s5_we && i_s5_entry == i_pick_entry)
      && !(i_win_valid && i_win_entry == i_pick_entry))
  else $error("txd_opcoll: picked entry written in the read cycle");
  a_again_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_pick_valid && i_pick_again))
  else $error("txd_opcoll: pick and repeat pick together");
  a_again_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_again && i_s5_we |-> i_s5_entry == i_pick_entry)
  else $error("txd_opcoll: lane picked again for another entry");
  a_again_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_again ##1 i_s0_stay |-> $past(i_s5_we) && (s0_entry_r == $past(i_s5_entry)))
  else $error("txd_opcoll: lane issued again without its write-back");
  a_again_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_again |-> !(i_win_valid && i_win_entry == i_pick_entry)
      && !(i_wake_we && i_wake_entry == i_pick_entry))
  else $error("txd_opcoll: lane picked again while its entry is written");
`endif

endmodule
