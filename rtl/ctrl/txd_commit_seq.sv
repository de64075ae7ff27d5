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
    output class_wr_t o_class_wr
);

  localparam int MAP_LINES = 256 / LINE_BYTES;
  localparam int PART_W = $clog2(MAP_LINES);
  localparam int GROUP_CNT_W = GROUP_W + 1;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_CLEAR,
    SEQ_FETCH,
    SEQ_WRITE,
    SEQ_DRAIN,
    SEQ_FAIL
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

  class_t                              map_r         [NUM_GROUPS][LINE_BYTES];
  logic       [NUM_GROUPS*CLASS_W-1:0] row_classes;

  // Sequence the commit
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      SEQ_IDLE: begin
        if (i_start) state_nxt = cleared_r ? SEQ_FETCH : SEQ_CLEAR;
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
          state_nxt = (part_r == PART_W'(MAP_LINES - 1)) ? SEQ_DRAIN : SEQ_FETCH;
        end
      end
      // Keep the slot loading a few cycles past the last row, so rows that are
      // re-registered on their way to the lanes land before a thread can use it.
      SEQ_DRAIN: begin
        if (drain_r == DRAIN_W'(DRAIN_CYCLES)) state_nxt = SEQ_IDLE;
      end
      SEQ_FAIL: state_nxt = SEQ_IDLE;
      default:  state_nxt = SEQ_IDLE;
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
      clear_start_r <= state_r == SEQ_IDLE && i_start && !cleared_r;
      done_r        <= state_r == SEQ_DRAIN && state_nxt == SEQ_IDLE;
      fail_r        <= state_r == SEQ_FAIL;
      if (state_r == SEQ_IDLE && i_start) begin
        slot_r <= i_slot;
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
      end else begin
        issued_r   <= issued_r + GROUP_CNT_W'(req_load);
        answered_r <= answered_r + GROUP_CNT_W'(resp_take);
        if (resp_take && i_l2_resp.err) read_err_r <= 1'b1;
      end
    end
  end

  assign req_load = state_r == SEQ_FETCH && issued_r != GROUP_CNT_W'(NUM_GROUPS) &&
      (!req_valid_r || i_l2_req_ready);
  assign req_line = i_group_desc[slot_r][issued_r[GROUP_W-1:0]].class_map[ADDR_W-1:LINE_OFFSET_W]
      + line_addr_t'(part_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r       <= '0;
    end else begin
      if (req_load) begin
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
  assign o_l2_resp_ready = (state_r == SEQ_FETCH);
  assign resp_take = i_l2_resp_valid && o_l2_resp_ready;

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

  assign o_class_wr_valid = (state_r == SEQ_WRITE);
  assign o_class_wr.slot = slot_r;
  assign o_class_wr.row = {part_r, byte_r};
  assign o_class_wr.classes = row_classes;

  assign o_busy = (state_r != SEQ_IDLE) || done_r || fail_r;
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

  // Responses belong to the current part
  a_resp_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_l2_resp_valid |-> state_r == SEQ_FETCH &&
      i_l2_resp.tag[GROUP_W+:PART_W] == part_r)
  else $error("txd_commit_seq: L2 response outside its part");
  a_answer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answered_r <= issued_r && issued_r <= GROUP_CNT_W'(NUM_GROUPS))
  else $error("txd_commit_seq: more responses than requests");

  // Start only when idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SEQ_IDLE)
  else $error("txd_commit_seq: commit started while busy");
  a_clear_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_clear_done |-> state_r == SEQ_CLEAR)
  else $error("txd_commit_seq: context clear done with no clear running");
`endif

endmodule
