// nh_compute_binds: attaches the compute path checkers to every nh_opseq,
// nh_opseq_intake, nh_mac_array and nh_accum instance.
bind nh_opseq nh_opseq_chk #(
    .OPA_LANES (OPA_LANES),
    .OPB_LANES (OPB_LANES),
    .WA_W      (WA_W),
    .TI_W      (TI_W),
    .SPAD_BANKS(SPAD_BANKS),
    .ROWS      (ARRAY_ROWS),
    .COLS      (ARRAY_COLS)
) u_nh_opseq_chk (
    .clk          (clk),
    .rst          (rst),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .busy         (busy),
    .abort_req    (abort_req),
    .quiesced     (quiesced),
    .opa_req_valid(opa_req_valid),
    .opa_req_ready(opa_req_ready),
    .opa_req_addr (opa_req_addr),
    .opa_rsp_valid(opa_rsp_valid),
    .opa_rsp_poison(opa_rsp_poison),
    .opb_req_valid(opb_req_valid),
    .opb_req_ready(opb_req_ready),
    .opb_req_addr (opb_req_addr),
    .opb_rsp_valid(opb_rsp_valid),
    .opb_rsp_poison(opb_rsp_poison),
    .ti_valid     (ti_valid),
    .ti_ready     (ti_ready),
    .ti_payload   (u_ti.fifo_out),
    .ti_last      (ti_last),
    .ti_desc_err  (ti_desc_err),
    .ti_push      (u_ti.ti_push),
    .ti_push_poison(u_ti.ti_in_poison),
    .tt_push      (u_datapath.tt_push),
    .tt_ready     (u_datapath.tt_ready),
    .tt_valid     (u_datapath.tt_valid),
    .tile_end     (tile_end),
    .flt_valid    (flt_valid),
    .flt_src      (flt_src),
    .k_valid0     (arr_k_valid[0]),
    .k_first0     (arr_k_first[0]),
    .k_bank0      (arr_k_bank[0]),
    .credit_cnt   (u_datapath.u_operands.u_emit.credit_reg),
    .credit_ret   (credit_ret),
    .tile_start   (tile_start),
    .cs_kv        (u_datapath.u_operands.cs_kv),
    .cs_first     (u_datapath.u_operands.cs_first),
    .cs_last      (u_datapath.u_operands.cs_last),
    .cs_av        (u_datapath.u_operands.cs_av),
    .cs_a         (u_datapath.u_operands.cs_a),
    .cs_bv        (u_datapath.u_operands.cs_bv),
    .cs_b         (u_datapath.u_operands.cs_b),
    .cs_push      (u_datapath.u_operands.u_csum.fin_reg),
    .cs_push_sum  (u_datapath.u_operands.u_csum.acc_reg),
    .cs_room      (u_datapath.u_operands.u_csum.eq_ready),
    .cs_exp_valid (u_datapath.u_operands.u_csum.eq_valid),
    .dr_sum_valid (dr_sum_valid),
    .cs_err_valid (u_datapath.u_operands.cs_err_valid),
    .cs_pend      (u_ti.cs_pend_reg),
    .in_run       (in_run),
    .run_derr     (run_derr),
    .drop         (drop),
    .in_derr      (in_derr),
    .rd_outstanding(opnd_outstanding),
    .dim_n        (dim_n),
    .hm_n         (kl_hm_n),
    .head_n       (kl_head_n),
    .nmask        (kl_nmask),
    .zero_rows    (kl_zero),
    .tl_state     (u_datapath.u_tile.state_reg),
    .tl_n0        (u_datapath.u_tile.n0_reg),
    .tl_head      (u_datapath.u_tile.head_reg),
    .t_valid      (u_datapath.t_valid),
    .t_cols       (u_datapath.t_cols),
    .ti_push_cols (u_ti.ti_in_cols)
);

bind nh_mac_array nh_array_chk #(
    .ARRAY_ROWS(ARRAY_ROWS),
    .ARRAY_COLS(ARRAY_COLS)
) u_nh_array_chk (
    .clk         (clk),
    .rst         (rst),
    .a_valid_edge(a_valid_edge),
    .k_valid_edge(k_valid_edge),
    .k_first_edge(k_first_edge),
    .k_last_edge (k_last_edge),
    .k_bank_edge (k_bank_edge),
    .k_fp_edge   (k_fp_edge),
    .k_hi_edge   (k_hi_edge),
    .k_inj_edge  (k_inj_edge),
    .k_i4_edge   (k_i4_edge),
    .int_done    (done_d2_reg),
    .fp_done     (fdone_reg[4]),
    .dr_shift    (dr_shift),
    .dr_bank     (dr_bank)
);

