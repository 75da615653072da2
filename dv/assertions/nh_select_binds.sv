// nh_select_binds: attaches the SELECT engine's checkers to every instance.
bind nh_select nh_select_chk #(
    .WADDR_W(WADDR_W)
) u_nh_select_chk (
    .clk(clk),
    .rst(rst),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_desc(cmd_desc),
    .cpl_valid(cpl_valid),
    .cpl_status(cpl_status),
    .busy(busy),
    .abort_req(abort_req),
    .quiesced(quiesced),
    .sel_req_valid(sel_req_valid),
    .sel_req_ready(sel_req_ready),
    .sel_req_write(sel_req_write),
    .sel_req_addr(sel_req_addr),
    .sel_req_wdata(sel_req_wdata),
    .sel_req_wmask(sel_req_wmask),
    .imp_req_valid(imp_req_valid),
    .topk_req_valid(topk_req_valid),
    .sel_rsp_valid(sel_rsp_valid),
    .sel_rsp_poison(sel_rsp_poison),
    .flt_valid(flt_valid),
    .flt_src(flt_src)
);
bind nh_imp_upd nh_imp_upd_chk #(
    .TI_W(TI_W),
    .HI_W(HI_W)
) u_nh_imp_upd_chk (
    .clk(clk),
    .rst(rst),
    .tok_valid(tok_valid),
    .tok_ready(tok_ready),
    .tok_pair(tok_pair),
    .tok_mask(tok_mask),
    .tok_data(tok_data),
    .head_valid(head_valid),
    .head_ready(head_ready),
    .head_index(head_index),
    .head_data(head_data),
    .hold(hold),
    .pick(pick),
    .p0_go(p0_go),
    .hz_p1(hz_p1),
    .hz_a1(hz_a1),
    .hz_a2(hz_a2),
    .p1_valid(p1_valid_reg),
    .a_valid(a_valid_reg),
    .w_valid(w_valid_reg),
    .idle(idle)
);
bind nh_topk nh_topk_chk #(
    .DEPTH(8 * SEL_CMPS)
) u_nh_topk_chk (
    .clk(clk),
    .rst(rst),
    .own(own),
    .own_req(own_req),
    .rd_en(rd_en),
    .c_pass(c_pass),
    .c_fin(c_fin),
    .piv_start(piv_start),
    .piv_done(piv_done),
    .emit_cnt(u_emit.cnt_reg),
    .emit_room(room),
    .f_valid(f_valid_reg),
    .done(done)
);
