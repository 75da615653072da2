// nh_vec_core: drain post-processing path and lane pipeline of the vector unit.
// Function: parameter prefetch and tile information (nh_vec_param), the
// pipeline sources with their slot credits and the tile walk
// (nh_vec_issue), the ten-register lane pipeline with function evaluation
// (nh_vec_pipe), head sums, corner turn and stores (nh_vec_out); busy,
// progress and quiesce of the ARRAY side and of the whole unit.
// Handshakes: ti_valid/ti_ready, dr_valid/dr_ready, imp_head_valid/
// imp_head_ready; the VEC client requests per lane (nh_vec_store).
// Latency: a drain vector accepted in cycle t is in an output slot at t + 11;
// array_cpl_valid pulses two cycles after the grant of a command's last
// write.
// Abort: every stage is dropped in the cycle abort_req (the unit's boundary
// register) is high; qs_idle, the idle terms of quiesced, is high once no
// read is outstanding, no stage holds work and no poison event is pending.
`include "nh_defs.vh"

module nh_vec_core #(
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
                       ARRAY_COLS, HI_W),
    parameter integer TC_W = $clog2(VEC_LANES + 1)
) (
    // Clock, reset and abort
    input wire clk,
    input wire abort_req,
    // abort_req itself, unregistered (nh_vector): masks the store's grants in
    // the cycle it rises
    input wire abort_now,
    input wire rst,
    // VECTOR engine issue port
    input wire [`NH_DESC_W-1:0] cmd_desc,
    // Idle terms of quiesced (nh_vector)
    output wire qs_idle,
    // Accumulator drain
    input wire [VEC_LANES*32-1:0] dr_data,
    input wire dr_valid,
    output wire dr_ready,
    // Head importance stream (IMP_HEAD tiles) to the importance tables
    input wire imp_head_ready,
    output wire imp_head_valid,
    output wire [HI_W-1:0] imp_head_index,
    output wire [31:0] imp_head_data,
    // MATMUL mode fields of the tile (interfaces, "Compute path")
    input wire [BADDR_W-1:0] ti_acc_addr,
    input wire ti_acc_en,
    input wire [BADDR_W-1:0] ti_acc_stride,
    input wire ti_c_trans,
    input wire [15:0] ti_col0,
    input wire [ARRAY_COLS-1:0] ti_col_mask,
    input wire ti_fp_path,
    input wire ti_imp_head,
    input wire ti_imp_one,
    input wire [7:0] ti_imp_hidx,
    // Tile information from the operand sequencer
    input wire ti_bias_en,
    input wire [BADDR_W-1:0] ti_c_addr,
    input wire [BADDR_W-1:0] ti_c_stride,
    input wire ti_clip_en,
    input wire [7:0] ti_clip_hi,
    input wire [7:0] ti_clip_lo,
    input wire [COLS_W-1:0] ti_cols,
    input wire ti_desc_err,
    input wire [3:0] ti_in_fmt,
    input wire [7:0] ti_job,
    input wire ti_last,
    input wire [1:0] ti_out_fmt,
    input wire ti_out_f8,
    input wire ti_out_e5,
    input wire ti_out_signed,
    input wire [7:0] ti_out_zp,
    input wire [BADDR_W-1:0] ti_p_addr,
    input wire ti_poison,
    input wire [ROWS_W-1:0] ti_rows,
    input wire ti_valid,
    output wire ti_ready,
    // Scratchpad VEC client
    input wire [L-1:0] vec_req_ready,
    input wire [L-1:0] vec_rsp_poison,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_valid,
    output wire [L-1:0] vec_req_valid,
    output wire [L-1:0] vec_req_write,
    output wire [L*WADDR_W-1:0] vec_req_addr,
    output wire [L*`NH_SPAD_WORD_W-1:0] vec_req_wdata,
    output wire [L*`NH_SPAD_MASK_W-1:0] vec_req_wmask,
    // VECTOR commands, stream engine and function table (nh_vec_seq)
    input wire eng_active,
    input wire first_due,
    input wire [`NH_FNU_FN_W-1:0] fnu_row_fn,
    input wire fnu_row_valid,
    input wire [31:0] fnu_row_x,
    input wire [`NH_SPAD_WORD_W-1:0] ft_rd_data,
    input wire ft_rd_ready,
    input wire ft_rd_rvalid,
    input wire ftab_rd_pending,
    input wire [VEC_LANES*32-1:0] it_a,
    input wire [VEC_LANES*32-1:0] it_b,
    input wire [VEC_LANES*32-1:0] it_g,
    input wire [VEC_LANES*32-1:0] it_m,
    input wire it_nowr,
    input wire it_p1,
    input wire [2:0] it_pass,
    input wire [31:0] it_s,
    input wire [VEC_LANES*6-1:0] it_shift,
    input wire it_valid,
    input wire it_blk,
    input wire [VEC_LANES*32-1:0] it_x,
    input wire k_att_p1,
    input wire k_att_p2,
    input wire k_att_imp,
    input wire [VEC_LANES*32-1:0] att_acc,
    output wire acc_rd,
    input wire [31:0] k_clip_hi,
    input wire k_clip_inv,
    input wire [31:0] k_clip_lo,
    input wire [1:0] k_fmt,
    input wire [`NH_FNU_FN_W-1:0] k_fnc,
    input wire k_gelu,
    input wire k_lnorm,
    input wire k_pass,
    input wire k_silu,
    input wire k_smax,
    input wire k_trans,
    input wire k_vf,
    input wire [`NH_FTAB_REGIONS-1:0] ld_regions,
    input wire ld_start,
    input wire [META_W-1:0] meta_vec,
    input wire [L*WADDR_W-1:0] ord_addr,
    input wire [L-1:0] ord_valid,
    input wire [VEC_LANES*WADDR_W-1:0] t_koff,
    input wire [WADDR_W-1:0] tbl_addr,
    input wire tbl_valid,
    input wire vcmd_active,
    input wire vcmd_pend,
    input wire veng_load,
    input wire veng_start,
    input wire [`NH_FTAB_REGIONS-1:0] ws_regions,
    input wire ws_req,
    output wire pflt_valid,
    output wire [7:0] pflt_job,
    output wire [`NH_FLT_INFO_W-1:0] pflt_info,
    // ACC_C partial poison events of nh_vec_issue
    output wire aflt_valid,
    output wire [7:0] aflt_job,
    output wire [`NH_FLT_INFO_W-1:0] aflt_info,
    output wire vtok_inject,
    output wire vinj,
    output wire tbl_take,
    output wire tbl_grant,
    output wire veng_done,
    output wire [`NH_ST_W-1:0] veng_status,
    output wire ft_rd_valid,
    output wire [`NH_FTAB_ADDR_W-1:0] ft_rd_addr,
    output wire [L-1:0] ord_take,
    output wire [L-1:0] ord_grant,
    output wire ws_ready,
    output wire fn_busy,
    output wire pr_valid,
    output wire pr_sel,
    output wire [VEC_LANES*32-1:0] pr_data,
    output wire [TC_W-1:0] pr_tcnt,
    output wire pr_last,
    output wire pr_max,
    output wire fnu_row_ready,
    output wire fnu_row_out_valid,
    output wire [31:0] fnu_row_out_y,
    // ARRAY engine completion and status (drain post-processing part)
    output wire array_cpl_valid,
    output wire [`NH_ST_W-1:0] array_cpl_status,
    output reg array_busy,
    output reg array_progress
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
        ) : 1) || TC_W != ($clog2(
            VEC_LANES + 1
        ))) begin : g_param_check
      $fatal(1, "nh_vec_core: derived parameters overridden");
    end
  endgenerate

  localparam integer RPV = VEC_LANES / ARRAY_COLS;
  localparam integer STAGES = 10;
  `include "nh_vec_meta.vh"

  generate
    if (META_W != M_P1 + 1) begin : g_meta_check
      $fatal(1, "nh_vec_core: META_W does not match the metadata fields");
    end
  endgenerate
  // -------------------------------------------------------------------------
  // Intake: tile information, parameter prefetch, pipeline sources, credits
  // -------------------------------------------------------------------------
  wire tile_int32;
  wire tile_fp;
  wire tile_in_fp32;
  wire tile_bias_en;
  wire tile_acc_en;
  wire tile_imp_head;
  wire [ARRAY_COLS*32-1:0] tile_bias;
  wire [ARRAY_COLS*32-1:0] tile_mult;
  wire [ARRAY_COLS*6-1:0] tile_shift;
  wire [L-1:0] prd_valid;
  wire [L*WADDR_W-1:0] prd_addr;
  wire [L-1:0] prd_take;
  wire [L-1:0] prd_grant;
  wire prm_busy;
  wire prm_rd_pending;

  // cross-module wires
  wire  slot_free;
  wire  dr_accept;
  wire  reent;
  wire  reent_next;
  wire  inj_am;
  wire  reent_in4;
  wire  reent_in5;
  wire  dslot;
  wire  dslot_next;
  wire  dir9;
  wire  vfirst_reg;
  wire  atok_inject;
  wire  mp_room;
  wire  last_vec;
  wire  tile_first;
  wire  ih_free;
  wire [VEC_LANES*32-1:0] acc_head;
  wire  acc_rd_pending;
  wire [L-1:0] ard_valid;
  wire [L*WADDR_W-1:0] ard_addr;
  wire [L-1:0] ard_take;
  wire [L-1:0] ard_grant;
  wire  acc_order_ok;
  wire [META_W-1:0] meta_tile;
  wire [STAGES:1] kvec_reg;
  wire [STAGES:1] katok_reg;
  wire [STAGES:1] stage_valid;
  wire [META_W-1:0] m5;
  wire [1:0] m5_fmt;
  wire [META_W-1:0] m8;
  wire [META_W-1:0] m9;
  wire [VEC_LANES*32-1:0] lane_result;
  wire [VEC_LANES*32-1:0] lane_fp;
  wire  ih_idle;
  wire  st_busy;
  wire  st_progress;

  nh_vec_intake #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES(VEC_LANES),
      .SPAD_KB(SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .MAX_HEADS(MAX_HEADS),
      .WADDR_W(WADDR_W),
      .BADDR_W(BADDR_W),
      .ROWS_W(ROWS_W),
      .COLS_W(COLS_W),
      .L(L),
      .HI_W(HI_W)
  ) u_intake (
      .abort_req(abort_req),
      .clk(clk),
      .rst(rst),
      .ti_acc_addr(ti_acc_addr),
      .ti_acc_en(ti_acc_en),
      .ti_acc_stride(ti_acc_stride),
      .ti_bias_en(ti_bias_en),
      .ti_c_addr(ti_c_addr),
      .ti_c_stride(ti_c_stride),
      .ti_c_trans(ti_c_trans),
      .ti_clip_en(ti_clip_en),
      .ti_clip_hi(ti_clip_hi),
      .ti_clip_lo(ti_clip_lo),
      .ti_col0(ti_col0),
      .ti_col_mask(ti_col_mask),
      .ti_cols(ti_cols),
      .ti_desc_err(ti_desc_err),
      .ti_fp_path(ti_fp_path),
      .ti_imp_head(ti_imp_head),
      .ti_imp_hidx(ti_imp_hidx),
      .ti_imp_one(ti_imp_one),
      .ti_in_fmt(ti_in_fmt),
      .ti_job(ti_job),
      .ti_last(ti_last),
      .ti_out_fmt(ti_out_fmt),
      .ti_out_f8(ti_out_f8),
      .ti_out_e5(ti_out_e5),
      .ti_out_signed(ti_out_signed),
      .ti_out_zp(ti_out_zp),
      .ti_p_addr(ti_p_addr),
      .ti_poison(ti_poison),
      .ti_ready(ti_ready),
      .ti_rows(ti_rows),
      .ti_valid(ti_valid),
      .dr_accept(dr_accept),
      .dr_ready(dr_ready),
      .dr_valid(dr_valid),
      .vec_rsp_poison(vec_rsp_poison),
      .vec_rsp_rdata(vec_rsp_rdata),
      .vec_rsp_valid(vec_rsp_valid),
      .acc_rd_pending(acc_rd_pending),
      .ard_addr(ard_addr),
      .ard_grant(ard_grant),
      .ard_take(ard_take),
      .ard_valid(ard_valid),
      .prd_addr(prd_addr),
      .prd_grant(prd_grant),
      .prd_take(prd_take),
      .prd_valid(prd_valid),
      .prm_busy(prm_busy),
      .prm_rd_pending(prm_rd_pending),
      .aflt_info(aflt_info),
      .aflt_job(aflt_job),
      .aflt_valid(aflt_valid),
      .pflt_info(pflt_info),
      .pflt_job(pflt_job),
      .pflt_valid(pflt_valid),
      .acc_head(acc_head),
      .last_vec(last_vec),
      .meta_tile(meta_tile),
      .tile_acc_en(tile_acc_en),
      .tile_bias(tile_bias),
      .tile_bias_en(tile_bias_en),
      .tile_first(tile_first),
      .tile_fp(tile_fp),
      .tile_imp_head(tile_imp_head),
      .tile_in_fp32(tile_in_fp32),
      .tile_int32(tile_int32),
      .tile_mult(tile_mult),
      .tile_shift(tile_shift),
      .acc_order_ok(acc_order_ok),
      .atok_inject(atok_inject),
      .cmd_desc(cmd_desc),
      .dslot(dslot),
      .dslot_next(dslot_next),
      .first_due(first_due),
      .ih_free(ih_free),
      .inj_am(inj_am),
      .it_blk(it_blk),
      .it_nowr(it_nowr),
      .it_p1(it_p1),
      .it_valid(it_valid),
      .k_fmt(k_fmt),
      .k_trans(k_trans),
      .k_vf(k_vf),
      .mp_room(mp_room),
      .reent(reent),
      .reent_in4(reent_in4),
      .reent_in5(reent_in5),
      .reent_next(reent_next),
      .slot_free(slot_free),
      .vcmd_pend(vcmd_pend),
      .veng_load(veng_load),
      .vfirst_reg(vfirst_reg),
      .vinj(vinj),
      .vtok_inject(vtok_inject)
  );






  nh_vec_pipe #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES(VEC_LANES),
      .SPAD_KB(SPAD_KB),
      .MAX_HEADS(MAX_HEADS),
      .WADDR_W(WADDR_W),
      .COLS_W(COLS_W),
      .HI_W(HI_W)
  ) u_pipe (
      .clk(clk),
      .abort_req(abort_req),
      .dr_data(dr_data),
      .dr_valid(dr_valid),
      .fnu_row_fn(fnu_row_fn),
      .fnu_row_valid(fnu_row_valid),
      .fnu_row_x(fnu_row_x),
      .ft_rd_data(ft_rd_data),
      .ft_rd_ready(ft_rd_ready),
      .ft_rd_rvalid(ft_rd_rvalid),
      .it_a(it_a),
      .it_b(it_b),
      .it_g(it_g),
      .it_m(it_m),
      .it_p1(it_p1),
      .it_pass(it_pass),
      .it_s(it_s),
      .it_shift(it_shift),
      .it_x(it_x),
      .k_att_p1(k_att_p1),
      .k_att_p2(k_att_p2),
      .k_att_imp(k_att_imp),
      .att_acc(att_acc),
      .acc_rd(acc_rd),
      .k_clip_hi(k_clip_hi),
      .k_clip_inv(k_clip_inv),
      .k_clip_lo(k_clip_lo),
      .k_fnc(k_fnc),
      .k_gelu(k_gelu),
      .k_lnorm(k_lnorm),
      .k_pass(k_pass),
      .k_silu(k_silu),
      .k_smax(k_smax),
      .k_vf(k_vf),
      .ld_regions(ld_regions),
      .ld_start(ld_start),
      .meta_vec(meta_vec),
      .rst(rst),
      .veng_start(veng_start),
      .ws_regions(ws_regions),
      .ws_req(ws_req),
      .tile_acc_en(tile_acc_en),
      .tile_bias(tile_bias),
      .tile_bias_en(tile_bias_en),
      .tile_fp(tile_fp),
      .tile_in_fp32(tile_in_fp32),
      .tile_int32(tile_int32),
      .tile_mult(tile_mult),
      .tile_shift(tile_shift),
      .acc_head(acc_head),
      .atok_inject(atok_inject),
      .dr_accept(dr_accept),
      .dr_ready(dr_ready),
      .meta_tile(meta_tile),
      .vinj(vinj),
      .reent(reent),
      .reent_next(reent_next),
      .mp_room(mp_room),
      .inj_am(inj_am),
      .reent_in4(reent_in4),
      .reent_in5(reent_in5),
      .dslot(dslot),
      .dslot_next(dslot_next),
      .dir9(dir9),
      .kvec_reg(kvec_reg),
      .katok_reg(katok_reg),
      .stage_valid(stage_valid),
      .m5(m5),
      .m5_fmt(m5_fmt),
      .m8(m8),
      .m9(m9),
      .lane_result(lane_result),
      .lane_fp(lane_fp),
      .ft_rd_valid(ft_rd_valid),
      .ft_rd_addr(ft_rd_addr),
      .ws_ready(ws_ready),
      .fn_busy(fn_busy),
      .pr_valid(pr_valid),
      .pr_sel(pr_sel),
      .pr_data(pr_data),
      .pr_tcnt(pr_tcnt),
      .pr_last(pr_last),
      .pr_max(pr_max),
      .fnu_row_ready(fnu_row_ready),
      .fnu_row_out_valid(fnu_row_out_valid),
      .fnu_row_out_y(fnu_row_out_y)
  );


  nh_vec_out #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES(VEC_LANES),
      .SPAD_KB(SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .MAX_HEADS(MAX_HEADS),
      .WADDR_W(WADDR_W),
      .COLS_W(COLS_W),
      .L(L),
      .HI_W(HI_W)
  ) u_out (
      .clk(clk),
      .abort_req(abort_req),
      .abort_now(abort_now),
      .imp_head_ready(imp_head_ready),
      .ord_addr(ord_addr),
      .ord_valid(ord_valid),
      .rst(rst),
      .t_koff(t_koff),
      .tbl_addr(tbl_addr),
      .tbl_valid(tbl_valid),
      .vec_req_ready(vec_req_ready),
      .prd_addr(prd_addr),
      .prd_valid(prd_valid),
      .tile_imp_head(tile_imp_head),
      .ard_addr(ard_addr),
      .ard_valid(ard_valid),
      .dr_accept(dr_accept),
      .last_vec(last_vec),
      .tile_first(tile_first),
      .vfirst_reg(vfirst_reg),
      .katok_reg(katok_reg),
      .kvec_reg(kvec_reg),
      .lane_fp(lane_fp),
      .lane_result(lane_result),
      .m5(m5),
      .m5_fmt(m5_fmt),
      .m8(m8),
      .m9(m9),
      .prd_take(prd_take),
      .prd_grant(prd_grant),
      .slot_free(slot_free),
      .ih_free(ih_free),
      .ard_take(ard_take),
      .ard_grant(ard_grant),
      .ih_idle(ih_idle),
      .st_busy(st_busy),
      .st_progress(st_progress),
      .tbl_take(tbl_take),
      .tbl_grant(tbl_grant),
      .veng_done(veng_done),
      .veng_status(veng_status),
      .ord_take(ord_take),
      .ord_grant(ord_grant),
      .array_cpl_valid(array_cpl_valid),
      .array_cpl_status(array_cpl_status),
      .vec_req_valid(vec_req_valid),
      .vec_req_write(vec_req_write),
      .vec_req_addr(vec_req_addr),
      .vec_req_wdata(vec_req_wdata),
      .vec_req_wmask(vec_req_wmask),
      .imp_head_valid(imp_head_valid),
      .imp_head_index(imp_head_index),
      .imp_head_data(imp_head_data)
  );

  // -------------------------------------------------------------------------
  // Busy, progress and quiesce
  // -------------------------------------------------------------------------
  // Pipeline stages holding ARRAY work, and VEC items
  reg [STAGES:1] kvv_reg;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      kvv_reg <= {STAGES{1'b0}};
    end else begin
      kvv_reg <= {kvv_reg[STAGES-1:9], kvv_reg[8] || dir9, kvv_reg[7:1], vinj || reent};
    end
  end

  wire pipe_array = |(stage_valid & ~kvv_reg);
  // ACC_C ordering: no ARRAY item in the pipeline and no slot in use (the
  // slots hold VEC items too; waiting for them is conservative)
  assign acc_order_ok = !pipe_array && !st_busy;
  wire pipe_vec = |kvv_reg || fn_busy;

  always @(posedge clk) begin
    if (rst) begin
      array_busy <= 1'b0;
      array_progress <= 1'b0;
    end else begin
      array_busy <= prm_busy || pipe_array || st_busy || !ih_idle;
      array_progress <= dr_accept || st_progress;
    end
  end

  assign qs_idle = !prm_rd_pending && !acc_rd_pending && !ftab_rd_pending && !prm_busy &&
      !pipe_array && !pipe_vec && !st_busy && !vcmd_active && !eng_active;


endmodule

