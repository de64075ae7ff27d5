// Bind the payload buffer cover points

bind txd_payload_buf txd_cover_payload_buf u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_win_req_valid(i_win_req_valid),
    .i_win_req_ready(o_win_req_ready),
    .i_win_req      (i_win_req)
);
