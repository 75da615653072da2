// nh_vec_src_binds: attaches the VEC operand reader's checker to every
// instance.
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
