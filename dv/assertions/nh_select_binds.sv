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
    .piv_start(u_search.piv_start),
    .piv_done(piv_done),
    .emit_cnt(u_emit.cnt_reg),
    .emit_room(room),
    .f_valid(f_valid_reg),
    .done(done)
);
bind nh_topk nh_topk_hist_chk #(
    .SL(SEL_CMPS / 2)
) u_nh_topk_hist_chk (
    .clk(clk),
    .rst(rst),
    .abort_req(abort_req),
    .start(start),
    .h_go(h_go),
    .h_idle(u_hist.ph_reg == 4'd0),
    .in_mass(in_mass),
    .h_rd_req(h_rd_req),
    .rd_en(rd_en),
    .h_rd_en_a(h_rd_en[SEL_CMPS/2-1:0]),
    .h_rd_en_b(h_rd_en[SEL_CMPS-1:SEL_CMPS/2]),
    .h_wr_en_a(h_wr_en[SEL_CMPS/2-1:0]),
    .h_wr_en_b(h_wr_en[SEL_CMPS-1:SEL_CMPS/2]),
    .fifo_rd_a(rd_a),
    .fifo_rd_b(rd_b),
    .fifo_wr_a(u_side_a.w_valid_reg),
    .fifo_wr_b(u_side_b.w_valid_reg),
    .lane_upd(u_hist.i_hist),
    .clr_done(u_hist.clr_done),
    .scan_go(u_hist.scan_go),
    .lanes_idle(u_hist.lanes_idle),
    .scan1_end(u_hist.scan1_end),
    .cnt_total(u_hist.cnt_reg),
    .cand(set_n),
    .scan2_end(u_hist.scan2_end),
    .found(u_hist.found_reg),
    .h_done(h_done),
    .mass_thr(mass_thr),
    .nstar(h_nstar),
    .done(done),
    .kept(emit_kept)
);
