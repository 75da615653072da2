// nh_topk_cov_binds: attaches the top-k selector's cover points to every
// nh_topk instance, with the instance's own state and source codes.
bind nh_topk nh_topk_cov #(
    .SEL_CMPS (SEL_CMPS),
    .S_DECIDE (S_DECIDE),
    .S_PASS   (S_PASS),
    .SRC_A    (SRC_A),
    .SRC_B    (SRC_B),
    .BAD_LIMIT(BAD_LIMIT)
) u_nh_topk_cov (
    .clk     (clk),
    .rst     (rst),
    .start   (start),
    .done    (done),
    .keep_all(keep_all),
    .st      (st_reg),
    .src     (src_reg),
    .bad     (u_search.bad_reg),
    .c_fin   (c_fin),
    .c_eq    (c_eq_reg),
    .keep_eq (keep_eq),
    .erem    (erem_reg)
);
