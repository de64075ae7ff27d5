// Cover points of the core

module txd_cover_core
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_arrival,
    input seg_desc_t   i_arrival_desc,
    input logic        i_start_fire,
    input seg_desc_t   i_start,
    input logic        i_finish_fire,
    input seg_finish_t i_finish,
    input logic        i_seg_free_fire,
    input seg_id_t     i_seg_free,

    input logic     i_writeback,
    input flow_id_t i_writeback_flow,

    input logic i_active_valid,
    input logic i_active_slot
);

  typedef enum int {
    SEG_WAITING,
    SEG_SCANNING,
    SEG_FINISHED
  } seg_state_e;

  // Segments in the block, by segment ID
  flow_id_t seg_flow[int];
  int unsigned seg_len[int];
  seg_state_e seg_state[int];

  bit arrival_while_parked;
  bit evict_while_pending;
  bit commit_mid_segment;
  logic active_valid_r;
  logic active_slot_r;

  function automatic bit has_segment(flow_id_t flow, seg_state_e state, bit one_byte);
    foreach (seg_state[id]) begin
      if (seg_flow[id] == flow && seg_state[id] == state && (!one_byte || seg_len[id] == 1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check for a flow that scans with a 1-byte segment of its own waiting behind
  function automatic bit scan_with_one_byte_behind();
    foreach (seg_state[id]) begin
      if (seg_state[id] == SEG_SCANNING && has_segment(seg_flow[id], SEG_WAITING, 1'b1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Follow every segment from its descriptor to its release
  always @(posedge i_clk) begin
    arrival_while_parked <= 1'b0;
    evict_while_pending <= 1'b0;
    commit_mid_segment <= 1'b0;
    if (!i_rst_n) begin
      seg_flow.delete();
      seg_len.delete();
      seg_state.delete();
      active_valid_r <= 1'b0;
      active_slot_r <= 1'b0;
    end else begin
      if (i_arrival) begin
        if (has_segment(i_arrival_desc.flow_id, SEG_SCANNING, 1'b0)
            && txd_cover_pkg::flow_parked(i_arrival_desc.flow_id)) begin
          arrival_while_parked <= 1'b1;
        end
        seg_flow[int'(i_arrival_desc.seg_id)] = i_arrival_desc.flow_id;
        seg_len[int'(i_arrival_desc.seg_id)] = int'(i_arrival_desc.len);
        seg_state[int'(i_arrival_desc.seg_id)] = SEG_WAITING;
      end
      if (i_start_fire && seg_state.exists(int'(i_start.seg_id))) begin
        seg_state[int'(i_start.seg_id)] = SEG_SCANNING;
      end
      if (i_finish_fire && seg_state.exists(int'(i_finish.seg_id))) begin
        seg_state[int'(i_finish.seg_id)] = SEG_FINISHED;
      end
      if (i_seg_free_fire) begin
        seg_flow.delete(int'(i_seg_free));
        seg_len.delete(int'(i_seg_free));
        seg_state.delete(int'(i_seg_free));
      end
      if (i_writeback && has_segment(i_writeback_flow, SEG_WAITING, 1'b0)) evict_while_pending <= 1'b1;

      // A COMMIT switches the active slot
      if (i_active_valid && active_valid_r && i_active_slot != active_slot_r
          && scan_with_one_byte_behind()) begin
        commit_mid_segment <= 1'b1;
      end
      active_valid_r <= i_active_valid;
      active_slot_r <= i_active_slot;
    end
  end

  cp_segment_arrives_while_parked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) arrival_while_parked);

  cp_context_evicted_while_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) evict_while_pending);

  cp_commit_mid_segment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_mid_segment);

endmodule
