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

  localparam int BEAT_IDX_W = 11;
  localparam int MAX_ROWS = 1024;
  localparam int BYTES_W = 17;

  logic                       in_packet_r;
  logic      [BEAT_IDX_W-1:0] beat_idx_r;
  page_t                      cur_page_r;
  page_t                      first_page_r;
  page_t                      second_page_r;
  logic      [   BYTES_W-1:0] bytes_r;
  logic                       malformed_r;
  in_tuser_t                  user_r;

  in_tuser_t                  user;
  logic      [BEAT_IDX_W-1:0] beat_idx;
  logic                       row_kept;
  logic                       row_written;
  logic                       new_page;
  logic                       page_ok;
  logic                       last_ok;
  logic                       fire;
  logic                       contiguous;
  logic      [           6:0] beat_bytes;
  logic                       beat_malformed;
  logic      [   BYTES_W-1:0] bytes_total;
  logic                       truncated;
  page_t                      row_page;
  page_t                      first_page;
  page_t                      second_page;
  offset_t                    seg_len;
  logic                       malformed;

  // Beat position within the packet
  assign beat_idx = in_packet_r ? beat_idx_r : '0;
  assign user = in_packet_r ? user_r : i_beat_user;
  assign row_kept = (beat_idx < BEAT_IDX_W'(MAX_ROWS));

  // An empty last beat writes no row, so the page count follows the length
  assign row_written = row_kept && !(i_beat_last && (i_beat_keep == '0));
  assign new_page = row_written && (beat_idx[ROW_W-1:0] == '0);

  // Byte count of a beat up to its highest TKEEP bit
  always_comb begin
    beat_bytes = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (i_beat_keep[i]) beat_bytes = 7'(i + 1);
    end
  end

  assign contiguous = ((i_beat_keep[KEEP_W-1:1] & ~i_beat_keep[KEEP_W-2:0]) == '0);
  assign beat_malformed = !contiguous || (!i_beat_last && (i_beat_keep != '1));

  // Length so far, with a middle beat counted whole
  always_comb begin
    bytes_total = in_packet_r ? bytes_r : '0;
    if (row_kept) begin
      bytes_total = bytes_total + (i_beat_last ? BYTES_W'(beat_bytes) : BYTES_W'(ROW_BYTES));
    end
  end

  assign truncated = (bytes_total > BYTES_W'(MAX_SEG_BYTES));
  assign seg_len = truncated ? offset_t'(MAX_SEG_BYTES) : offset_t'(bytes_total);
  assign malformed = (in_packet_r && malformed_r) || beat_malformed;

  // Resources the beat needs before it can be taken
  assign page_ok = !new_page || i_page_valid;
  assign last_ok = !i_beat_last || (i_seg_valid && i_arrival_ready);
  assign o_beat_ready = page_ok && last_ok && (!row_written || i_pb_wr_ready);
  assign fire = i_beat_valid && o_beat_ready;

  // Page of this row
  assign row_page = new_page ? i_page : cur_page_r;
  assign first_page = (beat_idx == '0) ? i_page : first_page_r;

  // A segment that fits one page names its first page again as its second,
  // so a window running past its end never reads another segment's page.
  always_comb begin
    second_page = second_page_r;
    if (beat_idx == '0) second_page = i_page;
    if (new_page && (beat_idx == BEAT_IDX_W'(ROWS_PER_PAGE))) second_page = i_page;
  end

  // Row write
  assign o_pb_wr_valid = i_beat_valid && row_written && page_ok && last_ok;
  always_comb begin
    o_pb_wr = '0;
    o_pb_wr.page = row_page;
    o_pb_wr.row = beat_idx[ROW_W-1:0];
    o_pb_wr.data = i_beat_data;
  end

  // Link the previous page to a new one
  assign o_page_pop = fire && new_page;
  assign o_pb_link_wr_valid = fire && new_page && (beat_idx != '0);
  always_comb begin
    o_pb_link_wr = '0;
    o_pb_link_wr.page = cur_page_r;
    o_pb_link_wr.next = i_page;
  end

  // Descriptor and arrival at the last beat
  assign o_seg_pop = fire && i_beat_last;
  assign o_desc_we = fire && i_beat_last;
  // The arrival is a push with the last beat, because the row write can be
  // held for a cycle after the table has room.
  assign o_arrival_valid = fire && i_beat_last;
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
  assign o_err_malformed = o_desc_we && malformed;
  assign o_err_oversize  = o_desc_we && truncated;
  assign o_err_zero_len  = o_desc_we && (bytes_total == '0) && !i_beat_noscan;

  // Packet state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      beat_idx_r <= '0;
      bytes_r <= '0;
      malformed_r <= 1'b0;
    end else if (fire) begin
      in_packet_r <= !i_beat_last;
      bytes_r <= bytes_total;
      malformed_r <= malformed;
      if (row_kept) begin
        beat_idx_r <= beat_idx + 1'b1;
      end else begin
        beat_idx_r <= beat_idx;
      end
    end
  end

  // Pages and TUSER of the open packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_page_r <= '0;
      first_page_r <= '0;
      second_page_r <= '0;
      user_r <= '0;
    end else if (fire) begin
      user_r <= user;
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
  a_row_write_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pb_wr_valid && i_pb_wr_ready) == (fire && row_written))
  else $error("txd_ingress_seg: row write and beat out of step");
  a_second_page_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_we && (bytes_total <= BYTES_W'(PAGE_BYTES)) |-> (o_desc.second_page == o_desc.first_page))
  else $error("txd_ingress_seg: single-page segment with a stray second page");
  a_len_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bytes_total <= BYTES_W'(MAX_ROWS * ROW_BYTES))
  else $error("txd_ingress_seg: length past the kept rows");
`endif

endmodule
