// nh_vec_rowp_binds: attaches the checker of the row passes to every
// instance of the VEC stream engine.
bind nh_vec_eng nh_vec_rowp_chk u_nh_vec_rowp_chk (
    .clk         (clk),
    .rst         (rst),
    .abort_req   (abort_req),
    .k_row       (k_row),
    .k_att_p1    (k_att_p1),
    .run         (run_reg),
    .pr_valid    (pr_valid),
    .red_set     (u_rred.red_set),
    .red_in_ready(u_rred.red_in_ready),
    .red_take    (red_take),
    .take1       (take1),
    .take2       (take2),
    .cr_ln_take  (cr_ln_take),
    .rp_go       (rp_go),
    .rp_go1      (rp_go1),
    .row_valid   (row_valid)
);
