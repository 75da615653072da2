// nh_vec_src_binds: attaches the checkers of the VEC operand reader, the vector
// former and the input conversion to every instance.
bind nh_vec_src nh_vec_src_chk #(
    .L(L),
    .CNT_W(CNT_W),
    .DEPTH(DEPTH),
    .DW($bits(out_data))
) u_nh_vec_src_chk (
    .clk(clk),
    .rst(rst),
    .abort_req(abort_req),
    .start(start),
    .idle(idle),
    .srd_valid(srd_valid),
    .srd_take(srd_take),
    .srd_grant(srd_grant),
    .infl(lane_infl),
    .vec_rsp_valid(vec_rsp_valid),
    .due(lane_due),
    .push(lane_push),
    .fcnt(lane_fcnt),
    .cnt(lane_cnt),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .out_lanes(out_lanes),
    .out_last(out_last)
);
bind nh_vec_unpack nh_vec_unpack_chk #(
    .VEC_LANES(VEC_LANES),
    .DW($bits(out_data))
) u_nh_vec_unpack_chk (
    .clk(clk),
    .rst(rst),
    .abort_req(abort_req),
    .cfg_load(cfg_load),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .hold(hold_reg),
    .cut(cut),
    .cut_end(cut_end),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .out_en(out_en),
    .out_last(out_last)
);
bind nh_vec_incvt nh_vec_incvt_chk #(
    .DW($bits(out_data))
) u_nh_vec_incvt_chk (
    .clk(clk),
    .rst(rst),
    .abort_req(abort_req),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .v1(v1_reg),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .out_last(out_last)
);
