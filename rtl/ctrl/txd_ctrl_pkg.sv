// Control unit types

package txd_ctrl_pkg;

  import txd_pkg::*;

  // Version counts
  localparam int FLOW_CNT_W = FLOW_ID_W + 1;
  localparam int SEG_CNT_W = SEG_ID_W + 1;
  typedef logic [FLOW_CNT_W-1:0] flow_cnt_t;
  typedef logic [SEG_CNT_W-1:0] seg_cnt_t;

  // Counters
  localparam int CNT_W = 32;
  localparam int CNT_INC_W = 12;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [CNT_INC_W-1:0] cnt_inc_t;

  // Context flow count limits
  localparam int CTX_FLOWS_W = 5;
  localparam int CTX_FLOWS_MAX = FLOW_ID_W;

  // Register words and their byte strobes
  localparam int REG_BYTES = AXIL_DATA_W / 8;
  typedef logic [AXIL_DATA_W-1:0] reg_word_t;
  typedef logic [REG_BYTES-1:0] reg_strb_t;

  // Update the bytes of a register word that the strobes select
  function automatic reg_word_t merge(input reg_word_t old, input reg_word_t data,
                                      input reg_strb_t strb);
    reg_word_t word;
    for (int b = 0; b < REG_BYTES; b++) begin
      word[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return word;
  endfunction

  // AXI response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

endpackage
