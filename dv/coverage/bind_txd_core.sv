// Bind the core cover points

bind txd_core txd_cover_core u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_arrival       (u_ingress.desc_we),
    .i_arrival_desc  (u_ingress.desc_wdata),
    .i_start_fire    (start_valid && start_ready),
    .i_start         (start),
    .i_finish_fire   (finish_valid && finish_ready),
    .i_finish        (finish),
    .i_seg_free_fire (i_seg_free_valid && o_seg_free_ready),
    .i_seg_free      (i_seg_free),
    .i_writeback     (u_fcm.u_cache.u_lookup.o_writeback),
    .i_writeback_flow(u_fcm.u_cache.u_lookup.o_writeback_flow),
    .i_active_valid  (active_valid),
    .i_active_slot   (active_slot)
);
