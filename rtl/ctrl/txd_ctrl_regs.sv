// Control register file

module txd_ctrl_regs
  import txd_pkg::*;
  import txd_regs_pkg::*;
  import txd_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic                     i_wr_valid,
    input  logic [  AXIL_ADDR_W-1:0] i_wr_addr,
    input  logic [  AXIL_DATA_W-1:0] i_wr_data,
    input  logic [AXIL_DATA_W/8-1:0] i_wr_strb,
    output logic                     o_wr_err,
    input  logic                     i_rd_valid,
    input  logic [  AXIL_ADDR_W-1:0] i_rd_addr,
    output logic                     o_rd_valid,
    output logic [  AXIL_DATA_W-1:0] o_rd_data,
    output logic                     o_rd_err,

    // Variant register window
    output logic                   o_ext_wr_valid,
    input  logic                   i_ext_wr_ok,
    output logic                   o_ext_rd_valid,
    input  logic                   i_ext_rd_mapped,
    input  logic [AXIL_DATA_W-1:0] i_ext_rd_data,

    // Status sources
    input logic        i_ready,
    input slot_state_e i_slot_state      [  NUM_VSLOTS],
    input logic        i_active_valid,
    input logic        i_active_slot,
    input logic        i_commit_busy,
    input logic        i_ctx_clear_busy,
    input logic        i_input_open,
    input epoch_t      i_epoch,
    input epoch_t      i_slot_epoch      [  NUM_VSLOTS],
    input flow_cnt_t   i_slot_flows      [  NUM_VSLOTS],
    input seg_cnt_t    i_slot_segs       [  NUM_VSLOTS],
    input cnt_t        i_counters        [NUM_COUNTERS],
    input cnt_t        i_cluster_counters[NUM_CLUSTERS][NUM_CLUSTER_COUNTERS],
    input logic        i_reload_busy,

    // Table memory parity
    input  cnt_t                   i_par_counters     [NUM_PAR_COUNTERS],
    input  logic                   i_par_capture_valid,
    input  par_word_t              i_par_capture,
    input  par_inject_t            i_par_inject,
    input  logic                   i_par_inject_done,
    output logic                   o_par_capture_clear,
    output logic                   o_par_inject_wr,
    output logic [AXIL_DATA_W-1:0] o_par_inject_data,

    // Interrupt sources
    input logic     [NUM_INTS-1:0] i_int_set,
    input logic                    i_err_flow_valid,
    input flow_id_t                i_err_flow,

    // Requests to the version manager
    output logic o_commit_start,
    output logic o_commit_slot,
    output logic o_flow_adj,
    output logic o_flow_adj_slot,

    // Configuration
    output group_desc_t                   o_group_desc    [NUM_VSLOTS][  NUM_GROUPS],
    output profile_t                      o_profile       [NUM_VSLOTS][NUM_PROFILES],
    output logic        [           31:0] o_byte_limit,
    output logic        [            5:0] o_warp_threshold,
    output logic        [           15:0] o_oldest_bound,
    output addr_t                         o_ctx_base,
    output logic        [CTX_FLOWS_W-1:0] o_ctx_flows,
    output logic                          o_irq
);

  localparam int GROUP_REGION_W = $clog2(NUM_VSLOTS * GROUP_SLOT_STRIDE);
  localparam int GROUP_SLOT_LSB = $clog2(GROUP_SLOT_STRIDE);
  localparam int GROUP_LSB = $clog2(GROUP_STRIDE);
  localparam int PROFILE_REGION_W = $clog2(NUM_VSLOTS * PROFILE_SLOT_STRIDE);
  localparam int PROFILE_SLOT_LSB = $clog2(PROFILE_SLOT_STRIDE);
  localparam int PROFILE_W = $clog2(NUM_PROFILES);
  localparam int BLOCK_REGION_W = 8;
  localparam int CNT_SEL_W = $clog2(NUM_COUNTERS);
  localparam int CCNT_SEL_W = $clog2(NUM_CLUSTER_COUNTERS);
  localparam int CCNT_CLUSTER_LSB = $clog2(CCNT_CLUSTER_STRIDE);
  localparam int CCNT_CLUSTER_W = $clog2(CCNT_MAX_CLUSTERS);
  localparam int CCNT_REGION_W = CCNT_CLUSTER_LSB + CCNT_CLUSTER_W;
  localparam int PROFILE_COUNT_LSB = MAX_FLOW_GROUPS * GROUP_W;
  localparam logic [31:0] LINE_ALIGN_MASK = 32'hFFFF_FFC0;

  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_BLOCK,
    AREA_COUNTER,
    AREA_CLUSTER_COUNTER,
    AREA_GROUP,
    AREA_PROFILE,
    AREA_EXT,
    AREA_PAR_COUNTER
  } area_e;

  typedef struct packed {
    area_e                area;
    reg_addr_t            word;
    logic                 slot;
    logic [GROUP_W-1:0]   group;
    logic [5:0]           field;
    logic [PROFILE_W-1:0] profile;
  } decode_t;

  // Split an address into area and indices
  function automatic decode_t decode(input reg_addr_t addr);
    decode_t d;
    d.word = {addr[AW-1:2], 2'b00};
    d.slot = 1'b0;
    d.group = addr[GROUP_SLOT_LSB-1:GROUP_LSB];
    d.field = addr[GROUP_LSB-1:0] & 6'h3C;
    d.profile = addr[PROFILE_SLOT_LSB-1:2];
    d.area = AREA_NONE;
    if (addr[AW-1:BLOCK_REGION_W] == '0) begin
      d.area = AREA_BLOCK;
    end else if (addr[AW-1:EXT_REGION_W] == REG_EXT_BASE[AW-1:EXT_REGION_W]) begin
      d.area = AREA_EXT;
    end else if (addr[AW-1:BLOCK_REGION_W] == REG_PCNT_BASE[AW-1:BLOCK_REGION_W]) begin
      if (32'(addr[BLOCK_REGION_W-1:2]) < NUM_PAR_COUNTERS) d.area = AREA_PAR_COUNTER;
    end else if (addr[AW-1:BLOCK_REGION_W] == REG_CNT_BASE[AW-1:BLOCK_REGION_W]) begin
      if (addr[AW-1:CCNT_REGION_W] == REG_CCNT_BASE[AW-1:CCNT_REGION_W]) begin
        d.area = AREA_CLUSTER_COUNTER;
      end else if (32'(addr[BLOCK_REGION_W-1:2]) < NUM_COUNTERS) begin
        d.area = AREA_COUNTER;
      end
    end else if (addr[AW-1:GROUP_REGION_W] == REG_GROUP_BASE[AW-1:GROUP_REGION_W]) begin
      // Words past HOT_STATE in each 64-byte descriptor block stay unmapped
      if (32'(d.field) <= GD_HOT_STATE) d.area = AREA_GROUP;
      d.slot = addr[GROUP_SLOT_LSB];
    end else if (addr[AW-1:PROFILE_REGION_W] == REG_PROFILE_BASE[AW-1:PROFILE_REGION_W]) begin
      d.area = AREA_PROFILE;
      d.slot = addr[PROFILE_SLOT_LSB];
    end
    return d;
  endfunction

  decode_t                     wr_dec;
  decode_t                     rd_dec;
  logic      [   NUM_INTS-1:0] wr_masked;
  logic                        wr_slot_free;
  logic                        wr_ok;
  logic                        commit_ok;
  logic                        flow_adj_ok;
  logic                        ctx_flows_ok;
  logic                        profile_ok;
  reg_word_t                   inject_image;
  reg_word_t                   inject_merged;
  logic                        inject_ok;

  reg_word_t                   group_word;
  reg_word_t                   profile_word;
  logic      [           31:0] byte_limit_r;
  logic      [            5:0] warp_threshold_r;
  logic      [           15:0] oldest_bound_r;
  addr_t                       ctx_base_r;
  logic      [CTX_FLOWS_W-1:0] ctx_flows_r;
  logic                        ctx_locked_r;
  logic      [   NUM_INTS-1:0] int_status_r;
  logic      [   NUM_INTS-1:0] int_enable_r;
  logic      [   NUM_INTS-1:0] int_set;
  logic      [   NUM_INTS-1:0] int_clear;
  logic                        commit_err_r;
  logic                        commit_start_r;
  logic                        commit_slot_r;
  logic                        flow_adj_r;
  logic                        flow_adj_slot_r;
  flow_id_t                    err_flow_r;
  logic                        err_flow_valid_r;

  reg_word_t                   rd_word;
  logic                        rd_mapped;
  logic                        rd_valid_r;
  reg_word_t                   rd_data_r;
  logic                        rd_err_r;

  // Decode the write
  assign wr_dec = decode(i_wr_addr);
  always_comb begin
    for (int i = 0; i < NUM_INTS; i++) begin
      wr_masked[i] = i_wr_data[i] && i_wr_strb[i>>3];
    end
  end
  assign wr_slot_free = (i_slot_state[wr_dec.slot] == SLOT_FREE);
  assign commit_ok = !i_commit_busy && !commit_start_r && (i_slot_state[wr_masked[0]] == SLOT_FREE);
  assign flow_adj_ok = (i_slot_flows[wr_masked[0]] != '0) && !flow_adj_r;
  assign ctx_flows_ok = !i_wr_strb[0] || (32'(i_wr_data[CTX_FLOWS_W-1:0]) <= CTX_FLOWS_MAX);
  assign profile_ok = !i_wr_strb[PROFILE_COUNT_LSB/8] ||
      (32'(i_wr_data[PROFILE_COUNT_LSB+:3]) <= MAX_FLOW_GROUPS);

  // An injection is armed only from the disarmed state, and only for a kind that exists
  always_comb begin
    inject_image = '0;
    inject_image[PAR_WORD_BITS-1:0] = i_par_inject.word;
    inject_image[PAR_INJECT_DONE] = i_par_inject_done;
    inject_image[PAR_INJECT_ARMED] = i_par_inject.armed;
  end
  assign inject_merged = merge(inject_image, i_wr_data, i_wr_strb);
  assign inject_ok = !inject_merged[PAR_INJECT_ARMED] ||
      (!i_par_inject.armed && 32'(inject_merged[PAR_KIND_LSB+:3]) < PAR_KINDS);

  // Decide whether the write is taken
  always_comb begin
    wr_ok = 1'b0;
    case (wr_dec.area)
      AREA_BLOCK: begin
        case (wr_dec.word)
          REG_COMMIT: wr_ok = commit_ok;
          REG_INT_STATUS, REG_INT_ENABLE, REG_BYTE_LIMIT, REG_WARP_CTRL: wr_ok = 1'b1;
          REG_PAR_CAPTURE: wr_ok = 1'b1;
          REG_PAR_INJECT: wr_ok = inject_ok;
          REG_CTX_BASE_LO, REG_CTX_BASE_HI: wr_ok = !ctx_locked_r;
          REG_CTX_FLOWS: wr_ok = !ctx_locked_r && ctx_flows_ok;
          REG_FLOW_ADJ: wr_ok = flow_adj_ok;
          default: wr_ok = 1'b0;
        endcase
      end
      AREA_GROUP: wr_ok = wr_slot_free;
      AREA_PROFILE: wr_ok = wr_slot_free && profile_ok;
      AREA_EXT: wr_ok = i_ext_wr_ok;
      default: wr_ok = 1'b0;
    endcase
  end

  assign o_wr_err = !wr_ok;

  // Pass the variant window through
  assign o_ext_wr_valid = i_wr_valid && (wr_dec.area == AREA_EXT);
  assign o_ext_rd_valid = i_rd_valid && (rd_dec.area == AREA_EXT);

  // Block registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      byte_limit_r     <= BYTE_LIMIT_RESET;
      warp_threshold_r <= WARP_THRESHOLD_RESET;
      oldest_bound_r   <= OLDEST_BOUND_RESET;
      ctx_base_r       <= '0;
      ctx_flows_r      <= CTX_FLOWS_RESET;
      ctx_locked_r     <= 1'b0;
      int_enable_r     <= '0;
      commit_start_r   <= 1'b0;
      commit_slot_r    <= 1'b0;
      flow_adj_r       <= 1'b0;
      flow_adj_slot_r  <= 1'b0;
    end else begin
      commit_start_r <= 1'b0;
      flow_adj_r     <= 1'b0;
      if (i_wr_valid && wr_ok && wr_dec.area == AREA_BLOCK) begin
        case (wr_dec.word)
          REG_COMMIT: begin
            commit_start_r <= 1'b1;
            commit_slot_r  <= wr_masked[0];
            ctx_locked_r   <= 1'b1;
          end
          REG_INT_ENABLE: begin
            if (i_wr_strb[0]) int_enable_r[7:0] <= i_wr_data[7:0];
            if (i_wr_strb[1]) int_enable_r[NUM_INTS-1:8] <= i_wr_data[NUM_INTS-1:8];
          end
          REG_BYTE_LIMIT: begin
            byte_limit_r <= merge(byte_limit_r, i_wr_data, i_wr_strb);
          end
          REG_WARP_CTRL: begin
            if (i_wr_strb[0]) warp_threshold_r <= i_wr_data[5:0];
            if (i_wr_strb[2]) oldest_bound_r[7:0] <= i_wr_data[23:16];
            if (i_wr_strb[3]) oldest_bound_r[15:8] <= i_wr_data[31:24];
          end
          REG_CTX_BASE_LO: begin
            ctx_base_r[31:0] <= merge(ctx_base_r[31:0], i_wr_data, i_wr_strb) & LINE_ALIGN_MASK;
          end
          REG_CTX_BASE_HI: begin
            if (i_wr_strb[0]) ctx_base_r[ADDR_W-1:32] <= i_wr_data[ADDR_W-33:0];
          end
          REG_CTX_FLOWS: begin
            if (i_wr_strb[0]) ctx_flows_r <= i_wr_data[CTX_FLOWS_W-1:0];
          end
          REG_FLOW_ADJ: begin
            flow_adj_r      <= 1'b1;
            flow_adj_slot_r <= wr_masked[0];
          end
          default: ;
        endcase
      end
    end
  end

  // Group descriptors and profiles of the two slots
  txd_ctrl_slot_regs u_slot_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_group_wr    (i_wr_valid && wr_ok && wr_dec.area == AREA_GROUP),
      .i_profile_wr  (i_wr_valid && wr_ok && wr_dec.area == AREA_PROFILE),
      .i_wr_slot     (wr_dec.slot),
      .i_wr_group    (wr_dec.group),
      .i_wr_field    (wr_dec.field),
      .i_wr_profile  (wr_dec.profile),
      .i_wr_data     (i_wr_data),
      .i_wr_strb     (i_wr_strb),
      .i_rd_slot     (rd_dec.slot),
      .i_rd_group    (rd_dec.group),
      .i_rd_field    (rd_dec.field),
      .i_rd_profile  (rd_dec.profile),
      .o_group_word  (group_word),
      .o_profile_word(profile_word),
      .i_slot_state  (i_slot_state),
      .o_group_desc  (o_group_desc),
      .o_profile     (o_profile)
  );

  // Parity capture clear and injection writes
  assign o_par_capture_clear = i_wr_valid && wr_dec.area == AREA_BLOCK &&
      wr_dec.word == REG_PAR_CAPTURE && i_wr_strb[PAR_CAPTURE_VALID/8] && i_wr_data[PAR_CAPTURE_VALID];
  assign o_par_inject_wr = i_wr_valid && wr_ok && wr_dec.area == AREA_BLOCK &&
      wr_dec.word == REG_PAR_INJECT;
  assign o_par_inject_data = inject_merged;

  // Interrupt status
  always_comb begin
    int_set = i_int_set;
    int_set[INT_REG_ERR] = (i_wr_valid && !wr_ok) || (i_rd_valid && !rd_mapped);
  end

  assign int_clear = (i_wr_valid && wr_dec.area == AREA_BLOCK && wr_dec.word == REG_INT_STATUS) ?
      wr_masked : '0;

  // Set wins over a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
    end else begin
      int_status_r <= (int_status_r & ~int_clear) | int_set;
    end
  end

  assign o_irq = |(int_status_r & int_enable_r);

  // Commit error and context read error flow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_err_r     <= 1'b0;
      err_flow_r       <= '0;
      err_flow_valid_r <= 1'b0;
    end else begin
      if (i_int_set[INT_COMMIT_FAIL]) begin
        commit_err_r <= 1'b1;
      end else if (i_wr_valid && wr_dec.area == AREA_BLOCK && wr_dec.word == REG_COMMIT) begin
        commit_err_r <= !commit_ok;
      end
      if (i_err_flow_valid) begin
        err_flow_r       <= i_err_flow;
        err_flow_valid_r <= 1'b1;
      end
    end
  end

  // Read image of one address
  assign rd_dec = decode(i_rd_addr);

  always_comb begin
    rd_word   = '0;
    rd_mapped = 1'b1;
    case (rd_dec.area)
      AREA_BLOCK: begin
        case (rd_dec.word)
          REG_ID:          rd_word = ID_VALUE;
          REG_CONFIG: begin
            rd_word[7:0]   = 8'(NUM_CLUSTERS);
            rd_word[15:8]  = 8'(NUM_LANES);
            rd_word[23:16] = 8'($clog2(L2_BANK_BYTES));
            rd_word[31:24] = 8'(CTX_IDX_W);
          end
          REG_STATUS: begin
            rd_word[ST_READY]          = i_ready;
            rd_word[ST_ACTIVE_VALID]   = i_active_valid;
            rd_word[ST_ACTIVE_SLOT]    = i_active_slot;
            rd_word[ST_SLOT0_STATE+:2] = i_slot_state[0];
            rd_word[ST_SLOT1_STATE+:2] = i_slot_state[1];
            rd_word[ST_COMMIT_BUSY]    = i_commit_busy;
            rd_word[ST_INPUT_OPEN]     = i_input_open;
            rd_word[ST_COMMIT_ERR]     = commit_err_r;
            rd_word[ST_CTX_CLEAR_BUSY] = i_ctx_clear_busy;
            rd_word[ST_RELOAD_BUSY]    = i_reload_busy;
          end
          REG_EPOCH:       rd_word[EPOCH_W-1:0] = i_epoch;
          REG_SLOT_EPOCH:  rd_word = {i_slot_epoch[1], i_slot_epoch[0]};
          REG_COMMIT:      rd_word = '0;
          REG_INT_STATUS:  rd_word[NUM_INTS-1:0] = int_status_r;
          REG_INT_ENABLE:  rd_word[NUM_INTS-1:0] = int_enable_r;
          REG_BYTE_LIMIT:  rd_word = byte_limit_r;
          REG_WARP_CTRL: begin
            rd_word[5:0]   = warp_threshold_r;
            rd_word[31:16] = oldest_bound_r;
          end
          REG_CTX_BASE_LO: rd_word = ctx_base_r[31:0];
          REG_CTX_BASE_HI: rd_word[ADDR_W-33:0] = ctx_base_r[ADDR_W-1:32];
          REG_CTX_FLOWS:   rd_word[CTX_FLOWS_W-1:0] = ctx_flows_r;
          REG_ERR_FLOW: begin
            rd_word[FLOW_ID_W-1:0] = err_flow_r;
            rd_word[31]            = err_flow_valid_r;
          end
          REG_FLOW_ADJ:    rd_word = '0;
          REG_SLOT0_FLOWS: rd_word[FLOW_CNT_W-1:0] = i_slot_flows[0];
          REG_SLOT1_FLOWS: rd_word[FLOW_CNT_W-1:0] = i_slot_flows[1];
          REG_SLOT0_SEGS:  rd_word[SEG_CNT_W-1:0] = i_slot_segs[0];
          REG_SLOT1_SEGS:  rd_word[SEG_CNT_W-1:0] = i_slot_segs[1];
          REG_PAR_CAPTURE: begin
            rd_word[PAR_WORD_BITS-1:0]  = i_par_capture;
            rd_word[PAR_CAPTURE_VALID] = i_par_capture_valid;
          end
          REG_PAR_INJECT:  rd_word = inject_image;
          default:         rd_mapped = 1'b0;
        endcase
      end
      AREA_COUNTER: begin
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (i_rd_addr[CNT_SEL_W+1:2] == CNT_SEL_W'(i)) rd_word = i_counters[i];
        end
      end

      // Clusters that the build does not have read zero
      AREA_CLUSTER_COUNTER: begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          for (int k = 0; k < NUM_CLUSTER_COUNTERS; k++) begin
            if (i_rd_addr[CCNT_CLUSTER_LSB+:CCNT_CLUSTER_W] == CCNT_CLUSTER_W'(c) &&
                i_rd_addr[CCNT_SEL_W+1:2] == CCNT_SEL_W'(k)) begin
              rd_word = i_cluster_counters[c][k];
            end
          end
        end
      end
      AREA_PAR_COUNTER: begin
        for (int n = 0; n < NUM_PAR_COUNTERS; n++) begin
          if (i_rd_addr[BLOCK_REGION_W-1:2] == 6'(n)) rd_word = i_par_counters[n];
        end
      end
      AREA_GROUP: rd_word = group_word;
      AREA_PROFILE: rd_word = profile_word;
      AREA_EXT: begin
        rd_word   = i_ext_rd_data;
        rd_mapped = i_ext_rd_mapped;
      end
      default: rd_mapped = 1'b0;
    endcase
  end

  // Register the read result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_data_r  <= '0;
      rd_err_r   <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_valid;
      if (i_rd_valid) begin
        rd_data_r <= rd_mapped ? rd_word : '0;
        rd_err_r  <= !rd_mapped;
      end
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_data = rd_data_r;
  assign o_rd_err = rd_err_r;

  // Configuration outputs
  assign o_byte_limit = byte_limit_r;
  assign o_warp_threshold = warp_threshold_r;
  assign o_oldest_bound = oldest_bound_r;
  assign o_ctx_base = ctx_base_r;
  assign o_ctx_flows = ctx_flows_r;
  assign o_commit_start = commit_start_r;
  assign o_commit_slot = commit_slot_r;
  assign o_flow_adj = flow_adj_r;
  assign o_flow_adj_slot = flow_adj_slot_r;

`ifndef SYNTHESIS
  // Context layout fixed once committed
  a_ctx_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_locked_r && $past(
      ctx_locked_r
  ) |-> $stable(
      ctx_base_r
  ) && $stable(
      ctx_flows_r
  ))
  else $error("txd_ctrl_regs: context layout changed after the first commit");
  a_ctx_flows_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ctx_flows_r) <= CTX_FLOWS_MAX)
  else $error("txd_ctrl_regs: CTX_FLOWS out of range");

  // Requests are single pulses
  a_commit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_start |=> !o_commit_start)
  else $error("txd_ctrl_regs: commit start held");
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(int_status_r & int_enable_r))
  else $error("txd_ctrl_regs: interrupt line disagrees with status");
`endif

endmodule
