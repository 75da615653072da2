// nh_attn_many_cov_binds: attaches the MANY cover points to every nh_attn
// instance.
bind nh_attn nh_attn_many_cov #(
    .ARRAY_ROWS(ARRAY_ROWS)
) u_nh_attn_many_cov (
    .clk          (clk),
    .rst          (rst),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .cmd_desc     (cmd_desc),
    .cpl_valid    (cpl_valid),
    .att_cmd_valid(att_cmd_valid),
    .att_cmd_ready(att_cmd_ready),
    .att_cmd_desc (att_cmd_desc),
    .att_cpl_valid(att_cpl_valid)
);
