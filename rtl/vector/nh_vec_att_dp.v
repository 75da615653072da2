// nh_vec_att_dp: item datapath of the attention VEC operations (nh_vec_att).
// Function: the wiring of nh_vec_att_lane (the admitted scores converted
// and formed into lane items of ATT_P1, ATT_P2 and ATT_IMP, ATT_P1's m'
// and chunk records, ATT_IMP's partials) and nh_vec_att_out (the items to
// the pipeline, ATT_P1's second entries, ATT_IMP's token beats); the lane
// items and the scalar results pass between the two here only.
// Handshakes: it_valid/it_take against slot credits; imp_tok_valid/
// imp_tok_ready; the admission's credits (l_room, li_room, d_room,
// imp_room, iocc) as nh_vec_att_adm takes them.
// Latency: as nh_vec_att_lane and nh_vec_att_out (no register here).
// Abort: both clear in the first cycle of abort_req.
`include "nh_defs.vh"

module nh_vec_att_dp #(
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32,
    parameter integer SPAD_KB    = 512,
    parameter integer NR         = 32,
    parameter integer RW         = 5,
    parameter integer TAG_W      = 29,
    parameter integer GRP        = 8,
    parameter integer GI_W       = 3,
    parameter integer TI_W       = 11,
    parameter integer IDEPTH     = 16,
    parameter integer RDEPTH     = 8,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W    = $clog2(SPAD_KB * 128),
    parameter integer COLS_W     = $clog2(ARRAY_COLS + 1),
    parameter integer RPV        = VEC_LANES / ARRAY_COLS,
    parameter integer CW         = $clog2(VEC_LANES + 1),
    parameter integer ICNT_W     = $clog2(IDEPTH + 1) + 1
) (
    // Clock, reset, abort and the command's start
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire eng_start,
    // Command fields, phases, rows and the poison stop (nh_vec_att_ctl)
    input wire op_p1,
    input wire op_p2,
    input wire op_imp,
    input wire init,
    input wire [31:0] scale,
    input wire withb,
    input wire many,
    input wire klist,
    input wire dlt,
    input wire strm,
    input wire [15:0] vup,
    input wire [15:0] rows,
    input wire [15:0] cols,
    input wire [WADDR_W-1:0] p_word,
    input wire [WADDR_W-1:0] d_word,
    input wire [NR*WADDR_W-1:0] cbase,
    input wire [NR-1:0] tp,
    input wire tp_any,
    input wire ph_main,
    input wire ph_end,
    input wire all_done,
    input wire cpl_push,
    input wire pois,
    input wire [NR*32-1:0] row_m,
    input wire [NR*32-1:0] row_r,
    input wire st_push,
    input wire [RW-1:0] st_row,
    input wire [31:0] st_m,
    input wire [31:0] st_l,
    // Admitted A vectors, copies, DELTA's start vectors and the walks' state (nh_vec_att_adm)
    input wire adm,
    input wire [VEC_LANES*32-1:0] av_si,
    input wire [VEC_LANES-1:0] av_en,
    input wire [VEC_LANES-1:0] av_cmask,
    input wire [TAG_W-1:0] in_tag,
    input wire [GI_W-1:0] gi,
    input wire av_gfirst,
    input wire dneed,
    input wire [VEC_LANES*32-1:0] bv_d,
    input wire [RW-1:0] av_row,
    input wire [15:0] c0,
    input wire [CW-1:0] av_cnt,
    input wire av_glast,
    input wire [15:0] av_pos,
    input wire [ICNT_W-1:0] adm_need,
    input wire dcp,
    input wire adm_cp,
    input wire [VEC_LANES*32-1:0] av_x,
    input wire [CW-1:0] cp_cnt,
    input wire cp_last,
    input wire g_done,
    input wire a_idle,
    // Room for the admission (lane items, partials, start vectors, a group's
    // sums), the result entries in use, zero items still to generate
    output wire l_room,
    output wire li_room,
    output wire d_room,
    output wire imp_room,
    output wire [ICNT_W-1:0] iocc,
    output wire z2_due,
    // ATT_IMP's keep list (the B reader's vectors) and a poisoned keep-list
    // word
    input wire kb_valid,
    input wire kb_poison,
    input wire [VEC_LANES*32-1:0] kb_data,
    output wire kb_take,
    output wire kl_pois,
    // Register 8's results, the reduction unit's results (ATT_P1) and the
    // chunk records and sums to nh_vec_att_ctl
    input wire pr_valid,
    input wire [VEC_LANES*32-1:0] pr_data,
    input wire ar_valid,
    input wire [31:0] ar_value,
    input wire ar_tag,
    output wire rec_valid,
    output wire [RW-1:0] rec_row,
    output wire rec_cfirst,
    output wire rec_clast,
    output wire [31:0] rec_m,
    output wire [31:0] rec_mp,
    output wire cs_valid,
    output wire [31:0] cs_value,
    // Items to the pipeline and the operand of the lanes' re-entries
    output wire it_valid,
    input wire it_take,
    output wire [VEC_LANES*32-1:0] it_x,
    output wire [VEC_LANES*32-1:0] it_m,
    output wire [31:0] it_a,
    output wire [31:0] it_s,
    output wire it_p1,
    output wire [2:0] it_pass,
    output wire it_nowr,
    output wire [CW-1:0] it_tcnt,
    output wire it_rend,
    output wire it_blk,
    output wire [RPV*WADDR_W-1:0] it_row_word,
    output wire [RPV-1:0] it_row_en,
    output wire [RPV*COLS_W-1:0] it_cols,
    output wire it_c_half,
    output wire it_cpl,
    output wire [`NH_ST_W-1:0] it_status,
    input wire acc_rd,
    output wire [VEC_LANES*32-1:0] acc_v,
    // Token importance stream (ATT_IMP)
    output wire imp_tok_valid,
    input wire imp_tok_ready,
    output wire [TI_W-1:0] imp_tok_pair,
    output wire [1:0] imp_tok_mask,
    output wire [63:0] imp_tok_data,
    // Work held: lane items, ATT_P1's second entries, ATT_IMP's results
    output wire l_busy,
    output wire w_busy,
    output wire imp_busy,
    // The lanes' INT32-to-FP32 input conversion in the stream engine
    output wire cx_valid,
    output wire [VEC_LANES*32-1:0] cx_data,
    input wire [VEC_LANES*32-1:0] cv_data
);

  localparam integer VL = VEC_LANES;

  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam integer COLS_EXP = $clog2(ARRAY_COLS + 1);
  localparam integer CW_EXP = $clog2(VEC_LANES + 1);
  localparam integer ICNT_EXP = $clog2(IDEPTH + 1) + 1;

  generate
    if (WADDR_W != WADDR_EXP || COLS_W != COLS_EXP || CW != CW_EXP || ICNT_W != ICNT_EXP ||
        RPV * ARRAY_COLS != VEC_LANES || NR > 32) begin : g_param_check
      $fatal(1, "nh_vec_att_dp: illegal lane or derived parameters");
    end
  endgenerate

  // Lane items to nh_vec_att_out and the lanes' scalar results
  wire l_valid;
  wire l_take;
  wire [VL*32-1:0] l_x;
  wire [VL*32-1:0] l_m;
  wire [31:0] l_a;
  wire [31:0] l_s;
  wire [RPV*WADDR_W-1:0] l_row_word;
  wire [RPV-1:0] l_row_en;
  wire [RPV*COLS_W-1:0] l_cols;
  wire l_c_half;
  wire [CW-1:0] l_tcnt;
  wire l_blk;
  wire ls_valid;
  wire [VL*32-1:0] ls_v;
  wire [TAG_W-1:0] ls_tag;
  // Checker signals: an ATT_IMP item's entry and its partial index, the
  // start vectors' FIFO, a read of the empty FIFO of -m'
  /* verilator lint_off UNUSEDSIGNAL */
  wire l_ent;
  wire [GI_W-1:0] l_ent_gi;
  wire dq_pop;
  wire dq_valid;
  wire mq_late;
  /* verilator lint_on UNUSEDSIGNAL */

  // ATT_P1's FIFO of -m' in the lane unit is read as each chunk's second
  // entry (code 2, nh_vec_att_p1w) is taken, so it stays in step with the
  // chunks (mq_late: a read found it empty)
  nh_vec_att_lane #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES),
      .SPAD_KB   (SPAD_KB),
      .NR        (NR),
      .RW        (RW),
      .TAG_W     (TAG_W),
      .GRP       (GRP),
      .GI_W      (GI_W)
  ) u_lane (
      .clk        (clk),
      .rst        (rst),
      .abort_req  (abort_req),
      .eng_start  (eng_start),
      .k_p1       (op_p1),
      .k_imp      (op_imp),
      .k_init     (init),
      .k_scale    (scale),
      .cbase      (cbase),
      .row_m      (row_m),
      .row_r      (row_r),
      .in_valid   (adm),
      .in_a       (av_si),
      .in_en      (av_en),
      .in_cmask   (av_cmask),
      .in_tag     (in_tag),
      .in_gi      (gi),
      .in_gfirst  (av_gfirst),
      .in_dinit   (dneed),
      .in_d       (bv_d),
      .l_room     (l_room),
      .i_room     (li_room),
      .d_room     (d_room),
      .li_valid   (l_valid),
      .li_take    (l_take),
      .li_x       (l_x),
      .li_m       (l_m),
      .li_a       (l_a),
      .li_s       (l_s),
      .li_row_word(l_row_word),
      .li_row_en  (l_row_en),
      .li_cols    (l_cols),
      .li_c_half  (l_c_half),
      .li_tcnt    (l_tcnt),
      .li_blk     (l_blk),
      .acc_rd     (acc_rd || (op_p1 && it_take && (it_pass == 3'd2))),
      .acc_v      (acc_v),
      .pr_valid   (pr_valid),
      .pr_data    (pr_data),
      .ar_valid   (ar_valid),
      .ar_value   (ar_value),
      .ar_tag     (ar_tag),
      .rec_valid  (rec_valid),
      .rec_row    (rec_row),
      .rec_cfirst (rec_cfirst),
      .rec_clast  (rec_clast),
      .rec_m      (rec_m),
      .rec_mp     (rec_mp),
      .cs_valid   (cs_valid),
      .cs_value   (cs_value),
      .s_valid    (ls_valid),
      .s_v        (ls_v),
      .s_tag      (ls_tag),
      .ent        (l_ent),
      .ent_gi     (l_ent_gi),
      .dq_pop     (dq_pop),
      .dq_valid   (dq_valid),
      .mq_empty_rd(mq_late),
      .cx_valid   (cx_valid),
      .cx_data    (cx_data),
      .cv_data    (cv_data),
      .busy       (l_busy)
  );

  // Items to the pipeline, ATT_P1's second entries, token beats
  nh_vec_att_out #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES),
      .SPAD_KB   (SPAD_KB),
      .NR        (NR),
      .RW        (RW),
      .TI_W      (TI_W),
      .IDEPTH    (IDEPTH),
      .RDEPTH    (RDEPTH)
  ) u_out (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .eng_start    (eng_start),
      .op_p1        (op_p1),
      .op_p2        (op_p2),
      .op_imp       (op_imp),
      .withb        (withb),
      .many         (many),
      .klist        (klist),
      .dlt          (dlt),
      .strm         (strm),
      .vup          (vup),
      .rows         (rows),
      .cols         (cols),
      .p_word       (p_word),
      .d_word       (d_word),
      .cbase        (cbase),
      .tp           (tp),
      .tp_any       (tp_any),
      .ph_main      (ph_main),
      .ph_end       (ph_end),
      .all_done     (all_done),
      .cpl_push     (cpl_push),
      .pois         (pois),
      .g_done       (g_done),
      .a_idle       (a_idle),
      .st_push      (st_push),
      .st_row       (st_row),
      .st_m         (st_m),
      .st_l         (st_l),
      .adm          (adm),
      .av_si        (av_si),
      .av_row       (av_row),
      .c0           (c0),
      .av_cnt       (av_cnt),
      .av_glast     (av_glast),
      .adm_need     (adm_need),
      .iocc         (iocc),
      .z_due        (z2_due),
      .dcp          (dcp),
      .adm_cp       (adm_cp),
      .av_x         (av_x),
      .av_pos       (av_pos),
      .cp_cnt       (cp_cnt),
      .cp_last      (cp_last),
      .l_valid      (l_valid),
      .l_take       (l_take),
      .l_x          (l_x),
      .l_m          (l_m),
      .l_a          (l_a),
      .l_s          (l_s),
      .l_row_word   (l_row_word),
      .l_row_en     (l_row_en),
      .l_cols       (l_cols),
      .l_c_half     (l_c_half),
      .l_tcnt       (l_tcnt),
      .l_blk        (l_blk),
      .k_scale      (scale),
      .mp_valid     (rec_valid),
      .mp_value     (rec_mp),
      .w_busy       (w_busy),
      .ls_valid     (ls_valid),
      .ls_v         (ls_v),
      .ls_tag       (ls_tag),
      .it_valid     (it_valid),
      .it_take      (it_take),
      .it_x         (it_x),
      .it_m         (it_m),
      .it_a         (it_a),
      .it_s         (it_s),
      .it_p1        (it_p1),
      .it_pass      (it_pass),
      .it_nowr      (it_nowr),
      .it_tcnt      (it_tcnt),
      .it_rend      (it_rend),
      .it_blk       (it_blk),
      .it_row_word  (it_row_word),
      .it_row_en    (it_row_en),
      .it_cols      (it_cols),
      .it_c_half    (it_c_half),
      .it_cpl       (it_cpl),
      .it_status    (it_status),
      .imp_room     (imp_room),
      .kb_valid     (kb_valid),
      .kb_poison    (kb_poison),
      .kb_data      (kb_data),
      .kb_take      (kb_take),
      .kl_pois      (kl_pois),
      .imp_busy     (imp_busy),
      .imp_tok_valid(imp_tok_valid),
      .imp_tok_ready(imp_tok_ready),
      .imp_tok_pair (imp_tok_pair),
      .imp_tok_mask (imp_tok_mask),
      .imp_tok_data (imp_tok_data)
  );

endmodule
