// nh_vec_fnu_binds: attaches the checkers of the function evaluation unit,
// its working set and the function table's read port to every instance.
bind nh_vec_fnu nh_vec_fnu_chk #(
    .FNU_LAT(FNU_LAT)
) u_nh_vec_fnu_chk (
    .clk          (clk),
    .rst          (rst),
    .abort_req    (abort_req),
    .in_valid     (in_valid),
    .in_fn        (in_fn),
    .out_valid    (out_valid),
    .ws_req       (ws_req),
    .ws_regions   (ws_regions),
    .ws_held      (ws_held),
    .row_valid    (row_valid),
    .row_ready    (row_ready),
    .row_fn       (row_fn),
    .row_x        (row_x),
    .row_out_valid(row_out_valid),
    .ft_rd_valid  (ft_rd_valid),
    .ft_rd_ready  (ft_rd_ready),
    .ft_rd_rvalid (ft_rd_rvalid),
    .rf_grant     (rf_grant),
    .row_grant    (row_grant),
    .rf_due       (rf_due),
    .row_due      (row_due)
);
bind nh_vec_ftws nh_vec_ftws_chk #(
    .CNT_W(CNT_W)
) u_nh_vec_ftws_chk (
    .clk      (clk),
    .rst      (rst),
    .tag_v    (tag_v_reg),
    .tag_g0   (tag_g_reg[0]),
    .tag_g1   (tag_g_reg[1]),
    .need     (need_reg),
    .held     (held_now),
    .ws_ready (ws_ready),
    .fill     (fill_reg),
    .fill_slot(fill_slot_reg),
    .iss      (iss_reg),
    .rd_valid (rd_valid),
    .wr_en    (wr_en),
    .wr_slot  (wr_word[SEG_W])
);
bind nh_vec_ftab nh_vec_ftab_rd_chk u_nh_vec_ftab_rd_chk (
    .clk         (clk),
    .rst         (rst),
    .ft_rd_valid (ft_rd_valid),
    .ft_rd_ready (ft_rd_ready),
    .ft_rd_rvalid(ft_rd_rvalid),
    .ld_start    (ld_start),
    .ld_busy     (ld_busy),
    .ram_we      (wr_valid_reg)
);
