// nh_cp_lockstep_binds: attaches the lockstep comparator checker to every
// nh_cp_lscmp instance (the checkers of the two nh_cmdproc copies are bound
// by nh_cmdproc_binds).
bind nh_cp_lscmp nh_cp_lscmp_chk u_nh_cp_lscmp_chk (
    .clk         (clk),
    .rst         (rst),
    .cmp_en      (cmp_en),
    .mm_reg      (mm_reg),
    .inj_pend_reg(inj_pend_reg),
    .inj_grp_reg (inj_grp_reg),
    .ls_inj_done (ls_inj_done),
    .flt_valid   (flt_valid),
    .flt_src     (flt_src),
    .flt_info    (flt_info)
);
