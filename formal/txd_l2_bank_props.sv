// L2 bank request and MSHR properties

module txd_l2_bank_props
  import txd_pkg::*;
#(
    parameter int PORT_W = 3,
    parameter int WAITERS = 32,
    parameter int RESP_DEPTH = 8,
    localparam int MSHR_W = $clog2(L2_MSHRS),
    localparam int WAITER_W = $clog2(WAITERS),
    localparam int REPLAY_W = $clog2(L2_REPLAY_DEPTH + 4)
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_req_valid,
    input logic                        o_req_ready,
    input l2_req_t                     i_req,
    input logic         [  PORT_W-1:0] i_req_port,
    input logic                        i_resp_ready,
    input logic                        o_mem_rd_valid,
    input logic                        i_mem_rd_ready,
    input mem_rd_req_t                 o_mem_rd,
    input logic                        i_mem_rd_resp_valid,
    input logic                        o_mem_rd_resp_ready,
    input mem_rd_resp_t                i_mem_rd_resp,
    input logic                        s1_valid,
    input logic         [         1:0] s1_kind,
    input logic                        s1_replay,
    input logic                        s2_valid,
    input logic         [         1:0] s2_kind,
    input logic                        s2_replay,
    input logic                        s2_hit,
    input logic                        s3_valid,
    input logic         [         1:0] s3_kind,
    input logic                        s3_replay,
    input logic                        s3_hit,
    input logic         [ L2_WAYS-1:0] way_hit,
    input logic                        fill_guard,
    input logic                        park_push,
    input logic                        data_err,
    input logic         [L2_MSHRS-1:0] mshr_busy,
    input logic                        mshr_alloc,
    input logic         [  MSHR_W-1:0] mshr_free_idx,
    input logic                        mshr_merge,
    input logic         [  MSHR_W-1:0] mshr_hit_idx,
    input logic         [ WAITERS-1:0] waiter_free,
    input logic         [REPLAY_W-1:0] replay_count,
    input logic         [         2:0] fill_state,
    input logic         [  MSHR_W-1:0] fill_mshr,
    input logic                        fill_answer_go,
    input logic         [WAITER_W-1:0] fill_cur,
    input logic         [WAITER_W-1:0] fill_tail,
    input logic                        resp_q_push,
    input logic         [  PORT_W-1:0] resp_q_port,
    input req_tag_t                    resp_q_tag
);

  localparam logic [1:0] OP_LOOKUP = 2'd0;
  localparam logic [1:0] OP_ANSWER = 2'd2;
  localparam logic [2:0] FILL_READ = 3'd1;
  localparam logic [2:0] FILL_GAP = 3'd2;
  localparam logic [2:0] FILL_WRITE = 3'd3;
  localparam int COUNT_W = $clog2(WAITERS + RESP_DEPTH + L2_REPLAY_DEPTH + 8);

  // The proof tracks one tag bit and assumes the others zero, so the
  // request record stays small
`ifdef FORMAL
  localparam int KEY_TAG_W = 1;
`else
  localparam int KEY_TAG_W = REQ_TAG_W;
