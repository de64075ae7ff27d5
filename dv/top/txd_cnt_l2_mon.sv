// MSHR occupancy monitor of one L2 bank

module txd_cnt_l2_mon
  import txd_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_req_valid,
    input logic         o_req_ready,
    input l2_req_t      i_req,
    input logic         o_mem_rd_valid,
    input logic         i_mem_rd_ready,
    input mem_rd_req_t  o_mem_rd,
    input logic         i_mem_rd_resp_valid,
    input logic         o_mem_rd_resp_ready,
    input mem_rd_resp_t i_mem_rd_resp
);

  // A request that waited at the input, until its line read shows whether it allocated
  typedef struct {
    line_addr_t      line;
    longint unsigned waited;
    longint unsigned waited_full;
    longint unsigned accepted;
  } candidate_t;

  localparam int ALLOC_WINDOW = 256;

  longint unsigned now;
  int unsigned outstanding;
  line_addr_t read_line[req_tag_t];
  int unsigned pending[line_addr_t];
  candidate_t candidates[$];
  longint unsigned waited;
  longint unsigned waited_full;
  bit presented;

  function automatic bit is_pending(line_addr_t line);
    return pending.exists(line) && pending[line] > 0;
  endfunction

  always @(posedge i_clk) begin
    now++;
    if (!i_rst_n) begin
      outstanding = 0;
      read_line.delete();
      pending.delete();
      candidates.delete();
      waited = 0;
      waited_full = 0;
      presented = 1'b0;
    end else begin
      int unsigned in_use;

      // Every MSHR whose line read waits to issue or is in flight is in use
      in_use = outstanding + (o_mem_rd_valid && !i_mem_rd_ready);
      txd_tb_pkg::txd_cnt_probe::l2_cycle(in_use, i_req_valid && !o_req_ready);
      if (i_req_valid && !o_req_ready) begin
        waited++;
        if (in_use >= L2_MSHRS) waited_full++;
      end

      // Keep a request that waited until its line read shows it was a miss that allocated
      if (i_req_valid && o_req_ready) begin
        if (waited > 0 && !is_pending(i_req.line)) begin
          candidates.push_back('{i_req.line, waited, waited_full, now});
        end
        waited = 0;
        waited_full = 0;
      end

      // Give a new line read to the oldest request of that line
      if (o_mem_rd_valid && !presented) begin
        foreach (candidates[i]) begin
          if (candidates[i].line == o_mem_rd.line) begin
            txd_tb_pkg::txd_cnt_probe::l2_allocated(candidates[i].waited, candidates[i].waited_full);
            candidates.delete(i);
            break;
          end
        end
      end
      presented = o_mem_rd_valid && !i_mem_rd_ready;
      while (candidates.size() > 0 && now - candidates[0].accepted > ALLOC_WINDOW) void'(candidates.pop_front());

      // Track the reads in flight by tag
      if (o_mem_rd_valid && i_mem_rd_ready) begin
        outstanding++;
        read_line[o_mem_rd.tag] = o_mem_rd.line;
        pending[o_mem_rd.line] = is_pending(o_mem_rd.line) ? pending[o_mem_rd.line] + 1 : 1;
      end
      if (i_mem_rd_resp_valid && o_mem_rd_resp_ready) begin
        if (outstanding == 0 || !read_line.exists(i_mem_rd_resp.tag)) begin
          txd_tb_pkg::tb_error($sformatf("%m: line returned with no read in flight"));
        end else begin
          outstanding--;
          pending[read_line[i_mem_rd_resp.tag]]--;
          read_line.delete(i_mem_rd_resp.tag);
        end
      end
    end
  end

endmodule

bind txd_l2_bank txd_cnt_l2_mon u_cnt_l2_mon (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_req_valid        (i_req_valid),
    .o_req_ready        (o_req_ready),
    .i_req              (i_req),
    .o_mem_rd_valid     (o_mem_rd_valid),
    .i_mem_rd_ready     (i_mem_rd_ready),
    .o_mem_rd           (o_mem_rd),
    .i_mem_rd_resp_valid(i_mem_rd_resp_valid),
    .o_mem_rd_resp_ready(o_mem_rd_resp_ready),
    .i_mem_rd_resp      (i_mem_rd_resp)
);
