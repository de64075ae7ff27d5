// Pending-flow table and start queue

module txd_ingress_pft
  import txd_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Arrivals from the segment builder
    input  logic        i_arrival_valid,
    output logic        o_arrival_ready,
    input  flow_id_t    i_arrival_flow,
    input  seg_id_t     i_arrival_seg,
    // Segment finish from the context manager
    input  logic        i_finish_valid,
    output logic        o_finish_ready,
    // The finish names its flow, whose entry holds all the table needs
    // verilator lint_off UNUSEDSIGNAL
    input  seg_finish_t i_finish,
    // verilator lint_on UNUSEDSIGNAL
    // Descriptor reads for starts and start output
    input  logic        i_start_enable,
    output logic        o_desc_re,
    output seg_id_t     o_desc_seg,
    output logic        o_start_pending,
    output logic        o_start_push,
    output logic        o_init_done
);

  localparam int SETS = PFT_ENTRIES / PFT_WAYS;
  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = (PFT_WAYS > 1) ? $clog2(PFT_WAYS) : 1;
  localparam int BANKS = 4;
  localparam int BANK_W = $clog2(BANKS);
  localparam int WIN_DEPTH = 4;
  localparam int WIN_PTR_W = $clog2(WIN_DEPTH) + 1;

  typedef logic [SET_W-1:0] set_idx_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [PFT_WAYS-1:0] way_mask_t;
  typedef logic [BANK_W-1:0] bank_t;

  typedef struct packed {
    flow_id_t tag;
    seg_id_t  head;
    seg_id_t  tail;
    logic     pending;
    logic     busy;
    logic     queued;
  } pft_entry_t;

  typedef pft_entry_t [PFT_WAYS-1:0] pft_set_t;

  typedef struct packed {
    set_idx_t set_idx;
    way_t     way;
    seg_id_t  head;
  } sq_entry_t;

  typedef struct packed {
    flow_id_t flow;
    seg_id_t seg;
  } arrival_t;

  typedef enum logic {
    OP_ARRIVAL = 1'b0,
    OP_POP     = 1'b1
  } op_kind_e;

  localparam int ARB_ARRIVAL = 0;
  localparam int ARB_POP = 1;

  // Two table paths: arrivals and pops on one, finishes on the other. The
  // finish path also takes a pop beside an arrival when no finish waits.
  localparam int PATHS = 2;
  localparam int PATH_MAIN = 0;
  localparam int PATH_FINISH = 1;

  // Set index: XOR fold of the flow ID
  function automatic set_idx_t flow_set(input flow_id_t flow);
    set_idx_t h;
    h = '0;
    for (int i = 0; i < FLOW_ID_W; i++) begin
      h[i%SET_W] ^= flow[i];
    end
    return h;
  endfunction

  // Arrival replay window
  arrival_t                   win_r            [WIN_DEPTH];
  logic       [WIN_PTR_W-1:0] win_wptr_r;
  logic       [WIN_PTR_W-1:0] win_iptr_r;
  logic       [WIN_PTR_W-1:0] win_rptr_r;
  logic                       stall_r;
  set_idx_t                   stall_set_r;
  logic                       kill_r;

  // Main path stage
  logic                       op_valid_r;
  op_kind_e                   op_kind_r;
  set_idx_t                   op_set_r;
  way_t                       op_way_r;
  flow_id_t                   op_flow_r;
  seg_id_t                    op_seg_r;
  logic                       op_bypass_r;

  // Finish path stage
  logic                       fin_valid_r;
  logic                       fin_pop_r;
  set_idx_t                   fin_set_r;
  way_t                       fin_way_r;
  flow_id_t                   fin_flow_r;
  seg_id_t                    pop_head_r;

  // Forwarding of the previous cycle's link write
  logic                       next_fwd_valid_r;
  seg_id_t                    next_fwd_addr_r;
  seg_id_t                    next_fwd_data_r;

  // Selection
  logic                       win_issue_avail;
  logic       [          1:0] arb_req;
  logic       [          1:0] arb_grant;
  logic                       arb_valid;
  set_idx_t                   main_set;
  set_idx_t                   finish_set;
  set_idx_t                   fin_set;
  bank_t                      main_bank;
  logic                       same_bank;
  logic                       pair_conflict;
  logic                       finish_first_r;
  logic                       main_go;
  logic                       side_pop;
  logic                       fin_go;
  logic                       arrival_bypass;
  logic                       sel_main_pop;
  logic                       sel_arrival;
  logic                       sel_finish;
  logic                       sel_pop;
  arrival_t                   win_head;
  sq_entry_t                  sq_head;
  logic                       sq_valid;

  // Table ports
  set_idx_t   [    PATHS-1:0] path_set;
  logic       [    PATHS-1:0] path_we;
  pft_set_t   [    PATHS-1:0] path_wdata;
  pft_set_t   [    PATHS-1:0] path_cur;
  way_mask_t  [    PATHS-1:0] path_valid;
  seg_id_t                    next_rdata;
  logic                       next_we;
  seg_id_t                    next_waddr;
  seg_id_t                    next_wdata;

  // Main path results
  pft_set_t                   cur_set;
  seg_id_t                    cur_next;
  logic       [ PFT_WAYS-1:0] cur_valid;
  logic       [ PFT_WAYS-1:0] hit_vec;
  logic                       hit;
  way_t                       hit_way;
  logic                       free_found;
  way_t                       free_way;
  logic                       op_live;
  logic                       arrival_ok;
  logic                       arrival_fail;
  way_t                       way;
  pft_entry_t                 entry;
  pft_entry_t                 entry_new;
  logic                       valid_set;
  logic                       main_sq_push;
  logic                       start_push;
  sq_entry_t                  main_sq_data;

  // Finish path results
  pft_set_t                   fin_cur_set;
  logic       [ PFT_WAYS-1:0] fin_valid;
  logic       [ PFT_WAYS-1:0] fin_hit_vec;
  way_t                       fin_way;
  pft_entry_t                 fin_entry;
  pft_entry_t                 fin_entry_new;
  logic                       fin_clear;
  logic                       fin_sq_push;
  logic                       fin_start_push;

  // Start queue
  logic                       sq_push;
  sq_entry_t                  sq_push_data;
  logic                       sq_in_ready;
  logic                       sq_init_done;

  assign o_init_done = sq_init_done;

  // Arrival window: entries stay until their table update commits
  assign o_arrival_ready = ((win_wptr_r - win_rptr_r) != WIN_PTR_W'(WIN_DEPTH));
  assign win_issue_avail = (win_iptr_r != win_wptr_r) && !stall_r;
  assign win_head = win_r[win_iptr_r[WIN_PTR_W-2:0]];

  always_ff @(posedge i_clk) begin
    if (i_arrival_valid && o_arrival_ready) begin
      win_r[win_wptr_r[WIN_PTR_W-2:0]] <= '{flow : i_arrival_flow, seg: i_arrival_seg};
    end
  end

  // Pick an arrival or a pop for the main path
  always_comb begin
    arb_req = '0;
    arb_req[ARB_ARRIVAL] = win_issue_avail;
    arb_req[ARB_POP] = sq_valid && i_start_enable;
  end

  txd_rr_arb #(
      .N(2)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_advance  (main_go),
      .o_grant    (arb_grant),
      // verilator lint_off PINCONNECTEMPTY
      .o_grant_idx(),
      // verilator lint_on PINCONNECTEMPTY
      .o_valid    (arb_valid)
  );

  assign main_set = arb_grant[ARB_POP] ? sq_head.set_idx : flow_set(win_head.flow);
  assign finish_set = flow_set(i_finish.flow_id);
  assign main_bank = main_set[BANK_W-1:0];

  // A finish goes beside the main operation unless they share a bank, or
  // both could push the start queue (an arrival while starts are held).
  // Such a pair takes turns, so neither side waits more than one cycle.
  assign same_bank = (main_bank == finish_set[BANK_W-1:0]);
  assign pair_conflict = arb_valid && i_finish_valid &&
      (same_bank || (arb_grant[ARB_ARRIVAL] && !i_start_enable));
  assign main_go = arb_valid && !(pair_conflict && finish_first_r);
  assign sel_finish = i_finish_valid && !(pair_conflict && !finish_first_r);
  assign sel_arrival = main_go && arb_grant[ARB_ARRIVAL];
  assign sel_main_pop = main_go && arb_grant[ARB_POP];

  // Pop beside an arrival on the idle finish path. The arrival then skips
  // the start bypass, so the two never share the descriptor read.
  assign side_pop = !i_finish_valid && sel_arrival && sq_valid && i_start_enable &&
      (sq_head.set_idx[BANK_W-1:0] != main_bank);
  assign arrival_bypass = sel_arrival && i_start_enable && !side_pop;
  assign sel_pop = sel_main_pop || side_pop;
  assign fin_go = sel_finish || side_pop;
  assign fin_set = side_pop ? sq_head.set_idx : finish_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_first_r <= 1'b0;
    end else if (pair_conflict) begin
      finish_first_r <= !finish_first_r;
    end
  end

  assign o_finish_ready = sel_finish;
  assign o_desc_re = sel_pop || arrival_bypass;
  assign o_desc_seg = sel_pop ? sq_head.head : win_head.seg;
  assign o_start_pending = (op_valid_r && ((op_kind_r == OP_POP) || op_bypass_r)) ||
      (fin_valid_r && fin_pop_r);
  assign o_start_push = start_push || fin_start_push;

  // Register the selected operations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_kind_r <= OP_ARRIVAL;
      op_set_r <= '0;
      op_way_r <= '0;
      op_flow_r <= '0;
      op_seg_r <= '0;
      op_bypass_r <= 1'b0;
      fin_valid_r <= 1'b0;
      fin_pop_r <= 1'b0;
      fin_set_r <= '0;
      fin_way_r <= '0;
      fin_flow_r <= '0;
      pop_head_r <= '0;
    end else begin
      op_bypass_r <= arrival_bypass;
      op_valid_r <= main_go;
      op_set_r <= main_set;
      op_way_r <= sq_head.way;
      if (sel_main_pop) begin
        op_kind_r <= OP_POP;
        op_seg_r  <= sq_head.head;
      end else begin
        op_kind_r <= OP_ARRIVAL;
        op_flow_r <= win_head.flow;
        op_seg_r  <= win_head.seg;
      end
      fin_valid_r <= fin_go;
      fin_pop_r   <= side_pop;
      fin_set_r   <= fin_set;
      fin_way_r   <= sq_head.way;
      fin_flow_r  <= i_finish.flow_id;
      pop_head_r  <= sq_head.head;
    end
  end

  // Set of each path's stage
  assign path_set[PATH_MAIN]   = op_set_r;
  assign path_set[PATH_FINISH] = fin_set_r;

  // Set words and way valid bits
  txd_ingress_pft_sets #(
      .SETS  (SETS),
      .BANKS (BANKS),
      .WAYS  (PFT_WAYS),
      .WORD_W($bits(pft_set_t))
  ) u_sets (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_main_re        (main_go),
      .i_main_set       (main_set),
      .i_finish_re      (fin_go),
      .i_finish_set     (fin_set),
      .i_path_set       (path_set),
      .o_path_cur       (path_cur),
      .o_path_valid     (path_valid),
      .i_path_we        (path_we),
      .i_path_wdata     (path_wdata),
      .i_valid_set      (valid_set),
      .i_valid_set_way  (way),
      .i_valid_clear    (fin_clear),
      .i_valid_clear_way(fin_way)
  );

  // Pending-list links through the descriptors
  txd_ram_1r1w #(
      .WIDTH(SEG_ID_W),
      .DEPTH(NUM_SEGS)
  ) u_next_ram (
      .i_clk  (i_clk),
      .i_we   (next_we),
      .i_waddr(next_waddr),
      .i_wdata(next_wdata),
      .i_re   (sel_pop),
      .i_raddr(sq_head.head),
      .o_rdata(next_rdata)
  );

  assign cur_set = path_cur[PATH_MAIN];
  assign fin_cur_set = path_cur[PATH_FINISH];
  assign cur_next = (next_fwd_valid_r && (next_fwd_addr_r == pop_head_r)) ?
      next_fwd_data_r : next_rdata;
  assign cur_valid = path_valid[PATH_MAIN];
  assign fin_valid = path_valid[PATH_FINISH];

  // Tag match and free way
  always_comb begin
    hit_vec = '0;
    hit_way = '0;
    free_found = 1'b0;
    free_way = '0;
    for (int w = 0; w < PFT_WAYS; w++) begin
      hit_vec[w] = cur_valid[w] && (cur_set[w].tag == op_flow_r);
      if (hit_vec[w]) hit_way = way_t'(w);
    end
    for (int w = PFT_WAYS - 1; w >= 0; w--) begin
      if (!cur_valid[w]) begin
        free_found = 1'b1;
        free_way   = way_t'(w);
      end
    end
  end
  assign hit = (hit_vec != '0);

  // A killed arrival was picked behind one that failed and is replayed later
  assign op_live = op_valid_r && !(kill_r && (op_kind_r == OP_ARRIVAL));
  assign arrival_ok = op_live && (op_kind_r == OP_ARRIVAL) && (hit || free_found);
  assign arrival_fail = op_live && (op_kind_r == OP_ARRIVAL) && !hit && !free_found;

  // Update the entry of an arrival or a pop
  always_comb begin
    way = (op_kind_r == OP_POP) ? op_way_r : (hit ? hit_way : free_way);
    entry = cur_set[way];
    entry_new = entry;
    valid_set = 1'b0;
    main_sq_push = 1'b0;
    start_push = 1'b0;
    main_sq_data = '{set_idx: op_set_r, way: way, head: op_seg_r};
    next_we = 1'b0;
    next_waddr = entry.tail;
    next_wdata = op_seg_r;

    unique case (op_kind_r)
      OP_ARRIVAL: begin
        // A new flow goes straight to the start FIFO when it has room,
        // which saves the start-queue round trip and a table operation.
        if (!hit && op_bypass_r) begin
          entry_new = '{
              tag: op_flow_r,
              head: op_seg_r,
              tail: op_seg_r,
              pending: 1'b0,
              busy: 1'b1,
              queued: 1'b0
          };
          valid_set = 1'b1;
          start_push = 1'b1;
        end else if (!hit) begin
          entry_new = '{
              tag: op_flow_r,
              head: op_seg_r,
              tail: op_seg_r,
              pending: 1'b1,
              busy: 1'b0,
              queued: 1'b1
          };
          valid_set = 1'b1;
          main_sq_push = 1'b1;
        end else if (entry.pending) begin
          entry_new.tail = op_seg_r;
          next_we = 1'b1;
        end else begin
          // The flow is busy, so its finish will queue it
          entry_new.head = op_seg_r;
          entry_new.tail = op_seg_r;
          entry_new.pending = 1'b1;
        end
        if (!arrival_ok) begin
          valid_set = 1'b0;
          start_push = 1'b0;
          main_sq_push = 1'b0;
          next_we = 1'b0;
        end
      end
      OP_POP: begin
        start_push = 1'b1;
        entry_new.busy = 1'b1;
        entry_new.queued = 1'b0;
        if (entry.head == entry.tail) begin
          entry_new.pending = 1'b0;
        end else begin
          entry_new.head = cur_next;
        end
      end
      default: begin
      end
    endcase

    if (!op_live) begin
      valid_set = 1'b0;
      start_push = 1'b0;
      main_sq_push = 1'b0;
      next_we = 1'b0;
    end
  end

  always_comb begin
    path_wdata[PATH_MAIN] = cur_set;
    path_wdata[PATH_MAIN][way] = entry_new;
  end
  assign path_we[PATH_MAIN] = op_live && !arrival_fail;

  // Finish path: a finish clears busy and queues or frees the entry, a pop
  // starts the head segment as on the main path
  always_comb begin
    fin_hit_vec = '0;
    fin_way = fin_way_r;
    for (int w = 0; w < PFT_WAYS; w++) begin
      fin_hit_vec[w] = fin_valid[w] && (fin_cur_set[w].tag == fin_flow_r);
      if (fin_hit_vec[w] && !fin_pop_r) fin_way = way_t'(w);
    end
    fin_entry = fin_cur_set[fin_way];
    fin_entry_new = fin_entry;
    fin_sq_push = 1'b0;
    fin_clear = 1'b0;
    fin_start_push = 1'b0;
    if (fin_pop_r) begin
      fin_start_push = fin_valid_r;
      fin_entry_new.busy = 1'b1;
      fin_entry_new.queued = 1'b0;
      if (fin_entry.head == fin_entry.tail) begin
        fin_entry_new.pending = 1'b0;
      end else begin
        fin_entry_new.head = cur_next;
      end
    end else begin
      fin_entry_new.busy = 1'b0;
      fin_entry_new.queued = fin_entry.pending;
      fin_sq_push = fin_valid_r && fin_entry.pending;
      fin_clear = fin_valid_r && !fin_entry.pending;
    end
  end

  always_comb begin
    path_wdata[PATH_FINISH] = fin_cur_set;
    path_wdata[PATH_FINISH][fin_way] = fin_entry_new;
  end
  assign path_we[PATH_FINISH] = fin_valid_r;

  // The two paths never push the start queue in the same cycle
  assign sq_push = main_sq_push || fin_sq_push;
  assign sq_push_data = fin_sq_push ?
      '{set_idx: fin_set_r, way: fin_way, head: fin_entry.head}
      : main_sq_data;

  // Link forwarding and replay control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_fwd_valid_r <= 1'b0;
      next_fwd_addr_r  <= '0;
      next_fwd_data_r  <= '0;
    end else begin
      next_fwd_valid_r <= next_we;
      next_fwd_addr_r  <= next_waddr;
      next_fwd_data_r  <= next_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_wptr_r <= '0;
      win_iptr_r <= '0;
      win_rptr_r <= '0;
      stall_r <= 1'b0;
      stall_set_r <= '0;
      kill_r <= 1'b0;
    end else begin
      if (i_arrival_valid && o_arrival_ready) begin
        win_wptr_r <= win_wptr_r + 1'b1;
      end
      if (arrival_ok) begin
        win_rptr_r <= win_rptr_r + 1'b1;
      end
      kill_r <= arrival_fail;

      // Rewind to the failed arrival and wait for a way of its set to free
      if (arrival_fail) begin
        win_iptr_r <= win_rptr_r;
        stall_r <= 1'b1;
        stall_set_r <= op_set_r;
      end else begin
        if (sel_arrival) begin
          win_iptr_r <= win_iptr_r + 1'b1;
        end
        if (fin_clear && (fin_set_r == stall_set_r)) begin
          stall_r <= 1'b0;
        end
      end
    end
  end

  // Start queue, at most one entry per flow
  txd_ingress_queue #(
      .WIDTH($bits(sq_entry_t)),
      .DEPTH(NUM_SEGS),
      .INIT_FILL(1'b0)
  ) u_start_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (sq_push),
      .o_in_ready (sq_in_ready),
      .i_in_data  (sq_push_data),
      .o_out_valid(sq_valid),
      .i_out_ready(sel_pop),
      .o_out_data (sq_head),
      .o_init_done(sq_init_done)
  );

