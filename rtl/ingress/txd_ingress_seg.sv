// Ingress segment builder

module txd_ingress_seg
  import txd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Input beats after the skid register
    input  logic                       i_beat_valid,
    output logic                       o_beat_ready,
    input  logic        [STREAM_W-1:0] i_beat_data,
    input  logic        [  KEEP_W-1:0] i_beat_keep,
    input  logic                       i_beat_last,
    input  logic                       i_beat_noscan,
    input  in_tuser_t                  i_beat_user,
    // Page and descriptor free lists
    input  logic                       i_page_valid,
    output logic                       o_page_pop,
    input  page_t                      i_page,
    input  logic                       i_seg_valid,
    output logic                       o_seg_pop,
    input  seg_id_t                    i_seg_id,
    // Payload rows and page links
    output logic                       o_pb_wr_valid,
    input  logic                       i_pb_wr_ready,
    output pb_wr_t                     o_pb_wr,
    output logic                       o_pb_link_wr_valid,
    output pb_link_wr_t                o_pb_link_wr,
    // Descriptor write and arrival to the pending-flow table
    output logic                       o_desc_we,
    output seg_desc_t                  o_desc,
    output logic                       o_arrival_valid,
    input  logic                       i_arrival_ready,
    output logic                       o_err_malformed,
    output logic                       o_err_oversize,
    output logic                       o_err_zero_len
);

  localparam int ROW_IDX_W = 11;
  localparam int MAX_ROWS = 1024;
  localparam int BYTES_W = 17;
  localparam int FILL_W = $clog2(KEEP_W);

  logic                      in_packet_r;
  logic      [ROW_IDX_W-1:0] rows_r;
  logic      [   FILL_W-1:0] fill_r;
  logic      [ STREAM_W-1:0] carry_r;
  logic                      split_r;
  page_t                     cur_page_r;
  page_t                     first_page_r;
  page_t                     second_page_r;
  logic      [  BYTES_W-1:0] bytes_r;
  logic                      malformed_r;
  in_tuser_t                 user_r;

  in_tuser_t                 user;
  logic                      row_kept;
  logic      [   KEEP_W-1:0] hold_mask;
  logic      [   KEEP_W-1:0] reach_mask;
  logic      [   KEEP_W-1:0] wrap_mask;
  logic                      merge;
  logic                      row_full;
  logic                      split;
  logic                      row_out;
  logic      [ STREAM_W-1:0] rotate_stage   [FILL_W+1];
  logic      [ STREAM_W-1:0] rotated;
  logic      [ STREAM_W-1:0] merged;
  logic      [ STREAM_W-1:0] carry_nxt;
  logic      [          6:0] beat_bytes;
  logic      [          6:0] add_bytes;
  logic      [          6:0] fill_sum;
  logic                      new_page;
  logic                      page_ok;
  logic                      last_ok;
  logic                      resources_ok;
  logic                      advance;
  logic                      fire;
  logic                      packet_end;
  logic                      contiguous;
  logic                      beat_malformed;
  logic      [  BYTES_W-1:0] bytes_total;
  logic                      truncated;
  page_t                     row_page;
  page_t                     first_page;
  page_t                     second_page;
  offset_t                   seg_len;
  logic                      malformed;

  // The kept bytes of every beat are packed into rows without gaps, so a
  // segment is stored as full rows and one last partial row. Bytes that do not
  // yet fill a row wait in the carry register. Only a malformed packet leaves
  // bytes there between beats, because every other beat but the last is full.
  assign user = in_packet_r ? user_r : i_beat_user;
  assign row_kept = (rows_r < ROW_IDX_W'(MAX_ROWS));
  assign merge = row_kept && !split_r;

  // Byte count of a beat up to its highest TKEEP bit
  always_comb begin
    beat_bytes = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (i_beat_keep[i]) beat_bytes = 7'(i + 1);
    end
  end

  assign contiguous = ((i_beat_keep[KEEP_W-1:1] & ~i_beat_keep[KEEP_W-2:0]) == '0);
  assign beat_malformed = !contiguous || (!i_beat_last && (i_beat_keep != '1));

  // Decode the carry level into byte masks
  // Testing TKEEP against masks of the registered level keeps the byte count
  // and its adder off the input ready path.
  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      hold_mask[i]  = (i < int'(fill_r));
      reach_mask[i] = (i + int'(fill_r) >= KEEP_W - 1);
      wrap_mask[i]  = (i + int'(fill_r) >= KEEP_W);
    end
  end

  // Find full rows and a last beat that completes two
  assign row_full = merge && ((i_beat_keep & reach_mask) != '0);
  assign split = i_beat_last && merge && ((i_beat_keep & wrap_mask) != '0);
  assign row_out = row_kept && (row_full || (i_beat_last && ((fill_r != '0) || (i_beat_keep != '0))));

  // Rotate the beat up by the carry level
  assign rotate_stage[0] = i_beat_data;
  for (genvar s = 0; s < FILL_W; s++) begin : g_rotate
    localparam int SHIFT = 8 << s;
    assign rotate_stage[s+1] = fill_r[s] ?
        {rotate_stage[s][STREAM_W-1-SHIFT:0], rotate_stage[s][STREAM_W-1-:SHIFT]} : rotate_stage[s];
  end
  assign rotated = rotate_stage[FILL_W];

  // Join the carry and the beat
  always_comb begin
    for (int b = 0; b < KEEP_W; b++) begin
      merged[8*b+:8]    = hold_mask[b] ? carry_r[8*b+:8] : rotated[8*b+:8];
      carry_nxt[8*b+:8] = (hold_mask[b] && !row_full) ? carry_r[8*b+:8] : rotated[8*b+:8];
    end
  end

  assign add_bytes = merge ? beat_bytes : '0;
  assign fill_sum = 7'(fill_r) + add_bytes;

  // Add up the length so far
  assign bytes_total = bytes_r + BYTES_W'(add_bytes);
  assign truncated = (bytes_total > BYTES_W'(MAX_SEG_BYTES));
  assign seg_len = truncated ? offset_t'(MAX_SEG_BYTES) : offset_t'(bytes_total);
  assign malformed = malformed_r || beat_malformed;

  // Resources the step needs before it can be taken
  // The beat that completes two rows is held for one cycle, while the first
  // of them is written.
  assign new_page = row_out && (rows_r[ROW_W-1:0] == '0);
  assign page_ok = !new_page || i_page_valid;
  assign last_ok = !i_beat_last || (i_seg_valid && i_arrival_ready);
  assign resources_ok = page_ok && last_ok && (!row_out || i_pb_wr_ready);
  assign o_beat_ready = resources_ok && !split;
  assign advance = i_beat_valid && resources_ok;
  assign fire = i_beat_valid && o_beat_ready;
  assign packet_end = fire && i_beat_last;

  // Page of this row
  assign row_page = new_page ? i_page : cur_page_r;
  assign first_page = (rows_r == '0) ? i_page : first_page_r;

  // A segment that fits one page names its first page again as its second,
  // so a window running past its end never reads another segment's page.
  always_comb begin
    second_page = second_page_r;
    if (rows_r == '0) second_page = i_page;
    if (new_page && (rows_r == ROW_IDX_W'(ROWS_PER_PAGE))) second_page = i_page;
  end

  // Row write
  assign o_pb_wr_valid = i_beat_valid && row_out && page_ok && last_ok;
  always_comb begin
    o_pb_wr = '0;
    o_pb_wr.page = row_page;
    o_pb_wr.row = rows_r[ROW_W-1:0];
    o_pb_wr.data = merged;
  end

  // Link the previous page to a new one
  assign o_page_pop = advance && new_page;
  assign o_pb_link_wr_valid = advance && new_page && (rows_r != '0);
  always_comb begin
    o_pb_link_wr = '0;
    o_pb_link_wr.page = cur_page_r;
    o_pb_link_wr.next = i_page;
  end

  // Descriptor and arrival at the last beat
  assign o_seg_pop = packet_end;
  assign o_desc_we = packet_end;
  // The arrival is a push with the last beat, because the row write can be
  // held for a cycle after the table has room.
  assign o_arrival_valid = packet_end;
  // A no-scan segment takes the malformed path, which skips the scan and
  // still applies its flow flags; the malformed count follows TKEEP only.
  always_comb begin
    o_desc = '0;
    o_desc.seg_id = i_seg_id;
    o_desc.flow_id = user.flow_id;
    o_desc.svc = user.svc;
    o_desc.flow_start = user.flow_start;
    o_desc.flow_end = user.flow_end;
    o_desc.len = seg_len;
    o_desc.first_page = first_page;
    o_desc.second_page = second_page;
    o_desc.malformed = malformed || (i_beat_last && i_beat_noscan);
    o_desc.truncated = truncated;
  end

  // Error pulses
  // A malformed packet with no kept bytes is not a zero-length packet.
  assign o_err_malformed = o_desc_we && malformed;
  assign o_err_oversize  = o_desc_we && truncated;
  assign o_err_zero_len  = o_desc_we && (bytes_total == '0) && !malformed && !i_beat_noscan;

  // Packet state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      user_r <= '0;
    end else if (fire) begin
      in_packet_r <= !i_beat_last;
      user_r <= user;
    end
  end

  // Rows, carry and length, cleared at the end of each packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_r <= '0;
      fill_r <= '0;
      split_r <= 1'b0;
      bytes_r <= '0;
      malformed_r <= 1'b0;
    end else if (packet_end) begin
      rows_r <= '0;
      fill_r <= '0;
      split_r <= 1'b0;
      bytes_r <= '0;
      malformed_r <= 1'b0;
    end else if (advance) begin
      rows_r <= rows_r + ROW_IDX_W'(row_out);
      fill_r <= fill_sum[FILL_W-1:0];
      split_r <= split;
      bytes_r <= bytes_total;
      malformed_r <= malformed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      carry_r <= carry_nxt;
    end
  end

  // Pages of the open packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_page_r <= '0;
      first_page_r <= '0;
      second_page_r <= '0;
    end else if (advance) begin
      if (new_page) begin
        cur_page_r <= i_page;
      end
      first_page_r  <= first_page;
      second_page_r <= second_page;
    end
  end

`ifndef SYNTHESIS
  a_pb_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pb_wr_valid && !i_pb_wr_ready |=> o_pb_wr_valid && $stable(
      o_pb_wr
  ))
  else $error("txd_ingress_seg: row write changed while stalled");
  a_arrival_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arrival_valid && !i_arrival_ready |=> o_arrival_valid)
  else $error("txd_ingress_seg: arrival withdrawn");
  a_arrival_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arrival_valid |-> i_arrival_ready)
  else $error("txd_ingress_seg: arrival pushed without room");
  a_page_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_page_pop |-> i_page_valid)
  else $error("txd_ingress_seg: page taken from an empty free list");
  a_seg_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seg_pop |-> i_seg_valid)
  else $error("txd_ingress_seg: descriptor taken from an empty free list");
  a_row_write_with_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pb_wr_valid && i_pb_wr_ready) == (advance && row_out))
  else $error("txd_ingress_seg: row write and beat out of step");
  a_split_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) split_r |-> i_beat_valid && i_beat_last)
  else $error("txd_ingress_seg: beat withdrawn between its two rows");
  a_carry_malformed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r != '0 |-> in_packet_r && malformed_r)
  else $error("txd_ingress_seg: bytes carried over in a packet that is not malformed");
  a_fill_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> row_full == (fill_sum >= 7'(ROW_BYTES)) &&
      split == (i_beat_last && fill_sum > 7'(ROW_BYTES)))
  else $error("txd_ingress_seg: row decision differs from the byte count");
  a_second_page_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_we && (bytes_total <= BYTES_W'(PAGE_BYTES)) |-> (o_desc.second_page == o_desc.first_page))
  else $error("txd_ingress_seg: single-page segment with a stray second page");
  a_len_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bytes_total < BYTES_W'((MAX_ROWS + 1) * ROW_BYTES))
  else $error("txd_ingress_seg: length past the kept rows");
`endif

endmodule
