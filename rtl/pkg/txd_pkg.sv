// Texoma-DFA shared types

`include "txd_config.svh"

package txd_pkg;

  // Geometry
  localparam int NUM_CLUSTERS = `TXD_NUM_CLUSTERS;
  localparam int NUM_LANES = `TXD_NUM_LANES;
  localparam int NUM_WARP_SLOTS = 8;
  localparam int LANE_THREADS = 32;
  localparam int NUM_THREADS = NUM_CLUSTERS * NUM_LANES * LANE_THREADS;

  localparam int CLUSTER_W = (NUM_CLUSTERS > 1) ? $clog2(NUM_CLUSTERS) : 1;
  localparam int LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int ENTRY_W = $clog2(LANE_THREADS);
  localparam int WSLOT_W = $clog2(NUM_WARP_SLOTS);

  // DFA
  localparam int STATE_W = 24;
  localparam int CLASS_W = 6;
  localparam int NUM_CLASSES = 64;
  localparam int OFFSET_W = 16;
  localparam int MAX_SEG_BYTES = 65535;
  localparam int GROUP_W = 4;
  localparam int NUM_GROUPS = 16;
  localparam int GIDX_W = 2;
  localparam int MAX_FLOW_GROUPS = 4;
  localparam int NUM_VSLOTS = 2;
  localparam int SVC_W = 6;
  localparam int NUM_PROFILES = 64;
  localparam int RULE_W = 16;
  localparam logic [15:0] RULE_READ_ERR = 16'hFFFF;
  localparam int FLOW_ID_W = 20;
  localparam int SEQ_W = 16;
  localparam int EPOCH_W = 16;
  localparam int FLOW_BYTES_W = 32;
  localparam int STATE_BITS_W = 5;
  localparam int ROW_SHIFT_W = 3;
  localparam int MAX_ROW_SHIFT = 6;

  // Memory system
  localparam int ADDR_W = 40;
  localparam int LINE_BYTES = 64;
  localparam int LINE_W = 512;
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int WORD_W = 32;
  localparam int LINE_WORDS = LINE_W / WORD_W;
  localparam int WORD_SEL_W = $clog2(LINE_WORDS);

  localparam int L1_BANKS = 64;
  localparam int L1_BANK_W = 6;
  localparam int L1_WAYS = 2;
  localparam int L1_SETS = 8;
  localparam int L1_MSHRS = 32;
  localparam int L1_MSHR_W = 5;

  // Hot rows: the start row and HOT_ROWS - 1 named rows per group and slot
  localparam int HOT_ROWS = 2;
  localparam int HOT_ROW_W = $clog2(HOT_ROWS);
  localparam int HOT_BANKS = NUM_CLASSES;
  localparam int HOT_ADDR_W = 1 + GROUP_W + HOT_ROW_W;
  localparam int HOT_DEPTH = 1 << HOT_ADDR_W;
  localparam int ROW_PARTS = NUM_CLASSES / LINE_WORDS;
  localparam int ROW_PART_W = $clog2(ROW_PARTS);

  localparam int L2_BANKS = 8;
  localparam int L2_BANK_W = 3;
  localparam int L2_BANK_BYTES = `TXD_L2_BANK_KIB * 1024;
  localparam int L2_WAYS = 4;
  localparam int L2_SETS = L2_BANK_BYTES / (LINE_BYTES * L2_WAYS);
  localparam int L2_MSHRS = 16;
  localparam int L2_PORTS = NUM_CLUSTERS + 2;
  localparam int L2_PORT_MATCH = NUM_CLUSTERS;
  localparam int L2_PORT_CTRL = NUM_CLUSTERS + 1;
  localparam int L2_IN_DEPTH = 2;
  localparam int L2_CREDIT_W = $clog2(L2_IN_DEPTH + 1);
  localparam int L2_REPLAY_DEPTH = 256;
  localparam int REQ_TAG_W = 8;

  localparam int AXI_ID_W = 7;
  localparam int AXI_READ_TAGS = 128;
  localparam int AXI_CTX_TAGS = 8;
  localparam int AXI_WRITES = 16;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;

  // Payload buffer
  localparam int NUM_PAGES = `TXD_NUM_PAGES;
  localparam int PAGE_W = $clog2(NUM_PAGES);
  localparam int PAGE_BYTES = 256;
  localparam int ROW_BYTES = 64;
  localparam int ROWS_PER_PAGE = PAGE_BYTES / ROW_BYTES;
  localparam int ROW_W = $clog2(ROWS_PER_PAGE);
  localparam int PB_BANKS = 16;
  localparam int WINDOW_BYTES = 16;
  localparam int WINDOW_W = WINDOW_BYTES * 8;
  localparam int NUM_SEGS = NUM_PAGES;
  localparam int SEG_ID_W = PAGE_W;
`ifdef TXD_PFT_ENTRIES
  localparam int PFT_ENTRIES = `TXD_PFT_ENTRIES;
`else
  localparam int PFT_ENTRIES = 4096;
