// nh_cmdproc_binds: attaches the command processor checker to every
// nh_cmdproc instance, and the command queue storage checker to every
// nh_cp_queue instance.
bind nh_cmdproc nh_cmdproc_chk #(
    .AXI_DATA_W (AXI_DATA_W),
    .ENG_PRESENT(ENG_PRESENT)
) u_nh_cmdproc_chk (
    .clk             (clk),
    .rst             (rst),
    .cmd_valid       (cmd_valid),
    .cmd_ready       (cmd_ready),
    .cmd_desc        (cmd_desc),
    .cmd_tag         (cmd_tag),
    .abort_req       (abort_req),
    .quiesced        (quiesced),
    .cp_rd_valid     (cp_rd_valid),
    .cp_rd_ready     (cp_rd_ready),
    .cp_rd_addr      (cp_rd_addr),
    .cp_rd_len       (cp_rd_len),
    .cp_rd_data_valid(cp_rd_data_valid),
    .cp_rd_data_last (cp_rd_data_last),
    .cp_wr_valid     (cp_wr_valid),
    .cp_wr_ready     (cp_wr_ready),
    .cp_wr_addr      (cp_wr_addr),
    .cp_wr_len       (cp_wr_len),
    .cp_wr_resp_valid(cp_wr_resp_valid),
    .flt_valid       (flt_valid),
    .flt_src         (flt_src),
    .cp_aborting     (cp_aborting),
    .cp_irq_done     (cp_irq_done),
    .pick_oh         (u_sched.pick_oh),
    .cpl_oh          (u_sched.cpl_oh),
    .wr_valid        (wr_valid),
    .q_valid         (u_sched.valid_reg),
    .q_spec          (u_sched.spec_reg),
    .wr_slot         (wr_slot),
    .q_room          (q_room),
    .lcpl_valid      (lcpl_valid),
    .jcpl_valid      (jcpl_valid),
    .flush           (flush),
    .q_picked        (u_sched.picked_reg),
    .q_ring          (u_sched.ent_ring_reg),
    .q_is_jb         (u_sched.ent_is_jb_reg),
    .hold_r1         (hold_r1),
    .requeue         (requeue),
    .job_active      (job_active),
    .q_done          (u_sched.done_reg),
    .q_attn          (u_sched.ent_attn_reg),
    .q_res           (u_sched.ent_res_reg),
    .q_eng           (u_sched.ent_eng_reg)
);

// Command queue storage: parity, injection and read-back of every entry.
bind nh_cp_queue nh_cp_queue_chk u_nh_cp_queue_chk (
    .clk       (clk),
    .rst       (rst),
    .wr_valid  (wr_valid),
    .wr_slot   (wr_slot),
    .wr_desc   (wr_desc),
    .inj_arm   (inj_arm),
    .inj_word  (inj_word),
    .inj_bit   (inj_bit),
    .inj_done  (inj_done),
    .rd_oh     (rd_oh),
    .rd_desc   (rd_desc),
    .rd_par_err(rd_par_err)
);
