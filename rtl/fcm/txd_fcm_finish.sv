// Thread completion and segment finish

module txd_fcm_finish
  import txd_pkg::*;
  import txd_fcm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_ready,
    input  logic                           i_sweep,
    input  logic         [SWEEP_ROW_W-1:0] i_sweep_row,
    input  logic                           i_done_valid,
    output logic                           o_done_ready,
    input  thread_done_t                   i_done,
    input  logic                           i_info_valid,
    input  ctx_idx_t                       i_info_idx,
    input  seg_info_t                      i_info,
    input  logic                           i_fin_valid,
    output logic                           o_fin_ready,
    input  fin_t                           i_fin,
    output logic                           o_save_valid,
    output ctx_idx_t                       o_save_idx,
    output gidx_t                          o_save_gidx,
    output state_t                         o_save_state,
    output ctx_idx_t                       o_close_idx,
    output logic                           o_idle_valid,
    output logic                           o_unbind_valid,
    output logic                           o_unbind_slot,
    output logic                           o_finish_valid,
    input  logic                           i_finish_ready,
    output seg_finish_t                    o_finish,
    input  group_desc_t                    i_group_desc  [NUM_VSLOTS][NUM_GROUPS]
);

  localparam int DONE_FIN_DEPTH = 4;
  localparam int DONE_FIN_LEVEL_W = $clog2(DONE_FIN_DEPTH + 1);
  localparam int DONE_FIN_FIRST = 2;

  logic d1_valid_r;
  // Saving a state needs neither the sequence nor the end offset of the completion
  /* verilator lint_off UNUSEDSIGNAL */
  thread_done_t d1_r;
  /* verilator lint_on UNUSEDSIGNAL */
  seg_info_t d1_info;
  done_row_t done_rdata;
  done_row_t done_cur;
  done_row_t done_new;
  gmask_t d1_done;
  gmask_t d1_seen;
  gmask_t d1_left;
  logic done_last_valid_r;
  set_t done_last_set_r;
  done_row_t done_last_row_r;
  state_t d1_start_state;
  logic d1_last;
  fin_t d1_fin;
  logic dfin_valid;
  logic dfin_in_ready;
  fin_t dfin;
  logic [DONE_FIN_LEVEL_W-1:0] dfin_level;
  logic prefer_fin_r;
  logic pick_done;
  logic pick_fin;
  fin_t pick;
  logic out_valid_r;
  seg_finish_t out_r;
  logic out_load;

  // Accept completions while the finish queue has room
  assign o_done_ready = i_ready && (32'(dfin_level) + 32'(d1_valid_r)) < DONE_FIN_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      done_last_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= i_done_valid && o_done_ready;
      done_last_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_done_valid && o_done_ready) begin
      d1_r <= i_done;
    end
  end

  // Segment facts, written at segment start
  txd_ram_1r1w #(
      .WIDTH($bits(seg_info_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_info_ram (
      .i_clk  (i_clk),
      .i_we   (i_info_valid),
      .i_waddr(i_info_idx),
      .i_wdata(i_info),
      .i_re   (i_done_valid && o_done_ready),
      .i_raddr(i_done.ctx_idx),
      .o_rdata(d1_info)
  );

  // Save the group state, the start state after an error
  assign d1_start_state = i_group_desc[d1_info.slot][d1_info.groups[d1_r.gidx]].start_state;
  assign o_save_valid = d1_valid_r;
  assign o_save_idx = d1_r.ctx_idx;
  assign o_save_gidx = d1_r.gidx;
  assign o_save_state = d1_r.err ? d1_start_state : d1_r.state;

  // Groups done so far, one row per set, cleared by the segment's last group
  txd_ctx_sweep_ram #(
      .WIDTH($bits(done_row_t))
  ) u_done_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sweep    (i_sweep),
      .i_sweep_row(i_sweep_row),
      .i_we       (d1_valid_r),
      .i_waddr    (idx_set(d1_r.ctx_idx)),
      .i_wdata    (done_new),
      .i_re       (i_done_valid && o_done_ready),
      .i_raddr    (idx_set(i_done.ctx_idx)),
      .o_rdata    (done_rdata)
  );

  // Forward the row written in the previous cycle, which the read missed
  always_comb begin
    done_cur = done_rdata;
    if (done_last_valid_r && done_last_set_r == idx_set(d1_r.ctx_idx)) begin
      done_cur = done_last_row_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d1_valid_r) begin
      done_last_set_r <= idx_set(d1_r.ctx_idx);
      done_last_row_r <= done_new;
    end
  end

  // Mark the group done and finish the segment with its last group
  assign d1_done = done_cur[idx_way(d1_r.ctx_idx)];
  assign d1_seen = d1_done | (gmask_t'(1) << d1_r.gidx);
  assign d1_left = d1_info.mask & ~d1_seen;
  assign d1_last = d1_valid_r && d1_left == '0;

  always_comb begin
    done_new = done_cur;
    done_new[idx_way(d1_r.ctx_idx)] = (d1_left == '0) ? '0 : d1_seen;
  end
  assign d1_fin.flow_id = d1_r.flow_id;
  assign d1_fin.seg_id = d1_r.seg_id;
  assign d1_fin.ctx_idx = d1_r.ctx_idx;
  assign d1_fin.flow_end = d1_info.flow_end;
  assign d1_fin.slot = d1_info.slot;
  assign d1_fin.holds_ctx = 1'b1;

  txd_fifo #(
      .WIDTH($bits(fin_t)),
      .DEPTH(DONE_FIN_DEPTH)
  ) u_done_fin_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (d1_last),
      .o_in_ready (dfin_in_ready),
      .i_in_data  (d1_fin),
      .o_out_valid(dfin_valid),
      .i_out_ready(pick_done),
      .o_out_data (dfin),
      .o_level    (dfin_level)
  );

  // Alternate between completed and unscanned segments. Completed segments go
  // first once two are waiting, so that completions are never held back behind
  // segments that the start stages finish.
  assign out_load = i_ready && (!out_valid_r || i_finish_ready);
  assign pick_done = out_load && dfin_valid &&
      (!prefer_fin_r || !i_fin_valid || 32'(dfin_level) >= DONE_FIN_FIRST);
  assign pick_fin = out_load && i_fin_valid && !pick_done;
  assign o_fin_ready = pick_fin;
  assign pick = pick_done ? dfin : i_fin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      prefer_fin_r <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_r <= pick_done || pick_fin;
      end
      if (pick_done) begin
        prefer_fin_r <= 1'b1;
      end else if (pick_fin) begin
        prefer_fin_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_done || pick_fin) begin
      out_r.flow_id <= pick.flow_id;
      out_r.seg_id  <= pick.seg_id;
    end
  end

  assign o_finish_valid = out_valid_r;
  assign o_finish = out_r;

  // End the flow and release the scan hold as the finish is queued
  assign o_close_idx = pick.ctx_idx;
  assign o_idle_valid = (pick_done || pick_fin) && pick.holds_ctx;
  assign o_unbind_valid = (pick_done || pick_fin) && pick.flow_end;
  assign o_unbind_slot = pick.slot;