`endif
  localparam int KEY_W = PORT_W + KEY_TAG_W;

  // Transfers
  logic              req_take;
  logic [ KEY_W-1:0] req_key;
  logic [ KEY_W-1:0] push_key;
  logic              rd_take;
  logic [MSHR_W-1:0] rd_id;
  logic              fill_take;
  logic [MSHR_W-1:0] fill_id;
  logic              fill_owner;

  assign req_take = i_req_valid && o_req_ready;
  assign req_key = {i_req_port, i_req.tag[KEY_TAG_W-1:0]};
  assign push_key = {resp_q_port, resp_q_tag[KEY_TAG_W-1:0]};
  assign rd_take = o_mem_rd_valid && i_mem_rd_ready;
  assign rd_id = MSHR_W'(o_mem_rd.tag);
  assign fill_take = i_mem_rd_resp_valid && o_mem_rd_resp_ready;
  assign fill_id = MSHR_W'(i_mem_rd_resp.tag);
  assign fill_owner = fill_state == FILL_READ || fill_state == FILL_GAP || fill_state == FILL_WRITE;

  // Track requests asked and not yet answered
  logic [2**KEY_W-1:0] asked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asked_r <= '0;
    end else begin
      if (resp_q_push) asked_r[push_key] <= 1'b0;
      if (req_take) asked_r[req_key] <= 1'b1;
    end
  end

  // Count requests between acceptance and the push of their answer
  logic [COUNT_W-1:0] owed_r;
  logic [COUNT_W-1:0] held_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + COUNT_W'(req_take) - COUNT_W'(resp_q_push);
    end
  end

  // Count the requests the bank holds in its stages, waiter lists and replay
  // queue. A replayed head in flight stays in the queue until it merges or
  // allocates in stage 2, or its hit passes the parity check in stage 3, so
  // it is counted there. A miss parked in stage 2 and a failing hit enter
  // the queue from stage 3.
  always_comb begin
    held_now = COUNT_W'(s1_valid && ((s1_kind == OP_LOOKUP && !s1_replay) || s1_kind == OP_ANSWER))
        + COUNT_W'(s2_valid && (s2_kind == OP_ANSWER || (s2_kind == OP_LOOKUP && !s2_replay)))
        + COUNT_W'(s3_valid && (s3_kind == OP_ANSWER || park_push
        || (s3_kind == OP_LOOKUP && s3_hit && !s3_replay)))
        + COUNT_W'(replay_count);
    for (int k = 0; k < WAITERS; k++) begin
      held_now += COUNT_W'(!waiter_free[k]);
    end
  end

  // Track each MSHR's DRAM read: owed from allocation to its request,
  // out from the request to its fill
  logic [L2_MSHRS-1:0] read_owed_r;
  logic [L2_MSHRS-1:0] read_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_owed_r <= '0;
      read_out_r  <= '0;
    end else begin
      if (rd_take) begin
        read_owed_r[rd_id] <= 1'b0;
        read_out_r[rd_id]  <= 1'b1;
      end
      if (fill_take) read_out_r[fill_id] <= 1'b0;
      if (mshr_alloc) read_owed_r[mshr_free_idx] <= 1'b1;
    end
  end

  // Count the waiters of each MSHR and the answers of the fill
  logic [WAITER_W:0] waiters_r[L2_MSHRS];
  logic [WAITER_W:0] fill_owed_r;
  logic [WAITER_W:0] fill_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < L2_MSHRS; m++) begin
        waiters_r[m] <= '0;
      end
      fill_owed_r <= '0;
      fill_sent_r <= '0;
    end else begin
      if (mshr_alloc) waiters_r[mshr_free_idx] <= (WAITER_W + 1)'(1);
      if (mshr_merge) waiters_r[mshr_hit_idx] <= waiters_r[mshr_hit_idx] + 1'b1;
      if (fill_state == FILL_READ) begin
        fill_owed_r <= waiters_r[fill_mshr];
        fill_sent_r <= '0;
      end else if (fill_answer_go) begin
        fill_sent_r <= fill_sent_r + 1'b1;
      end
    end
  end

  // Property terms
  logic env_req_ok;
  logic env_fill_ok;
  logic answer_ok;
  logic count_ok;
  logic read_ok;
  logic owner_ok;
  logic fill_ok;
  logic fill_done;
  logic way_ok;
  logic head_ok;

  always_comb begin
    env_req_ok = !req_take || !asked_r[req_key];
    env_fill_ok = !i_mem_rd_resp_valid
        || (int'(i_mem_rd_resp.tag) < L2_MSHRS && read_out_r[fill_id]);
    answer_ok = !resp_q_push || asked_r[push_key];
    count_ok = owed_r == held_now;
    read_ok = (!rd_take || (read_owed_r[rd_id] && mshr_busy[rd_id]))
        && (!mshr_alloc || (!read_owed_r[mshr_free_idx] && !read_out_r[mshr_free_idx]));
    owner_ok = 1'b1;
    for (int m = 0; m < L2_MSHRS; m++) begin
      if (mshr_busy[m] != (int'(read_owed_r[m]) + int'(read_out_r[m])
          + int'(fill_owner && fill_mshr == MSHR_W'(m)) == 1)) begin
        owner_ok = 1'b0;
      end
      if (int'(read_owed_r[m]) + int'(read_out_r[m])
          + int'(fill_owner && fill_mshr == MSHR_W'(m)) > 1) begin
        owner_ok = 1'b0;
      end
    end
    way_ok = !(s1_valid && s1_kind == OP_LOOKUP) || (way_hit & (way_hit - 1'b1)) == '0;
    head_ok = !(s2_valid && s2_kind == OP_LOOKUP && s2_replay && !s2_hit && !fill_guard)
        || mshr_alloc || mshr_merge;
    fill_done = fill_answer_go && fill_cur == fill_tail;
    fill_ok = (!fill_answer_go || fill_sent_r < fill_owed_r)
        && (!fill_done || fill_sent_r + 1'b1 == fill_owed_r);
  end

`ifdef FORMAL
  localparam int PORTS = 3;
  localparam int QUIET_W = 6;
  // Cycles without an answer, once traffic has stopped, before one is due
  localparam int ANSWER_GAP = 16;

  logic fill_many;
  logic replay_two;
  logic replay_alloc;
  logic guard_park;
  logic convert;
  logic convert_head;

  assign fill_many = fill_done && fill_owed_r > (WAITER_W + 1)'(1);
  assign replay_two = 32'(replay_count) >= 2;
  assign replay_alloc = mshr_alloc && s2_replay;
  assign guard_park = s2_valid && s2_kind == OP_LOOKUP && !s2_hit && fill_owner
      && !mshr_alloc && !mshr_merge && replay_count == '0;
  assign convert = data_err && !s3_replay;
  assign convert_head = data_err && s3_replay;

  // Hold reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Stop the traffic at a free point, then count the cycles since the last
  // answer while requests are owed. The proof cuts the fill data free, so
  // one of its bits chooses the point.
  logic stop_req;
  logic stopped_r;
  logic [QUIET_W-1:0] quiet_r;

  assign stop_req = i_mem_rd_resp.data[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= 1'b0;
      quiet_r   <= '0;
    end else begin
      if (stop_req) stopped_r <= 1'b1;
      if (!stopped_r || resp_q_push || owed_r == '0) quiet_r <= '0;
      else if (quiet_r != '1) quiet_r <= quiet_r + 1'b1;
    end
  end

  // Constrain the environment to three requesters, a few tags and two lines.
  // Once stopped, no request arrives, every response is taken and DRAM
  // answers a read in the cycle after it leaves.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (env_req_ok);
    assume (env_fill_ok);
    assume (int'(i_req_port) < PORTS);
    assume (i_req.tag[REQ_TAG_W-1:KEY_TAG_W] == '0);
    assume (i_req.line == line_addr_t'(0) || i_req.line == line_addr_t'(9));
    if (stopped_r) begin
      assume (!i_req_valid);
      assume (i_resp_ready);
      assume (i_mem_rd_ready);
      assume (i_mem_rd_resp_valid == (read_out_r != '0));
    end
  end

  // Proof properties
  a_answer_asked :
  assert property (@(posedge i_clk) !i_rst_n || answer_ok);
  a_request_count :
  assert property (@(posedge i_clk) !i_rst_n || count_ok);
  a_one_read :
  assert property (@(posedge i_clk) !i_rst_n || read_ok);
  a_mshr_owner :
  assert property (@(posedge i_clk) !i_rst_n || owner_ok);
  a_fill_answers :
  assert property (@(posedge i_clk) !i_rst_n || fill_ok);
  a_answer_gap :
  assert property (@(posedge i_clk) !i_rst_n || 32'(quiet_r) < ANSWER_GAP);
  a_line_one_way :
  assert property (@(posedge i_clk) !i_rst_n || way_ok);
  a_head_mshr :
  assert property (@(posedge i_clk) !i_rst_n || head_ok);

  // Reachability
  c_fill_many :
  cover property (@(posedge i_clk) i_rst_n && fill_many);
  c_replay_two :
  cover property (@(posedge i_clk) i_rst_n && replay_two);
  c_replay_alloc :
  cover property (@(posedge i_clk) i_rst_n && replay_alloc);
  c_guard_park :
  cover property (@(posedge i_clk) i_rst_n && guard_park);
  c_convert :
  cover property (@(posedge i_clk) i_rst_n && convert);
  c_convert_head :
  cover property (@(posedge i_clk) i_rst_n && convert_head);

`else
  // Concurrent properties
  a_env_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_take |-> env_req_ok)
  else
    $error(
        "txd_l2_bank_props: port %0d reused tag %0d before its answer",
        $sampled(
            i_req_port
        ),
        $sampled(
            i_req.tag
        )
    );
  a_env_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_rd_resp_valid |-> env_fill_ok)
  else $error("txd_l2_bank_props: DRAM response for a read that is not out");

  a_answer_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp_q_push |-> answer_ok)
  else
    $error(
        "txd_l2_bank_props: port %0d tag %0d answered twice or unasked",
        $sampled(
            resp_q_port
        ),
        $sampled(
            resp_q_tag
        )
    );
  a_request_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok)
  else
    $error(
        "txd_l2_bank_props: %0d requests held, %0d accepted and not answered",
        $sampled(
            held_now
        ),
        $sampled(
            owed_r
        )
    );
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_take || mshr_alloc) |-> read_ok)
  else $error("txd_l2_bank_props: MSHR read sent twice or allocated with a read out");
  a_mshr_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owner_ok)
  else $error("txd_l2_bank_props: busy MSHR without its DRAM read or fill, or idle with one");
  a_fill_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_answer_go |-> fill_ok)
  else
    $error(
        "txd_l2_bank_props: fill answered %0d waiters of %0d",
        $sampled(
            fill_sent_r
        ) + 1,
        $sampled(
            fill_owed_r
        )
    );
`endif

endmodule

bind txd_l2_bank txd_l2_bank_props #(
    .PORT_W    (PORT_W),
    .WAITERS   (WAITERS),
    .RESP_DEPTH(RESP_DEPTH)
) u_l2_bank_props (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_req_valid        (i_req_valid),
    .o_req_ready        (o_req_ready),
    .i_req              (i_req),
    .i_req_port         (i_req_port),
    .i_resp_ready       (i_resp_ready),
    .o_mem_rd_valid     (o_mem_rd_valid),
    .i_mem_rd_ready     (i_mem_rd_ready),
    .o_mem_rd           (o_mem_rd),
    .i_mem_rd_resp_valid(i_mem_rd_resp_valid),
    .o_mem_rd_resp_ready(o_mem_rd_resp_ready),
    .i_mem_rd_resp      (i_mem_rd_resp),
    .s1_valid           (s1_r.valid),
    .s1_kind            (s1_r.kind),
    .s1_replay          (s1_r.replay),
    .s2_valid           (s2_r.valid),
    .s2_kind            (s2_r.kind),
    .s2_replay          (s2_r.replay),
    .s2_hit             (s2_r.hit),
    .s3_valid           (s3_r.valid),
    .s3_kind            (s3_r.kind),
    .s3_replay          (s3_r.replay),
    .s3_hit             (s3_r.hit),
    .way_hit            (way_hit),
    .fill_guard         (fill_guard),
    .park_push          (park_push_r),
    .data_err           (data_err),
    .mshr_busy          (mshr_busy),
    .mshr_alloc         (mshr_alloc),
    .mshr_free_idx      (mshr_free_idx),
    .mshr_merge         (mshr_merge),
    .mshr_hit_idx       (mshr_hit_idx),
    .waiter_free        (waiter_free),
    .replay_count       (replay_count),
    .fill_state         (fill_state_r),
    .fill_mshr          (fill_mshr_r),
    .fill_answer_go     (fill_answer_go),
    .fill_cur           (fill_cur_r),
    .fill_tail          (fill_tail_r),
    .resp_q_push        (resp_q_push),
    .resp_q_port        (resp_q_in.port),
    .resp_q_tag         (resp_q_in.resp.tag)
);