bind nh_accum nh_accum_chk #(
    .ARRAY_ROWS(ARRAY_ROWS),
    .VEC_LANES (VEC_LANES),
    .DR_ROWS   (DR_ROWS)
) u_nh_accum_chk (
    .clk           (clk),
    .rst           (rst),
    .abort_req     (abort_req),
    .quiesced      (quiesced),
    .tile_done     (tile_done),
    .tile_done_bank(tile_done_bank),
    .credit_ret    (credit_ret),
    .dr_valid      (dr_valid),
    .dr_ready      (dr_ready),
    .dr_data       (dr_data),
    .dr_row0       (dr_row0),
    .dr_last       (dr_last),
    .dr_fp         (dr_fp),
    .tile_done_fp  (tile_done_fp),
    .tile_done_wide(tile_done_wide),
    .int_push      (applied & ~shift_fp_reg),
    .fp_push       (fp_valid),
    .dr_sum_valid  (dr_sum_valid),
    .dr_sum        (dr_sum)
);

// Keep-list header read of the operand sequencer (in its command intake)
bind nh_opseq_intake nh_opseq_klhdr_chk #(
    .OPA_LANES(OPA_LANES),
    .WA_W     (WA_W)
) u_nh_opseq_klhdr_chk (
    .clk         (clk),
    .rst         (rst),
    .abort_req   (flush),
    .kl_rd_valid (kl_rd_valid),
    .kl_rd_ready (opa_req_ready[0]),
    .kl_rd_addr  (kl_rd_addr),
    .a_side_req0 (op_a_req_valid[0]),
    .kl_rsp_mine (kl_rsp_mine),
    .rsp_valid0  (opa_rsp_valid[0]),
    .a_side_rsp0 (op_a_rsp_valid[0]),
    .tile_go     (tile_go),
    .kl_done     (kl_done),
    .kl_zero     (kl_zero)
);

bind nh_pe_bf16 nh_pe_bf16_chk #(
    .ADD_LAT(1)
) u_nh_pe_bf16_chk (
    .clk      (clk),
    .rst      (rst),
    .bf_valid (bf_valid),
    .sum_valid(sum_valid),
    .f_valid  (f_valid_reg),
    .clr_we   (clr_we),
    .add_we   (add_we)
);

// K-step loop of the operand sequencer (group queues, head mask on K)
bind nh_opseq_kloop nh_opseq_kloop_chk #(
    .COLS(ARRAY_COLS)
) u_nh_opseq_kloop_chk (
    .clk      (clk),
    .rst      (rst),
    .flush    (flush),
    .ga_valid (ga_valid),
    .ga_ready (ga_ready),
    .gb_valid (gb_valid),
    .gb_ready (gb_ready),
    .ge_valid (ge_valid),
    .ge_ready (ge_ready),
    .ge_tfirst(ge_tfirst),
    .ge_tlast (ge_tlast),
    .ge_zero  (ge_zero),
    .grouped  (grouped),
    .ge_sb    (ge_sb),
    .ge_len   (ge_len),
    .ge_cb    (ge_cb),
    .ge_cmask (ge_cmask),
    .ga_kind  (ga_kind),
    .ga_cont  (ga_cont),
    .gb_off   (gb_goff[2:0]),
    .gb_sb    (gb_sb),
    .gb_len   (gb_len),
    .walking  (state_reg == K_GRP),
    .cur_kept (cur_kept)
);

// FP8 beats of the k-step emitter
bind nh_opseq_emit nh_opseq_emit_chk u_nh_opseq_emit_chk (
    .clk        (clk),
    .rst        (rst),
    .flush      (flush),
    .drop       (drop),
    .f8         (f8),
    .f8_e5      (f8_e5),
    .fire       (fire),
    .beat_reg   (beat_reg),
    .j_reg      (j_reg),
    .tile_start (tile_start),
    .tile_end   (tile_end),
    .release_cur(release_cur),
    .e1_kv_reg  (e1_kv_reg),
    .e1_fp_reg  (e1_fp_reg),
    .e1_f8_reg  (e1_f8_reg)
);

// Slot pacing of the operand sides (B lead)
// (slot index of eight slots, group queue count of four entries on both
// sides)
bind nh_opseq_operands nh_opseq_pace_chk #(
    .SLOT_W(3),
    .CNT_W (3)
) u_nh_opseq_pace_chk (
    .clk     (clk),
    .rst     (rst),
    .flush   (dflush),
    .pace    (pace),
    .lead    (pace_lead),
    .a_go    (u_fetch_a.slot_go),
    .b_go    (u_fetch_b.slot_go),
    .a_slot  (u_fetch_a.slot_reg),
    .b_slot  (u_fetch_b.slot_reg),
    .a_count (u_fetch_a.gq_count),
    .b_count (u_fetch_b.gq_count),
    .lead_reg(u_pace.lead_reg),
    .solo_reg(u_pace.solo_reg)
);
