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
    // The fields that a step keeps are read from the creation record
    /* verilator lint_off UNUSEDSIGNAL */
    input  svec_t  i_s5_wsvec,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                      i_wake_load,
    input  entry_t                    i_wake_pick,
    input  entry_t                    i_wake_entry,
    output svec_t                     o_wake_svec,
    output logic                      o_wake_last_byte,
    output logic                      o_wake_window_last,
    output logic   [STATE_BITS_W-1:0] o_wake_state_bits,
    input  logic                      i_wake_we,
    /* verilator lint_off UNUSEDSIGNAL */
    input  svec_t                     i_wake_wsvec,
    /* verilator lint_on UNUSEDSIGNAL */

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

    input logic                  i_win_valid,
    input entry_t                i_win_entry,
    input logic   [WINDOW_W-1:0] i_win_data,
    input page_t                 i_win_next_link
);

  localparam int POS_W = $clog2(WINDOW_BYTES);
  localparam int CLASS_ROW_W = NUM_GROUPS * CLASS_W;
  localparam logic [7:0] PAGE_LAST_WINDOW = 8'(PAGE_BYTES - WINDOW_BYTES);

  // Fields that every step rewrites
  typedef struct packed {
    logic    err;
    offset_t offset;
    state_t  state;
  } step_t;

  // Fields written once at creation, with the first step fields
  typedef struct packed {
    logic [14:0]             reserved;
    logic                    rescan;
    logic                    slot;
    gidx_t                   gidx;
    group_t                  group;
    offset_t                 len;
    logic [STATE_BITS_W-1:0] state_bits;
    step_t                   first;
  } thread_t;

  // Table fields, read one stage later for the address stage
  typedef struct packed {
    addr_t                  table_base;
    logic [ROW_SHIFT_W-1:0] row_shift;
    bank_hash_t             base_hash;
  } table_t;

  // Operands of a step that a wake completes
  typedef struct packed {
    logic                    rescan;
    logic                    slot;
    gidx_t                   gidx;
    group_t                  group;
    offset_t                 offset;
    logic [STATE_BITS_W-1:0] state_bits;
    logic                    last_byte;
    logic                    window_last;
  } parked_t;

  // Writer of the newest step fields of an entry
  typedef enum logic [1:0] {
    SRC_CREATE = 2'd0,
    SRC_STEP   = 2'd1,
    SRC_WAKE   = 2'd2
  } step_src_e;

  // Per-entry flops
  step_src_e                    step_src_r          [ LANE_THREADS];
  page_t                        cur_page_r          [ LANE_THREADS];
  page_t                        next_page_r         [ LANE_THREADS];
  logic      [             7:0] fetch_offset_r      [ LANE_THREADS];

  // Operands of the window fetch candidate
  page_t                        held_cur_page_r;
  page_t                        held_next_page_r;
  logic      [             7:0] held_offset_r;

  // Pick and S0 stage
  logic                         pick_any;
  logic                         s0_valid_r;
  logic                         s0_again_r;
  entry_t                       s0_entry_r;
  step_src_e                    s0_src_r;
  step_t                        s5_step_r;
  logic      [    WINDOW_W-1:0] s0_window;
  thread_t                      s0_thread;
  step_t                        s0_step_ram;
  step_t                        s0_wake_step_ram;
  step_t                        s0_step;
  svec_t                        s0_svec;
  logic      [       POS_W-1:0] s0_pos;
  logic      [             7:0] s0_byte;
  logic                         s0_issue;

  // S1 stage
  logic                         issue_valid_r;
  entry_t                       issue_entry_r;
  svec_t                        issue_svec_r;
  logic                         issue_last_byte_r;
  logic                         issue_window_last_r;
  logic      [STATE_BITS_W-1:0] issue_state_bits_r;
  table_t                       issue_table;
  logic      [ CLASS_ROW_W-1:0] class_row           [   NUM_VSLOTS];
  logic      [ CLASS_ROW_W-1:0] issue_class_row;
  logic      [  NUM_VSLOTS-1:0] class_re;
  logic      [  NUM_VSLOTS-1:0] class_we;

  // Write-back stages
  svec_t                        carry_svec;
  svec_t                        carry_r             [XPIPE_LATENCY];
  parked_t                      park_data;
  parked_t                      wake_data;
  thread_t                      create_thread;
  table_t                       create_table;
  step_t                        s5_step;
  step_t                        wake_step;

  // Split the records into the register files
  always_comb begin
    create_thread.reserved = i_create.svec.reserved;
    create_thread.rescan = i_create.svec.rescan;
    create_thread.slot = i_create.svec.slot;
    create_thread.gidx = i_create.svec.gidx;
    create_thread.group = i_create.svec.group;
    create_thread.len = i_create.len;
    create_thread.state_bits = i_create.state_bits;
    create_thread.first = '{
        err: i_create.svec.err,
        offset: i_create.svec.offset,
        state: i_create.svec.state
    };

    create_table.table_base = i_create.table_base;
    create_table.row_shift = i_create.row_shift;
    create_table.base_hash = i_create.base_hash;

    s5_step.err = i_s5_wsvec.err;
    s5_step.offset = i_s5_wsvec.offset;
    s5_step.state = i_s5_wsvec.state;

    wake_step.err = i_wake_wsvec.err;
    wake_step.offset = i_wake_wsvec.offset;
    wake_step.state = i_wake_wsvec.state;
  end

  // Read the picked entry
  // A synchronous read launched in the pick cycle returns the word from
  // before a write in that cycle, as the flops it replaces did, so the
  // repeat pick of a lane in its write-back cycle still needs the bypass
  // at S0.
  assign pick_any = i_pick_valid || i_pick_again;

  txd_ram_1r1w #(
      .WIDTH(WINDOW_W),
      .DEPTH(LANE_THREADS)
  ) u_window_ram (
      .i_clk  (i_clk),
      .i_we   (i_win_valid),
      .i_waddr(i_win_entry),
      .i_wdata(i_win_data),
      .i_re   (pick_any),
      .i_raddr(i_pick_entry),
      .o_rdata(s0_window)
  );

  txd_ram_1r1w #(
      .WIDTH($bits(thread_t)),
      .DEPTH(LANE_THREADS)
  ) u_thread_ram (
      .i_clk  (i_clk),
      .i_we   (i_create_valid),
      .i_waddr(i_create_entry),
      .i_wdata(create_thread),
      .i_re   (pick_any),
      .i_raddr(i_pick_entry),
      .o_rdata(s0_thread)
  );

  // Step fields, one bank per writer
  // A hit and a wake can write two entries of the lane in one cycle, so each
  // has its own bank, and a two-bit source per entry names the bank that
  // holds the newest word.
  txd_ram_1r1w #(
      .WIDTH($bits(step_t)),
      .DEPTH(LANE_THREADS)
  ) u_step_ram (
      .i_clk  (i_clk),
      .i_we   (i_s5_we),
      .i_waddr(i_s5_entry),
      .i_wdata(s5_step),
      .i_re   (pick_any),
      .i_raddr(i_pick_entry),
      .o_rdata(s0_step_ram)
  );

  txd_ram_1r1w #(
      .WIDTH($bits(step_t)),
      .DEPTH(LANE_THREADS)
  ) u_wake_step_ram (
      .i_clk  (i_clk),
      .i_we   (i_wake_we),
      .i_waddr(i_wake_entry),
      .i_wdata(wake_step),
      .i_re   (pick_any),
      .i_raddr(i_pick_entry),
      .o_rdata(s0_wake_step_ram)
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
      s0_src_r   <= step_src_r[i_pick_entry];
    end
  end

  always_ff @(posedge i_clk) begin
    s5_step_r <= s5_step;
  end

  // Select the newest step fields
  // A lane picked again in its write-back cycle read its entry before that
  // write landed, so it takes the registered write-back word instead.
  always_comb begin
    case (s0_src_r)
      SRC_STEP: s0_step = s0_step_ram;
      SRC_WAKE: s0_step = s0_wake_step_ram;
      default:  s0_step = s0_thread.first;
    endcase
    if (s0_again_r) s0_step = s5_step_r;
  end

  always_comb begin
    s0_svec          = '0;
    s0_svec.reserved = s0_thread.reserved;
    s0_svec.err      = s0_step.err;
    s0_svec.rescan   = s0_thread.rescan;
    s0_svec.slot     = s0_thread.slot;
    s0_svec.gidx     = s0_thread.gidx;
    s0_svec.group    = s0_thread.group;
    s0_svec.offset   = s0_step.offset;
    s0_svec.state    = s0_step.state;
  end

  // Select the byte under the window position
  // Every window starts at an offset of the thread's first offset plus a
  // multiple of the window size, so the position is kept as the low offset
  // bits less those of the first offset.
  assign s0_pos   = s0_svec.offset[POS_W-1:0] - s0_thread.first.offset[POS_W-1:0];
  assign s0_byte  = s0_window[8*s0_pos+:8];
  assign s0_issue = s0_valid_r && (!s0_again_r || i_s0_stay);

  // Class RAMs, one per version slot
  // The byte comes from the window read of the pick cycle, so the class row
  // is read in S0 and the group's column is selected in the address stage.
  for (genvar v = 0; v < NUM_VSLOTS; v++) begin : g_class
    assign class_re[v] = s0_issue && (s0_thread.slot == 1'(v));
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
        .i_raddr(s0_byte),
        .o_rdata(class_row[v])
    );
  end

  // Read the table fields for the address stage
  txd_ram_1r1w #(
      .WIDTH($bits(table_t)),
      .DEPTH(LANE_THREADS)
  ) u_table_ram (
      .i_clk  (i_clk),
      .i_we   (i_create_valid),
      .i_waddr(i_create_entry),
      .i_wdata(create_table),
      .i_re   (s0_issue),
      .i_raddr(s0_entry_r),
      .o_rdata(issue_table)
  );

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
      issue_last_byte_r   <= (s0_svec.offset + 1'b1) == s0_thread.len;
      issue_window_last_r <= s0_pos == POS_W'(WINDOW_BYTES - 1);
      issue_state_bits_r  <= s0_thread.state_bits;
    end
  end

  // Select the group's class
  assign issue_class_row = class_row[issue_svec_r.slot];

  always_comb begin
    o_issue.entry      = issue_entry_r;
    o_issue.svec       = issue_svec_r;
    o_issue.cls        = issue_class_row[CLASS_W*issue_svec_r.group+:CLASS_W];
    o_issue.table_base = issue_table.table_base;
    o_issue.row_shift  = issue_table.row_shift;
    o_issue.base_hash  = issue_table.base_hash;
  end

  assign o_issue_valid       = issue_valid_r;
  assign o_issue_last_byte   = issue_last_byte_r;
  assign o_issue_window_last = issue_window_last_r;
  assign o_issue_state_bits  = issue_state_bits_r;

  // Carry the operands of each step to its write-back
  // The write-back replaces the state and the error flag, and the reserved
  // bits are kept from creation, so these fields are not carried and read
  // as zero.
  always_comb begin
    carry_svec          = issue_svec_r;
    carry_svec.state    = '0;
    carry_svec.err      = 1'b0;
    carry_svec.reserved = '0;
  end

  always_ff @(posedge i_clk) begin
    carry_r[0] <= carry_svec;
    for (int i = 1; i < XPIPE_LATENCY; i++) begin
      carry_r[i] <= carry_r[i-1];
    end
  end

  assign o_s5_svec = carry_r[XPIPE_LATENCY-1];

  // Keep the operands of every issued step for its wake
  always_comb begin
    park_data.rescan      = issue_svec_r.rescan;
    park_data.slot        = issue_svec_r.slot;
    park_data.gidx        = issue_svec_r.gidx;
    park_data.group       = issue_svec_r.group;
    park_data.offset      = issue_svec_r.offset;
    park_data.state_bits  = issue_state_bits_r;
    park_data.last_byte   = issue_last_byte_r;
    park_data.window_last = issue_window_last_r;
  end

  // Read them as the waiter moves into its wake register
  // The wake write-back then starts from flops. The entry is parked, so it is
  // not issued and its word is not written while it is read.
  txd_ram_1r1w #(
      .WIDTH($bits(parked_t)),
      .DEPTH(LANE_THREADS)
  ) u_parked_ram (
      .i_clk  (i_clk),
      .i_we   (issue_valid_r),
      .i_waddr(issue_entry_r),
      .i_wdata(park_data),
      .i_re   (i_wake_load),
      .i_raddr(i_wake_pick),
      .o_rdata(wake_data)
  );

  always_comb begin
    o_wake_svec        = '0;
    o_wake_svec.rescan = wake_data.rescan;
    o_wake_svec.slot   = wake_data.slot;
    o_wake_svec.gidx   = wake_data.gidx;
    o_wake_svec.group  = wake_data.group;
    o_wake_svec.offset = wake_data.offset;
  end

  assign o_wake_last_byte   = wake_data.last_byte;
  assign o_wake_window_last = wake_data.window_last;
  assign o_wake_state_bits  = wake_data.state_bits;

  // Read port of the window fetch
  // The entry is read as the lane queue loads it as its candidate, so the
  // fetch ports see flops. Nothing writes it while it waits, because creation
  // takes a free entry and a window lands on a refilling one.
  always_ff @(posedge i_clk) begin
    if (i_fetch_load) begin
      held_cur_page_r  <= cur_page_r[i_fetch_pick];
      held_next_page_r <= next_page_r[i_fetch_pick];
      held_offset_r    <= fetch_offset_r[i_fetch_pick];
    end
  end

  assign o_fetch_cur_page  = held_cur_page_r;
  assign o_fetch_next_page = held_next_page_r;
  assign o_fetch_offset    = held_offset_r;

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
      if (!i_rst_n) begin
        step_src_r[e] <= SRC_CREATE;
      end else if (create_hit) begin
        step_src_r[e] <= SRC_CREATE;
      end else if (s5_hit) begin
        step_src_r[e] <= SRC_STEP;
      end else if (wake_hit) begin
        step_src_r[e] <= SRC_WAKE;
      end
    end

    // Move the fetch offset and pages on by one window
    always_ff @(posedge i_clk) begin
      if (create_hit) begin
        cur_page_r[e]     <= i_create.first_page;
        next_page_r[e]    <= i_create.second_page;
        fetch_offset_r[e] <= i_create.svec.offset[7:0];
      end else if (win_hit) begin
        fetch_offset_r[e] <= fetch_offset_r[e] + 8'(WINDOW_BYTES);
        if (fetch_offset_r[e] >= PAGE_LAST_WINDOW) begin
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
      && !(i_wake_we && i_wake_entry == i_pick_entry)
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
  a_wake_pick_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake_load |-> !(issue_valid_r && issue_entry_r == i_wake_pick))
  else $error("txd_opcoll: waiter %0d issued as its wake loads", i_wake_pick);
  a_fetch_pick_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_load |-> !(i_create_valid && i_create_entry == i_fetch_pick)
      && !(i_win_valid && i_win_entry == i_fetch_pick))
  else $error("txd_opcoll: fetch candidate %0d written as it loads", i_fetch_pick);
  a_fetch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_valid |-> (held_cur_page_r === cur_page_r[i_fetch_entry])
      && (held_next_page_r === next_page_r[i_fetch_entry])
      && (held_offset_r === fetch_offset_r[i_fetch_entry]))
  else $error("txd_opcoll: fetch candidate %0d held stale pages or offset", i_fetch_entry);

  // Shadow of the thread table in flops
  // Every read from the register files is checked against the newest
  // write, so a missing bypass or a stale bank shows at the read. The
  // checks use case equality because a page link past the end of a segment
  // is unknown in both copies.
  svec_t                      shadow_svec      [ LANE_THREADS];
  logic    [    WINDOW_W-1:0] shadow_window    [ LANE_THREADS];
  logic    [       POS_W-1:0] shadow_pos       [ LANE_THREADS];
  offset_t                    shadow_len       [ LANE_THREADS];
  logic    [STATE_BITS_W-1:0] shadow_state_bits[ LANE_THREADS];
  table_t                     shadow_table     [ LANE_THREADS];
  page_t                      shadow_cur_page  [ LANE_THREADS];
  page_t                      shadow_next_page [ LANE_THREADS];
  logic    [ XPIPE_LATENCY:0] carry_valid_r;
  entry_t                     carry_entry_r    [XPIPE_LATENCY];

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < LANE_THREADS; e++) begin
      if (i_create_valid && i_create_entry == ENTRY_W'(e)) begin
        shadow_svec[e]       <= i_create.svec;
        shadow_pos[e]        <= '0;
        shadow_len[e]        <= i_create.len;
        shadow_state_bits[e] <= i_create.state_bits;
        shadow_table[e]      <= create_table;
        shadow_cur_page[e]   <= i_create.first_page;
        shadow_next_page[e]  <= i_create.second_page;
      end else if (i_s5_we && i_s5_entry == ENTRY_W'(e)) begin
        shadow_svec[e]          <= i_s5_wsvec;
        shadow_svec[e].reserved <= shadow_svec[e].reserved;
        shadow_pos[e]           <= shadow_pos[e] + 1'b1;
      end else if (i_wake_we && i_wake_entry == ENTRY_W'(e)) begin
        shadow_svec[e]          <= i_wake_wsvec;
        shadow_svec[e].reserved <= shadow_svec[e].reserved;
        shadow_pos[e]           <= shadow_pos[e] + 1'b1;
      end else if (i_win_valid && i_win_entry == ENTRY_W'(e)) begin
        shadow_window[e] <= i_win_data;
        shadow_pos[e]    <= '0;
        if (shadow_svec[e].offset[7:0] >= PAGE_LAST_WINDOW) begin
          shadow_cur_page[e]  <= shadow_next_page[e];
          shadow_next_page[e] <= i_win_next_link;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_valid_r <= '0;
    end else begin
      carry_valid_r <= {carry_valid_r[XPIPE_LATENCY-1:0], s0_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    carry_entry_r[0] <= issue_entry_r;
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
      s0_issue |-> (s0_svec === shadow_svec[s0_entry_r])
      && (s0_window === shadow_window[s0_entry_r]) && (s0_pos === shadow_pos[s0_entry_r])
      && (s0_thread.len === shadow_len[s0_entry_r])
      && (s0_thread.state_bits === shadow_state_bits[s0_entry_r]))
  else $error("txd_opcoll: entry %0d read older than its last write", s0_entry_r);
  a_s1_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r |-> issue_table === shadow_table[issue_entry_r])
  else $error("txd_opcoll: entry %0d issued with stale table fields", issue_entry_r);
  a_s5_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s5_we |-> carry_valid_r[XPIPE_LATENCY] && (i_s5_entry == carry_entry_r[XPIPE_LATENCY-1])
      && (o_s5_svec === kept(shadow_svec[i_s5_entry])))
  else $error("txd_opcoll: write-back of entry %0d read a stale state vector", i_s5_entry);
  a_wake_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake_we |-> (o_wake_svec === kept(shadow_svec[i_wake_entry]))
      && (o_wake_state_bits === shadow_state_bits[i_wake_entry])
      && (o_wake_window_last === (shadow_pos[i_wake_entry] == POS_W'(WINDOW_BYTES - 1)))
      && (o_wake_last_byte
      === ((shadow_svec[i_wake_entry].offset + 1'b1) == shadow_len[i_wake_entry])))
  else $error("txd_opcoll: wake of entry %0d read stale operands", i_wake_entry);
  a_win_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid |-> (fetch_offset_r[i_win_entry] === shadow_svec[i_win_entry].offset[7:0])
      && (cur_page_r[i_win_entry] === shadow_cur_page[i_win_entry])
      && (next_page_r[i_win_entry] === shadow_next_page[i_win_entry]))
  else $error("txd_opcoll: window of entry %0d fetched with stale pages or offset", i_win_entry);
`endif

endmodule
