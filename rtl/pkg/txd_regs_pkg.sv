// Texoma-DFA register map

package txd_regs_pkg;

  localparam int AW = 16;
  typedef logic [AW-1:0] reg_addr_t;

  // Block registers
  localparam reg_addr_t REG_ID = 16'h0000;
  localparam reg_addr_t REG_CONFIG = 16'h0004;
  localparam reg_addr_t REG_STATUS = 16'h0008;
  localparam reg_addr_t REG_EPOCH = 16'h000C;
  localparam reg_addr_t REG_SLOT_EPOCH = 16'h0010;
  localparam reg_addr_t REG_COMMIT = 16'h0014;
  localparam reg_addr_t REG_INT_STATUS = 16'h0018;
  localparam reg_addr_t REG_INT_ENABLE = 16'h001C;
  localparam reg_addr_t REG_BYTE_LIMIT = 16'h0020;
  localparam reg_addr_t REG_WARP_CTRL = 16'h0024;
  localparam reg_addr_t REG_CTX_BASE_LO = 16'h0028;
  localparam reg_addr_t REG_CTX_BASE_HI = 16'h002C;
  localparam reg_addr_t REG_CTX_FLOWS = 16'h0030;
  localparam reg_addr_t REG_ERR_FLOW = 16'h0034;
  localparam reg_addr_t REG_FLOW_ADJ = 16'h0038;
  localparam reg_addr_t REG_SLOT0_FLOWS = 16'h0040;
  localparam reg_addr_t REG_SLOT1_FLOWS = 16'h0044;
  localparam reg_addr_t REG_SLOT0_SEGS = 16'h0048;
  localparam reg_addr_t REG_SLOT1_SEGS = 16'h004C;
  localparam reg_addr_t REG_PAR_CAPTURE = 16'h0050;
  localparam reg_addr_t REG_PAR_INJECT = 16'h0054;

  // Counters, 32-bit wrapping, read-only
  localparam reg_addr_t REG_CNT_BASE = 16'h0100;
  localparam int CNT_SEG_IN = 0;
  localparam int CNT_BYTES_IN = 1;
  localparam int CNT_SEG_OUT = 2;
  localparam int CNT_EVENTS = 3;
  localparam int CNT_STEPS = 4;
  localparam int CNT_ISSUE_LANES = 5;
  localparam int CNT_L1_MISSES = 6;
  localparam int CNT_CONFLICTS = 7;
  localparam int CNT_MSHR_FULL = 8;
  localparam int CNT_L2_MISSES = 9;
  localparam int CNT_IN_STALLS = 10;
  localparam int CNT_TABLE_READ_ERR = 11;
  localparam int CNT_TABLE_ERR = 12;
  localparam int CNT_CTX_READ_ERR = 13;
  localparam int CNT_CTX_WRITE_ERR = 14;
  localparam int CNT_MALFORMED = 15;
  localparam int CNT_OVERSIZE = 16;
  localparam int CNT_ZERO_LEN = 17;
  localparam int CNT_INVALID_CTX = 18;
  localparam int CNT_WINDOW_FETCH = 19;
  localparam int CNT_CTX_MISSES = 20;
  localparam int CNT_CTX_WRITEBACKS = 21;
  localparam int CNT_REBINDS = 22;
  localparam int CNT_OUT_HELD = 23;
  localparam int CNT_NO_WARP = 24;
  localparam int CNT_L2_MSHR_FULL = 25;
  localparam int CNT_READ_TAGS_FULL = 26;
  localparam int CNT_HOT_HITS = 27;
  localparam int CNT_CYCLES = 28;
  localparam int NUM_COUNTERS = 29;

  // Cluster counters: base + cluster * 0x20 + 4k
  localparam reg_addr_t REG_CCNT_BASE = 16'h0180;
  localparam int CCNT_CLUSTER_STRIDE = 'h20;
  localparam int CCNT_MAX_CLUSTERS = 4;
  localparam int CCNT_STEPS = 0;
  localparam int CCNT_ISSUE_LANES = 1;
  localparam int CCNT_L1_MISSES = 2;
  localparam int CCNT_CONFLICTS = 3;
  localparam int CCNT_MSHR_FULL = 4;
  localparam int CCNT_HOT_HITS = 5;
  localparam int CCNT_NO_WARP = 6;
  localparam int CCNT_WINDOW_FETCH = 7;
  localparam int NUM_CLUSTER_COUNTERS = 8;

  // Parity counters: base + kind * 8 + 4 for the uncorrected count
  localparam reg_addr_t REG_PCNT_BASE = 16'h0300;
  localparam int PCNT_KIND_STRIDE = 8;
  localparam int PCNT_CORRECTED = 0;
  localparam int PCNT_UNCORRECTED = 1;
  localparam int NUM_PAR_COUNTERS = 10;

  // Register window of the variant's own front and egress
  localparam reg_addr_t REG_EXT_BASE = 16'h0200;
  localparam int EXT_REGION_W = 8;

  // Per-slot group descriptors: base + slot * 0x400 + group * 0x40
  localparam reg_addr_t REG_GROUP_BASE = 16'h1000;
  localparam int GROUP_SLOT_STRIDE = 'h400;
  localparam int GROUP_STRIDE = 'h40;
  localparam int GD_TBL_BASE_LO = 'h00;
  localparam int GD_TBL_BASE_HI = 'h04;
  localparam int GD_TBL_CFG = 'h08;
  localparam int GD_START_STATE = 'h0C;
  localparam int GD_CLASS_MAP_LO = 'h10;
  localparam int GD_CLASS_MAP_HI = 'h14;
  localparam int GD_MATCH_BASE_LO = 'h18;
  localparam int GD_MATCH_BASE_HI = 'h1C;
  localparam int GD_HOT_KEY = 'h20;
  localparam int GD_HOT_STATE = 'h24;

  // Hot-row fields: key of row r at bit 8r of HOT_KEY, valid bit of a named state
  localparam int HOT_KEY_STRIDE = 8;
  localparam int HOT_STATE_VALID = 31;

  // Per-slot profile table: base + slot * 0x100 + profile * 4
  localparam reg_addr_t REG_PROFILE_BASE = 16'h2000;
  localparam int PROFILE_SLOT_STRIDE = 'h100;

  // ID value
  localparam logic [31:0] ID_VALUE = 32'h5458_4401;

  // STATUS fields
  localparam int ST_READY = 0;
  localparam int ST_ACTIVE_VALID = 1;
  localparam int ST_ACTIVE_SLOT = 2;
  localparam int ST_SLOT0_STATE = 3;
  localparam int ST_SLOT1_STATE = 5;
  localparam int ST_COMMIT_BUSY = 7;
  localparam int ST_INPUT_OPEN = 8;
  localparam int ST_COMMIT_ERR = 9;
  localparam int ST_CTX_CLEAR_BUSY = 10;
  localparam int ST_RELOAD_BUSY = 11;

  // Slot states in STATUS
  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_LOADING = 2'd1,
    SLOT_ACTIVE = 2'd2,
    SLOT_RETIRING = 2'd3
  } slot_state_e;

  // INT_STATUS and INT_ENABLE bits
  localparam int INT_COMMIT_DONE = 0;
  localparam int INT_COMMIT_FAIL = 1;
  localparam int INT_RETIRE = 2;
  localparam int INT_TABLE_READ_ERR = 3;
  localparam int INT_TABLE_ERR = 4;
  localparam int INT_CTX_READ_ERR = 5;
  localparam int INT_CTX_WRITE_ERR = 6;
  localparam int INT_MALFORMED = 7;
  localparam int INT_INVALID_CTX = 8;
  localparam int INT_REG_ERR = 9;
  localparam int INT_RING = 10;
  localparam int INT_RING_ERR = 11;
  localparam int INT_PARITY = 12;
  localparam int NUM_INTS = 13;
  localparam int NUM_EXT_INTS = 2;

  // PAR_CAPTURE and PAR_INJECT fields: the word in the layout of par_word_t
  localparam int PAR_INDEX_LSB = 0;
  localparam int PAR_LANE_LSB = 16;
  localparam int PAR_UNIT_LSB = 21;
  localparam int PAR_KIND_LSB = 24;
  localparam int PAR_WORD_BITS = 27;
  localparam int PAR_INJECT_DONE = 30;
  localparam int PAR_INJECT_ARMED = 31;
  localparam int PAR_CAPTURE_VALID = 31;

  // Reset values
  localparam logic [31:0] BYTE_LIMIT_RESET = 32'h0010_0000;
  localparam logic [5:0] WARP_THRESHOLD_RESET = 6'd24;
  localparam logic [15:0] OLDEST_BOUND_RESET = 16'd256;
  localparam logic [4:0] CTX_FLOWS_RESET = 5'd20;

endpackage
