// Lookaside rings and DMA types

package txd_dma_pkg;

  import txd_pkg::*;

  // The register header and the testbench share these names, so some go
  // unused in one build
  // verilator lint_off UNUSEDPARAM

  // DMA master
  localparam int DMA_ID_W = 6;
  localparam logic [DMA_ID_W-1:0] DMA_ID_DESC = 6'd0;
  localparam logic [DMA_ID_W-1:0] DMA_ID_PAYLOAD = 6'd1;
  localparam logic [DMA_ID_W-1:0] DMA_ID_RECORD = 6'd2;
  localparam int BURST_BEATS = 4;
  localparam int BURST_W = 3;
  localparam int BLOCK_LINES_W = 2;
  localparam int DESC_BURSTS = 8;
  localparam int PAYLOAD_BURSTS = 128;
  localparam int STAGE_BEATS = 256;
  localparam int RECORD_WRITES = 16;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;

  // Rings
  localparam int DESC_BYTES = 32;
  localparam int RECORD_BYTES = 32;
  localparam int RECORD_W = RECORD_BYTES * 8;
  localparam int DESC_W = DESC_BYTES * 8;
  localparam int RING_IDX_W = 16;
  localparam int RING_LOG_W = 5;
  localparam logic [RING_LOG_W-1:0] RING_LOG_MIN = 5'd4;
  localparam logic [RING_LOG_W-1:0] RING_LOG_MAX = 5'd16;
  localparam int DESC_LEN_W = 32;
  localparam int LINE_COUNT_W = 11;
  localparam int BASE_W = ADDR_W - LINE_OFFSET_W;

  // Ring registers in the variant window
  localparam logic [15:0] REG_SQ_BASE_LO = 16'h0200;
  localparam logic [15:0] REG_SQ_BASE_HI = 16'h0204;
  localparam logic [15:0] REG_SQ_SIZE = 16'h0208;
  localparam logic [15:0] REG_SQ_TAIL = 16'h020C;
  localparam logic [15:0] REG_SQ_HEAD = 16'h0210;
  localparam logic [15:0] REG_RING_STATUS = 16'h0214;
  localparam logic [15:0] REG_CQ_BASE_LO = 16'h0220;
  localparam logic [15:0] REG_CQ_BASE_HI = 16'h0224;
  localparam logic [15:0] REG_CQ_SIZE = 16'h0228;
  localparam logic [15:0] REG_CQ_HEAD = 16'h022C;
  localparam logic [15:0] REG_CQ_TAIL = 16'h0230;
  localparam logic [15:0] REG_CQ_IRQ = 16'h0234;
  localparam logic [15:0] REG_PAGES_FREE = 16'h0238;
  localparam logic [15:0] REG_RING_CNT_BASE = 16'h0240;
  localparam logic [31:0] CQ_IRQ_RESET = 32'h0000_0001;
  localparam int IRQ_TICK_W = 6;

  // RING_STATUS fields
  localparam int RS_IDLE = 0;
  localparam int RS_SQ_STOPPED = 1;
  localparam int RS_CQ_FULL = 2;

  // Ring counters
  localparam int RCNT_DESC = 0;
  localparam int RCNT_DESC_ERR = 1;
  localparam int RCNT_PAYLOAD_ERR = 2;
  localparam int RCNT_RECORD_ERR = 3;
  localparam int RCNT_LEN_ERR = 4;
  localparam int RCNT_RECORDS = 5;
  localparam int NUM_RING_COUNTERS = 6;

  // verilator lint_on UNUSEDPARAM

  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [RING_LOG_W-1:0] ring_log_t;
  typedef logic [BASE_W-1:0] ring_base_t;
  typedef logic [63:0] cookie_t;

  // Descriptor in host memory
  typedef struct packed {
    logic [63:0]           reserved_hi;
    cookie_t               cookie;
    logic [27:0]           reserved_lo;
    logic                  flow_end;
    logic                  flow_start;
    svc_t                  svc;
    flow_id_t              flow_id;
    logic [DESC_LEN_W-1:0] len;
    addr_t                 addr;
  } desc_t;

  // Descriptor as kept on chip
  typedef struct packed {
    cookie_t               cookie;
    logic                  flow_end;
    logic                  flow_start;
    svc_t                  svc;
    flow_id_t              flow_id;
    logic [DESC_LEN_W-1:0] len;
    addr_t                 addr;
  } sq_entry_t;

  // Payload job, reader to player
  typedef struct packed {
    cookie_t                  cookie;
    in_tuser_t                user;
    logic                     len_err;
    offset_t                  len;
    logic [LINE_OFFSET_W-1:0] start;
    logic [LINE_COUNT_W-1:0]  lines;
  } play_job_t;

  // Cookie and lookaside flags of a segment, by segment ID
  typedef struct packed {
    cookie_t cookie;
    logic    len_err;
    logic    dma_err;
  } seg_tag_t;

  typedef struct packed {
    seg_id_t  seg_id;
    seg_tag_t tag;
  } seg_tag_wr_t;

  // Segment record body, laid out as the inline output TUSER
  typedef struct packed {
    logic [70:0] reserved;
    logic        slot;
    epoch_t      epoch;
    logic        dma_err;
    logic        len_err;
    logic        rescan;
    logic        err;
    logic [15:0] match_count;
    flow_id_t    flow_id;
  } seg_body_t;

  // Completion record
  typedef struct packed {
    logic [127:0] body;
    cookie_t      cookie;
    logic [61:0]  reserved;
    logic         segment;
    logic         phase;
  } record_t;

  // Ring setup for the units
  typedef struct packed {
    ring_base_t sq_base;
    ring_log_t  sq_size;
    ring_idx_t  sq_tail;
    ring_base_t cq_base;
    ring_log_t  cq_size;
    ring_idx_t  cq_head;
  } ring_cfg_t;

  // Index mask of a ring of 2^size entries
  function automatic ring_idx_t ring_mask(ring_log_t size);
    logic [RING_IDX_W:0] entries;
    entries = (RING_IDX_W + 1)'(1) << size;
    return ring_idx_t'(entries - 1'b1);
  endfunction

endpackage
