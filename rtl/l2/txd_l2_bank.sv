// L2 bank

module txd_l2_bank
  import txd_pkg::*;
#(
    parameter int PORT_W = 3,
    parameter int WAITERS = 32,
    parameter int RESP_DEPTH = 8,
    parameter int BANK = 0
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
    output logic                      o_init_done,
    output logic                      o_sweep_done,
    output logic                      o_stat_miss,
    output logic                      o_stat_mshr_full,
    input  par_inject_t               i_par_inject,
    output logic                      o_par_injected,
    output par_report_t               o_par_tag_report,
    output par_report_t               o_par_data_report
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
  localparam int WAITER_COUNT_W = $clog2(WAITERS + 1);
  localparam int REPLAY_DEPTH = L2_REPLAY_DEPTH;
  localparam int REPLAY_COUNT_W = $clog2(REPLAY_DEPTH + 4);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [MSHR_W-1:0] mshr_idx_t;
  typedef logic [WAITER_W-1:0] waiter_idx_t;
  typedef logic [WORD_SEL_W-1:0] entry_idx_t;

  typedef enum logic [1:0] {
    OP_LOOKUP  = 2'd0,
    OP_INSTALL = 2'd1,
    OP_ANSWER  = 2'd2,
    OP_WALK    = 2'd3
  } op_e;

  // One way of a set in the tag RAM
  typedef struct packed {
    logic valid;
    logic slot;
    tag_t tag;
  } tag_entry_t;

  // Tag RAM word: one even parity bit over the way's entry
  typedef struct packed {
    logic       parity;
    tag_entry_t entry;
  } tag_word_t;

  // Data RAM word: one even parity bit per 32-bit entry of the line
  typedef struct packed {
    logic [LINE_WORDS-1:0] parity;
    line_t                 line;
  } data_word_t;

  typedef struct packed {
    logic              valid;
    op_e               kind;
    line_addr_t        line;
    logic              slot;
    logic [PORT_W-1:0] port;
    req_tag_t          tag;
    logic              err;
    logic              replay;
    way_t              way;
    logic              hit;
    logic [WAYS-1:0]   clear;
  } op_t;

  typedef struct packed {
    line_addr_t        line;
    logic              slot;
    logic [PORT_W-1:0] port;
    req_tag_t          tag;
  } replay_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    l2_resp_t          resp;
  } bank_resp_t;

  typedef enum logic [2:0] {
    FILL_IDLE   = 3'd0,
    FILL_READ   = 3'd1,
    FILL_GAP    = 3'd2,
    FILL_WRITE  = 3'd3,
    FILL_ANSWER = 3'd4,
    FILL_FLUSH  = 3'd5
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

  function automatic line_addr_t line_of_set(input set_t set);
    line_addr_t line;
    line = '0;
    line[SET_W+2:3] = set;
    return line;
  endfunction

  // Pipeline stages
  op_t s0;
  op_t s1_r;
  op_t s2_r;
  // Stage 3 and the stage 2 input use only some fields of the record
  // verilator lint_off UNUSEDSIGNAL
  op_t s3_r;
  op_t s2_nxt;
  // verilator lint_on UNUSEDSIGNAL

  // Reset walk, sweep walk and the port share
  logic init_done_r;
  set_t init_set_r;
  logic phase_r;
  logic [NUM_VSLOTS-1:0] sweep_pend_r;
  logic walk_active_r;
  logic walk_slot_r;
  set_t walk_set_r;
  logic walk_read_out_r;
  logic sweep_done_r;
  logic [NUM_VSLOTS-1:0] slot_sweeping;
  logic [NUM_VSLOTS-1:0] mshr_detach;
  logic walk_read_go;
  logic walk_write;
  logic walk_last;

  // Tag and data RAMs
  tag_word_t tag_rdata_word[WAYS];
  tag_word_t tag_wword[WAYS];
  tag_entry_t tag_rdata[WAYS];
  logic [WAYS-1:0] tag_en;
  logic tag_we;
  set_t tag_addr;
  set_t tag_waddr;
  logic [WAYS-1:0] tag_wen;
  tag_entry_t tag_wdata;
  logic [WAYS-1:0] way_hit;
  logic [WAYS-1:0] way_used;
  logic [WAYS-1:0] way_clear;
  way_t victim_way;
  way_t victim_ptr_r;
  logic install_write;
  logic s3_cached_r;
  logic [WAYS-1:0] walk_keep;
  data_word_t data_rdata_word;
  data_word_t data_wword;
  line_t data_rdata;
  logic data_en;
  logic data_we;
  logic [SET_W+WAY_W-1:0] data_addr;

  // Parity checks, way clears and injection
  logic tag_read_s1;
  logic [WAYS-1:0] tag_err;
  logic data_read_s3;
  logic [LINE_WORDS-1:0] entry_err;
  logic data_err;
  logic s2_hit_lookup;
  logic walk_turn_next;
  logic install_same_way;
  set_t s2_set;
  set_t s3_set;
  logic clear_nxt;
  logic clear_r;
  set_t clear_set_r;
  way_t clear_way_r;
  logic inject_armed;
  logic [WAYS-1:0] inject_tag;
  logic [LINE_WORDS-1:0] inject_data;
  par_report_t tag_report_nxt;
  par_report_t tag_report_r;
  par_report_t data_report_nxt;
  par_report_t data_report_r;

  // MSHRs and waiters
  logic [MSHRS-1:0] mshr_busy;
  logic mshr_any_hit;
  mshr_idx_t mshr_free_idx;
  logic mshr_any_free;
  logic waiter_any_free;
  logic mshr_alloc;
  logic mshr_merge;
  logic stat_miss_r;
  logic stat_mshr_full_r;
  logic [WAITER_COUNT_W-1:0] waiter_free_count;
  logic [PORT_W-1:0] waiter_port;
  req_tag_t waiter_tag;
  waiter_idx_t waiter_next;
  logic fill_free;
  logic fill_nocache;

  // Read only by the bound proof properties
  // verilator lint_off UNUSEDSIGNAL
  mshr_idx_t mshr_hit_idx;
  logic [WAITERS-1:0] waiter_free;
  // verilator lint_on UNUSEDSIGNAL
  waiter_idx_t fill_head;
  waiter_idx_t fill_tail;

  // Replay queue
  logic s2_miss;
  logic fill_guard;
  logic park;
  logic park_push_r;
  logic replay_push;
  logic replay_pop;
  replay_t replay_in;
  logic replay_head_valid;
  replay_t replay_head;
  logic [REPLAY_COUNT_W-1:0] replay_count;
  logic replay_inflight_r;
  logic replay_ready;
  logic replay_room;
  logic replay_hold;
  logic replay_go;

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
  logic fill_read_want;
  logic fill_read_go;
  logic fill_answer_go;
  line_addr_t fill_line;
  logic fill_slot;
  logic fill_cache;

  // Response queue and credits
  logic resp_q_push;
  bank_resp_t resp_q_in;
  bank_resp_t resp_q_out;
  logic [RESP_LEVEL_W-1:0] resp_q_level;
  logic resp_q_ready;
  logic [2:0] resp_pending;
  logic [1:0] lookup_pending;
  logic resp_room;
  logic port_taken;
  logic req_open;
  logic req_take;

  // Clear every set once after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else if (!init_done_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (32'(init_set_r) == SETS - 1) init_done_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // Alternate the tag port between the sweep walk and the fill's install,
  // which keeps two cycles from its read to its write on the other phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // Sweep walk: read a set on one walk cycle, clear its ways of the swept
  // slot on the next
  assign walk_read_go = init_done_r && walk_active_r && phase_r && !walk_read_out_r;
  assign walk_write = s2_r.valid && s2_r.kind == OP_WALK;
  assign walk_last = 32'(walk_set_r) == SETS - 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_pend_r    <= '0;
      walk_active_r   <= 1'b0;
      walk_slot_r     <= 1'b0;
      walk_set_r      <= '0;
      walk_read_out_r <= 1'b0;
      sweep_done_r    <= 1'b0;
    end else begin
      sweep_done_r <= 1'b0;
      if (!walk_active_r && init_done_r && sweep_pend_r != '0) begin
        walk_active_r <= 1'b1;
        walk_slot_r <= !sweep_pend_r[0];
        walk_set_r <= '0;
        sweep_pend_r[!sweep_pend_r[0]] <= 1'b0;
      end
      if (walk_read_go) walk_read_out_r <= 1'b1;
      if (walk_write) begin
        walk_read_out_r <= 1'b0;
        walk_set_r <= walk_set_r + 1'b1;
        if (walk_last) begin
          walk_active_r <= 1'b0;
          sweep_done_r  <= 1'b1;
        end
      end
      if (i_sweep) sweep_pend_r[i_sweep_slot] <= 1'b1;
    end
  end

  assign o_sweep_done = sweep_done_r;

  always_comb begin
    for (int v = 0; v < NUM_VSLOTS; v++) begin
      slot_sweeping[v] = sweep_pend_r[v] || (walk_active_r && walk_slot_r == v[0]);
      mshr_detach[v]   = i_sweep && i_sweep_slot == v[0];
    end
  end

  // Count the stages that may still push a response or take a waiter
  assign resp_pending = 3'(s1_r.valid && (s1_r.kind == OP_LOOKUP || s1_r.kind == OP_ANSWER)) +
      3'(s2_r.valid && (s2_r.kind == OP_ANSWER || (s2_r.kind == OP_LOOKUP && s2_r.hit))) +
      3'(s3_r.valid && (s3_r.kind == OP_ANSWER || (s3_r.kind == OP_LOOKUP && s3_r.hit)));
  assign lookup_pending = 2'(s1_r.valid && s1_r.kind == OP_LOOKUP) +
      2'(s2_r.valid && s2_r.kind == OP_LOOKUP);
  assign resp_room = (32'(resp_q_level) + 32'(resp_pending)) < RESP_DEPTH;

  // Choose the stage 0 operation. The tag writes of an install and of the
  // walk come from stage 2 and take the port, and so does the clear of a way
  // whose line failed its parity check, a cycle after stage 3. The walk and
  // the fill's read come next, then fill answers, the replay head and new
  // requests.
  assign install_write = s2_r.valid && s2_r.kind == OP_INSTALL;
  assign fill_read_want = fill_state_r == FILL_READ && !phase_r;
  assign port_taken = !init_done_r || install_write || walk_write || clear_r || walk_read_go ||
      fill_read_want || fill_state_r == FILL_GAP;

  // Hold back the fill's tag read while a hit in stage 2 can still clear a
  // way, because that clear would take the port in the cycle of the fill's
  // write. The port stays taken meanwhile, so the hold lasts at most two
  // turns of the phase.
  assign s2_hit_lookup = s2_r.valid && s2_r.kind == OP_LOOKUP && s2_r.hit;
  assign fill_read_go = fill_read_want && !s2_hit_lookup && !clear_r;
  assign fill_answer_go = fill_state_r == FILL_ANSWER && resp_room && !port_taken;

  // A replayed head allocates only while an MSHR is free. New lookups do not
  // allocate while the queue holds entries, so only the waiters can be taken
  // by the lookups ahead of it.
  assign replay_ready = replay_head_valid && !replay_inflight_r;
  assign replay_room = mshr_any_free && 32'(waiter_free_count) > 32'(lookup_pending);
  assign replay_go = replay_ready && replay_room && resp_room && !port_taken &&
      fill_state_r != FILL_ANSWER;

  // Hold new requests while the replay head waits only for lookups ahead
  // of it, so that a stream of merges cannot starve it of waiters
  assign replay_hold = replay_ready && mshr_any_free && waiter_any_free && !replay_room;
  assign req_open = resp_room && !port_taken && fill_state_r != FILL_ANSWER && !replay_go &&
      !replay_hold;
  assign req_take = i_req_valid && req_open;
  assign o_req_ready = req_open;

  always_comb begin
    s0 = '0;
    if (fill_read_go) begin
      s0.valid = 1'b1;
      s0.kind  = OP_INSTALL;
      s0.line  = fill_line;
      s0.slot  = fill_slot;
      s0.err   = fill_err_r;
    end else if (walk_read_go) begin
      s0.valid = 1'b1;
      s0.kind  = OP_WALK;
      s0.line  = line_of_set(walk_set_r);
      s0.slot  = walk_slot_r;
    end else if (fill_answer_go) begin
      s0.valid = 1'b1;
      s0.kind  = OP_ANSWER;
      s0.port  = waiter_port;
      s0.tag   = waiter_tag;
      s0.err   = fill_err_r;
    end else if (replay_go) begin
      s0.valid  = 1'b1;
      s0.kind   = OP_LOOKUP;
      s0.line   = replay_head.line;
      s0.slot   = replay_head.slot;
      s0.port   = replay_head.port;
      s0.tag    = replay_head.tag;
      s0.replay = 1'b1;
    end else if (req_take) begin
      s0.valid = 1'b1;
      s0.kind  = OP_LOOKUP;
      s0.line  = i_req.line;
      s0.slot  = i_req.slot;
      s0.port  = i_req_port;
      s0.tag   = i_req.tag;
    end
  end

  // Keep a way that the install of the cycle before has just written,
  // because the walk read that set before the install wrote it
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      walk_keep[w] = s3_r.valid && s3_r.kind == OP_INSTALL && s3_cached_r &&
          set_of(s3_r.line) == set_of(s2_r.line) && s3_r.way == way_t'(w);
    end
  end

  // Choose the tag write: the reset walk or a stage 2 write
  always_comb begin
    tag_we = 1'b1;
    tag_waddr = clear_set_r;
    tag_wdata = '0;
    tag_wen = '0;
    if (!init_done_r) begin
      tag_waddr = init_set_r;
      tag_wen   = '1;
    end else if (install_write) begin
      tag_waddr = set_of(s2_r.line);
      tag_wdata = '{valid: 1'b1, slot: s2_r.slot, tag: tag_of(s2_r.line)};
      for (int w = 0; w < WAYS; w++) begin
        tag_wen[w] = fill_cache && s2_r.way == way_t'(w);
      end
    end else if (walk_write) begin
      tag_waddr = set_of(s2_r.line);
      tag_wen   = s2_r.clear & ~walk_keep;
    end else if (clear_r) begin
      for (int w = 0; w < WAYS; w++) begin
        tag_wen[w] = clear_way_r == way_t'(w);
      end
    end else begin
      tag_we = 1'b0;
    end
  end

  // Drive the tag port with that write, or else a stage 0 read
  assign tag_addr = tag_we ? tag_waddr : set_of(s0.line);
  assign tag_en = tag_we ? tag_wen : {WAYS{s0.valid && s0.kind != OP_ANSWER}};

  // Store wrong parity in the next write of the word that an armed
  // injection names
  assign inject_armed = i_rst_n && i_par_inject.armed &&
      i_par_inject.word.unit == PAR_UNIT_W'(BANK);

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      inject_tag[w] = inject_armed && i_par_inject.word.kind == PAR_L2_TAG && tag_we &&
          tag_wen[w] && i_par_inject.word.index == PAR_INDEX_W'({tag_waddr, way_t'(w)});
    end
    for (int e = 0; e < LINE_WORDS; e++) begin
      inject_data[e] = inject_armed && i_par_inject.word.kind == PAR_L2_DATA && data_en &&
          data_we && i_par_inject.word.index == PAR_INDEX_W'({data_addr, entry_idx_t'(e)});
    end
  end

  assign o_par_injected = inject_tag != '0 || inject_data != '0;

  // Generate each way's parity from its own write data
  for (genvar w = 0; w < WAYS; w++) begin : g_tag
    assign tag_wword[w] = '{parity: ^tag_wdata ^ inject_tag[w], entry: tag_wdata};

    txd_ram_1rw #(
        .WIDTH($bits(tag_word_t)),
        .DEPTH(SETS)
    ) u_tag_ram (
        .i_clk  (i_clk),
        .i_en   (tag_en[w]),
        .i_we   (tag_we),
        .i_addr (tag_addr),
        .i_wdata(tag_wword[w]),
        .o_rdata(tag_rdata_word[w])
    );

    assign tag_rdata[w] = tag_rdata_word[w].entry;
  end

  // Check tag parity beside the compare in stage 1. A way that fails is
  // invalid for this read, and an install takes it as its victim first.
  assign tag_read_s1 = s1_r.valid && s1_r.kind != OP_ANSWER;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      tag_err[w] = tag_read_s1 && ^tag_rdata_word[w];
    end
  end

  // Compare tags in stage 1. A slot being swept never hits, because the
  // walk may not have reached the set yet.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      way_used[w] = tag_rdata[w].valid && !tag_err[w];
      way_hit[w] = way_used[w] && tag_rdata[w].slot == s1_r.slot &&
          tag_rdata[w].tag == tag_of(s1_r.line) && !slot_sweeping[s1_r.slot];
      way_clear[w] = (way_used[w] && tag_rdata[w].slot == s1_r.slot) || tag_err[w];
    end
  end

  // Pick the victim way from the set just read: a failing one, then an
  // empty one, then the next in rotation
  always_comb begin
    victim_way = victim_ptr_r;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!way_used[w]) victim_way = way_t'(w);
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (tag_err[w]) victim_way = way_t'(w);
    end
  end

  always_comb begin
    s2_nxt = s1_r;
    s2_nxt.hit = 1'b0;
    s2_nxt.clear = '0;
    if (s1_r.kind == OP_LOOKUP) begin
      s2_nxt.hit = |way_hit;
      for (int w = 0; w < WAYS; w++) begin
        if (way_hit[w]) s2_nxt.way = way_t'(w);
      end
    end
    if (s1_r.kind == OP_INSTALL) s2_nxt.way = victim_way;
    if (s1_r.kind == OP_WALK) s2_nxt.clear = way_clear;
  end

  // Read a hit, write a fill in stage 2
  assign data_en = s2_r.valid && ((s2_r.kind == OP_LOOKUP && s2_r.hit) ||
      (s2_r.kind == OP_INSTALL && fill_cache));
  assign data_we = s2_r.kind == OP_INSTALL;
  assign data_addr = {set_of(s2_r.line), s2_r.way};

  always_comb begin
    data_wword.line = fill_data_r;
    for (int e = 0; e < LINE_WORDS; e++) begin
      data_wword.parity[e] = ^fill_data_r[e*WORD_W+:WORD_W] ^ inject_data[e];
    end
  end

  txd_ram_1rw #(
      .WIDTH($bits(data_word_t)),
      .DEPTH(LINES)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_en   (data_en),
      .i_we   (data_we),
      .i_addr (data_addr),
      .i_wdata(data_wword),
      .o_rdata(data_rdata_word)
  );

  assign data_rdata   = data_rdata_word.line;

  // Check the line a hit has read, in stage 3. A hit that fails sends no
  // answer, goes back to the replay queue and has its way cleared.
  assign data_read_s3 = s3_r.valid && s3_r.kind == OP_LOOKUP && s3_r.hit;

  always_comb begin
    for (int e = 0; e < LINE_WORDS; e++) begin
      entry_err[e] = ^{data_rdata_word.parity[e], data_rdata_word.line[e*WORD_W+:WORD_W]};
    end
  end

  assign data_err = data_read_s3 && entry_err != '0;

  // Clear the failing way in the next cycle, unless this cycle's install
  // writes it anew. The clear is dropped where it would meet a read or write
  // of the sweep walk, whose cycles are fixed to keep the sweep's bound. Only
  // a lookup issued before the walk began can meet it, and the way is then
  // cleared when its line is hit again.
  assign s2_set = set_of(s2_r.line);
  assign s3_set = set_of(s3_r.line);
  assign walk_turn_next = !phase_r && (walk_active_r || sweep_pend_r != '0);
  assign install_same_way = install_write && fill_cache && s2_r.way == s3_r.way && s2_set == s3_set;
  assign clear_nxt = data_err && !walk_turn_next && !install_same_way;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= clear_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear_nxt) begin
      clear_set_r <= s3_set;
      clear_way_r <= s3_r.way;
    end
  end

  // Report the failing reads of each RAM: every way of a tag read, and a
  // data line once, with the lowest failing entry
  always_comb begin
    tag_report_nxt = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (tag_err[w]) begin
        tag_report_nxt.first_valid = 1'b1;
        tag_report_nxt.first.kind  = PAR_L2_TAG;
        tag_report_nxt.first.unit  = PAR_UNIT_W'(BANK);
        tag_report_nxt.first.index = PAR_INDEX_W'({set_of(s1_r.line), way_t'(w)});
      end
    end
    for (int w = 0; w < WAYS; w++) begin
      tag_report_nxt.corrected += PAR_COUNT_W'(tag_err[w]);
    end
  end

  always_comb begin
    data_report_nxt = '0;
    for (int e = LINE_WORDS - 1; e >= 0; e--) begin
      if (data_read_s3 && entry_err[e]) begin
        data_report_nxt.corrected   = PAR_COUNT_W'(1);
        data_report_nxt.first_valid = 1'b1;
        data_report_nxt.first.kind  = PAR_L2_DATA;
        data_report_nxt.first.unit  = PAR_UNIT_W'(BANK);
        data_report_nxt.first.index = PAR_INDEX_W'({s3_set, s3_r.way, entry_idx_t'(e)});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_report_r  <= '0;
      data_report_r <= '0;
    end else begin
      tag_report_r  <= tag_report_nxt;
      data_report_r <= data_report_nxt;
    end
  end

  assign o_par_tag_report = tag_report_r;
  assign o_par_data_report = data_report_r;

  // Search the MSHRs in stage 2
  assign fill_free = fill_state_r == FILL_WRITE;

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
      .o_waiter_free_count(waiter_free_count),
      .o_busy             (mshr_busy),
      .o_waiter_free      (waiter_free),
      .i_stop             (fill_take),
      .i_stop_idx         (MSHR_W'(i_mem_rd_resp.tag)),
      .i_free             (fill_free),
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
      .i_detach           (mshr_detach)
  );

  assign mshr_any_free = mshr_busy != '1;
  assign waiter_any_free = waiter_free != '0;

  // Send a miss to the replay queue when it meets the fill of its line
  // between the MSHR's stop and the tag write, when it finds no MSHR or
  // waiter, or when older misses already wait there
  assign s2_miss = s2_r.valid && s2_r.kind == OP_LOOKUP && !s2_r.hit;
  assign fill_guard = (fill_state_r == FILL_READ || fill_state_r == FILL_GAP ||
      fill_state_r == FILL_WRITE) && s2_r.line == fill_line && s2_r.slot == fill_slot;
  assign mshr_merge = s2_miss && !fill_guard && mshr_any_hit && waiter_any_free;
  assign mshr_alloc = s2_miss && !fill_guard && !mshr_any_hit && mshr_any_free &&
      waiter_any_free && (s2_r.replay || (replay_count == '0 && !park_push_r));
  assign park = s2_miss && !mshr_merge && !mshr_alloc;

  // Queue a parked miss, or a hit whose line failed its check, from stage 3.
  // A replayed head leaves the queue once it merges or allocates, or once
  // its hit has passed the check, so a head that fails keeps its place.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_push_r <= 1'b0;
    end else begin
      park_push_r <= park && !s2_r.replay;
    end
  end

  assign replay_push = park_push_r || (data_err && !s3_r.replay);
  assign replay_pop = (s2_miss && s2_r.replay && !park) || (data_read_s3 && s3_r.replay && !data_err);

  assign replay_in = '{line: s3_r.line, slot: s3_r.slot, port: s3_r.port, tag: s3_r.tag};

  txd_l2_replay #(
      .WIDTH($bits(replay_t)),
      .DEPTH(REPLAY_DEPTH)
  ) u_replay (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (replay_push),
      .i_push_data (replay_in),
      .o_head_valid(replay_head_valid),
      .o_head      (replay_head),
      .i_pop       (replay_pop),
      .o_count     (replay_count)
  );

  // Issue the head once, and again only after a miss has left stage 2 or a
  // hit stage 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_inflight_r <= 1'b0;
    end else if (replay_go) begin
      replay_inflight_r <= 1'b1;
    end else if ((s2_miss && s2_r.replay) || (data_read_s3 && s3_r.replay)) begin
      replay_inflight_r <= 1'b0;
    end
  end

  // Queue the DRAM read of a new MSHR
  assign mem_q_in_valid = mshr_alloc;
  assign mem_q_in.line  = s2_r.line;
  assign mem_q_in.tag   = req_tag_t'(mshr_free_idx);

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

  // Count each miss that sends a DRAM read, and each cycle in which a
  // request waits for an MSHR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_miss_r <= 1'b0;
      stat_mshr_full_r <= 1'b0;
    end else begin
      stat_miss_r <= mshr_alloc;
      stat_mshr_full_r <= replay_count != '0 && !mshr_any_free;
    end
  end

  assign o_stat_miss = stat_miss_r;
  assign o_stat_mshr_full = stat_mshr_full_r;

  // Fill engine
  assign fill_take = (fill_state_r == FILL_IDLE) && i_mem_rd_resp_valid && i_rst_n;
  assign o_mem_rd_resp_ready = (fill_state_r == FILL_IDLE) && i_rst_n;
  assign fill_cache = !fill_err_r && !fill_nocache && !slot_sweeping[fill_slot] &&
      !(i_sweep && i_sweep_slot == fill_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_state_r <= FILL_IDLE;
      fill_flush_r <= '0;
      victim_ptr_r <= '0;
    end else begin
      unique case (fill_state_r)
        FILL_IDLE: begin
          if (fill_take) fill_state_r <= FILL_READ;
        end
        FILL_READ: begin
          if (fill_read_go) fill_state_r <= FILL_GAP;
        end
        FILL_GAP: begin
          fill_state_r <= FILL_WRITE;
        end
        FILL_WRITE: begin
          fill_state_r <= FILL_ANSWER;
          if (fill_cache) victim_ptr_r <= victim_ptr_r + 1'b1;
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

  // Take the waiter list once no lookup can merge into the MSHR
  always_ff @(posedge i_clk) begin
    if (fill_take) begin
      fill_mshr_r <= MSHR_W'(i_mem_rd_resp.tag);
      fill_err_r  <= i_mem_rd_resp.err;
      fill_data_r <= i_mem_rd_resp.data;
    end
    if (fill_state_r == FILL_READ) begin
      fill_cur_r  <= fill_head;
      fill_tail_r <= fill_tail;
    end else if (fill_answer_go) begin
      fill_cur_r <= waiter_next;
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
    s1_r.kind   <= s0.kind;
    s1_r.line   <= s0.line;
    s1_r.slot   <= s0.slot;
    s1_r.port   <= s0.port;
    s1_r.tag    <= s0.tag;
    s1_r.err    <= s0.err;
    s1_r.replay <= s0.replay;
    s1_r.way    <= s0.way;
    s1_r.hit    <= s0.hit;
    s1_r.clear  <= s0.clear;
    s2_r.kind   <= s2_nxt.kind;
    s2_r.line   <= s2_nxt.line;
    s2_r.slot   <= s2_nxt.slot;
    s2_r.port   <= s2_nxt.port;
    s2_r.tag    <= s2_nxt.tag;
    s2_r.err    <= s2_nxt.err;
    s2_r.replay <= s2_nxt.replay;
    s2_r.way    <= s2_nxt.way;
    s2_r.hit    <= s2_nxt.hit;
    s2_r.clear  <= s2_nxt.clear;
    s3_r.kind   <= s2_r.kind;
    s3_r.line   <= s2_r.line;
    s3_r.slot   <= s2_r.slot;
    s3_r.port   <= s2_r.port;
    s3_r.tag    <= s2_r.tag;
    s3_r.err    <= s2_r.err;
    s3_r.replay <= s2_r.replay;
    s3_r.way    <= s2_r.way;
    s3_r.hit    <= s2_r.hit;
    s3_r.clear  <= s2_r.clear;
    s3_cached_r <= install_write && fill_cache;
  end

  // Push hits and fill answers in stage 3
  assign resp_q_push = (s3_r.valid && s3_r.kind == OP_ANSWER) || (data_read_s3 && !data_err);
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
  // Look for a line held by two good ways of the set just read
  logic line_twice;
  replay_t replay_s2;

  assign replay_s2 = '{line: s2_r.line, slot: s2_r.slot, port: s2_r.port, tag: s2_r.tag};

  always_comb begin
    line_twice = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      for (int v = w + 1; v < WAYS; v++) begin
        if (way_used[w] && way_used[v] && tag_rdata[w].slot == tag_rdata[v].slot &&
            tag_rdata[w].tag == tag_rdata[v].tag) begin
          line_twice = 1'b1;
        end
      end
    end
  end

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
  a_not_ready_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !o_req_ready)
  else $error("txd_l2_bank: request ready before the reset walk is done");
  a_one_tag_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {install_write, walk_write, clear_r, walk_read_go, fill_read_go}
  ))
  else $error("txd_l2_bank: two operations share the tag port");
  a_line_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_read_s1 |-> !line_twice)
  else $error("txd_l2_bank: a line is valid in two ways of set %0d", $sampled(set_of(s1_r.line)));
  a_clear_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_err && s3_r.replay |=> replay_head_valid && $stable(
      replay_head
  ))
  else $error("txd_l2_bank: replay head lost its place when its hit failed");
  a_replay_keeps_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_r.valid && s2_r.kind == OP_LOOKUP && s2_r.replay && park |=>
      replay_head_valid && $stable(
      replay_head
  ))
  else $error("txd_l2_bank: replay head lost its place");
  a_replay_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_r.valid && s2_r.kind == OP_LOOKUP && s2_r.replay |->
      replay_head_valid && replay_head == replay_s2)
  else $error("txd_l2_bank: replayed lookup is not the head");
  a_replay_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mshr_alloc && !s2_r.replay |-> replay_count == '0 && !park_push_r)
  else $error("txd_l2_bank: new miss overtook the replay queue");
  a_replay_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_r.valid && s2_r.kind == OP_LOOKUP && s2_r.replay && !s2_r.hit && !fill_guard |->
      !park)
  else $error("txd_l2_bank: replayed head found no MSHR or waiter");
`endif

endmodule
