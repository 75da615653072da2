// Nuthatch-NPU source list: every RTL file of both configurations.
+incdir+rtl/include
rtl/common/nh_arb_prio_rr.v
rtl/common/nh_arb_rr.v
rtl/common/nh_axi4_slice.v
rtl/common/nh_axil_slice.v
rtl/common/nh_cdc_req_ack.v
rtl/common/nh_clock_gate.v
rtl/common/nh_delay_line.v
rtl/common/nh_dup_reg.v
rtl/common/nh_cg_reg.v
rtl/common/nh_fifo_flop.v
rtl/common/nh_fifo_rf.v
rtl/common/nh_fifo_ram.v
rtl/common/nh_lzc.v
rtl/common/nh_parity.v
rtl/common/nh_prefix_sum.v
rtl/common/nh_ram_1r1w.v
rtl/common/nh_ram_sp.v
rtl/common/nh_rd_tag_dl.v
rtl/common/nh_reset_sync.v
rtl/common/nh_rf_1r1w.v
rtl/common/nh_secded_dec.v
rtl/common/nh_secded_enc.v
rtl/common/nh_skid_buf.v
rtl/common/nh_sync2.v
rtl/regs/nh_axil_slave.v
rtl/regs/nh_perf_cnt.v
rtl/regs/nh_reg_bridge.v
rtl/regs/nh_reg_inj.v
rtl/regs/nh_regfile.v
rtl/regs/nh_regs.v
rtl/fault/nh_fault_mgr.v
rtl/fault/nh_watchdog.v
rtl/cmdproc/nh_cmdproc.v
rtl/cmdproc/nh_cp_decode.v
rtl/cmdproc/nh_cp_fetch.v
rtl/cmdproc/nh_cp_flt.v
rtl/cmdproc/nh_cp_issue.v
rtl/cmdproc/nh_cp_job.v
rtl/cmdproc/nh_cp_queue.v
rtl/cmdproc/nh_cp_sched.v
rtl/cmdproc/nh_cp_sem.v
rtl/cmdproc/nh_cp_ls_dly.v
rtl/cmdproc/nh_cp_lscmp.v
rtl/cmdproc/nh_cp_lockstep.v
rtl/dma/nh_dma.v
rtl/dma/nh_dma_axi_arb.v
rtl/dma/nh_dma_chan.v
rtl/dma/nh_dma_err.v
rtl/dma/nh_dma_fill.v
rtl/dma/nh_dma_issue.v
rtl/dma/nh_dma_lanes.v
rtl/dma/nh_dma_ralign.v
rtl/dma/nh_dma_rbuf.v
rtl/dma/nh_dma_rd.v
rtl/dma/nh_dma_tmr.v
rtl/dma/nh_dma_walk.v
rtl/dma/nh_dma_klist.v
rtl/dma/nh_dma_ctl.v
rtl/dma/nh_dma_dp.v
rtl/dma/nh_dma_wbld.v
rtl/dma/nh_dma_wr.v
rtl/spad/nh_spad.v
rtl/spad/nh_spad_arb.v
rtl/spad/nh_spad_bank.v
rtl/spad/nh_spad_evt.v
rtl/spad/nh_spad_init.v
rtl/spad/nh_spad_inj.v
rtl/spad/nh_spad_rsp.v
rtl/spad/nh_spad_scrub.v
rtl/opseq/nh_opseq.v
rtl/opseq/nh_opseq_cmd.v
rtl/opseq/nh_opseq_intake.v
rtl/opseq/nh_opseq_klhdr.v
rtl/opseq/nh_opseq_csum.v
rtl/opseq/nh_opseq_datapath.v
rtl/opseq/nh_opseq_emit.v
rtl/opseq/nh_opseq_widen.v
rtl/opseq/nh_opseq_skew.v
rtl/opseq/nh_opseq_fetch.v
rtl/opseq/nh_opseq_kloop.v
rtl/opseq/nh_opseq_operands.v
rtl/opseq/nh_opseq_pace.v
rtl/opseq/nh_opseq_smul.v
rtl/opseq/nh_opseq_ti.v
rtl/opseq/nh_opseq_tile.v
rtl/opseq/nh_opseq_zp.v
rtl/array/nh_add_bk.v
rtl/array/nh_mul_csa.v
rtl/array/nh_fp32_add.v
rtl/array/nh_mac_array.v
rtl/array/nh_pe_acc.v
rtl/array/nh_pe_bf16.v
rtl/array/nh_pe_mul.v
rtl/array/nh_pe_pair.v
rtl/accum/nh_accum.v
rtl/accum/nh_csum_tree.v
rtl/vector/nh_vec_cmd.v
rtl/vector/nh_vec_fpadd.v
rtl/vector/nh_vec_fpmul.v
rtl/vector/nh_vec_fpcvt.v
rtl/vector/nh_vec_ftab.v
rtl/vector/nh_vec_ftws.v
rtl/vector/nh_vec_fnu_dec.v
rtl/vector/nh_vec_fnu_tau.v
rtl/vector/nh_vec_fnu_eval.v
rtl/vector/nh_vec_fnu_lane.v
rtl/vector/nh_vec_fnu_row.v
rtl/vector/nh_vec_fnu.v
rtl/vector/nh_vec_lane.v
rtl/vector/nh_vec_mpass.v
rtl/vector/nh_vec_param.v
rtl/vector/nh_vec_src.v
rtl/vector/nh_vec_unpack.v
rtl/vector/nh_vec_incvt.v
rtl/vector/nh_vec_red_fmax.v
rtl/vector/nh_vec_red_lane.v
rtl/vector/nh_vec_red_cadd.v
rtl/vector/nh_vec_red_tree.v
rtl/vector/nh_vec_red.v
rtl/vector/nh_vec_rowp.v
rtl/vector/nh_vec_eng_walk.v
rtl/vector/nh_vec_eng_ocfg.v
rtl/vector/nh_vec_eng_item.v
rtl/vector/nh_vec_eng_kfld.v
rtl/vector/nh_vec_eng_rred.v
rtl/vector/nh_vec_eng.v
rtl/vector/nh_vec_att_scl.v
rtl/vector/nh_vec_att_tok.v
rtl/vector/nh_vec_att_rd.v
rtl/vector/nh_vec_att_isrc.v
rtl/vector/nh_vec_att_item.v
rtl/vector/nh_vec_att_lane.v
rtl/vector/nh_vec_att_rows.v
rtl/vector/nh_vec_att_imp.v
rtl/vector/nh_vec_att_walk.v
rtl/vector/nh_vec_att_ctl.v
rtl/vector/nh_vec_att_adm.v
rtl/vector/nh_vec_att_p1w.v
rtl/vector/nh_vec_att_out.v
rtl/vector/nh_vec_att_dp.v
rtl/vector/nh_vec_att.v
rtl/vector/nh_vec_ctbuf.v
rtl/vector/nh_vec_acc.v
rtl/vector/nh_vec_imph.v
rtl/vector/nh_vec_store.v
rtl/vector/nh_vec_vops.v
rtl/vector/nh_vec_seq.v
rtl/vector/nh_vec_issue.v
rtl/vector/nh_vec_intake.v
rtl/vector/nh_vec_pipe.v
rtl/vector/nh_vec_out.v
rtl/vector/nh_vec_core.v
rtl/vector/nh_vector.v
rtl/imptab/nh_imp_fadd.v
rtl/imptab/nh_imp_upd.v
rtl/imptab/nh_imp_fields.v
rtl/imptab/nh_imp_ram.v
rtl/imptab/nh_imptab.v
rtl/topk/nh_topk_compact.v
rtl/topk/nh_topk_part.v
rtl/topk/nh_topk_pivot.v
rtl/topk/nh_topk_search.v
rtl/topk/nh_topk_emit.v
rtl/topk/nh_topk_hlane.v
rtl/topk/nh_topk_hist.v
rtl/topk/nh_topk.v
rtl/topk/nh_select.v
rtl/attn/nh_attn_spmux.v
rtl/attn/nh_attn_desc.v
rtl/attn/nh_attn_cpl.v
rtl/attn/nh_attn_seq.v
rtl/attn/nh_attn_many.v
rtl/attn/nh_attn_many_desc.v
rtl/attn/nh_attn_many_rw.v
rtl/attn/nh_attn_many_rfq.v
rtl/attn/nh_attn_many_pair.v
rtl/attn/nh_attn_many_gw.v
rtl/attn/nh_attn_many_pick.v
rtl/attn/nh_attn_kvs_desc.v
rtl/attn/nh_attn_kvs.v
rtl/attn/nh_attn_mq.v
rtl/attn/nh_attn_fetch.v
rtl/attn/nh_attn_status.v
rtl/attn/nh_attn_offer.v
rtl/attn/nh_attn_sched.v
rtl/attn/nh_attn_setup.v
rtl/attn/nh_attn.v
rtl/top/nh_npu_top.v
rtl/top/nh_npu_macrocell.v
rtl/top/nh_npu_smallcell.v
