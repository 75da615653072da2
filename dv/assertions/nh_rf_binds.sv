// nh_rf_binds: attaches the register-file cell checkers to every
// nh_cg_reg and nh_rf_1r1w instance, by module name. (nh_fifo_rf carries the
// nh_fifo_flop checker, bound in nh_common_binds.)
bind nh_cg_reg nh_cg_reg_chk #(
    .W(W)
) u_nh_cg_reg_chk (
    .clk(clk),
    .en (en),
    .d  (d),
    .q  (q)
);

bind nh_rf_1r1w nh_rf_1r1w_chk #(
    .WORDS(WORDS),
    .W    (W)
) u_nh_rf_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
