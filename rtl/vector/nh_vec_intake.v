// nh_vec_intake: drain path intake of the vector unit.
// Function: tile information and parameter prefetch (nh_vec_param) and the
// pipeline sources with their slot credits, the VECTOR window, the tile walk
// and the ACC_C partial reads (nh_vec_issue); wiring only.
// Handshakes: ti_valid/ti_ready, dr_valid/dr_ready; the parameter and ACC_C
// reads as take/grant pairs into the store's request registers.
// Latency: as nh_vec_param and nh_vec_issue (no register here).
// Abort: abort_req (the unit's boundary register) clears both sub-units.
`include "nh_defs.vh"

module nh_vec_intake #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES = 32,
    parameter integer SPAD_KB = 512,
    parameter integer VEC_SP_LANES = 4,
    parameter integer MAX_HEADS = 16,
    parameter integer WADDR_W = $clog2(SPAD_KB * 128),
    parameter integer BADDR_W = WADDR_W + 3,
    parameter integer ROWS_W = $clog2(ARRAY_ROWS + 1),
    parameter integer COLS_W = $clog2(ARRAY_COLS + 1),
    parameter integer L = VEC_SP_LANES,
    parameter integer HI_W = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1,
    // Metadata word width (checked at elaboration; not to be overridden)
    parameter integer META_W =
        `NH_VEC_META_W(VEC_LANES / ARRAY_COLS, COLS_W, WADDR_W, $clog2(VEC_LANES + 1),
                       ARRAY_COLS, HI_W)
) (
    // Clock, reset and abort (the unit's boundary register)
    input wire abort_req,
    input wire clk,
    input wire rst,
    // Tile information from the operand sequencer
    input wire [BADDR_W-1:0] ti_acc_addr,
    input wire ti_acc_en,
    input wire [BADDR_W-1:0] ti_acc_stride,
    input wire ti_bias_en,
    input wire [BADDR_W-1:0] ti_c_addr,
    input wire [BADDR_W-1:0] ti_c_stride,
    input wire ti_c_trans,
    input wire ti_clip_en,
    input wire [7:0] ti_clip_hi,
    input wire [7:0] ti_clip_lo,
    input wire [15:0] ti_col0,
    input wire [ARRAY_COLS-1:0] ti_col_mask,
    input wire [COLS_W-1:0] ti_cols,
    input wire ti_desc_err,
    input wire ti_fp_path,
    input wire ti_imp_head,
    input wire [7:0] ti_imp_hidx,
    input wire ti_imp_one,
    input wire [3:0] ti_in_fmt,
    input wire [7:0] ti_job,
    input wire ti_last,
    input wire [1:0] ti_out_fmt,
    // FP8 output (ti_out_fmt INT8, the element size) and its format E5M2
    input wire ti_out_f8,
    input wire ti_out_e5,
    input wire ti_out_signed,
    input wire [7:0] ti_out_zp,
    input wire [BADDR_W-1:0] ti_p_addr,
    input wire ti_poison,
    output wire ti_ready,
    input wire [ROWS_W-1:0] ti_rows,
    input wire ti_valid,
    // Accumulator drain
    output wire dr_accept,
    output wire dr_ready,
    input wire dr_valid,
    // Scratchpad VEC client responses
    input wire [L-1:0] vec_rsp_poison,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_valid,
    // Parameter and ACC_C partial reads (into nh_vec_store), responses due
    output wire acc_rd_pending,
    output wire [L*WADDR_W-1:0] ard_addr,
    input wire [L-1:0] ard_grant,
    input wire [L-1:0] ard_take,
    output wire [L-1:0] ard_valid,
    output wire [L*WADDR_W-1:0] prd_addr,
    input wire [L-1:0] prd_grant,
    input wire [L-1:0] prd_take,
    output wire [L-1:0] prd_valid,
    output wire prm_busy,
    output wire prm_rd_pending,
    // Parameter and ACC_C partial poison events
    output wire [`NH_FLT_INFO_W-1:0] aflt_info,
    output wire [7:0] aflt_job,
    output wire aflt_valid,
    output wire [`NH_FLT_INFO_W-1:0] pflt_info,
    output wire [7:0] pflt_job,
    output wire pflt_valid,
    // The presented tile and its vectors (nh_vec_pipe, nh_vec_out)
    output wire [VEC_LANES*32-1:0] acc_head,
    output wire last_vec,
    output wire [META_W-1:0] meta_tile,
    output wire tile_acc_en,
    output wire [ARRAY_COLS*32-1:0] tile_bias,
    output wire tile_bias_en,
    output wire tile_first,
    output wire tile_fp,
    output wire tile_imp_head,
    output wire tile_in_fp32,
    output wire tile_int32,
    output wire [ARRAY_COLS*32-1:0] tile_mult,
    output wire [ARRAY_COLS*6-1:0] tile_shift,
    // Pipeline sources, credits and the VECTOR window (nh_vec_seq, nh_vec_pipe, nh_vec_out)
    input wire acc_order_ok,
    output wire atok_inject,
    input wire [`NH_DESC_W-1:0] cmd_desc,
    input wire dslot,
    input wire dslot_next,
    input wire first_due,
    input wire ih_free,
    input wire inj_am,
    input wire it_blk,
    input wire it_nowr,
    input wire it_p1,
    input wire it_valid,
    input wire [1:0] k_fmt,
    input wire k_trans,
    input wire k_vf,
    input wire mp_room,
    input wire reent,
    input wire reent_in4,
    input wire reent_in5,
    input wire reent_next,
    input wire slot_free,
    input wire vcmd_pend,
    input wire veng_load,
    output wire vfirst_reg,
    output wire vinj,
    output wire vtok_inject
);

  generate
    if (WADDR_W != ($clog2(
            SPAD_KB * 128
        )) || BADDR_W != (WADDR_W + 3) || ROWS_W != ($clog2(
            ARRAY_ROWS + 1
        )) || COLS_W != ($clog2(
            ARRAY_COLS + 1
        )) || L != (VEC_SP_LANES) || HI_W != ((MAX_HEADS > 1) ? $clog2(
            MAX_HEADS
        ) : 1) || META_W != (
        `NH_VEC_META_W(VEC_LANES / ARRAY_COLS, COLS_W, WADDR_W, $clog2(VEC_LANES + 1), ARRAY_COLS,
                       HI_W)
        )) begin : g_param_check
      $fatal(1, "nh_vec_intake: derived parameters overridden");
    end
  endgenerate

  // Between the two sub-units only
  wire nxt_tile_acc_en;
  wire nxt_tile_desc_err;
  wire [1:0] nxt_tile_fmt;
  wire nxt_tile_fp;
  wire nxt_tile_imp_head;
  wire nxt_tile_ready;
  // Read responses due, per lane (checker)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] prm_dl_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WADDR_W-1:0] tile_acc_stride_word;
  wire [WADDR_W-1:0] tile_acc_word;
  wire tile_blk_first;
  wire tile_blk_flush;
  wire tile_c_half;
  wire [WADDR_W-1:0] tile_c_word;
  wire [ARRAY_COLS-1:0] tile_cmask;
  wire [15:0] tile_col0;
  wire [COLS_W-1:0] tile_cols;
  wire tile_ct;
  wire tile_desc_err;
  wire [1:0] tile_fmt;
  wire [1:0] tile_f8;
  wire tile_imp_one;
  wire [7:0] tile_job;
  wire tile_last;
  wire [7:0] tile_out_hi;
  wire [7:0] tile_out_lo;
  wire [7:0] tile_out_zp;
  wire tile_poison;
  wire tile_ready;
  wire tile_release;
  wire [ROWS_W-1:0] tile_rows;
  wire [WADDR_W-1:0] tile_stride_word;
  wire [10:0] tile_thr_hi;
  wire [10:0] tile_thr_lo;

  nh_vec_param #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES)
  ) u_param (
      .clk              (clk),
      .rst              (rst),
      .abort_req        (abort_req),
      .ti_valid         (ti_valid),
      .ti_ready         (ti_ready),
      .ti_c_addr        (ti_c_addr),
      .ti_c_stride      (ti_c_stride),
      .ti_p_addr        (ti_p_addr),
      .ti_rows          (ti_rows),
      .ti_cols          (ti_cols),
      .ti_out_fmt       (ti_out_fmt),
      .ti_out_f8        (ti_out_f8),
      .ti_out_e5        (ti_out_e5),
      .ti_in_fmt        (ti_in_fmt),
      .ti_out_signed    (ti_out_signed),
      .ti_bias_en       (ti_bias_en),
      .ti_clip_en       (ti_clip_en),
      .ti_out_zp        (ti_out_zp),
      .ti_clip_lo       (ti_clip_lo),
      .ti_clip_hi       (ti_clip_hi),
      .ti_last          (ti_last),
      .ti_poison        (ti_poison),
      .ti_job           (ti_job),
      .ti_desc_err      (ti_desc_err),
      .ti_c_trans       (ti_c_trans),
      .ti_col_mask      (ti_col_mask),
      .ti_acc_en        (ti_acc_en),
      .ti_acc_addr      (ti_acc_addr),
      .ti_acc_stride    (ti_acc_stride),
      .ti_fp_path       (ti_fp_path),
      .ti_imp_head      (ti_imp_head),
      .ti_imp_one       (ti_imp_one),
      .ti_imp_hidx      (ti_imp_hidx),
      .ti_col0          (ti_col0),
      .tile_ready       (tile_ready),
      .tile_c_word      (tile_c_word),
      .tile_c_half      (tile_c_half),
      .tile_stride_word (tile_stride_word),
      .tile_rows        (tile_rows),
      .tile_cols        (tile_cols),
      .tile_int32       (tile_int32),
      .tile_fmt         (tile_fmt),
      .tile_f8          (tile_f8),
      .tile_fp          (tile_fp),
      .tile_in_fp32     (tile_in_fp32),
      .tile_bias_en     (tile_bias_en),
      .tile_out_zp      (tile_out_zp),
      .tile_thr_hi      (tile_thr_hi),
      .tile_thr_lo      (tile_thr_lo),
      .tile_out_hi      (tile_out_hi),
      .tile_out_lo      (tile_out_lo),
      .tile_last        (tile_last),
      .tile_poison      (tile_poison),
      .tile_job         (tile_job),
      .tile_desc_err    (tile_desc_err),
      .tile_ct          (tile_ct),
      .tile_cmask       (tile_cmask),
      .tile_acc_en      (tile_acc_en),
      .tile_acc_word    (tile_acc_word),
      .tile_acc_stride_word(tile_acc_stride_word),
      .tile_imp_head    (tile_imp_head),
      .tile_imp_one     (tile_imp_one),
      .tile_col0        (tile_col0),
      .tile_blk_first   (tile_blk_first),
      .tile_blk_flush   (tile_blk_flush),
      .tile_bias        (tile_bias),
      .tile_mult        (tile_mult),
      .tile_shift       (tile_shift),
      .tile_release     (tile_release),
      .nxt_tile_ready   (nxt_tile_ready),
      .nxt_tile_fmt     (nxt_tile_fmt),
      .nxt_tile_fp      (nxt_tile_fp),
      .nxt_tile_desc_err(nxt_tile_desc_err),
      .nxt_tile_acc_en  (nxt_tile_acc_en),
      .nxt_tile_imp_head(nxt_tile_imp_head),
      .prd_valid        (prd_valid),
      .prd_addr         (prd_addr),
      .prd_take         (prd_take),
      .prd_grant        (prd_grant),
      .vec_rsp_valid    (vec_rsp_valid),
      .vec_rsp_rdata    (vec_rsp_rdata),
      .vec_rsp_poison   (vec_rsp_poison),
      .pflt_valid       (pflt_valid),
      .pflt_job         (pflt_job),
      .pflt_info        (pflt_info),
      .prm_busy         (prm_busy),
      .prm_rd_pending   (prm_rd_pending),
      .prm_dl_last      (prm_dl_last)
  );

  nh_vec_issue #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES(VEC_LANES),
      .SPAD_KB(SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .MAX_HEADS(MAX_HEADS),
      .WADDR_W(WADDR_W),
      .ROWS_W(ROWS_W),
      .COLS_W(COLS_W),
      .L(L),
      .HI_W(HI_W)
  ) u_issue (
      .clk(clk),
      .abort_req(abort_req),
      .cmd_desc(cmd_desc),
      .dr_valid(dr_valid),
      .first_due(first_due),
      .it_nowr(it_nowr),
      .it_valid(it_valid),
      .it_blk(it_blk),
      .k_fmt(k_fmt),
      .k_trans(k_trans),
      .rst(rst),
      .vcmd_pend(vcmd_pend),
      .vec_rsp_poison(vec_rsp_poison),
      .vec_rsp_rdata(vec_rsp_rdata),
      .vec_rsp_valid(vec_rsp_valid),
      .veng_load(veng_load),
      .acc_order_ok(acc_order_ok),
      .nxt_tile_acc_en(nxt_tile_acc_en),
      .nxt_tile_desc_err(nxt_tile_desc_err),
      .nxt_tile_fmt(nxt_tile_fmt),
      .nxt_tile_fp(nxt_tile_fp),
      .nxt_tile_imp_head(nxt_tile_imp_head),
      .nxt_tile_ready(nxt_tile_ready),
      .tile_acc_en(tile_acc_en),
      .tile_acc_stride_word(tile_acc_stride_word),
      .tile_acc_word(tile_acc_word),
      .tile_bias(tile_bias),
      .tile_bias_en(tile_bias_en),
      .tile_blk_first(tile_blk_first),
      .tile_blk_flush(tile_blk_flush),
      .tile_c_half(tile_c_half),
      .tile_c_word(tile_c_word),
      .tile_cmask(tile_cmask),
      .tile_col0(tile_col0),
      .tile_cols(tile_cols),
      .tile_ct(tile_ct),
      .tile_desc_err(tile_desc_err),
      .tile_fmt(tile_fmt),
      .tile_f8(tile_f8),
      .tile_fp(tile_fp),
      .tile_imp_head(tile_imp_head),
      .tile_imp_one(tile_imp_one),
      .tile_in_fp32(tile_in_fp32),
      .tile_int32(tile_int32),
      .tile_last(tile_last),
      .tile_out_hi(tile_out_hi),
      .tile_out_lo(tile_out_lo),
      .tile_out_zp(tile_out_zp),
      .tile_poison(tile_poison),
      .tile_job(tile_job),
      .aflt_valid(aflt_valid),
      .aflt_job(aflt_job),
      .aflt_info(aflt_info),
      .tile_ready(tile_ready),
      .tile_rows(tile_rows),
      .tile_stride_word(tile_stride_word),
      .tile_thr_hi(tile_thr_hi),
      .tile_thr_lo(tile_thr_lo),
      .ard_grant(ard_grant),
      .ard_take(ard_take),
      .ih_free(ih_free),
      .slot_free(slot_free),
      .mp_room(mp_room),
      .reent(reent),
      .reent_next(reent_next),
      .k_vf(k_vf),
      .inj_am(inj_am),
      .it_p1(it_p1),
      .reent_in4(reent_in4),
      .reent_in5(reent_in5),
      .dslot(dslot),
      .dslot_next(dslot_next),
      .tile_release(tile_release),
      .dr_accept(dr_accept),
      .vfirst_reg(vfirst_reg),
      .atok_inject(atok_inject),
      .last_vec(last_vec),
      .tile_first(tile_first),
      .acc_head(acc_head),
      .acc_rd_pending(acc_rd_pending),
      .ard_valid(ard_valid),
      .ard_addr(ard_addr),
      .meta_tile(meta_tile),
      .vtok_inject(vtok_inject),
      .vinj(vinj),
      .dr_ready(dr_ready)
  );

endmodule
