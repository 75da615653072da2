// nh_eng_port_binds: attaches the issue-port checker to every engine
// module that takes commands from the command processor.
bind nh_dma nh_eng_port_chk #(
    .PORTS(4)
) u_nh_eng_port_chk (
    .clk      (clk),
    .rst      (rst),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .abort_req(abort_req)
);

bind nh_opseq nh_eng_port_chk #(
    .PORTS(1)
) u_nh_eng_port_chk (
    .clk      (clk),
    .rst      (rst),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .abort_req(abort_req)
);

bind nh_vector nh_eng_port_chk #(
    .PORTS(1)
) u_nh_eng_port_chk (
    .clk      (clk),
    .rst      (rst),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .abort_req(abort_req)
);

bind nh_select nh_eng_port_chk #(
    .PORTS(1)
) u_nh_eng_port_chk (
    .clk      (clk),
    .rst      (rst),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .abort_req(abort_req)
);

bind nh_attn nh_eng_port_chk #(
    .PORTS(1)
) u_nh_eng_port_chk (
    .clk      (clk),
    .rst      (rst),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .abort_req(abort_req)
);