`ifndef SYNTHESIS
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid && !o_done_ready |=> i_done_valid && $stable(
      i_done
  ))
  else $error("txd_fcm_finish: completion changed while stalled");
  a_fin_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fin_valid && !o_fin_ready |=> i_fin_valid && $stable(
      i_fin
  ))
  else $error("txd_fcm_finish: unscanned finish changed while stalled");
  a_finish_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_finish_valid && !i_finish_ready |=> o_finish_valid && $stable(
      o_finish
  ))
  else $error("txd_fcm_finish: finish changed while stalled");
  a_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d1_valid_r |-> d1_info.mask[d1_r.gidx] && !d1_done[d1_r.gidx])
  else $error("txd_fcm_finish: completion of a group that is not scanning");
  a_info_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_info_valid |-> !(d1_valid_r && d1_r.ctx_idx == i_info_idx) &&
      !(i_done_valid && o_done_ready && i_done.ctx_idx == i_info_idx))
  else $error("txd_fcm_finish: segment start on a context still scanning");
  a_closed_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_ready |-> !o_done_ready && !o_fin_ready && !o_finish_valid)
  else $error("txd_fcm_finish: transfer taken before the sweep finished");
  a_dfin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d1_last |-> dfin_in_ready)
  else $error("txd_fcm_finish: finish queue overflow");
`endif

endmodule