`endif
  localparam int PFT_WAYS = 4;
  localparam int WIN_PORTS = 2;
  localparam int WIN_TAG_W = LANE_W + ENTRY_W;

  // Flow contexts
  localparam int CTX_ENTRIES = `TXD_CTX_ENTRIES;
  localparam int CTX_WAYS = 4;
  localparam int CTX_IDX_W = $clog2(CTX_ENTRIES);
  localparam int CTX_BYTES = 32;
  localparam int CTX_W = CTX_BYTES * 8;

  // Match unit
  localparam int SHARED_CREDITS = 256;
  localparam int MATCH_POOL = NUM_THREADS + NUM_CLUSTERS * SHARED_CREDITS;

  // External stream formats
  localparam int STREAM_W = 512;
  localparam int KEEP_W = STREAM_W / 8;
  localparam int IN_TUSER_W = 28;
  localparam int OUT_TUSER_W = 64;
  localparam int EVENT_W = 128;

  typedef logic [STATE_W-1:0] state_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [GIDX_W-1:0] gidx_t;
  typedef logic [MAX_FLOW_GROUPS-1:0] gmask_t;
  typedef logic [FLOW_ID_W-1:0] flow_id_t;
  typedef logic [SVC_W-1:0] svc_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [RULE_W-1:0] rule_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [SEG_ID_W-1:0] seg_id_t;
  typedef logic [CTX_IDX_W-1:0] ctx_idx_t;
  typedef logic [CLUSTER_W-1:0] cluster_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [L1_BANK_W-1:0] bank_hash_t;
  typedef logic [REQ_TAG_W-1:0] req_tag_t;
  typedef logic [HOT_ROW_W-1:0] hot_row_t;
  typedef logic [HOT_ADDR_W-1:0] hot_addr_t;

  // Global thread identity
  typedef struct packed {
    cluster_t cluster;
    lane_t    lane;
    entry_t   entry;
  } thread_id_t;

  // Thread state vector, 64 bits
  typedef struct packed {
    logic [14:0] reserved;
    logic        err;
    logic        rescan;
    logic        slot;
    gidx_t       gidx;
    group_t      group;
    offset_t     offset;
    state_t      state;
  } svec_t;

  // Transition entry in DRAM
  typedef struct packed {
    logic [5:0] reserved;
    logic       list;
    logic       accept;
    state_t     next_state;
  } trans_t;

  // Match record in DRAM: a single rule, or a rule-ID list
  typedef struct packed {
    logic [15:0] reserved;
    rule_t       rule;
  } match_single_t;

  typedef struct packed {
    logic [7:0]  count;
    logic [23:0] list_offset;
  } match_list_t;

  // Group descriptor as exported by the control unit
  typedef struct packed {
    addr_t                   table_base;
    logic [STATE_BITS_W-1:0] state_bits;
    logic [ROW_SHIFT_W-1:0]  row_shift;
    state_t                  start_state;
    addr_t                   class_map;
    addr_t                   match_base;
    bank_hash_t              base_hash;
    state_t [HOT_ROWS-1:1]   hot_state;
    logic [HOT_ROWS-1:1]     hot_valid;
    class_t [HOT_ROWS-1:0]   hot_key;
  } group_desc_t;

  // Profile table entry
  typedef struct packed {
    logic [2:0]                      count;
    logic [MAX_FLOW_GROUPS-1:0][3:0] groups;
  } profile_t;

  // Flow context, 32 bytes in DRAM and in the context cache
  typedef struct packed {
    logic [47:0]                     reserved;
    logic [MAX_FLOW_GROUPS-1:0][3:0] groups;
    state_t [MAX_FLOW_GROUPS-1:0]    states;
    logic [FLOW_BYTES_W-1:0]         flow_offset;
    logic [FLOW_BYTES_W-1:0]         bound_bytes;
    seq_t                            seq;
    logic [2:0]                      reserved_flags;
    logic [2:0]                      group_count;
    svc_t                            svc;
    logic                            err;
    logic                            rescan;
    logic                            slot;
    logic                            valid;
  } ctx_t;

  // Input TUSER
  typedef struct packed {
    logic     flow_end;
    logic     flow_start;
    svc_t     svc;
    flow_id_t flow_id;
  } in_tuser_t;

  // Output packet TUSER: flow ID and verdict
  typedef struct packed {
    logic [6:0]  reserved;
    logic        slot;
    epoch_t      epoch;
    logic        malformed;
    logic        truncated;
    logic        rescan;
    logic        err;
    logic [15:0] match_count;
    flow_id_t    flow_id;
  } out_tuser_t;

  // Match event record on the event stream
  typedef struct packed {
    logic [21:0] reserved;
    logic        slot;
    logic        rescan;
    epoch_t      epoch;
    logic [31:0] flow_offset;
    flow_id_t    flow_id;
    offset_t     seg_offset;
    group_t      group;
    rule_t       rule;
  } event_t;

  // Segment descriptor, built by the ingress
  typedef struct packed {
    seg_id_t  seg_id;
    flow_id_t flow_id;
    svc_t     svc;
    logic     flow_start;
    logic     flow_end;
    offset_t  len;
    page_t    first_page;
    page_t    second_page;
    logic     malformed;
    logic     truncated;
  } seg_desc_t;

  // Segment finish, context manager to ingress
  typedef struct packed {
    flow_id_t flow_id;
    seg_id_t  seg_id;
  } seg_finish_t;

  // Thread creation, context manager to a cluster
  typedef struct packed {
    lane_t                   lane;
    svec_t                   svec;
    ctx_idx_t                ctx_idx;
    flow_id_t                flow_id;
    logic [FLOW_BYTES_W-1:0] flow_base;
    seq_t                    seq;
    seg_id_t                 seg_id;
    offset_t                 len;
    page_t                   first_page;
    page_t                   second_page;
    gmask_t                  group_mask;
    addr_t                   table_base;
    logic [STATE_BITS_W-1:0] state_bits;
    logic [ROW_SHIFT_W-1:0]  row_shift;
    bank_hash_t              base_hash;
  } thread_create_t;

  // Accept record and completion marker, cluster to match unit
  typedef struct packed {
    logic                    accept;
    logic                    last;
    logic                    reserve;
    thread_id_t              tid;
    ctx_idx_t                ctx_idx;
    flow_id_t                flow_id;
    logic [FLOW_BYTES_W-1:0] flow_base;
    seq_t                    seq;
    seg_id_t                 seg_id;
    offset_t                 seg_offset;
    group_t                  group;
    gidx_t                   gidx;
    gmask_t                  group_mask;
    logic                    slot;
    logic                    rescan;
    logic                    err;
    state_t                  state;
    logic                    list;
  } accept_t;

  // Pool entry release, match unit to every cluster
  typedef struct packed {
    thread_id_t tid;
    logic       reserve;
    logic       last;
  } pool_release_t;

  // Segment start record, context manager to match unit
  typedef struct packed {
    ctx_idx_t                ctx_idx;
    flow_id_t                flow_id;
    seq_t                    seq;
    gmask_t                  group_mask;
    seg_id_t                 seg_id;
    logic                    slot;
    logic                    rescan;
    logic                    err;
    logic [FLOW_BYTES_W-1:0] flow_base;
  } seg_start_t;

  // Thread completion, match unit to context manager
  typedef struct packed {
    ctx_idx_t ctx_idx;
    flow_id_t flow_id;
    seq_t     seq;
    seg_id_t  seg_id;
    gidx_t    gidx;
    state_t   state;
    offset_t  offset;
    logic     err;
  } thread_done_t;

  // Ordered output of the match unit: events and done tokens
  typedef struct packed {
    logic                    done;
    ctx_idx_t                ctx_idx;
    flow_id_t                flow_id;
    seg_id_t                 seg_id;
    rule_t                   rule;
    group_t                  group;
    offset_t                 seg_offset;
    logic [FLOW_BYTES_W-1:0] flow_offset;
    logic                    slot;
    logic                    rescan;
    logic                    err;
    logic [15:0]             match_count;
  } match_out_t;

  // Line request and response between requesters and the L2
  typedef struct packed {
    line_addr_t line;
    logic       slot;
    req_tag_t   tag;
  } l2_req_t;

  typedef struct packed {
    req_tag_t tag;
    logic     err;
    line_t    data;
  } l2_resp_t;

  // DRAM requests into the AXI master
  typedef struct packed {
    line_addr_t line;
    req_tag_t   tag;
  } mem_rd_req_t;

  typedef struct packed {
    req_tag_t tag;
    logic     err;
    line_t    data;
  } mem_rd_resp_t;

  typedef struct packed {
    line_addr_t              line;
    req_tag_t                tag;
    logic [LINE_BYTES-1:0]   strb;
    line_t                   data;
  } mem_wr_req_t;

  typedef struct packed {
    req_tag_t tag;
    logic     err;
  } mem_wr_resp_t;

  // Payload buffer ports
  typedef struct packed {
    page_t                 page;
    logic [ROW_W-1:0]      row;
    logic [STREAM_W-1:0]   data;
  } pb_wr_t;

  typedef struct packed {
    page_t page;
    page_t next;
  } pb_link_wr_t;

  typedef struct packed {
    page_t            page;
    logic [ROW_W-1:0] row;
  } pb_rd_req_t;

  typedef struct packed {
    logic [STREAM_W-1:0] data;
    page_t               link;
  } pb_rd_resp_t;

  typedef struct packed {
    page_t                cur_page;
    page_t                next_page;
    logic [7:0]           offset;
    logic [WIN_TAG_W-1:0] tag;
  } win_req_t;

  typedef struct packed {
    logic [WIN_TAG_W-1:0] tag;
    logic [WINDOW_W-1:0]  data;
    page_t                next_link;
  } win_resp_t;

  // Class RAM row write, commit sequencer to every lane
  // A COMMIT writes every group of the row in every lane. A reload carries the
  // whole row of the slot, read from the class maps as a COMMIT reads it, and
  // only the lane and cluster it names take it. group_en marks the field that
  // failed, which must be written; the other fields may be written too, since
  // their data is fresh. A reload whose line read failed (err) writes nothing
  // and ends the waiting steps with a table read error.
  typedef struct packed {
    logic                            slot;
    logic [7:0]                      row;
    logic [NUM_GROUPS*CLASS_W-1:0]   classes;
    logic [NUM_GROUPS-1:0]           group_en;
    logic                            reload;
    logic                            err;
    cluster_t                        cluster;
    lane_t                           lane;
  } class_wr_t;

  // Hot-row line write, commit sequencer to every cluster
  // A reload is taken by the named cluster only. row_done marks the last
  // write of a row, which clears the row's invalid mark.
  typedef struct packed {
    logic                   slot;
    group_t                 group;
    hot_row_t               row;
    logic [ROW_PART_W-1:0]  part;
    class_t                 key;
    logic [WORD_SEL_W-1:0]  word_offset;
    line_t                  data;
    logic                   reload;
    cluster_t               cluster;
    logic                   row_done;
  } hot_wr_t;

  // Version accounting pulses, context manager and egress to control
  typedef struct packed {
    logic bind_valid;
    logic bind_slot;
    logic unbind_valid;
    logic unbind_slot;
    logic seg_start_valid;
    logic seg_start_slot;
  } vcount_t;

  // Error and statistics pulses into the control unit
  typedef struct packed {
    logic     table_read_err;
    logic     table_err;
    logic     ctx_read_err;
    flow_id_t ctx_read_err_flow;
    logic     ctx_write_err;
    logic     malformed;
    logic     oversize;
    logic     zero_len;
    logic     invalid_ctx_start;
  } err_pulse_t;

  typedef struct packed {
    logic [7:0] issue_lanes;
    logic [7:0] useful_steps;
    logic [7:0] losers;
    logic [7:0] misses;
    logic       mshr_full;
    logic [1:0] window_fetch;
    logic [7:0] table_read_errs;
    logic [7:0] table_errs;
  } cluster_stats_t;

  // Bank hash: six-bit XOR fold of a line address
  function automatic bank_hash_t line_hash(input line_addr_t line);
    bank_hash_t h;
    h = '0;
    for (int i = 0; i < LINE_ADDR_W; i += L1_BANK_W) begin
      for (int b = 0; b < L1_BANK_W; b++) begin
        if (i + b < LINE_ADDR_W) h[b] ^= line[i+b];
      end
    end
    return h;
  endfunction

  // Entry address of a transition
  function automatic addr_t trans_addr(input addr_t base, input state_t state,
                                       input logic [ROW_SHIFT_W-1:0] row_shift,
                                       input class_t cls);
    addr_t state_part;
    addr_t class_part;
    state_part = addr_t'(state) << (row_shift + 2);
    class_part = addr_t'(cls) << 2;
    return base | state_part | class_part;
  endfunction

  // Table memory parity: kinds in the capture order
  typedef enum logic [2:0] {
    PAR_L1_DATA = 3'd0,
    PAR_HOT_ROW = 3'd1,
    PAR_CLASS   = 3'd2,
    PAR_L2_TAG  = 3'd3,
    PAR_L2_DATA = 3'd4
  } par_kind_e;

  localparam int PAR_KINDS = 5;
  localparam int PAR_UNIT_W = 3;
  localparam int PAR_LANE_W = 5;
  localparam int PAR_INDEX_W = 16;
  localparam int PAR_COUNT_W = 6;

  // Word of a kind: the instance (cluster or L2 bank, lane) and the index
  //   L1 data  unit = cluster, lane = 0,   index = {L1 bank, RAM word, entry}
  //   hot row  unit = cluster, lane = 0,   index = {hot bank, row address}
  //   class    unit = cluster, lane,       index = {slot, group, byte}
  //   L2 tag   unit = L2 bank, lane = 0,   index = {set, way}
  //   L2 data  unit = L2 bank, lane = 0,   index = {set, way, entry}
  typedef struct packed {
    par_kind_e               kind;
    logic [PAR_UNIT_W-1:0]   unit;
    logic [PAR_LANE_W-1:0]   lane;
    logic [PAR_INDEX_W-1:0]  index;
  } par_word_t;

  // Injection request, broadcast by the control unit while armed
  typedef struct packed {
    logic      armed;
    par_word_t word;
  } par_inject_t;

  // Errors of one kind and instance in one cycle: how many failing reads, and
  // the first of them by lane, then index
  typedef struct packed {
    logic [PAR_COUNT_W-1:0] corrected;
    logic [PAR_COUNT_W-1:0] uncorrected;
    logic                   first_valid;
    par_word_t              first;
  } par_report_t;

  // Reload of a hot row or a class entry that failed its parity check
  typedef struct packed {
    logic                  is_class;
    logic                  slot;
    group_t                group;
    hot_row_t              row;
    cluster_t              cluster;
    lane_t                 lane;
    logic [7:0]            byte_value;
  } par_reload_t;

  // Hot-row bank of a class
  // L2 bank of a line: an XOR fold of the line address
  function automatic logic [L2_BANK_W-1:0] l2_bank_of(input line_addr_t line);
    logic [L2_BANK_W-1:0] bank;
    bank = '0;
    for (int i = 0; i < LINE_ADDR_W; i += L2_BANK_W) begin
      for (int b = 0; b < L2_BANK_W; b++) begin
        if (i + b < LINE_ADDR_W) bank[b] ^= line[i+b];
      end
    end
    return bank;
  endfunction

  function automatic class_t hot_bank(input class_t cls, input class_t key);
    return cls ^ key;
  endfunction

  // Whether a class lies beyond the padded row of its group
  function automatic logic class_beyond_row(input class_t cls,
                                            input logic [ROW_SHIFT_W-1:0] row_shift);
    return (cls >> row_shift) != '0;
  endfunction

  // Payload buffer bank of a row
  function automatic logic [3:0] pb_bank(input page_t page, input logic [ROW_W-1:0] row);
    return 4'((page << 2) + row);
  endfunction

endpackage
