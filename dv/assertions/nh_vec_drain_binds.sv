// nh_vec_drain_binds: attaches the checkers of the drain path's ACC_C
// reader and head sums to every instance.
bind nh_vec_acc nh_vec_acc_chk #(
    .L(L)
) u_nh_vec_acc_chk (
    .clk          (clk),
    .rst          (rst),
    .abort_req    (abort_req),
    .ard_valid    (ard_valid),
    .ard_take     (ard_take),
    .ard_grant    (ard_grant),
    .infl         (infl_w),
    .rsp_due      (rsp_due),
    .vec_rsp_valid(vec_rsp_valid),
    .pop          (pop),
    .head_valid   (head_valid),
    .start        (start),
    .order_ok     (order_ok),
    .started      (started_reg)
);
bind nh_vec_imph nh_vec_imph_chk #(
    .ARRAY_COLS(ARRAY_COLS),
    .HI_W      (HI_W),
    .RPV       (RPV)
) u_nh_vec_imph_chk (
    .clk           (clk),
    .rst           (rst),
    .abort_req     (abort_req),
    .imp_head_valid(imp_head_valid),
    .imp_head_ready(imp_head_ready),
    .imp_head_index(imp_head_index),
    .imp_head_data (imp_head_data),
    .move          (move),
    .snd_empty     (snd_empty),
    .in_valid      (in_valid && !abort_req),
    .send          (send),
    .snd           (snd_reg)
);
