// nh_vec_rowp_binds: attaches the checker of the row passes to every
// instance of the VEC stream engine.
bind nh_vec_eng nh_vec_rowp_chk u_nh_vec_rowp_chk (
    .clk          (clk),
    .rst          (rst),
    .abort_req    (abort_req),
    .k_row        (k_row),
    .run          (run_reg),
    .pois         (pois_reg),
    .rp_pass      (rp_pass),
    .pr_valid     (pr_valid),
    .red_in_ready (red_in_ready),
    .red_take     (red_take),
    .red_out_valid(red_out_valid),
    .red_out_tag  (red_out_tag),
    .row_valid    (row_valid)
);
