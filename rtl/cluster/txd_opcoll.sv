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

    input logic                  i_class_wr_valid,
    // A row write carries every field, so the reload's field mask and its
    // target, which the cluster has decoded, are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input class_wr_t             i_class_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_GROUPS-1:0] i_class_flip,

    output logic                       o_class_err,
    output logic                       o_class_fail,
    output logic     [PAR_INDEX_W-1:0] o_class_index,
    output logic                       o_class_wait,
    output logic                       o_class_reload_valid,
    output logic     [PAR_INDEX_W-1:0] o_class_reload_index,
    input  logic                       i_class_reload_take,

    input  logic                      i_pick_valid,
    input  logic                      i_pick_again,
    input  entry_t                    i_pick_entry,
    input  logic                      i_s0_stay,
    output logic                      o_s0_valid,
    output issue_t                    o_s0_issue,
    output class_t                    o_issue_cls,
    output logic                      o_issue_cls_hold,
    output logic                      o_issue_cls_fail,
    output logic                      o_issue_valid,
    output entry_t                    o_issue_entry,
    output logic                      o_issue_window_end,
    output logic                      o_issue_more,
    input  logic                      i_issue_ahead,
    output logic                      o_issue_last_byte,
    output logic                      o_issue_window_last,
    output logic   [STATE_BITS_W-1:0] o_issue_state_bits,

    input  entry_t i_s5_entry,
    output svec_t  o_s5_svec,
    input  logic   i_s5_we,
    input  svec_t  i_s5_wsvec,

    input  logic                      i_wake_load,
    input  entry_t                    i_wake_pick,
    input  entry_t                    i_wake_entry,
    output svec_t                     o_wake_svec,
    output logic                      o_wake_last_byte,
    output logic                      o_wake_window_last,
    output logic   [STATE_BITS_W-1:0] o_wake_state_bits,
    input  logic                      i_wake_we,
    input  svec_t                     i_wake_wsvec,

    input  logic         i_fetch_load,
    input  entry_t       i_fetch_pick,
    input  logic         i_fetch_valid,
    input  entry_t       i_fetch_entry,
    output page_t        o_fetch_cur_page,
    output page_t        o_fetch_next_page,
    output logic   [7:0] o_fetch_offset,
    output logic   [LANE_THREADS-1:0] o_page_end,

    input logic                  i_win_valid,
    input entry_t                i_win_entry,
    input logic   [WINDOW_W-1:0] i_win_data,
    input page_t                 i_win_next_link
);

  localparam int POS_W = $clog2(WINDOW_BYTES);
  localparam int CLASS_ROW_W = NUM_GROUPS * CLASS_W;
  localparam int CLASS_KEY_W = 1 + GROUP_W + 8;

  // Fields written once at creation, with the first step fields
  typedef struct packed {
    logic [14:0]             reserved;
    logic                    rescan;
    logic                    slot;
    gidx_t                   gidx;
    group_t                  group;
    offset_t                 len;
    logic [STATE_BITS_W-1:0] state_bits;
    logic                    first_err;
    offset_t                 first_offset;
    state_t                  first_state;
  } thread_t;

  // Table fields of the address stage
  typedef struct packed {
    addr_t                  table_base;
    logic [ROW_SHIFT_W-1:0] row_shift;
    bank_hash_t             base_hash;
  } table_t;

  // Pick and S0 stage
  logic                       pick_any;
  logic                       s0_valid_r;
  logic                       s0_again_r;
  entry_t                     s0_entry_r;
  logic    [    WINDOW_W-1:0] s0_window;
  logic    [    WINDOW_W-1:0] s0_bank_window      [2];
  logic    [       POS_W:0]   s0_step;
  logic                       s0_more;
  thread_t                    s0_thread;
  table_t                     s0_table;
  logic                       s0_err;
  offset_t                    s0_offset;
  state_t                     s0_state;
  svec_t                      s0_svec;
  logic    [       POS_W-1:0] s0_pos;
  logic    [             7:0] s0_byte;
  logic                       s0_issue;

  // S1 stage
  logic                       issue_valid_r;
  entry_t                     issue_entry_r;
  svec_t                      issue_svec_r;
  logic                       issue_last_byte_r;
  logic                       issue_window_last_r;
  logic                       issue_window_last;
  logic                       issue_more_r;
  logic    [STATE_BITS_W-1:0] issue_state_bits_r;
  logic    [ CLASS_ROW_W-1:0] class_row           [NUM_VSLOTS];
  logic    [  NUM_VSLOTS-1:0] issue_cls_pick_r    [NUM_GROUPS];
  logic    [  NUM_VSLOTS-1:0] class_re;
  logic    [  NUM_VSLOTS-1:0] class_we;
  logic    [  NUM_GROUPS-1:0] class_par           [NUM_VSLOTS];
  logic    [  NUM_GROUPS-1:0] class_wpar;
  logic    [             7:0] issue_byte_r;

  // Class parity and the entry waiting for its reload
  logic    [ CLASS_KEY_W-1:0] issue_key;
  logic                       issue_cls_err;
  logic                       issue_same;
  logic                       watch_valid_r;
  logic                       watch_done_r;
  logic    [ CLASS_KEY_W-1:0] watch_key_r;
  logic                       reload_req_r;

  // Creation records
  thread_t                    create_thread;
  table_t                     create_table;

  // Landing window entry
  logic                       win_bank;
  page_t                      win_cur_page;
  page_t                      win_next_page;
  logic    [             7:0] win_offset;

  // Split the creation record into the register files
  always_comb begin
    create_thread.reserved     = i_create.svec.reserved;
    create_thread.rescan       = i_create.svec.rescan;
    create_thread.slot         = i_create.svec.slot;
    create_thread.gidx         = i_create.svec.gidx;
    create_thread.group        = i_create.svec.group;
    create_thread.len          = i_create.len;
    create_thread.state_bits   = i_create.state_bits;
    create_thread.first_err    = i_create.svec.err;
    create_thread.first_offset = i_create.svec.offset;
    create_thread.first_state  = i_create.svec.state;

    create_table.table_base    = i_create.table_base;
    create_table.row_shift     = i_create.row_shift;
    create_table.base_hash     = i_create.base_hash;
  end

  // Read the picked entry
  // A synchronous read launched in the pick cycle returns the word from
  // before a write in that cycle, as the flops it replaces did, so the
  // repeat pick of a lane in its write-back cycle still needs the bypass
  // at S0. The thread-indexed arrays are register-file macros at any size.
  assign pick_any = i_pick_valid || i_pick_again;

  // Keep two windows a thread, the current one and the next
  // A prefetched window lands in the bank that the thread does not read, so
  // it may land while its thread is picked.
  for (genvar b = 0; b < 2; b++) begin : g_window
    txd_ram_1r1w #(
        .WIDTH        (WINDOW_W),
        .DEPTH        (LANE_THREADS),
        .FLOP_MAX_BITS(0)
    ) u_window_ram (
        .i_clk  (i_clk),
        .i_we   (i_win_valid && (win_bank == 1'(b))),
        .i_waddr(i_win_entry),
        .i_wdata(i_win_data),
        .i_re   (pick_any),
        .i_raddr(i_pick_entry),
        .o_rdata(s0_bank_window[b])
    );
  end

  txd_ram_1r1w #(
      .WIDTH        ($bits(thread_t)),
      .DEPTH        (LANE_THREADS),
      .FLOP_MAX_BITS(0)
  ) u_thread_ram (
      .i_clk  (i_clk),
      .i_we   (i_create_valid),
      .i_waddr(i_create_entry),
      .i_wdata(create_thread),
      .i_re   (pick_any),
      .i_raddr(i_pick_entry),
      .o_rdata(s0_thread)
  );

  // Read the table fields with the thread
  txd_ram_1r1w #(
      .WIDTH        ($bits(table_t)),
      .DEPTH        (LANE_THREADS),
      .FLOP_MAX_BITS(0)
  ) u_table_ram (
      .i_clk  (i_clk),
      .i_we   (i_create_valid),
      .i_waddr(i_create_entry),
      .i_wdata(create_table),
      .i_re   (pick_any),
      .i_raddr(i_pick_entry),
      .o_rdata(s0_table)
  );

  // Read the newest step fields
  txd_opcoll_steps u_steps (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_create_valid(i_create_valid),
      .i_create_entry(i_create_entry),
      .i_pick        (pick_any),
      .i_pick_entry  (i_pick_entry),
      .i_s0_again    (s0_again_r),
      .i_first_err   (s0_thread.first_err),
      .i_first_offset(s0_thread.first_offset),
      .i_first_state (s0_thread.first_state),
      .o_s0_err      (s0_err),
      .o_s0_offset   (s0_offset),
      .o_s0_state    (s0_state),
      .i_s5_we       (i_s5_we),
      .i_s5_entry    (i_s5_entry),
      .i_s5_wsvec    (i_s5_wsvec),
      .i_wake_we     (i_wake_we),
      .i_wake_entry  (i_wake_entry),
      .i_wake_wsvec  (i_wake_wsvec)
  );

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
      s0_entry_r <= i_pick_entry;
    end
  end

  // Assemble the state vector
  always_comb begin
    s0_svec          = '0;
    s0_svec.reserved = s0_thread.reserved;
    s0_svec.err      = s0_err;
    s0_svec.rescan   = s0_thread.rescan;
    s0_svec.slot     = s0_thread.slot;
    s0_svec.gidx     = s0_thread.gidx;
    s0_svec.group    = s0_thread.group;
    s0_svec.offset   = s0_offset;
    s0_svec.state    = s0_state;
  end

  // Select the byte under the window position
  // Every window starts at an offset of the thread's first offset plus a
  // multiple of the window size, so the position is kept as the low offset
  // bits less those of the first offset.
  assign s0_step   = s0_offset[POS_W:0] - s0_thread.first_offset[POS_W:0];
  assign s0_pos    = s0_step[POS_W-1:0];
  assign s0_window = s0_bank_window[s0_step[POS_W]];
  assign s0_byte   = s0_window[8*s0_pos+:8];

  // Check for a window after the current one
  assign s0_more   = ({1'b0, s0_offset} + 17'(WINDOW_BYTES) - 17'(s0_pos)) < {1'b0, s0_thread.len};
  assign s0_issue = s0_valid_r && (!s0_again_r || i_s0_stay);

  // Generate one even parity bit per group's field from the write data
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      class_wpar[g] = (^i_class_wr.classes[g*CLASS_W+:CLASS_W]) ^ i_class_flip[g];
    end
  end

  // Class RAMs, one per version slot
  // The byte comes from the window read of the pick cycle, so the class row
  // is read in S0 and the group's column is selected in the address stage.
  for (genvar v = 0; v < NUM_VSLOTS; v++) begin : g_class
    assign class_re[v] = s0_issue && (s0_thread.slot == 1'(v));
    assign class_we[v] = i_class_wr_valid && !i_class_wr.err && (i_class_wr.slot == 1'(v));

    txd_ram_1r1w #(
        .WIDTH(CLASS_ROW_W + NUM_GROUPS),
        .DEPTH(256)
    ) u_class_ram (
        .i_clk  (i_clk),
        .i_we   (class_we[v]),
        .i_waddr(i_class_wr.row),
        .i_wdata({class_wpar, i_class_wr.classes}),
        .i_re   (class_re[v]),
        .i_raddr(s0_byte),
        .o_rdata({class_par[v], class_row[v]})
    );
  end

  // Register the issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= s0_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_issue) begin
      issue_entry_r       <= s0_entry_r;
      issue_svec_r        <= s0_svec;
      issue_last_byte_r   <= (s0_offset + 1'b1) == s0_thread.len;
      issue_window_last_r <= s0_pos == POS_W'(WINDOW_BYTES - 1);
      issue_more_r        <= s0_more;
      issue_state_bits_r  <= s0_thread.state_bits;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int v = 0; v < NUM_VSLOTS; v++) begin
          issue_cls_pick_r[g][v] <= (s0_svec.group == group_t'(g)) && (s0_svec.slot == 1'(v));
        end
      end
      issue_byte_r        <= s0_byte;
    end
  end

  // Send the step to the transition pipeline from S0
  // The pipeline registers it on its own side of the cluster, so the long
  // wire runs from the macro outputs to its flops with the whole cycle. The
  // class leaves the class RAM in S1 and follows a cycle later.
  always_comb begin
    o_s0_issue            = '0;
    o_s0_issue.entry      = s0_entry_r;
    o_s0_issue.svec       = s0_svec;
    o_s0_issue.table_base = s0_table.table_base;
    o_s0_issue.row_shift  = s0_table.row_shift;
    o_s0_issue.base_hash  = s0_table.base_hash;
  end

  assign o_s0_valid          = s0_issue;

  // Select the group's class
  // The slot and group are decoded into one flag each in S0, so the late
  // class RAM output passes an AND-OR rather than a tree of multiplexers on
  // its way to the pipeline.
  always_comb begin
    o_issue_cls = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int v = 0; v < NUM_VSLOTS; v++) begin
        o_issue_cls |= class_row[v][CLASS_W*g+:CLASS_W] & {CLASS_W{issue_cls_pick_r[g][v]}};
      end
    end
  end

  // Check the class field
  // A field that fails again after its reload ends the thread as a table error.
  // Any other failure holds the thread until the entry is written, and the lane
  // asks for the reload of the first entry it waits on.
  assign issue_key = {issue_svec_r.slot, issue_svec_r.group, issue_byte_r};
  assign issue_cls_err = issue_valid_r
      && (^{class_par[issue_svec_r.slot][issue_svec_r.group], o_issue_cls});
  assign issue_same = watch_valid_r && (watch_key_r == issue_key);

  assign o_issue_cls_fail = issue_cls_err && issue_same && watch_done_r;
  assign o_issue_cls_hold = issue_cls_err && !o_issue_cls_fail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_valid_r <= 1'b0;
      watch_done_r  <= 1'b0;
      reload_req_r  <= 1'b0;
    end else begin
      if (i_class_reload_take) reload_req_r <= 1'b0;
      if (watch_valid_r && !watch_done_r && i_class_wr_valid
          && {i_class_wr.slot, i_class_wr.row} == {watch_key_r[CLASS_KEY_W-1], watch_key_r[7:0]}) begin
        watch_done_r <= 1'b1;
        reload_req_r <= 1'b0;
      end
      if (o_issue_cls_fail) begin
        watch_valid_r <= 1'b0;
      end else if (o_issue_cls_hold && (!watch_valid_r || watch_done_r)) begin
        watch_valid_r <= 1'b1;
        watch_done_r  <= 1'b0;
        reload_req_r  <= 1'b1;
      end else if (issue_valid_r && !issue_cls_err && issue_same && watch_done_r) begin
        watch_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_issue_cls_hold && (!watch_valid_r || watch_done_r)) begin
      watch_key_r <= issue_key;
    end
  end

  assign o_class_err = issue_cls_err;
  assign o_class_fail = o_issue_cls_fail;
  assign o_class_index = PAR_INDEX_W'(issue_key);
  assign o_class_wait = watch_valid_r && !watch_done_r;
  assign o_class_reload_valid = reload_req_r;
  assign o_class_reload_index = PAR_INDEX_W'(watch_key_r);

  assign o_issue_valid       = issue_valid_r;
  assign o_issue_last_byte   = issue_last_byte_r;

  // Step into a window that is already in without leaving the slot
  assign o_issue_entry       = issue_entry_r;
  assign o_issue_window_end  = issue_window_last_r;
  assign o_issue_more        = issue_more_r;
  assign issue_window_last   = issue_window_last_r && !i_issue_ahead;
  assign o_issue_window_last = issue_window_last;
  assign o_issue_state_bits  = issue_state_bits_r;

  // Keep the operands for the write-back and the wake
  txd_opcoll_wake u_wake (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_issue_valid      (issue_valid_r),
      .i_issue_entry      (issue_entry_r),
      .i_issue_svec       (issue_svec_r),
      .i_issue_last_byte  (issue_last_byte_r),
      .i_issue_window_last(issue_window_last),
      .i_issue_state_bits (issue_state_bits_r),
      .o_s5_svec          (o_s5_svec),
      .i_wake_load        (i_wake_load),
      .i_wake_pick        (i_wake_pick),
      .o_wake_svec        (o_wake_svec),
      .o_wake_last_byte   (o_wake_last_byte),
      .o_wake_window_last (o_wake_window_last),
      .o_wake_state_bits  (o_wake_state_bits)
  );

  // Keep the pages and offset of the next window fetch
  txd_opcoll_fetch u_fetch (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_create_valid      (i_create_valid),
      .i_create_entry      (i_create_entry),
      .i_create_first_page (i_create.first_page),
      .i_create_second_page(i_create.second_page),
      .i_create_offset     (i_create.svec.offset[7:0]),
      .i_fetch_load        (i_fetch_load),
      .i_fetch_pick        (i_fetch_pick),
      .i_fetch_valid       (i_fetch_valid),
      .i_fetch_entry       (i_fetch_entry),
      .o_fetch_cur_page    (o_fetch_cur_page),
      .o_fetch_next_page   (o_fetch_next_page),
      .o_fetch_offset      (o_fetch_offset),
      .i_win_valid         (i_win_valid),
      .i_win_entry         (i_win_entry),
      .i_win_next_link     (i_win_next_link),
      .o_win_bank          (win_bank),
      .o_win_cur_page      (win_cur_page),
      .o_win_next_page     (win_next_page),
      .o_win_offset        (win_offset),
      .o_page_end          (o_page_end)
  );

