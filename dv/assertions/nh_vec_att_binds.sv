// nh_vec_att_binds: attaches nh_vec_att_chk to every nh_vec_att instance.
bind nh_vec_att nh_vec_att_chk #(
    .TI_W  (TI_W),
    .CAP   (CAP),
    .IDEPTH(IDEPTH),
    .GI_W  (GI_W),
    .CIF_W (CW + 1),
    .ICNT_W(ICNT_W)
) u_nh_vec_att_chk (
    .clk           (clk),
    .rst           (rst),
    .abort_req     (abort_req),
    .imp_tok_valid (imp_tok_valid),
    .imp_tok_ready (imp_tok_ready),
    .imp_tok_pair  (imp_tok_pair),
    .imp_tok_mask  (imp_tok_mask),
    .imp_tok_data  (imp_tok_data),
    .att_flag_valid(att_flag_valid),
    .op_flag       (op_flag && !pois_reg),
    .cpl_push      (cpl_push),
    .it_valid      (it_valid),
    .it_take       (it_take),
    .it_cpl        (it_cpl),
    .s_start       (s_start[1:0]),
    .a_busy        (a_busy_reg),
    .cif           (cif_reg),
    .iocc          (iocc_reg),
    .adm           (adm),
    .op_imp        (op_imp),
    .gi            (gi_reg)
);