`ifndef SYNTHESIS
  a_finish_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fin_valid_r && !fin_pop_r |-> (fin_hit_vec != '0) && fin_entry.busy)
  else $error("txd_ingress_pft: finish for a flow that is not busy");
  a_pop_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_live && (op_kind_r == OP_POP) |->
      cur_valid[op_way_r] && entry.queued && !entry.busy && entry.pending &&
      (entry.head == op_seg_r))
  else $error("txd_ingress_pft: start queue entry does not match its flow");
  a_side_pop_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fin_valid_r && fin_pop_r |->
      fin_valid[fin_way_r] && fin_entry.queued && !fin_entry.busy && fin_entry.pending &&
      (fin_entry.head == pop_head_r))
  else $error("txd_ingress_pft: start queue entry does not match its flow");
  a_one_start_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start_push && fin_start_push))
  else $error("txd_ingress_pft: both paths started a segment");
  a_one_way_per_flow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_live |-> $onehot0(hit_vec))
  else $error("txd_ingress_pft: flow found in two ways");
  a_one_way_per_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fin_valid_r && !fin_pop_r |-> $onehot0(
      fin_hit_vec
  ))
  else $error("txd_ingress_pft: finished flow found in two ways");
  a_sq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_push |-> sq_in_ready)
  else $error("txd_ingress_pft: start queue overflow");
  a_sq_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(main_sq_push && fin_sq_push))
  else $error("txd_ingress_pft: both paths pushed the start queue");
  a_win_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((win_iptr_r - win_rptr_r) <= (win_wptr_r - win_rptr_r)) &&
      ((win_wptr_r - win_rptr_r) <= WIN_PTR_W'(WIN_DEPTH)))
  else $error("txd_ingress_pft: arrival window pointers out of order");
  a_idle_entry_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_live && (op_kind_r == OP_ARRIVAL) && hit && !entry.pending |-> entry.busy)
  else $error("txd_ingress_pft: idle flow left in the table");
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(arb_grant))
  else $error("txd_ingress_pft: two operations picked in one cycle");
  a_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      path_we[PATH_MAIN] && (valid_set || cur_valid[way]) |->
      entry_new.busy || entry_new.pending)
  else $error("txd_ingress_pft: live entry with no segment");
  a_finish_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fin_valid_r && !fin_pop_r && !fin_clear |-> fin_entry_new.pending && fin_entry_new.queued)
  else $error("txd_ingress_pft: finished flow kept without a segment");
  a_stage_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_valid_r && fin_valid_r |-> (op_set_r[BANK_W-1:0] != fin_set_r[BANK_W-1:0]))
  else $error("txd_ingress_pft: two writes to one set bank");
  a_finish_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_finish_valid && !o_finish_ready |=> !i_finish_valid || o_finish_ready)
  else $error("txd_ingress_pft: finish waited two cycles for the main path");
  a_main_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arb_valid && !main_go |=> !arb_valid || main_go)
  else $error("txd_ingress_pft: main path waited two cycles for finishes");
`endif

endmodule
