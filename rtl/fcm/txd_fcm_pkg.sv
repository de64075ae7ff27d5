// Flow context manager records

package txd_fcm_pkg;

  import txd_pkg::*;

  // Cache geometry
  localparam int CTX_SETS = CTX_ENTRIES / CTX_WAYS;
  localparam int SET_W = $clog2(CTX_SETS);
  localparam int WAY_W = $clog2(CTX_WAYS);
  localparam int TAG_W = FLOW_ID_W - SET_W;
  localparam int PIN_W = 4;
  localparam int PIN_MAX = (1 << PIN_W) - 1;

  // Transfers in flight
  localparam int CTX_MISSES = 16;
  localparam int MISS_W = $clog2(CTX_MISSES);
  localparam int CTX_WBS = AXI_WRITES;
  localparam int WB_W = $clog2(CTX_WBS);
  localparam int CLEAR_TAG_BIT = REQ_TAG_W - 1;
  localparam int BORROWS = 4;
  localparam int BORROW_W = $clog2(BORROWS);

  // Swept RAMs are split into banks so that the sweep clears them in parallel
  localparam int SWEEP_BANKS = (CTX_SETS >= 8) ? 8 : CTX_SETS;
  localparam int SWEEP_ROWS = CTX_SETS / SWEEP_BANKS;
  localparam int SWEEP_ROW_W = (SWEEP_ROWS > 1) ? $clog2(SWEEP_ROWS) : 1;

  // Lane credits
  localparam int TOTAL_LANES = NUM_CLUSTERS * NUM_LANES;
  localparam int CREDIT_W = $clog2(LANE_THREADS + 1);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [PIN_W-1:0] pin_t;
  typedef logic [MISS_W-1:0] miss_id_t;
  typedef logic [WB_W-1:0] wb_id_t;
  typedef logic [FLOW_BYTES_W-1:0] flow_bytes_t;
  typedef logic [MAX_FLOW_GROUPS-1:0][GROUP_W-1:0] group_list_t;
  typedef state_t [MAX_FLOW_GROUPS-1:0] state_list_t;

  // Context fields other than the states, which have RAMs of their own
  typedef struct packed {
    group_list_t groups;
    flow_bytes_t flow_offset;
    flow_bytes_t bound_bytes;
    seq_t        seq;
    logic [2:0]  group_count;
    svc_t        svc;
    logic        err;
    logic        rescan;
    logic        slot;
    logic        live;
  } ctx_body_t;

  // Way state kept in the set RAM of the lookup
  typedef struct packed {
    tag_t tag;
    logic res;
    logic busy;
    logic werr;
    pin_t taken;
    logic scan_set;
    way_t age;
  } way_state_t;

  typedef way_state_t [CTX_WAYS-1:0] set_row_t;
  typedef pin_t [CTX_WAYS-1:0] freed_row_t;
  typedef logic [CTX_WAYS-1:0] cleared_row_t;
  typedef gmask_t [CTX_WAYS-1:0] done_row_t;

  // Write-back response waiting for its lookup slot
  typedef struct packed {
    ctx_idx_t idx;
    logic     live;
    logic     err;
  } wb_resp_t;

  // Segment in the lookup stages
  typedef struct packed {
    seg_desc_t desc;
    logic      pinned;
    logic      read_err;
    miss_id_t  miss_id;
    logic      wb_done;
    wb_resp_t  wb;
  } lookup_t;

  // Looked-up context handed to the start stages
  typedef struct packed {
    seg_desc_t   desc;
    ctx_idx_t    ctx_idx;
    logic        live;
    logic        read_err;
    logic        write_err;
    logic        set_failed;
    ctx_body_t   body;
    state_list_t states;
  } ctx_hit_t;

  // Context update written by the start stages
  typedef struct packed {
    ctx_idx_t    ctx_idx;
    ctx_body_t   body;
    logic        write_states;
    state_list_t states;
  } ctx_commit_t;

  // Segment facts the completion path needs
  typedef struct packed {
    group_list_t groups;
    logic        slot;
    logic        flow_end;
    gmask_t      mask;
  } seg_info_t;

  // Segment ready to finish
  typedef struct packed {
    flow_id_t flow_id;
    seg_id_t  seg_id;
    ctx_idx_t ctx_idx;
    logic     flow_end;
    logic     slot;
    logic     holds_ctx;
  } fin_t;

  // Threads to create for a segment
  typedef struct packed {
    seg_start_t  seg_start;
    offset_t     len;
    page_t       first_page;
    page_t       second_page;
    logic [2:0]  count;
    group_list_t groups;
    state_list_t states;
  } plan_t;

  // Set and way of a context index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t idx_set(input ctx_idx_t idx);
    return idx[CTX_IDX_W-1:WAY_W];
  endfunction

  function automatic way_t idx_way(input ctx_idx_t idx);
    return idx[WAY_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Line holding a pair of flow contexts
  function automatic line_addr_t ctx_line(input line_addr_t base_line,
                                          input logic [FLOW_ID_W-2:0] pair);
    return base_line + line_addr_t'(pair);
  endfunction

endpackage
