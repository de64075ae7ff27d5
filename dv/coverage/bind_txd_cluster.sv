// Bind the cluster cover points

bind txd_cluster txd_cover_cluster u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_create_fire  (create_fire),
    .i_free_entry   (free_entry),
    .i_create       (i_create),
    .i_group_desc   (i_group_desc),
    .i_parked       (parked),
    .i_s5_we        (s5_we),
    .i_result       (result),
    .i_s5_wsvec     (s5_wsvec),
    .i_s5_push      (s5_push),
    .i_s5_rec       (s5_rec),
    .i_wake_fire    (wake_fire),
    .i_wake         (wake),
    .i_wake_wsvec   (wake_wsvec),
    .i_wake_push    (wake_push),
    .i_wake_rec     (wake_rec)
);
