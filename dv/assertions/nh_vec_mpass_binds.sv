// nh_vec_mpass_binds: attaches the checker of the multi-pass sequencing to
// every instance.
bind nh_vec_mpass nh_vec_mpass_chk #(
    .DEPTH(DEPTH),
    .PS_W (PS_W)
) u_nh_vec_mpass_chk (
    .clk      (clk),
    .rst      (rst),
    .abort_req(abort_req),
    .k_silu   (k_silu),
    .k_gelu   (k_gelu),
    .k_smax   (k_smax),
    .k_lnorm  (k_lnorm),
    .k_att_p1 (k_att_p1),
    .k_att_p2 (k_att_p2),
    .k_att_imp(k_att_imp),
    .inj_valid(inj_w),
    .inj_room (inj_room),
    .rd_x     (rd_x),
    .rd_xl    (rd_xl),
    .rd_s     (rd_s),
    .cnt      (cnt_reg),
    .re_pass  (re_pass),
    .rn_valid (rn_valid)
);
