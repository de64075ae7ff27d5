// Bind the L1 bank cover points

bind txd_l1_bank txd_cover_l1_bank u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_valid),
    .i_fill     (i_fill),
    .i_fill_line(i_set == i_fill_set && tag_r[i_fill_set][i_fill_way].tag == i_tag
                 && tag_r[i_fill_set][i_fill_way].slot == i_slot)
);
