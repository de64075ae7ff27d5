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
    input  seg_finish_t i_finish,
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
  localparam int WIN_DEPTH = 4;
  localparam int WIN_PTR_W = $clog2(WIN_DEPTH) + 1;

  typedef logic [SET_W-1:0] set_idx_t;
  typedef logic [WAY_W-1:0] way_t;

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

  typedef enum logic [1:0] {
    OP_ARRIVAL = 2'd0,
    OP_FINISH  = 2'd1,
    OP_POP     = 2'd2
  } op_kind_e;

  localparam int ARB_ARRIVAL = 0;
  localparam int ARB_FINISH = 1;
  localparam int ARB_POP = 2;

  // Set index: XOR fold of the flow ID
  function automatic set_idx_t flow_set(input flow_id_t flow);
    set_idx_t h;
    h = '0;
    for (int i = 0; i < FLOW_ID_W; i++) begin
      h[i%SET_W] ^= flow[i];
    end
    return h;
  endfunction

  logic       [ PFT_WAYS-1:0] valid_r          [     SETS];

  // Arrival replay window
  arrival_t                   win_r            [WIN_DEPTH];
  logic       [WIN_PTR_W-1:0] win_wptr_r;
  logic       [WIN_PTR_W-1:0] win_iptr_r;
  logic       [WIN_PTR_W-1:0] win_rptr_r;
  logic                       stall_r;
  set_idx_t                   stall_set_r;
  logic                       kill_r;

  // Operation stage
  logic                       op_valid_r;
  op_kind_e                   op_kind_r;
  set_idx_t                   op_set_r;
  way_t                       op_way_r;
  flow_id_t                   op_flow_r;
  seg_id_t                    op_seg_r;
  logic                       op_bypass_r;

  // Forwarding of the previous cycle's writes
  logic                       set_fwd_valid_r;
  set_idx_t                   set_fwd_idx_r;
  pft_set_t                   set_fwd_data_r;
  logic                       next_fwd_valid_r;
  seg_id_t                    next_fwd_addr_r;
  seg_id_t                    next_fwd_data_r;

  // Selection
  logic                       win_issue_avail;
  logic       [          2:0] arb_req;
  logic       [          2:0] arb_grant;
  logic                       arb_valid;
  logic                       sel_arrival;
  logic                       sel_finish;
  logic                       sel_pop;
  arrival_t                   win_head;
  sq_entry_t                  sq_head;
  logic                       sq_valid;
  set_idx_t                   sel_set;

  // Table RAM ports
  pft_set_t                   set_rdata;
  logic                       set_we;
  pft_set_t                   set_wdata;
  seg_id_t                    next_rdata;
  logic                       next_we;
  seg_id_t                    next_waddr;
  seg_id_t                    next_wdata;

  // Operation results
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
  logic                       valid_clear;
  logic                       sq_push;
  logic                       start_push;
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

  // Pick one operation a cycle
  always_comb begin
    arb_req = '0;
    arb_req[ARB_ARRIVAL] = win_issue_avail;
    arb_req[ARB_FINISH] = i_finish_valid;
    arb_req[ARB_POP] = sq_valid && i_start_enable;
  end

  txd_rr_arb #(
      .N(3)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_advance  (1'b1),
      .o_grant    (arb_grant),
      // verilator lint_off PINCONNECTEMPTY
      .o_grant_idx(),
      // verilator lint_on PINCONNECTEMPTY
      .o_valid    (arb_valid)
  );

  assign sel_arrival = arb_grant[ARB_ARRIVAL];
  assign sel_finish = arb_grant[ARB_FINISH];
  assign sel_pop = arb_grant[ARB_POP];
  assign o_finish_ready = sel_finish;
  assign o_desc_re = sel_pop || (sel_arrival && i_start_enable);
  assign o_desc_seg = sel_pop ? sq_head.head : win_head.seg;
  assign o_start_pending = op_valid_r && ((op_kind_r == OP_POP) || op_bypass_r);
  assign o_start_push = start_push;

  always_comb begin
    sel_set = sq_head.set_idx;
    if (sel_arrival) sel_set = flow_set(win_head.flow);
    if (sel_finish) sel_set = flow_set(i_finish.flow_id);
  end

  // Register the selected operation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_kind_r <= OP_ARRIVAL;
      op_set_r <= '0;
      op_way_r <= '0;
      op_flow_r <= '0;
      op_seg_r <= '0;
      op_bypass_r <= 1'b0;
    end else begin
      op_bypass_r <= sel_arrival && i_start_enable;
      op_valid_r <= arb_valid;
      op_set_r <= sel_set;
      op_way_r <= sq_head.way;
      if (sel_finish) begin
        op_kind_r <= OP_FINISH;
        op_flow_r <= i_finish.flow_id;
        op_seg_r  <= i_finish.seg_id;
      end else if (sel_pop) begin
        op_kind_r <= OP_POP;
        op_seg_r  <= sq_head.head;
      end else begin
        op_kind_r <= OP_ARRIVAL;
        op_flow_r <= win_head.flow;
        op_seg_r  <= win_head.seg;
      end
    end
  end

  // Set tags and list pointers
  txd_ram_1r1w #(
      .WIDTH($bits(pft_set_t)),
      .DEPTH(SETS)
  ) u_set_ram (
      .i_clk  (i_clk),
      .i_we   (set_we),
      .i_waddr(op_set_r),
      .i_wdata(set_wdata),
      .i_re   (arb_valid),
      .i_raddr(sel_set),
      .o_rdata(set_rdata)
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

  // Take last cycle's writes over the RAM words
  assign cur_set = (set_fwd_valid_r && (set_fwd_idx_r == op_set_r)) ? set_fwd_data_r : set_rdata;
  assign cur_next = (next_fwd_valid_r && (next_fwd_addr_r == op_seg_r)) ?
      next_fwd_data_r : next_rdata;
  assign cur_valid = valid_r[op_set_r];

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

  // Update the entry
  always_comb begin
    way = (op_kind_r == OP_POP) ? op_way_r : (hit ? hit_way : free_way);
    entry = cur_set[way];
    entry_new = entry;
    valid_set = 1'b0;
    valid_clear = 1'b0;
    sq_push = 1'b0;
    start_push = 1'b0;
    sq_push_data = '{set_idx: op_set_r, way: way, head: entry.head};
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
          sq_push = 1'b1;
          sq_push_data.head = op_seg_r;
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
          sq_push = 1'b0;
          next_we = 1'b0;
        end
      end
      OP_FINISH: begin
        entry_new.busy = 1'b0;
        if (entry.pending) begin
          entry_new.queued = 1'b1;
          sq_push = 1'b1;
        end else begin
          valid_clear = 1'b1;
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
      valid_clear = 1'b0;
      sq_push = 1'b0;
      next_we = 1'b0;
    end
  end

  always_comb begin
    set_wdata = cur_set;
    set_wdata[way] = entry_new;
  end
  assign set_we = op_live && !arrival_fail;

  // Valid bits, forwarding and replay control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SETS; s++) begin
        valid_r[s] <= '0;
      end
      set_fwd_valid_r <= 1'b0;
      set_fwd_idx_r <= '0;
      set_fwd_data_r <= '0;
      next_fwd_valid_r <= 1'b0;
      next_fwd_addr_r <= '0;
      next_fwd_data_r <= '0;
    end else begin
      if (valid_set) valid_r[op_set_r][way] <= 1'b1;
      if (valid_clear) valid_r[op_set_r][way] <= 1'b0;
      set_fwd_valid_r <= set_we;
      set_fwd_idx_r <= op_set_r;
      set_fwd_data_r <= set_wdata;
      next_fwd_valid_r <= next_we;
      next_fwd_addr_r <= next_waddr;
      next_fwd_data_r <= next_wdata;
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
        if (valid_clear && (op_set_r == stall_set_r)) begin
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
      op_live && (op_kind_r == OP_FINISH) |-> hit && entry.busy)
  else $error("txd_ingress_pft: finish for a flow that is not busy");
  a_pop_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_live && (op_kind_r == OP_POP) |->
      cur_valid[op_way_r] && entry.queued && !entry.busy && entry.pending &&
      (entry.head == op_seg_r))
  else $error("txd_ingress_pft: start queue entry does not match its flow");
  a_one_way_per_flow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_live |-> $onehot0(hit_vec))
  else $error("txd_ingress_pft: flow found in two ways");
  a_sq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_push |-> sq_in_ready)
  else $error("txd_ingress_pft: start queue overflow");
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
      set_we && (valid_set || (cur_valid[way] && !valid_clear)) |->
      entry_new.busy || entry_new.pending)
  else $error("txd_ingress_pft: live entry with no segment");
`endif

endmodule
