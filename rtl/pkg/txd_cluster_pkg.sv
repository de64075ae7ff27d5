// Texoma-DFA cluster-internal records

package txd_cluster_pkg;

  import txd_pkg::*;

  // Lane step issued into the transition pipeline at the address stage
  typedef struct packed {
    entry_t                 entry;
    svec_t                  svec;
    class_t                 cls;
    addr_t                  table_base;
    logic [ROW_SHIFT_W-1:0] row_shift;
    bank_hash_t             base_hash;
  } issue_t;

  // Outcome of a lane step at write-back
  typedef enum logic [1:0] {
    STEP_HIT = 2'd0,
    STEP_LOST = 2'd1,
    STEP_PARKED = 2'd2
  } step_outcome_e;

  typedef struct packed {
    entry_t        entry;
    step_outcome_e outcome;
    logic          class_err;
    word_t         word;
  } result_t;

  // Hot states and bank keys of one (slot, group); row 0 is the start row
  typedef struct packed {
    state_t [HOT_ROWS-1:0] state;
    logic [HOT_ROWS-1:0]   valid;
    class_t [HOT_ROWS-1:0] key;
  } hot_desc_t;

  // Parked step completed by a fill
  typedef struct packed {
    entry_t entry;
    word_t  word;
    logic   err;
  } wake_t;

  // Number of cycles from issue into the address stage to the result
  localparam int XPIPE_LATENCY = 4;

endpackage
