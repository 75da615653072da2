// nh_common_binds: attaches the common-cell checkers to every instance of
// the checked cells, by module name.
bind nh_fifo_flop nh_fifo_flop_chk #(
    .W    (W),
    .DEPTH(DEPTH)
) u_nh_fifo_flop_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

// nh_fifo_rf has the ports and the behavior of nh_fifo_flop: same checker.
bind nh_fifo_rf nh_fifo_flop_chk #(
    .W    (W),
    .DEPTH(DEPTH)
) u_nh_fifo_flop_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind nh_fifo_ram nh_fifo_ram_chk #(
    .W    (W),
    .DEPTH(DEPTH)
) u_nh_fifo_ram_chk (
    .clk      (clk),
    .rst      (rst),
    .s_valid  (s_valid),
    .s_ready  (s_ready),
    .s_data   (s_data),
    .m_valid  (m_valid),
    .m_ready  (m_ready),
    .m_data   (m_data),
    .count    (count),
    .out_push (rd_pending_reg),
    .out_ready(unused_out_s_ready)
);

bind nh_skid_buf nh_skid_buf_chk #(
    .W(W)
) u_nh_skid_buf_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind nh_arb_rr nh_arb_rr_chk #(
    .N(N)
) u_nh_arb_rr_chk (
    .clk    (clk),
    .rst    (rst),
    .req    (req),
    .grant  (grant),
    .advance(advance)
);

bind nh_arb_prio_rr nh_arb_prio_rr_chk #(
    .N (N),
    .PW(PW)
) u_nh_arb_prio_rr_chk (
    .clk    (clk),
    .rst    (rst),
    .req    (req),
    .prio   (prio),
    .grant  (grant),
    .advance(advance)
);

bind nh_cdc_req_ack nh_cdc_req_ack_chk #(
    .W    (W),
    .ACK_W(ACK_W)
) u_nh_cdc_req_ack_chk (
    .s_clk     (s_clk),
    .s_rst     (s_rst),
    .s_valid   (s_valid),
    .s_ready   (s_ready),
    .s_data    (s_data),
    .s_ack     (s_ack),
    .s_ack_data(s_ack_data),
    .d_clk     (d_clk),
    .d_rst     (d_rst),
    .d_valid   (d_valid),
    .d_data    (d_data),
    .d_ack     (d_ack),
    .d_ack_data(d_ack_data)
);

bind nh_rd_tag_dl nh_rd_tag_dl_chk #(
    .DL(DL)
) u_nh_rd_tag_dl_chk (
    .clk      (clk),
    .rst      (rst),
    .abort_req(abort_req),
    .take     (take),
    .grant    (grant),
    .infl     (infl_reg),
    .due      (due)
);
