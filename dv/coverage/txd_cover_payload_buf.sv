// Cover points of the payload buffer

module txd_cover_payload_buf
  import txd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] i_win_req_valid,
    input logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] i_win_req_ready,
    input win_req_t i_win_req[NUM_CLUSTERS][WIN_PORTS]
);

  bit row_cross;
  bit page_cross;

  // Find taken windows that run past a payload row or page
  always_comb begin
    row_cross  = 1'b0;
    page_cross = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int p = 0; p < WIN_PORTS; p++) begin
        if (i_win_req_valid[c][p] && i_win_req_ready[c][p]) begin
          if (int'(i_win_req[c][p].offset) + WINDOW_BYTES > PAGE_BYTES) page_cross = 1'b1;
          else if (int'(i_win_req[c][p].offset) % ROW_BYTES + WINDOW_BYTES > ROW_BYTES) row_cross = 1'b1;
        end
      end
    end
  end

  cp_window_crosses_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) row_cross);

  cp_window_crosses_page :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) page_cross);

endmodule
