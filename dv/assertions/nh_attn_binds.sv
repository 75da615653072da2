// nh_attn_binds: attaches the attention sequencer's checker to every
// nh_attn instance, and the routing checker of its owned engines to
// nh_npu_top.
bind nh_attn nh_attn_chk #(
    .WADDR_W(WADDR_W)
) u_nh_attn_chk (
    .clk          (clk),
    .rst          (rst),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .cpl_valid    (cpl_valid),
    .busy         (busy),
    .abort_req    (abort_req),
    .quiesced     (quiesced),
    .att_own      (att_own),
    .att_cmd_valid(att_cmd_valid),
    .att_cmd_ready(att_cmd_ready),
    .att_cmd_desc (att_cmd_desc),
    .att_req_valid(att_req_valid),
    .att_req_ready(att_req_ready),
    .att_req_write(att_req_write),
    .att_req_addr (att_req_addr),
    .att_req_wdata(att_req_wdata),
    .att_req_wmask(att_req_wmask),
    .att_rsp_valid(att_rsp_valid),
    .att_rsp_poison(att_rsp_poison),
    .flt_valid    (flt_valid),
    .flt_src      (flt_src)
);
bind nh_npu_top nh_attn_route_chk u_nh_attn_route_chk (
    .clk          (clk),
    .rst          (rst),
    .att_own      (att_own),
    .cp_cmd_valid (cp_cmd_valid[`NH_AT_OWN_W-1:0]),
    .cp_cmd_ready (cp_cmd_ready[`NH_AT_OWN_W-1:0]),
    .cp_cpl_valid (cp_cpl_valid[`NH_AT_OWN_W-1:0]),
    .abort_req    (abort_req)
);
