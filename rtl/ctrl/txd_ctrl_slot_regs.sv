// Slot configuration registers

module txd_ctrl_slot_regs
  import txd_pkg::*;
  import txd_regs_pkg::*;
  import txd_ctrl_pkg::*;
#(
    localparam int PROFILE_W = $clog2(NUM_PROFILES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Writes that the register file took
    input logic                      i_group_wr,
    input logic                      i_profile_wr,
    input logic                      i_wr_slot,
    input group_t                    i_wr_group,
    input logic      [          5:0] i_wr_field,
    input logic      [PROFILE_W-1:0] i_wr_profile,
    input reg_word_t                 i_wr_data,
    input reg_strb_t                 i_wr_strb,

    // Read images
    input  logic                      i_rd_slot,
    input  group_t                    i_rd_group,
    input  logic      [          5:0] i_rd_field,
    input  logic      [PROFILE_W-1:0] i_rd_profile,
    output reg_word_t                 o_group_word,
    output reg_word_t                 o_profile_word,

    // Slots in use, and the configuration
    input  slot_state_e i_slot_state[NUM_VSLOTS],
    output group_desc_t o_group_desc[NUM_VSLOTS][  NUM_GROUPS],
    output profile_t    o_profile   [NUM_VSLOTS][NUM_PROFILES]
);

  localparam int PROFILE_COUNT_LSB = MAX_FLOW_GROUPS * GROUP_W;
  localparam logic [31:0] WORD_ALIGN_MASK = 32'hFFFF_FFFC;
  localparam logic [31:0] LINE_ALIGN_MASK = 32'hFFFF_FFC0;

  // Register image of a group descriptor field
  function automatic reg_word_t group_image(input group_desc_t gd, input logic [5:0] field);
    reg_word_t word;
    word = '0;
    for (int r = 1; r < HOT_ROWS; r++) begin
      if (32'(field) == GD_HOT_STATE + 4 * (r - 1)) begin
        word[STATE_W-1:0] = gd.hot_state[r];
        word[HOT_STATE_VALID] = gd.hot_valid[r];
      end
    end
    case (32'(field))
      GD_HOT_KEY: begin
        for (int r = 0; r < HOT_ROWS; r++) begin
          word[HOT_KEY_STRIDE*r+:CLASS_W] = gd.hot_key[r];
        end
      end
      GD_TBL_BASE_LO: word = gd.table_base[31:0];
      GD_TBL_BASE_HI: word[ADDR_W-33:0] = gd.table_base[ADDR_W-1:32];
      GD_TBL_CFG: begin
        word[STATE_BITS_W-1:0] = gd.state_bits;
        word[8+:ROW_SHIFT_W]   = gd.row_shift;
        word[16+:L1_BANK_W]    = gd.base_hash;
      end
      GD_START_STATE: word[STATE_W-1:0] = gd.start_state;
      GD_CLASS_MAP_LO: word = gd.class_map[31:0];
      GD_CLASS_MAP_HI: word[ADDR_W-33:0] = gd.class_map[ADDR_W-1:32];
      GD_MATCH_BASE_LO: word = gd.match_base[31:0];
      GD_MATCH_BASE_HI: word[ADDR_W-33:0] = gd.match_base[ADDR_W-1:32];
      default: ;
    endcase
    return word;
  endfunction

  // Reset key of a hot row
  // Keys within a slot are even in slot 0 and odd in slot 1, and differ by at least two,
  // so classes 0 and 1 of every row of one slot land in different banks.
  function automatic class_t hot_key_reset(input int slot, input int group, input int row);
    return class_t'(2 * (HOT_ROWS * group + row) + slot);
  endfunction

  function automatic reg_word_t profile_image(input profile_t prof);
    reg_word_t word;
    word = '0;
    word[PROFILE_COUNT_LSB-1:0] = prof.groups;
    word[PROFILE_COUNT_LSB+:3] = prof.count;
    return word;
  endfunction

  group_desc_t group_r    [NUM_VSLOTS][  NUM_GROUPS];
  bank_hash_t  base_hash_r[NUM_VSLOTS][  NUM_GROUPS];
  profile_t    profile_r  [NUM_VSLOTS][NUM_PROFILES];

  // Group descriptors of free slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          group_r[s][g] <= '0;
          for (int r = 0; r < HOT_ROWS; r++) begin
            group_r[s][g].hot_key[r] <= hot_key_reset(s, g, r);
          end
        end
      end
    end else if (i_group_wr) begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (i_wr_slot == 1'(s) && i_wr_group == group_t'(g)) begin
            case (32'(i_wr_field))
              GD_TBL_BASE_LO: begin
                group_r[s][g].table_base[31:0] <=
                    merge(group_r[s][g].table_base[31:0], i_wr_data, i_wr_strb) & WORD_ALIGN_MASK;
              end
              GD_TBL_BASE_HI: begin
                if (i_wr_strb[0]) group_r[s][g].table_base[ADDR_W-1:32] <= i_wr_data[7:0];
              end
              GD_TBL_CFG: begin
                if (i_wr_strb[0]) group_r[s][g].state_bits <= i_wr_data[STATE_BITS_W-1:0];
                if (i_wr_strb[1]) group_r[s][g].row_shift <= i_wr_data[8+:ROW_SHIFT_W];
              end
              GD_START_STATE: begin
                if (i_wr_strb[0]) group_r[s][g].start_state[7:0] <= i_wr_data[7:0];
                if (i_wr_strb[1]) group_r[s][g].start_state[15:8] <= i_wr_data[15:8];
                if (i_wr_strb[2]) group_r[s][g].start_state[23:16] <= i_wr_data[23:16];
              end
              GD_CLASS_MAP_LO: begin
                group_r[s][g].class_map[31:0] <=
                    merge(group_r[s][g].class_map[31:0], i_wr_data, i_wr_strb) & LINE_ALIGN_MASK;
              end
              GD_CLASS_MAP_HI: begin
                if (i_wr_strb[0]) group_r[s][g].class_map[ADDR_W-1:32] <= i_wr_data[7:0];
              end
              GD_MATCH_BASE_LO: begin
                group_r[s][g].match_base[31:0] <=
                    merge(group_r[s][g].match_base[31:0], i_wr_data, i_wr_strb) & WORD_ALIGN_MASK;
              end
              GD_MATCH_BASE_HI: begin
                if (i_wr_strb[0]) group_r[s][g].match_base[ADDR_W-1:32] <= i_wr_data[7:0];
              end
              GD_HOT_KEY: begin
                for (int r = 0; r < HOT_ROWS; r++) begin
                  if (i_wr_strb[r]) begin
                    group_r[s][g].hot_key[r] <= i_wr_data[HOT_KEY_STRIDE*r+:CLASS_W];
                  end
                end
              end
              default: ;
            endcase
            for (int r = 1; r < HOT_ROWS; r++) begin
              if (32'(i_wr_field) == GD_HOT_STATE + 4 * (r - 1)) begin
                if (i_wr_strb[0]) group_r[s][g].hot_state[r][7:0] <= i_wr_data[7:0];
                if (i_wr_strb[1]) group_r[s][g].hot_state[r][15:8] <= i_wr_data[15:8];
                if (i_wr_strb[2]) group_r[s][g].hot_state[r][23:16] <= i_wr_data[23:16];
                if (i_wr_strb[3]) group_r[s][g].hot_valid[r] <= i_wr_data[HOT_STATE_VALID];
              end
            end
          end
        end
      end
    end
  end

  // Hash the table bases one cycle behind, while the slot is still free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          base_hash_r[s][g] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          base_hash_r[s][g] <= line_hash(group_r[s][g].table_base[ADDR_W-1:LINE_OFFSET_W]);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        o_group_desc[s][g] = group_r[s][g];
        o_group_desc[s][g].base_hash = base_hash_r[s][g];
      end
    end
  end

  // Profiles of free slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        for (int p = 0; p < NUM_PROFILES; p++) begin
          profile_r[s][p] <= '0;
        end
      end
    end else if (i_profile_wr) begin
      for (int s = 0; s < NUM_VSLOTS; s++) begin
        for (int p = 0; p < NUM_PROFILES; p++) begin
          if (i_wr_slot == 1'(s) && i_wr_profile == PROFILE_W'(p)) begin
            if (i_wr_strb[0]) profile_r[s][p].groups[1:0] <= i_wr_data[7:0];
            if (i_wr_strb[1]) profile_r[s][p].groups[3:2] <= i_wr_data[15:8];
            if (i_wr_strb[2]) profile_r[s][p].count <= i_wr_data[PROFILE_COUNT_LSB+:3];
          end
        end
      end
    end
  end

  assign o_profile = profile_r;

  // Read images of the addressed group field and profile
  assign o_group_word = group_image(o_group_desc[i_rd_slot][i_rd_group], i_rd_field);
  assign o_profile_word = profile_image(profile_r[i_rd_slot][i_rd_profile]);

`ifndef SYNTHESIS
  // Slot registers change only while the slot is free
  for (genvar s = 0; s < NUM_VSLOTS; s++) begin : g_slot_check
    logic in_use;
    logic [NUM_GROUPS*$bits(group_desc_t)-1:0] groups_flat;
    logic [NUM_PROFILES*$bits(profile_t)-1:0] profiles_flat;
    assign in_use = (i_slot_state[s] != SLOT_FREE);
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      assign groups_flat[g*$bits(group_desc_t)+:$bits(group_desc_t)] = group_r[s][g];
    end
    for (genvar p = 0; p < NUM_PROFILES; p++) begin : g_profile
      assign profiles_flat[p*$bits(profile_t)+:$bits(profile_t)] = profile_r[s][p];
    end

    // Keep the last values by hand, because Verilator 5.052 loads the $past history of
    // every slot from slot 0
    logic past_in_use;
    logic [NUM_GROUPS*$bits(group_desc_t)-1:0] past_groups_flat;
    logic [NUM_PROFILES*$bits(profile_t)-1:0] past_profiles_flat;
    always_ff @(posedge i_clk) begin
      past_in_use        <= in_use;
      past_groups_flat   <= groups_flat;
      past_profiles_flat <= profiles_flat;
    end

    a_slot_frozen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use && past_in_use |->
        groups_flat == past_groups_flat && profiles_flat == past_profiles_flat)
    else $error("txd_ctrl_slot_regs: slot %0d registers written while in use", s);
  end
`endif

endmodule
