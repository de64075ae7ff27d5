// Lookaside ring registers and counters

module txd_dma_regs
  import txd_pkg::*;
  import txd_dma_pkg::*;
  import txd_regs_pkg::NUM_EXT_INTS;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register window
    // Address bits [1:0] are ignored, and reads have no side effect
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     i_wr_valid,
    input  logic [  AXIL_ADDR_W-1:0] i_wr_addr,
    input  logic [  AXIL_DATA_W-1:0] i_wr_data,
    input  logic [AXIL_DATA_W/8-1:0] i_wr_strb,
    output logic                     o_wr_ok,
    input  logic                     i_rd_valid,
    input  logic [  AXIL_ADDR_W-1:0] i_rd_addr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     o_rd_mapped,
    output logic [  AXIL_DATA_W-1:0] o_rd_data,
    output logic [ NUM_EXT_INTS-1:0] o_int_set,

    // Ring setup
    output ring_cfg_t o_cfg,
    output logic      o_sq_reset,
    output logic      o_cq_reset,
    output logic      o_stop_clear,

    // Ring state
    input ring_idx_t i_sq_head,
    input logic      i_sq_stopped,
    input logic      i_fetch_busy,
    input ring_idx_t i_cq_tail,
    input logic      i_cq_phase,
    input logic      i_cq_full,

    // Payload buffer pages on the free list
    input logic [PAGE_W:0] i_pages_free,

    // Events
    input logic [1:0] i_desc_taken,
    input logic       i_desc_err,
    input logic       i_payload_err,
    input logic       i_len_err,
    input logic       i_record_done,
    input logic       i_record_err,
    input logic       i_seg_done
);

  localparam int REG_W = AXIL_DATA_W;
  localparam int COUNT_W = 32;
  localparam int INFLIGHT_W = 18;
  localparam int WAIT_W = 16;

  typedef enum logic [3:0] {
    R_NONE,
    R_SQ_BASE_LO,
    R_SQ_BASE_HI,
    R_SQ_SIZE,
    R_SQ_TAIL,
    R_SQ_HEAD,
    R_RING_STATUS,
    R_CQ_BASE_LO,
    R_CQ_BASE_HI,
    R_CQ_SIZE,
    R_CQ_HEAD,
    R_CQ_TAIL,
    R_CQ_IRQ,
    R_PAGES_FREE,
    R_COUNTER
  } reg_e;

  ring_base_t                         sq_base_r;
  ring_log_t                          sq_size_r;
  ring_idx_t                          sq_tail_r;
  ring_base_t                         cq_base_r;
  ring_log_t                          cq_size_r;
  ring_idx_t                          cq_head_r;
  logic       [            REG_W-1:0] cq_irq_r;
  logic       [          COUNT_W-1:0] count_r       [NUM_RING_COUNTERS];
  logic       [       INFLIGHT_W-1:0] inflight_r;
  logic       [           WAIT_W-1:0] irq_count_r;
  logic       [           WAIT_W-1:0] irq_wait_r;
  logic       [       IRQ_TICK_W-1:0] irq_tick_r;
  logic       [     NUM_EXT_INTS-1:0] int_set_r;

  reg_e                               wr_reg;
  reg_e                               rd_reg;
  logic       [NUM_RING_COUNTERS-1:0] cnt_sel_rd;
  logic       [            REG_W-1:0] wr_mask;
  logic       [            REG_W-1:0] wr_word;
  logic       [            REG_W-1:0] old_word;
  logic                               idle;
  logic                               setup_ok;
  logic                               wr_ok;
  logic                               wr_fire;
  logic                               size_ok;
  logic                               sq_idx_ok;
  logic                               cq_idx_ok;
  logic                               irq_fire;
  logic                               irq_count_hit;
  logic                               irq_wait_hit;
  logic       [           WAIT_W-1:0] irq_count_nxt;

  // Decode a window address
  function automatic reg_e decode(logic [AXIL_ADDR_W-1:2] addr);
    logic [AXIL_ADDR_W-1:0] word;
    word = {addr, 2'b00};
    case (word)
      REG_SQ_BASE_LO: return R_SQ_BASE_LO;
      REG_SQ_BASE_HI: return R_SQ_BASE_HI;
      REG_SQ_SIZE: return R_SQ_SIZE;
      REG_SQ_TAIL: return R_SQ_TAIL;
      REG_SQ_HEAD: return R_SQ_HEAD;
      REG_RING_STATUS: return R_RING_STATUS;
      REG_CQ_BASE_LO: return R_CQ_BASE_LO;
      REG_CQ_BASE_HI: return R_CQ_BASE_HI;
      REG_CQ_SIZE: return R_CQ_SIZE;
      REG_CQ_HEAD: return R_CQ_HEAD;
      REG_CQ_TAIL: return R_CQ_TAIL;
      REG_CQ_IRQ: return R_CQ_IRQ;
      REG_PAGES_FREE: return R_PAGES_FREE;
      default: begin
        if ((word >= REG_RING_CNT_BASE) &&
            (word < REG_RING_CNT_BASE + AXIL_ADDR_W'(4 * NUM_RING_COUNTERS))) begin
          return R_COUNTER;
        end
        return R_NONE;
      end
    endcase
  endfunction

  // Ring state seen by software
  assign idle = ((i_sq_head == sq_tail_r) || i_sq_stopped) && !i_fetch_busy && (inflight_r == '0);

  always_comb begin
    for (int i = 0; i < NUM_RING_COUNTERS; i++) begin
      cnt_sel_rd[i] = (i_rd_addr[5:2] == 4'(i));
    end
  end

  // Read mux
  always_comb begin
    rd_reg = decode(i_rd_addr[AXIL_ADDR_W-1:2]);
    o_rd_mapped = (rd_reg != R_NONE);
    o_rd_data = '0;
    case (rd_reg)
      R_SQ_BASE_LO: o_rd_data = {sq_base_r[31-LINE_OFFSET_W:0], LINE_OFFSET_W'(0)};
      R_SQ_BASE_HI: o_rd_data = REG_W'(sq_base_r[BASE_W-1:32-LINE_OFFSET_W]);
      R_SQ_SIZE: o_rd_data = REG_W'(sq_size_r);
      R_SQ_TAIL: o_rd_data = REG_W'(sq_tail_r);
      R_SQ_HEAD: o_rd_data = REG_W'(i_sq_head);
      R_RING_STATUS: begin
        o_rd_data[RS_IDLE] = idle;
        o_rd_data[RS_SQ_STOPPED] = i_sq_stopped;
        o_rd_data[RS_CQ_FULL] = i_cq_full;
      end
      R_CQ_BASE_LO: o_rd_data = {cq_base_r[31-LINE_OFFSET_W:0], LINE_OFFSET_W'(0)};
      R_CQ_BASE_HI: o_rd_data = REG_W'(cq_base_r[BASE_W-1:32-LINE_OFFSET_W]);
      R_CQ_SIZE: o_rd_data = REG_W'(cq_size_r);
      R_CQ_HEAD: o_rd_data = REG_W'(cq_head_r);
      R_CQ_TAIL: o_rd_data = {15'd0, i_cq_phase, i_cq_tail};
      R_CQ_IRQ: o_rd_data = cq_irq_r;
      R_PAGES_FREE: o_rd_data = REG_W'(i_pages_free);
      R_COUNTER: begin
        for (int i = 0; i < NUM_RING_COUNTERS; i++) begin
          if (cnt_sel_rd[i]) o_rd_data = count_r[i];
        end
      end
      default: o_rd_data = '0;
    endcase
  end

  // Merge the strobed bytes into the current value
  always_comb begin
    for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
      wr_mask[8*b+:8] = {8{i_wr_strb[b]}};
    end
  end

  always_comb begin
    wr_reg   = decode(i_wr_addr[AXIL_ADDR_W-1:2]);
    old_word = '0;
    case (wr_reg)
      R_SQ_BASE_LO: old_word = {sq_base_r[31-LINE_OFFSET_W:0], LINE_OFFSET_W'(0)};
      R_SQ_BASE_HI: old_word = REG_W'(sq_base_r[BASE_W-1:32-LINE_OFFSET_W]);
      R_SQ_SIZE: old_word = REG_W'(sq_size_r);
      R_SQ_TAIL: old_word = REG_W'(sq_tail_r);
      R_CQ_BASE_LO: old_word = {cq_base_r[31-LINE_OFFSET_W:0], LINE_OFFSET_W'(0)};
      R_CQ_BASE_HI: old_word = REG_W'(cq_base_r[BASE_W-1:32-LINE_OFFSET_W]);
      R_CQ_SIZE: old_word = REG_W'(cq_size_r);
      R_CQ_HEAD: old_word = REG_W'(cq_head_r);
      R_CQ_IRQ: old_word = cq_irq_r;
      default: old_word = '0;
    endcase
    wr_word = (old_word & ~wr_mask) | (i_wr_data & wr_mask);
  end

  // Write checks
  assign setup_ok = idle;
  assign size_ok = (wr_word[RING_LOG_W-1:0] >= RING_LOG_MIN) &&
      (wr_word[RING_LOG_W-1:0] <= RING_LOG_MAX);
  assign sq_idx_ok = (wr_word[REG_W-1:RING_IDX_W] == '0) && ((wr_word[RING_IDX_W-1:0] & ~ring_mask(
      sq_size_r
  )) == '0);
  assign cq_idx_ok = (wr_word[REG_W-1:RING_IDX_W] == '0) && ((wr_word[RING_IDX_W-1:0] & ~ring_mask(
      cq_size_r
  )) == '0);

  always_comb begin
    case (wr_reg)
      R_SQ_BASE_LO, R_SQ_BASE_HI, R_CQ_BASE_LO, R_CQ_BASE_HI: wr_ok = setup_ok;
      R_SQ_SIZE, R_CQ_SIZE: wr_ok = setup_ok && size_ok;
      R_SQ_TAIL: wr_ok = sq_idx_ok;
      R_CQ_HEAD: wr_ok = cq_idx_ok;
      R_RING_STATUS, R_CQ_IRQ: wr_ok = 1'b1;
      default: wr_ok = 1'b0;
    endcase
  end

  assign o_wr_ok = wr_ok;
  assign wr_fire = i_wr_valid && wr_ok;

  // Ring registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_base_r <= '0;
      sq_size_r <= RING_LOG_MIN;
      sq_tail_r <= '0;
      cq_base_r <= '0;
      cq_size_r <= RING_LOG_MIN;
      cq_head_r <= '0;
      cq_irq_r  <= CQ_IRQ_RESET;
    end else if (wr_fire) begin
      case (wr_reg)
        R_SQ_BASE_LO: sq_base_r[31-LINE_OFFSET_W:0] <= wr_word[31:LINE_OFFSET_W];
        R_SQ_BASE_HI: sq_base_r[BASE_W-1:32-LINE_OFFSET_W] <= wr_word[ADDR_W-33:0];
        R_SQ_SIZE: begin
          sq_size_r <= wr_word[RING_LOG_W-1:0];
          sq_tail_r <= '0;
        end
        R_SQ_TAIL: sq_tail_r <= wr_word[RING_IDX_W-1:0];
        R_CQ_BASE_LO: cq_base_r[31-LINE_OFFSET_W:0] <= wr_word[31:LINE_OFFSET_W];
        R_CQ_BASE_HI: cq_base_r[BASE_W-1:32-LINE_OFFSET_W] <= wr_word[ADDR_W-33:0];
        R_CQ_SIZE: begin
          cq_size_r <= wr_word[RING_LOG_W-1:0];
          cq_head_r <= '0;
        end
        R_CQ_HEAD: cq_head_r <= wr_word[RING_IDX_W-1:0];
        R_CQ_IRQ: cq_irq_r <= wr_word;
        default: ;
      endcase
    end
  end

  assign o_sq_reset = wr_fire && (wr_reg == R_SQ_SIZE);
  assign o_cq_reset = wr_fire && (wr_reg == R_CQ_SIZE);
  assign o_stop_clear = wr_fire && (wr_reg == R_RING_STATUS) && i_wr_strb[0] &&
      i_wr_data[RS_SQ_STOPPED];

  always_comb begin
    o_cfg.sq_base = sq_base_r;
    o_cfg.sq_size = sq_size_r;
    o_cfg.sq_tail = sq_tail_r;
    o_cfg.cq_base = cq_base_r;
    o_cfg.cq_size = cq_size_r;
    o_cfg.cq_head = cq_head_r;
  end

  // Descriptors between fetch and the response to their segment record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(i_desc_taken) - INFLIGHT_W'(i_seg_done);
    end
  end

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_RING_COUNTERS; i++) begin
        count_r[i] <= '0;
      end
    end else begin
      count_r[RCNT_DESC] <= count_r[RCNT_DESC] + COUNT_W'(i_desc_taken);
      count_r[RCNT_DESC_ERR] <= count_r[RCNT_DESC_ERR] + COUNT_W'(i_desc_err);
      count_r[RCNT_PAYLOAD_ERR] <= count_r[RCNT_PAYLOAD_ERR] + COUNT_W'(i_payload_err);
      count_r[RCNT_RECORD_ERR] <= count_r[RCNT_RECORD_ERR] + COUNT_W'(i_record_err);
      count_r[RCNT_LEN_ERR] <= count_r[RCNT_LEN_ERR] + COUNT_W'(i_len_err);
      count_r[RCNT_RECORDS] <= count_r[RCNT_RECORDS] + COUNT_W'(i_record_done && !i_record_err);
    end
  end

  // Completion interrupt: a record count or a wait in units of 64 cycles
  assign irq_count_nxt = irq_count_r + WAIT_W'(i_record_done);
  assign irq_count_hit = (cq_irq_r[15:0] != '0) && (irq_count_nxt >= cq_irq_r[15:0]);
  assign irq_wait_hit = (cq_irq_r[31:16] != '0) && (irq_count_r != '0) &&
      (irq_wait_r >= cq_irq_r[31:16]);
  assign irq_fire = irq_count_hit || irq_wait_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_count_r <= '0;
      irq_wait_r  <= '0;
      irq_tick_r  <= '0;
    end else if (irq_fire) begin
      irq_count_r <= '0;
      irq_wait_r  <= '0;
      irq_tick_r  <= '0;
    end else begin
      if (irq_count_nxt != '1) begin
        irq_count_r <= irq_count_nxt;
      end
      if (irq_count_r == '0) begin
        irq_wait_r <= '0;
        irq_tick_r <= '0;
      end else begin
        irq_tick_r <= irq_tick_r + 1'b1;
        if ((irq_tick_r == '1) && (irq_wait_r != '1)) begin
          irq_wait_r <= irq_wait_r + 1'b1;
        end
      end
    end
  end

  // Interrupt causes, one pulse each
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_set_r <= '0;
    end else begin
      int_set_r[0] <= irq_fire;
      int_set_r[1] <= i_desc_err || i_payload_err || i_len_err || i_record_err;
    end
  end

  assign o_int_set = int_set_r;

`ifndef SYNTHESIS
  a_inflight_under :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_done |-> (inflight_r != '0))
  else $error("txd_dma_regs: segment completed with none in flight");
  a_setup_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sq_reset || o_cq_reset |-> idle)
  else $error("txd_dma_regs: ring reset while busy");
  a_tail_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sq_tail_r & ~ring_mask(
      sq_size_r
  )) == '0 && (cq_head_r & ~ring_mask(
      cq_size_r
  )) == '0)
  else $error("txd_dma_regs: ring index past its ring");
  a_size_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sq_size_r >= RING_LOG_MIN && sq_size_r <= RING_LOG_MAX &&
      cq_size_r >= RING_LOG_MIN && cq_size_r <= RING_LOG_MAX)
  else $error("txd_dma_regs: ring size out of range");
`endif

endmodule
