// Bind the MSHR cover points

bind txd_mshr txd_cover_mshr u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_park       (i_park),
    .i_park_id    (i_park_id),
    .i_alloc_valid(i_alloc_valid),
    .i_free_id    (o_free_id),
    .i_freeing    (wake_active_r && !remaining),
    .i_freeing_id (wake_id_r)
);
