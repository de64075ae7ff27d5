// Commit sequencer

module txd_commit_seq
  import txd_pkg::*;
#(
    parameter int DRAIN_CYCLES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commit request
    input  logic        i_start,
    input  logic        i_slot,
    input  group_desc_t i_group_desc[NUM_VSLOTS][NUM_GROUPS],
    output logic        o_busy,
    output logic        o_done,
    output logic        o_fail,

    // Parity reloads
    input  logic        i_reload_valid,
    input  par_reload_t i_reload,
    output logic        o_reload_pop,
    input  logic        [NUM_VSLOTS-1:0] i_reload_slot_ok,
    output logic        o_reload_busy,
    output logic        o_reload_slot,

    // Context array clear
    output logic o_ctx_clear_start,
    input  logic i_ctx_clear_done,
    output logic o_ctx_clear_busy,

    // Class map reads
    output logic     o_l2_req_valid,
    input  logic     i_l2_req_ready,
    output l2_req_t  o_l2_req,
    input  logic     i_l2_resp_valid,
    output logic     o_l2_resp_ready,
    input  l2_resp_t i_l2_resp,

    // Class RAM rows
    output logic      o_class_wr_valid,
    output class_wr_t o_class_wr,

    // Hot-row lines
    output logic    o_hot_wr_valid,
    output hot_wr_t o_hot_wr
);

  localparam int MAP_LINES = 256 / LINE_BYTES;
  localparam int PART_W = $clog2(MAP_LINES);
  localparam int GROUP_CNT_W = GROUP_W + 1;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int HOT_IDX_W = GROUP_W + HOT_ROW_W + ROW_PART_W;
  localparam int HOT_CNT_W = HOT_IDX_W + 1;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_CLEAR,
    SEQ_FETCH,
    SEQ_WRITE,
    SEQ_HOT,
    SEQ_DRAIN,
    SEQ_FAIL,
    SEQ_RELOAD
  } seq_state_e;

  seq_state_e                          state_r;
  seq_state_e                          state_nxt;
  logic                                slot_r;
  logic                                cleared_r;
  logic                                clear_start_r;
  logic       [            PART_W-1:0] part_r;
  logic       [       GROUP_CNT_W-1:0] issued_r;
  logic       [       GROUP_CNT_W-1:0] answered_r;
  logic                                read_err_r;
  logic       [     LINE_OFFSET_W-1:0] byte_r;
  logic       [           DRAIN_W-1:0] drain_r;
  logic                                done_r;
  logic                                fail_r;

  logic                                req_valid_r;
  l2_req_t                             req_r;
  logic                                req_load;
  line_addr_t                          req_line;
  logic                                resp_take;

  logic       [         HOT_IDX_W-1:0] hot_idx_r;
  logic                                hot_scanned_r;
  logic       [         HOT_CNT_W-1:0] hot_issued_r;
  logic       [         HOT_CNT_W-1:0] hot_answered_r;
  logic                                hot_wr_valid_r;
  hot_wr_t                             hot_wr_r;
  logic                                hot_step;
  logic                                hot_load;
  logic                                hot_take;
  line_addr_t                          hot_line;
  logic                                hot_needed;

  class_t                              map_r         [NUM_GROUPS][LINE_BYTES];
  logic       [NUM_GROUPS*CLASS_W-1:0] row_classes;

  logic                                commit_begin;
  logic                                commit_slot;
  logic                                start_wait_r;
  logic                                start_slot_r;

  logic                                reload_begin;
  logic                                reload_keep;
  par_reload_t                         reload_r;
  logic       [       GROUP_CNT_W-1:0] reload_parts;
  logic       [       GROUP_CNT_W-1:0] reload_parts_r;
  logic       [       GROUP_CNT_W-1:0] reload_issued_r;
  logic       [       GROUP_CNT_W-1:0] reload_answered_r;
  logic                                reload_err_r;
  logic                                reload_load;
  logic                                reload_take;
  logic                                reload_last;
  line_addr_t                          reload_line;
  logic                                reload_class_valid_r;
  class_t                              reload_row_r  [NUM_GROUPS];
  logic       [NUM_GROUPS*CLASS_W-1:0] reload_classes;

  // Sequence the commit
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      SEQ_IDLE: begin
        if (commit_begin) begin
          state_nxt = cleared_r ? SEQ_FETCH : SEQ_CLEAR;
        end else if (reload_begin && reload_keep) begin
          state_nxt = SEQ_RELOAD;
        end
      end
      SEQ_CLEAR: begin
        if (i_ctx_clear_done) state_nxt = SEQ_FETCH;
      end
      SEQ_FETCH: begin
        if (answered_r == GROUP_CNT_W'(NUM_GROUPS)) begin
          state_nxt = read_err_r ? SEQ_FAIL : SEQ_WRITE;
        end
      end
      SEQ_WRITE: begin
        if (byte_r == LINE_OFFSET_W'(LINE_BYTES - 1)) begin
          state_nxt = (part_r == PART_W'(MAP_LINES - 1)) ? SEQ_HOT : SEQ_FETCH;
        end
      end
      SEQ_HOT: begin
        if (hot_scanned_r && hot_answered_r == hot_issued_r) begin
          state_nxt = read_err_r ? SEQ_FAIL : SEQ_DRAIN;
        end
      end
      // Keep the slot loading a few cycles past the last row, so rows that are
      // re-registered on their way to the lanes land before a thread can use it.
      SEQ_DRAIN: begin
        if (drain_r == DRAIN_W'(DRAIN_CYCLES)) state_nxt = SEQ_IDLE;
      end
      SEQ_FAIL: state_nxt = SEQ_IDLE;
      SEQ_RELOAD: begin
        if (reload_answered_r == reload_parts_r) state_nxt = SEQ_IDLE;
      end
      default: state_nxt = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SEQ_IDLE;
      slot_r        <= 1'b0;
      cleared_r     <= 1'b0;
      clear_start_r <= 1'b0;
      part_r        <= '0;
      byte_r        <= '0;
      drain_r       <= '0;
      done_r        <= 1'b0;
      fail_r        <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      clear_start_r <= commit_begin && !cleared_r;
      done_r        <= state_r == SEQ_DRAIN && state_nxt == SEQ_IDLE;
      fail_r        <= state_r == SEQ_FAIL;
      if (commit_begin) begin
        slot_r <= commit_slot;
        part_r <= '0;
      end
      if (state_r == SEQ_CLEAR && i_ctx_clear_done) begin
        cleared_r <= 1'b1;
      end
      if (state_r == SEQ_WRITE) begin
        byte_r <= byte_r + 1'b1;
        if (state_nxt != SEQ_WRITE) part_r <= part_r + 1'b1;
      end
      drain_r <= (state_r == SEQ_DRAIN) ? drain_r + 1'b1 : '0;
    end
  end

  // Request one line of every group's map per part
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r   <= '0;
      answered_r <= '0;
      read_err_r <= 1'b0;
    end else begin
      if (state_r != SEQ_FETCH) begin
        issued_r   <= '0;
        answered_r <= '0;
        if (state_r == SEQ_IDLE) read_err_r <= 1'b0;
        if (hot_take && i_l2_resp.err) read_err_r <= 1'b1;
      end else begin
        issued_r   <= issued_r + GROUP_CNT_W'(req_load);
        answered_r <= answered_r + GROUP_CNT_W'(resp_take);
        if (resp_take && i_l2_resp.err) read_err_r <= 1'b1;
      end
    end
  end

  assign req_load = (state_r == SEQ_FETCH && issued_r != GROUP_CNT_W'(NUM_GROUPS) &&
      (!req_valid_r || i_l2_req_ready)) || hot_load || reload_load;
  assign req_line = i_group_desc[slot_r][issued_r[GROUP_W-1:0]].class_map[ADDR_W-1:LINE_OFFSET_W]
      + line_addr_t'(part_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r       <= '0;
    end else begin
      if (hot_load) begin
        req_valid_r <= 1'b1;
        req_r.line  <= hot_line;
        req_r.slot  <= slot_r;
        req_r.tag   <= req_tag_t'(hot_idx_r);
      end else if (reload_load) begin
        req_valid_r <= 1'b1;
        req_r.line  <= reload_line;
        req_r.slot  <= reload_r.slot;
        req_r.tag   <= req_tag_t'(reload_issued_r);
      end else if (req_load) begin
        req_valid_r <= 1'b1;
        req_r.line  <= req_line;
        req_r.slot  <= slot_r;
        req_r.tag   <= req_tag_t'({part_r, issued_r[GROUP_W-1:0]});
      end else if (i_l2_req_ready) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  assign o_l2_req_valid = req_valid_r;
  assign o_l2_req = req_r;

  // Every request of a part has a place, so responses are always taken
  assign o_l2_resp_ready = (state_r == SEQ_FETCH) || (state_r == SEQ_HOT) || (state_r == SEQ_RELOAD);
  assign resp_take = i_l2_resp_valid && (state_r == SEQ_FETCH);
  assign hot_take = i_l2_resp_valid && (state_r == SEQ_HOT);

  // Walk every (group, hot row, part) once and request the lines the slot uses
  // A row has 2^row_shift entries, so it spans one line up to 16 entries and four at 64.
  // A named row is loaded only when its valid bit is set.
  function automatic logic row_used(input logic [HOT_ROWS-1:1] valid, input hot_row_t row);
    logic used;
    used = (row == '0);
    for (int r = 1; r < HOT_ROWS; r++) begin
      if (row == hot_row_t'(r)) used = valid[r];
    end
    return used;
  endfunction

  // Entry address of the first class of one part of a hot row
  function automatic addr_t row_part_addr(input addr_t base, input logic [ROW_SHIFT_W-1:0] row_shift,
                                          input state_t start_state,
                                          input state_t [HOT_ROWS-1:1] hot_state,
                                          input hot_row_t row, input logic [ROW_PART_W-1:0] part);
    state_t st;
    st = start_state;
    for (int r = 1; r < HOT_ROWS; r++) begin
      if (row == hot_row_t'(r)) st = hot_state[r];
    end
    return trans_addr(base, st, row_shift, class_t'({part, WORD_SEL_W'(0)}));
  endfunction

  // Only the hot-row fields of the descriptors are read here
  /* verilator lint_off UNUSEDSIGNAL */
  group_desc_t                         hot_gd;
  hot_row_t                            hot_row;
  logic       [        ROW_PART_W-1:0] hot_part;
  group_desc_t                         resp_gd;
  hot_row_t                            resp_row;
  logic       [        ROW_PART_W-1:0] resp_part;
  group_t                              resp_group;
  addr_t                               resp_row_addr;
  group_desc_t                         reload_gd;
  group_desc_t                         head_gd;
  addr_t                               reload_row_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {hot_part, hot_row} = hot_idx_r[HOT_IDX_W-1:GROUP_W];
  assign hot_gd = i_group_desc[slot_r][hot_idx_r[GROUP_W-1:0]];
  assign hot_needed = row_used(hot_gd.hot_valid, hot_row)
      && ((32'(hot_part) << WORD_SEL_W) < (32'd1 << hot_gd.row_shift));
  assign hot_line = row_part_addr(hot_gd.table_base, hot_gd.row_shift, hot_gd.start_state,
                                  hot_gd.hot_state, hot_row, hot_part)[ADDR_W-1:LINE_OFFSET_W];
  assign hot_step = state_r == SEQ_HOT && !hot_scanned_r && (!req_valid_r || i_l2_req_ready);
  assign hot_load = hot_step && hot_needed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hot_idx_r      <= '0;
      hot_scanned_r  <= 1'b0;
      hot_issued_r   <= '0;
      hot_answered_r <= '0;
    end else if (state_r != SEQ_HOT) begin
      hot_idx_r      <= '0;
      hot_scanned_r  <= 1'b0;
      hot_issued_r   <= '0;
      hot_answered_r <= '0;
    end else begin
      if (hot_step) begin
        hot_idx_r <= hot_idx_r + 1'b1;
        if (hot_idx_r == '1) hot_scanned_r <= 1'b1;
      end
      hot_issued_r   <= hot_issued_r + HOT_CNT_W'(hot_load);
      hot_answered_r <= hot_answered_r + HOT_CNT_W'(hot_take);
    end
  end

  // Send each answered line to every cluster with its row's key and word offset
  assign {resp_part, resp_row, resp_group} = i_l2_resp.tag[HOT_IDX_W-1:0];
  assign resp_gd = i_group_desc[slot_r][resp_group];
  assign resp_row_addr = row_part_addr(resp_gd.table_base, resp_gd.row_shift, resp_gd.start_state,
                                       resp_gd.hot_state, resp_row, '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hot_wr_valid_r <= 1'b0;
    end else begin
      hot_wr_valid_r <= (hot_take || (reload_take && !reload_r.is_class)) && !i_l2_resp.err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reload_take) begin
      hot_wr_r.slot        <= reload_r.slot;
      hot_wr_r.group       <= reload_r.group;
      hot_wr_r.row         <= reload_r.row;
      hot_wr_r.part        <= i_l2_resp.tag[ROW_PART_W-1:0];
      hot_wr_r.key         <= reload_gd.hot_key[reload_r.row];
      hot_wr_r.word_offset <= reload_row_addr[LINE_OFFSET_W-1:2];
      hot_wr_r.data        <= i_l2_resp.data;
      hot_wr_r.reload      <= 1'b1;
      hot_wr_r.cluster     <= reload_r.cluster;
      hot_wr_r.row_done    <= reload_last && !reload_err_r;
    end else if (hot_take) begin
      hot_wr_r.slot        <= slot_r;
      hot_wr_r.group       <= resp_group;
      hot_wr_r.row         <= resp_row;
      hot_wr_r.part        <= resp_part;
      hot_wr_r.key         <= resp_gd.hot_key[resp_row];
      hot_wr_r.word_offset <= resp_row_addr[LINE_OFFSET_W-1:2];
      hot_wr_r.data        <= i_l2_resp.data;
      hot_wr_r.reload      <= 1'b0;
      hot_wr_r.cluster     <= '0;
      hot_wr_r.row_done    <= 1'b1;
    end
  end

  assign o_hot_wr_valid = hot_wr_valid_r;
  assign o_hot_wr = hot_wr_r;

  // Hold a COMMIT that arrives during a reload until the reload ends
  assign commit_begin = state_r == SEQ_IDLE && (i_start || start_wait_r);
  assign commit_slot = start_wait_r ? start_slot_r : i_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_wait_r <= 1'b0;
      start_slot_r <= 1'b0;
    end else begin
      if (i_start && state_r != SEQ_IDLE) begin
        start_wait_r <= 1'b1;
        start_slot_r <= i_slot;
      end else if (state_r == SEQ_IDLE) begin
        start_wait_r <= 1'b0;
      end
    end
  end

  // Take the queue head when idle with no COMMIT to start
  // A request of a slot that is no longer in use, or whose retirement has
  // begun, is popped and dropped.
  assign reload_begin = state_r == SEQ_IDLE && !commit_begin && i_reload_valid;
  assign reload_keep = i_reload_slot_ok[i_reload.slot];
  assign o_reload_pop = reload_begin;

  // A hot row of 2^row_shift entries spans one line up to 16 entries
  assign head_gd = i_group_desc[i_reload.slot][i_reload.group];
  // A class reload reads the byte's line of every group's map, so that the
  // write carries the whole row of the slot as a COMMIT writes it.
  assign reload_parts = i_reload.is_class ? GROUP_CNT_W'(NUM_GROUPS) :
      (32'(head_gd.row_shift) <= WORD_SEL_W) ? GROUP_CNT_W'(1) :
      GROUP_CNT_W'(1) << (head_gd.row_shift - ROW_SHIFT_W'(WORD_SEL_W));

  always_ff @(posedge i_clk) begin
    if (reload_begin) begin
      reload_r       <= i_reload;
      reload_parts_r <= reload_parts;
    end
  end

  // Request the row's lines, or the class map lines that hold the byte
  assign reload_gd = i_group_desc[reload_r.slot][reload_r.is_class ?
      reload_issued_r[GROUP_W-1:0] : reload_r.group];
  assign reload_row_addr = row_part_addr(reload_gd.table_base, reload_gd.row_shift,
                                         reload_gd.start_state, reload_gd.hot_state, reload_r.row,
                                         reload_issued_r[ROW_PART_W-1:0]);
  assign reload_line = reload_r.is_class ?
      reload_gd.class_map[ADDR_W-1:LINE_OFFSET_W] + line_addr_t'(reload_r.byte_value[7:LINE_OFFSET_W]) :
      reload_row_addr[ADDR_W-1:LINE_OFFSET_W];
  assign reload_load = state_r == SEQ_RELOAD && reload_issued_r != reload_parts_r &&
      (!req_valid_r || i_l2_req_ready);
  assign reload_take = i_l2_resp_valid && (state_r == SEQ_RELOAD);
  assign reload_last = reload_answered_r + 1'b1 == reload_parts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reload_issued_r   <= '0;
      reload_answered_r <= '0;
      reload_err_r      <= 1'b0;
    end else if (state_r != SEQ_RELOAD) begin
      reload_issued_r   <= '0;
      reload_answered_r <= '0;
      reload_err_r      <= 1'b0;
    end else begin
      reload_issued_r   <= reload_issued_r + GROUP_CNT_W'(reload_load);
      reload_answered_r <= reload_answered_r + GROUP_CNT_W'(reload_take);
      if (reload_take && i_l2_resp.err) reload_err_r <= 1'b1;
    end
  end

  // Pick the byte's class out of the line for the class write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reload_class_valid_r <= 1'b0;
    end else begin
      reload_class_valid_r <= reload_take && reload_r.is_class && reload_last;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (reload_take && i_l2_resp.tag[GROUP_W-1:0] == GROUP_W'(g)) begin
        reload_row_r[g] <= i_l2_resp.data[8*reload_r.byte_value[LINE_OFFSET_W-1:0]+:CLASS_W];
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      reload_classes[g*CLASS_W+:CLASS_W] = reload_row_r[g];
    end
  end

  // The write of the last line leaves a cycle after the state returns to idle
  assign o_reload_busy = state_r == SEQ_RELOAD || reload_class_valid_r ||
      (hot_wr_valid_r && hot_wr_r.reload);
  assign o_reload_slot = reload_r.slot;

  // Store a line of classes, then shift one byte out per row
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (resp_take && i_l2_resp.tag[GROUP_W-1:0] == GROUP_W'(g)) begin
          map_r[g][b] <= i_l2_resp.data[8*b+:CLASS_W];
        end else if (state_r == SEQ_WRITE && b < LINE_BYTES - 1) begin
          map_r[g][b] <= map_r[g][b+1];
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      row_classes[g*CLASS_W+:CLASS_W] = map_r[g][0];
    end
  end

  // A class reload writes one field of one lane, with the value in every field
  always_comb begin
    o_class_wr_valid = (state_r == SEQ_WRITE) || reload_class_valid_r;
    o_class_wr.slot = slot_r;
    o_class_wr.row = {part_r, byte_r};
    o_class_wr.classes = row_classes;
    o_class_wr.group_en = '1;
    o_class_wr.reload = 1'b0;
    o_class_wr.err = 1'b0;
    o_class_wr.cluster = '0;
    o_class_wr.lane = '0;
    if (reload_class_valid_r) begin
      o_class_wr.slot = reload_r.slot;
      o_class_wr.row = reload_r.byte_value;
      o_class_wr.classes = reload_classes;
      o_class_wr.group_en = NUM_GROUPS'(1) << reload_r.group;
      o_class_wr.reload = 1'b1;
      o_class_wr.err = reload_err_r;
      o_class_wr.cluster = reload_r.cluster;
      o_class_wr.lane = reload_r.lane;
    end
  end

  assign o_busy = (state_r != SEQ_IDLE && state_r != SEQ_RELOAD) || start_wait_r || done_r || fail_r;
  assign o_done = done_r;
  assign o_fail = fail_r;
  assign o_ctx_clear_start = clear_start_r;
  assign o_ctx_clear_busy = (state_r == SEQ_CLEAR);

`ifndef SYNTHESIS
  // Request held until taken
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2_req_valid && !i_l2_req_ready |=> o_l2_req_valid && $stable(
      o_l2_req
  ))
  else $error("txd_commit_seq: L2 request changed before ready");

  // Responses belong to the current part or to the hot-row phase
  a_resp_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_l2_resp_valid |-> (state_r == SEQ_FETCH && i_l2_resp.tag[GROUP_W+:PART_W] == part_r)
                       || state_r == SEQ_HOT || state_r == SEQ_RELOAD)
  else $error("txd_commit_seq: L2 response outside its part");
  a_hot_answer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hot_answered_r <= hot_issued_r)
  else $error("txd_commit_seq: more hot-row responses than requests");
  a_answer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answered_r <= issued_r && issued_r <= GROUP_CNT_W'(NUM_GROUPS))
  else $error("txd_commit_seq: more responses than requests");

  // Start only when no COMMIT is in progress
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("txd_commit_seq: commit started while busy");

  // Reloads keep to their own state and never meet a COMMIT's class rows
  a_reload_answer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_RELOAD |-> reload_answered_r <= reload_issued_r && reload_issued_r <= reload_parts_r)
  else $error("txd_commit_seq: more reload responses than requests");
  a_reload_class_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reload_class_valid_r |-> state_r != SEQ_WRITE)
  else $error("txd_commit_seq: class reload in the cycle of a COMMIT row");
  a_reload_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_RELOAD |-> reload_parts_r != '0 &&
      32'(reload_parts_r) <= (reload_r.is_class ? NUM_GROUPS : ROW_PARTS))
  else $error("txd_commit_seq: reload with no lines or too many");
  a_clear_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_clear_done |-> state_r == SEQ_CLEAR)
  else $error("txd_commit_seq: context clear done with no clear running");
`endif

endmodule
