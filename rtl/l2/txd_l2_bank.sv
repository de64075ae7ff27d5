// L2 bank

module txd_l2_bank
  import txd_pkg::*;
#(
    parameter int PORT_W = 3,
    parameter int WAITERS = 32,
    parameter int RESP_DEPTH = 8
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_req_valid,
    output logic                      o_req_ready,
    input  l2_req_t                   i_req,
    input  logic         [PORT_W-1:0] i_req_port,
    output logic                      o_resp_valid,
    input  logic                      i_resp_ready,
    output l2_resp_t                  o_resp,
    output logic         [PORT_W-1:0] o_resp_port,
    output logic                      o_mem_rd_valid,
    input  logic                      i_mem_rd_ready,
    output mem_rd_req_t               o_mem_rd,
    input  logic                      i_mem_rd_resp_valid,
    output logic                      o_mem_rd_resp_ready,
    input  mem_rd_resp_t              i_mem_rd_resp,
    input  logic                      i_sweep,
    input  logic                      i_sweep_slot,
    output logic                      o_stat_miss,
    output logic                      o_stat_mshr_full
);

  localparam int SETS = L2_SETS;
  localparam int WAYS = L2_WAYS;
  localparam int MSHRS = L2_MSHRS;
  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = $clog2(WAYS);
  localparam int MSHR_W = $clog2(MSHRS);
  localparam int WAITER_W = $clog2(WAITERS);
  localparam int TAG_W = LINE_ADDR_W - SET_W;
  localparam int LINES = SETS * WAYS;
  localparam int RESP_LEVEL_W = $clog2(RESP_DEPTH + 1);
  localparam int MSHR_COUNT_W = $clog2(MSHRS + 1);
  localparam int WAITER_COUNT_W = $clog2(WAITERS + 1);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [MSHR_W-1:0] mshr_idx_t;
  typedef logic [WAITER_W-1:0] waiter_idx_t;

  typedef enum logic [1:0] {
    OP_LOOKUP  = 2'd0,
    OP_INSTALL = 2'd1,
    OP_ANSWER  = 2'd2
  } op_e;

  typedef struct packed {
    logic              valid;
    op_e               kind;
    line_addr_t        line;
    logic              slot;
    logic [PORT_W-1:0] port;
    req_tag_t          tag;
    logic              err;
    logic              cache;
    way_t              way;
    logic              hit;
  } op_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    l2_resp_t          resp;
  } bank_resp_t;

  typedef enum logic [2:0] {
    FILL_IDLE    = 3'd0,
    FILL_INSTALL = 3'd1,
    FILL_WAIT    = 3'd2,
    FILL_LIST    = 3'd3,
    FILL_ANSWER  = 3'd4,
    FILL_FLUSH   = 3'd5
  } fill_state_e;

  // verilator lint_off UNUSEDSIGNAL
  // Line address split: the set skips the low three bits, which mostly
  // repeat the bank number, so consecutive lines of a bank spread over sets.
  function automatic set_t set_of(input line_addr_t line);
    return line[SET_W+2:3];
  endfunction

  function automatic tag_t tag_of(input line_addr_t line);
    return {line[LINE_ADDR_W-1:SET_W+3], line[2:0]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Pipeline stages
  op_t s0;
  op_t s1_r;
  op_t s2_r;
  // Stage 3 and the stage 2 input use only some fields of the record
  // verilator lint_off UNUSEDSIGNAL
  op_t s3_r;
  op_t s2_nxt;
  // verilator lint_on UNUSEDSIGNAL

  // Valid bits per version slot, so a sweep clears a slot in one cycle
  logic [WAYS-1:0] valid_r[NUM_VSLOTS][SETS];
  way_t victim_ptr_r;

  // Tag and data RAMs
  tag_t tag_rdata[WAYS];
  logic [WAYS-1:0] tag_en;
  logic [WAYS-1:0] way_hit;
  logic tag_we;
  set_t tag_addr;
  line_t data_rdata;
  logic data_en;
  logic data_we;
  logic [SET_W+WAY_W-1:0] data_addr;

  // MSHRs and waiters
  logic [MSHRS-1:0] mshr_busy;
  logic mshr_any_hit;
  mshr_idx_t mshr_free_idx;
  logic [MSHR_COUNT_W-1:0] mshr_free_count;
  logic mshr_alloc;
  logic mshr_merge;
  logic stat_miss_r;
  logic mshr_room;
  logic stat_mshr_full_r;
  logic [WAITER_COUNT_W-1:0] waiter_free_count;
  logic [PORT_W-1:0] waiter_port;
  req_tag_t waiter_tag;
  waiter_idx_t waiter_next;
  logic fill_install;
  logic fill_nocache;

  // Read only by the bound proof properties
  // verilator lint_off UNUSEDSIGNAL
  mshr_idx_t mshr_hit_idx;
  logic [WAITERS-1:0] waiter_free;
  // verilator lint_on UNUSEDSIGNAL
  waiter_idx_t fill_head;
  waiter_idx_t fill_tail;

  // DRAM request queue
  logic mem_q_in_valid;
  logic mem_q_in_ready;
  mem_rd_req_t mem_q_in;
  logic [MSHR_W:0] mem_q_level;

  // Fill engine
  fill_state_e fill_state_r;
  mshr_idx_t fill_mshr_r;
  logic fill_err_r;
  line_t fill_data_r;
  waiter_idx_t fill_cur_r;
  waiter_idx_t fill_tail_r;
  logic [1:0] fill_flush_r;
  logic fill_take;
  logic fill_install_go;
  logic fill_answer_go;
  line_addr_t fill_line;
  logic fill_slot;
  logic fill_cache;
  way_t fill_way;

  // Response queue and credits
  logic resp_q_push;
  bank_resp_t resp_q_in;
  bank_resp_t resp_q_out;
  logic [RESP_LEVEL_W-1:0] resp_q_level;
  logic resp_q_ready;
  logic [2:0] resp_pending;
  logic [1:0] lookup_pending;
  logic resp_room;
  logic lookup_room;
  logic req_take;

  // Count the stages that may still push a response or take an MSHR
  assign resp_pending = 3'(s1_r.valid && s1_r.kind != OP_INSTALL) +
      3'(s2_r.valid && (s2_r.kind == OP_ANSWER || (s2_r.kind == OP_LOOKUP && s2_r.hit))) +
      3'(s3_r.valid && (s3_r.kind == OP_ANSWER || (s3_r.kind == OP_LOOKUP && s3_r.hit)));
  assign lookup_pending = 2'(s1_r.valid && s1_r.kind == OP_LOOKUP) +
      2'(s2_r.valid && s2_r.kind == OP_LOOKUP);
  assign resp_room = (32'(resp_q_level) + 32'(resp_pending)) < RESP_DEPTH;
  assign mshr_room = 32'(mshr_free_count) > 32'(lookup_pending);
  assign lookup_room = (32'(mshr_free_count) > 32'(lookup_pending)) &&
      (32'(waiter_free_count) > 32'(lookup_pending));

  // Choose the stage 0 operation, fills first. A fill travels the lookup
  // pipeline as one install and then one answer per waiter. Lookups ahead of
  // the install merge into its MSHR, which frees as the install leaves
  // stage 2, and lookups behind it read the new tag, so none falls between.
  assign fill_install_go = (fill_state_r == FILL_INSTALL);
  assign fill_answer_go = (fill_state_r == FILL_ANSWER) && resp_room;
  assign req_take = i_req_valid && !fill_install_go && !fill_answer_go && resp_room && lookup_room;
  assign o_req_ready = !fill_install_go && !fill_answer_go && resp_room && lookup_room;

  assign fill_cache = !fill_err_r && !fill_nocache && !(i_sweep && i_sweep_slot == fill_slot);

  // Pick the victim way, an empty one first
  always_comb begin
    logic [WAYS-1:0] used;
    used = valid_r[0][set_of(fill_line)] | valid_r[1][set_of(fill_line)];
    fill_way = victim_ptr_r;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!used[w]) fill_way = way_t'(w);
    end
  end

  always_comb begin
    s0 = '0;
    if (fill_install_go) begin
      s0.valid = 1'b1;
      s0.kind  = OP_INSTALL;
      s0.line  = fill_line;
      s0.slot  = fill_slot;
      s0.err   = fill_err_r;
      s0.cache = fill_cache;
      s0.way   = fill_way;
    end else if (fill_answer_go) begin
      s0.valid = 1'b1;
      s0.kind  = OP_ANSWER;
      s0.port  = waiter_port;
      s0.tag   = waiter_tag;
      s0.err   = fill_err_r;
    end else if (req_take) begin
      s0.valid = 1'b1;
      s0.kind  = OP_LOOKUP;
      s0.line  = i_req.line;
      s0.slot  = i_req.slot;
      s0.port  = i_req_port;
      s0.tag   = i_req.tag;
    end
  end

  // Read every way's tag, or write the victim's
  assign tag_we   = s0.valid && s0.kind == OP_INSTALL;
  assign tag_addr = set_of(s0.line);
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      tag_en[w] = (s0.valid && s0.kind == OP_LOOKUP) || (tag_we && s0.cache && s0.way == way_t'(w));
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_tag
    txd_ram_1rw #(
        .WIDTH(TAG_W),
        .DEPTH(SETS)
    ) u_tag_ram (
        .i_clk  (i_clk),
        .i_en   (tag_en[w]),
        .i_we   (tag_we),
        .i_addr (tag_addr),
        .i_wdata(tag_of(s0.line)),
        .o_rdata(tag_rdata[w])
    );
  end

  // Compare tags in stage 1
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      way_hit[w] = valid_r[s1_r.slot][set_of(s1_r.line)][w] && tag_rdata[w] == tag_of(s1_r.line);
    end
  end

  always_comb begin
    s2_nxt = s1_r;
    s2_nxt.hit = 1'b0;
    if (s1_r.kind == OP_LOOKUP) begin
      s2_nxt.hit = |way_hit;
      for (int w = 0; w < WAYS; w++) begin
        if (way_hit[w]) s2_nxt.way = way_t'(w);
      end
    end
  end

  // Read a hit, write a fill in stage 2
  assign data_en = s2_r.valid && ((s2_r.kind == OP_LOOKUP && s2_r.hit) ||
      (s2_r.kind == OP_INSTALL && s2_r.cache));
  assign data_we = s2_r.kind == OP_INSTALL;
  assign data_addr = {set_of(s2_r.line), s2_r.way};

  txd_ram_1rw #(
      .WIDTH(LINE_W),
      .DEPTH(LINES)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_en   (data_en),
      .i_we   (data_we),
      .i_addr (data_addr),
      .i_wdata(fill_data_r),
      .o_rdata(data_rdata)
  );

  // Search the MSHRs in stage 2
  assign fill_install = s2_r.valid && s2_r.kind == OP_INSTALL;

  txd_l2_mshr #(
      .PORT_W (PORT_W),
      .WAITERS(WAITERS)
  ) u_mshr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc            (mshr_alloc),
      .i_merge            (mshr_merge),
      .i_line             (s2_r.line),
      .i_slot             (s2_r.slot),
      .i_port             (s2_r.port),
      .i_tag              (s2_r.tag),
      .o_any_hit          (mshr_any_hit),
      .o_hit_idx          (mshr_hit_idx),
      .o_free_idx         (mshr_free_idx),
      .o_free_count       (mshr_free_count),
      .o_waiter_free_count(waiter_free_count),
      .o_busy             (mshr_busy),
      .o_waiter_free      (waiter_free),
      .i_install          (fill_install),
      .i_fill_mshr        (fill_mshr_r),
      .o_fill_line        (fill_line),
      .o_fill_slot        (fill_slot),
      .o_fill_nocache     (fill_nocache),
      .o_fill_head        (fill_head),
      .o_fill_tail        (fill_tail),
      .i_release          (fill_answer_go),
      .i_waiter_idx       (fill_cur_r),
      .o_waiter_port      (waiter_port),
      .o_waiter_tag       (waiter_tag),
      .o_waiter_next      (waiter_next),
      .i_sweep            (i_sweep),
      .i_sweep_slot       (i_sweep_slot)
  );

  assign mshr_merge = s2_r.valid && s2_r.kind == OP_LOOKUP && !s2_r.hit && mshr_any_hit;
  assign mshr_alloc = s2_r.valid && s2_r.kind == OP_LOOKUP && !s2_r.hit && !mshr_any_hit;

  // Queue the DRAM read of a new MSHR
  assign mem_q_in_valid = mshr_alloc;
  assign mem_q_in.line = s2_r.line;
  assign mem_q_in.tag = req_tag_t'(mshr_free_idx);

  txd_fifo #(
      .WIDTH($bits(mem_rd_req_t)),
      .DEPTH(MSHRS)
  ) u_mem_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (mem_q_in_valid),
      .o_in_ready (mem_q_in_ready),
      .i_in_data  (mem_q_in),
      .o_out_valid(o_mem_rd_valid),
      .i_out_ready(i_mem_rd_ready),
      .o_out_data (o_mem_rd),
      .o_level    (mem_q_level)
  );

  // Count each miss that sends a DRAM read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_miss_r <= 1'b0;
    end else begin
      stat_miss_r <= mshr_alloc;
    end
  end

  assign o_stat_miss = stat_miss_r;

  // Count cycles in which a request waits with every MSHR taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_mshr_full_r <= 1'b0;
    end else begin
      stat_mshr_full_r <= i_req_valid && !mshr_room;
    end
  end

  assign o_stat_mshr_full = stat_mshr_full_r;

  // Fill engine
  assign fill_take = (fill_state_r == FILL_IDLE) && i_mem_rd_resp_valid && i_rst_n;
  assign o_mem_rd_resp_ready = (fill_state_r == FILL_IDLE) && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_state_r <= FILL_IDLE;
      fill_flush_r <= '0;
      victim_ptr_r <= '0;
    end else begin
      unique case (fill_state_r)
        FILL_IDLE: begin
          if (fill_take) fill_state_r <= FILL_INSTALL;
        end
        FILL_INSTALL: begin
          fill_state_r <= FILL_WAIT;
          if (fill_cache) victim_ptr_r <= victim_ptr_r + 1'b1;
        end
        FILL_WAIT: begin
          if (s1_r.valid && s1_r.kind == OP_INSTALL) fill_state_r <= FILL_LIST;
        end
        FILL_LIST: begin
          fill_state_r <= FILL_ANSWER;
        end
        FILL_ANSWER: begin
          if (fill_answer_go && fill_cur_r == fill_tail_r) begin
            fill_state_r <= FILL_FLUSH;
            fill_flush_r <= 2'd2;
          end
        end
        FILL_FLUSH: begin
          fill_flush_r <= fill_flush_r - 1'b1;
          if (fill_flush_r == 2'd1) fill_state_r <= FILL_IDLE;
        end
        default: fill_state_r <= FILL_IDLE;
      endcase
    end
  end

  // Take the waiter list once the install has passed stage 2
  always_ff @(posedge i_clk) begin
    if (fill_take) begin
      fill_mshr_r <= MSHR_W'(i_mem_rd_resp.tag);
      fill_err_r  <= i_mem_rd_resp.err;
      fill_data_r <= i_mem_rd_resp.data;
    end
    if (fill_state_r == FILL_LIST) begin
      fill_cur_r  <= fill_head;
      fill_tail_r <= fill_tail;
    end else if (fill_answer_go) begin
      fill_cur_r <= waiter_next;
    end
  end

  // Line state: installs, evictions and sweeps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VSLOTS; v++) begin
        for (int s = 0; s < SETS; s++) begin
          valid_r[v][s] <= '0;
        end
      end
    end else begin
      if (s0.valid && s0.kind == OP_INSTALL && s0.cache) begin
        valid_r[s0.slot][set_of(s0.line)][s0.way]  <= 1'b1;
        valid_r[!s0.slot][set_of(s0.line)][s0.way] <= 1'b0;
      end
      if (i_sweep) begin
        for (int s = 0; s < SETS; s++) begin
          valid_r[i_sweep_slot][s] <= '0;
        end
      end
    end
  end

  // Stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r.valid <= 1'b0;
      s2_r.valid <= 1'b0;
      s3_r.valid <= 1'b0;
    end else begin
      s1_r.valid <= s0.valid;
      s2_r.valid <= s1_r.valid;
      s3_r.valid <= s2_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r.kind  <= s0.kind;
    s1_r.line  <= s0.line;
    s1_r.slot  <= s0.slot;
    s1_r.port  <= s0.port;
    s1_r.tag   <= s0.tag;
    s1_r.err   <= s0.err;
    s1_r.cache <= s0.cache;
    s1_r.way   <= s0.way;
    s1_r.hit   <= s0.hit;
    s2_r.kind  <= s2_nxt.kind;
    s2_r.line  <= s2_nxt.line;
    s2_r.slot  <= s2_nxt.slot;
    s2_r.port  <= s2_nxt.port;
    s2_r.tag   <= s2_nxt.tag;
    s2_r.err   <= s2_nxt.err;
    s2_r.cache <= s2_nxt.cache;
    s2_r.way   <= s2_nxt.way;
    s2_r.hit   <= s2_nxt.hit;
    s3_r.kind  <= s2_r.kind;
    s3_r.line  <= s2_r.line;
    s3_r.slot  <= s2_r.slot;
    s3_r.port  <= s2_r.port;
    s3_r.tag   <= s2_r.tag;
    s3_r.err   <= s2_r.err;
    s3_r.cache <= s2_r.cache;
    s3_r.way   <= s2_r.way;
    s3_r.hit   <= s2_r.hit;
  end

  // Push hits and fill answers in stage 3
  assign resp_q_push = s3_r.valid && (s3_r.kind == OP_ANSWER || (s3_r.kind == OP_LOOKUP && s3_r.hit));
  assign resp_q_in.port = s3_r.port;
  assign resp_q_in.resp.tag = s3_r.tag;
  assign resp_q_in.resp.err = (s3_r.kind == OP_ANSWER) && s3_r.err;
  assign resp_q_in.resp.data = (s3_r.kind == OP_ANSWER) ? (s3_r.err ? '0 : fill_data_r) : data_rdata;

  txd_fifo #(
      .WIDTH($bits(bank_resp_t)),
      .DEPTH(RESP_DEPTH)
  ) u_resp_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (resp_q_push),
      .o_in_ready (resp_q_ready),
      .i_in_data  (resp_q_in),
      .o_out_valid(o_resp_valid),
      .i_out_ready(i_resp_ready),
      .o_out_data (resp_q_out),
      .o_level    (resp_q_level)
  );

  assign o_resp = resp_q_out.resp;
  assign o_resp_port = resp_q_out.port;

`ifndef SYNTHESIS
  a_resp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp_q_push |-> resp_q_ready)
  else $error("txd_l2_bank: response queue overflow");
  a_mem_q_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mem_q_in_valid |-> mem_q_in_ready && 32'(mem_q_level) < MSHRS)
  else $error("txd_l2_bank: DRAM request queue overflow");
  a_fill_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_take |-> mshr_busy[MSHR_W'(i_mem_rd_resp.tag)])
  else $error("txd_l2_bank: fill for an idle MSHR");
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_valid && !i_mem_rd_ready |=> o_mem_rd_valid && $stable(
      o_mem_rd
  ))
  else $error("txd_l2_bank: DRAM request changed while stalled");
  a_hit_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_r.valid && s1_r.kind == OP_LOOKUP |-> $onehot0(
      way_hit
  ))
  else $error("txd_l2_bank: line cached in two ways");
`endif

endmodule
