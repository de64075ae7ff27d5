// MSHR occupancy monitor of one L2 bank

module txd_cnt_l2_mon
  import txd_pkg::*;
#(
    parameter int PORT_W = 3
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_req_valid,
    input logic                      o_req_ready,
    input l2_req_t                   i_req,
    input logic         [PORT_W-1:0] i_req_port,
    input logic                      o_resp_valid,
    input logic                      i_resp_ready,
    input l2_resp_t                  o_resp,
    input logic         [PORT_W-1:0] o_resp_port,
    input logic                      o_mem_rd_valid,
    input logic                      i_mem_rd_ready,
    input mem_rd_req_t               o_mem_rd,
    input logic                      i_mem_rd_resp_valid,
    input logic                      o_mem_rd_resp_ready,
    input mem_rd_resp_t              i_mem_rd_resp
);

  // An MSHR may free in the cycle after the last answer for its line
  localparam int RELEASE_LAG = 2;

  longint unsigned now;
  int unsigned outstanding;
  line_addr_t read_line[req_tag_t];

  // Requests taken and not yet answered, by requester port and tag, and the lines they ask for
  longint open_request[longint][$];
  int unsigned open_line[longint];
  longint unsigned closed_at[$];

  function automatic longint request_key(logic [PORT_W-1:0] port, req_tag_t tag);
    return (longint'(port) << REQ_TAG_W) | longint'(tag);
  endfunction

  function automatic longint line_key(l2_req_t req);
    return (longint'(req.line) << 1) | longint'(req.slot);
  endfunction

  always @(posedge i_clk) begin
    now++;
    if (!i_rst_n) begin
      outstanding = 0;
      read_line.delete();
      open_request.delete();
      open_line.delete();
      closed_at.delete();
    end else begin
      int unsigned in_use;
      int unsigned may_use;

      // Count the MSHRs that the ports show in use for certain, and those that may be
      in_use = outstanding + (o_mem_rd_valid && !i_mem_rd_ready);
      while (closed_at.size() > 0 && now - closed_at[0] > RELEASE_LAG) void'(closed_at.pop_front());
      may_use = open_line.num() + closed_at.size();
      if (may_use < in_use) may_use = in_use;
      txd_tb_pkg::txd_cnt_probe::l2_cycle(in_use, may_use, i_req_valid && !o_req_ready);

      // Open a line for each request taken
      if (i_req_valid && o_req_ready) begin
        longint line = line_key(i_req);
        open_request[request_key(i_req_port, i_req.tag)].push_back(line);
        open_line[line] = open_line.exists(line) ? open_line[line] + 1 : 1;
        txd_tb_pkg::txd_cnt_probe::l2_requests++;
      end

      // Close it once its last request is answered
      if (o_resp_valid && i_resp_ready) begin
        longint request = request_key(o_resp_port, o_resp.tag);
        if (!open_request.exists(request) || open_request[request].size() == 0) begin
          txd_tb_pkg::tb_error($sformatf("%m: answer to port %0d tag %0d, which has no request open", o_resp_port,
                                         o_resp.tag));
        end else begin
          longint line = open_request[request].pop_front();
          txd_tb_pkg::txd_cnt_probe::l2_answers++;
          if (open_request[request].size() == 0) open_request.delete(request);
          if (--open_line[line] == 0) begin
            open_line.delete(line);
            closed_at.push_back(now);
          end
        end
      end

      // Track the line reads in flight by tag
      if (o_mem_rd_valid && i_mem_rd_ready) begin
        outstanding++;
        read_line[o_mem_rd.tag] = o_mem_rd.line;
      end
      if (i_mem_rd_resp_valid && o_mem_rd_resp_ready) begin
        if (outstanding == 0 || !read_line.exists(i_mem_rd_resp.tag)) begin
          txd_tb_pkg::tb_error($sformatf("%m: line returned with no read in flight"));
        end else begin
          outstanding--;
          read_line.delete(i_mem_rd_resp.tag);
        end
      end
    end
  end

endmodule

bind txd_l2_bank txd_cnt_l2_mon #(
    .PORT_W(PORT_W)
) u_cnt_l2_mon (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_req_valid        (i_req_valid),
    .o_req_ready        (o_req_ready),
    .i_req              (i_req),
    .i_req_port         (i_req_port),
    .o_resp_valid       (o_resp_valid),
    .i_resp_ready       (i_resp_ready),
    .o_resp             (o_resp),
    .o_resp_port        (o_resp_port),
    .o_mem_rd_valid     (o_mem_rd_valid),
    .i_mem_rd_ready     (i_mem_rd_ready),
    .o_mem_rd           (o_mem_rd),
    .i_mem_rd_resp_valid(i_mem_rd_resp_valid),
    .o_mem_rd_resp_ready(o_mem_rd_resp_ready),
    .i_mem_rd_resp      (i_mem_rd_resp)
);