`ifndef SYNTHESIS
  a_reload_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reload_req_r |-> o_class_wait)
  else $error("txd_opcoll: class reload asked for an entry no thread waits on");

  a_create_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_create_valid |-> !(i_s5_we && i_s5_entry == i_create_entry)
      && !(i_wake_we && i_wake_entry == i_create_entry)
      && !(i_win_valid && i_win_entry == i_create_entry))
  else $error("txd_opcoll: creation meets another write");
  a_pick_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_valid |-> !(i_s5_we && i_s5_entry == i_pick_entry)
      && !(i_wake_we && i_wake_entry == i_pick_entry))
  else $error("txd_opcoll: picked entry written in the read cycle");
  a_again_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pick_valid && i_pick_again))
  else $error("txd_opcoll: pick and repeat pick together");
  a_again_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_again && i_s5_we |-> i_s5_entry == i_pick_entry)
  else $error("txd_opcoll: lane picked again for another entry");
  a_again_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_again ##1 i_s0_stay |-> $past(
      i_s5_we
  ) && (s0_entry_r == $past(
      i_s5_entry
  )))
  else $error("txd_opcoll: lane issued again without its write-back");
  a_again_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_again |-> !(i_wake_we && i_wake_entry == i_pick_entry))
  else $error("txd_opcoll: lane picked again while its entry is woken");

  // Check every read against a shadow of the thread table
  txd_opcoll_shadow u_shadow (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_create_valid    (i_create_valid),
      .i_create_entry    (i_create_entry),
      .i_create          (i_create),
      .i_s5_we           (i_s5_we),
      .i_s5_entry        (i_s5_entry),
      .i_s5_wsvec        (i_s5_wsvec),
      .i_wake_we         (i_wake_we),
      .i_wake_entry      (i_wake_entry),
      .i_wake_wsvec      (i_wake_wsvec),
      .i_win_valid       (i_win_valid),
      .i_win_entry       (i_win_entry),
      .i_win_data        (i_win_data),
      .i_win_next_link   (i_win_next_link),
      .i_s0_issue        (s0_issue),
      .i_s0_entry        (s0_entry_r),
      .i_s0_svec         (s0_svec),
      .i_s0_window       (s0_window),
      .i_s0_pos          (s0_pos),
      .i_s0_len          (s0_thread.len),
      .i_s0_state_bits   (s0_thread.state_bits),
      .i_issue_entry     (issue_entry_r),
      .i_s0_table_base   (s0_table.table_base),
      .i_s0_row_shift    (s0_table.row_shift),
      .i_s0_base_hash    (s0_table.base_hash),
      .i_s5_svec         (o_s5_svec),
      .i_wake_svec       (o_wake_svec),
      .i_wake_last_byte  (o_wake_last_byte),
      .i_wake_window_last(o_wake_window_last),
      .i_wake_state_bits (o_wake_state_bits),
      .i_win_cur_page    (win_cur_page),
      .i_win_next_page   (win_next_page),
      .i_win_offset      (win_offset)
  );
`endif

endmodule
