// nh_vec_vops: VEC operations of the VECTOR command side (nh_vec_seq).
// Function: the VEC stream engine (nh_vec_eng) and the attention VEC
// operations (nh_vec_att), with the select between them: while an
// attention VEC is loaded (k_att) nh_vec_att's items, operand reads,
// working-set request, row-path requests and poison address replace the
// stream engine's, which is not started; nh_vec_att uses the engine's
// reduction results, row-pass multiplier and adder and B's input
// conversion. Wiring and selects only (no register here).
// Handshakes: items it_valid, taken by vinj; ord_valid/ord_take/ord_grant
// per lane; fnu_row_valid/fnu_row_ready; imp_tok_valid/imp_tok_ready.
// Latency: as nh_vec_eng and nh_vec_att; the selects are combinational
// (k_att changes only when a VEC is loaded).
// Abort: both clear their state in the cycle abort_req is high.
`include "nh_defs.vh"

module nh_vec_vops #(
    parameter integer ARRAY_ROWS   = 32,
    parameter integer ARRAY_COLS   = 16,
    parameter integer VEC_LANES    = 32,
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    parameter integer MAX_HEADS    = 16,
    parameter integer TI_W         = 11,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128),
    parameter integer COLS_W       = $clog2(ARRAY_COLS + 1),
    parameter integer L            = VEC_SP_LANES,
    parameter integer RPV          = VEC_LANES / ARRAY_COLS,
    parameter integer TC_W         = $clog2(VEC_LANES + 1)
) (
    // Clock, reset and abort
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Command from nh_vec_cmd: descriptor sampled at veng_load, started at veng_start;
    // work or reads in flight, a vector of an attention VEC entered, the
    // first poisoned word's byte address
    input wire [`NH_DESC_W-1:0] cmd_desc,
    input wire veng_load,
    input wire veng_start,
    output wire eng_active,
    output wire a_progress,
    output wire [`NH_FLT_INFO_W-1:0] veng_pois_info,
    // Operand read requests per lane and the scratchpad VEC client's responses
    output wire [L-1:0] ord_valid,
    output wire [L*WADDR_W-1:0] ord_addr,
    input wire [L-1:0] ord_take,
    input wire [L-1:0] ord_grant,
    input wire [L-1:0] vec_rsp_valid,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_poison,
    // Items (taken by vinj against the slot credits): lane operands, pass code,
    // row scalar and re-entry operands, store addresses and completion
    input wire vinj,
    output wire it_valid,
    output wire first_due,
    output wire it_blk,
    output wire [VEC_LANES*32-1:0] it_x,
    output wire [VEC_LANES*32-1:0] it_m,
    output wire [VEC_LANES*32-1:0] it_a,
    output wire [VEC_LANES*6-1:0] it_shift,
    output wire [VEC_LANES*WADDR_W-1:0] t_koff,
    output wire it_p1,
    output wire [2:0] it_pass,
    output wire it_nowr,
    output wire [31:0] it_s,
    output wire [VEC_LANES*32-1:0] it_g,
    output wire [VEC_LANES*32-1:0] it_b,
    output wire it_rend,
    output wire [TC_W-1:0] it_tcnt,
    output wire [RPV*WADDR_W-1:0] it_row_word,
    output wire [RPV-1:0] it_row_en,
    output wire [RPV*COLS_W-1:0] it_cols,
    output wire it_c_half,
    output wire [2:0] it_boff,
    output wire it_ct,
    output wire [2:0] it_ctk,
    output wire it_ctf,
    output wire it_cte,
    output wire [3:0] it_ctv,
    output wire [WADDR_W-1:0] it_cst,
    output wire it_cpl,
    output wire [`NH_ST_W-1:0] it_status,
    // Command constants: path, output format and stage constants, FP32 clip,
    // function and row operations, the loaded attention operation
    output wire k_vf,
    output wire k_pass,
    output wire [1:0] k_fmt,
    output wire [1:0] k_f8,
    output wire [7:0] k_zp,
    output wire [10:0] k_thr_hi,
    output wire [10:0] k_thr_lo,
    output wire [7:0] k_out_hi,
    output wire [7:0] k_out_lo,
    output wire k_clip,
    output wire [31:0] k_clip_lo,
    output wire [31:0] k_clip_hi,
    output wire k_clip_inv,
    output wire k_trans,
    output wire [`NH_FNU_FN_W-1:0] k_fnc,
    output wire k_silu,
    output wire k_gelu,
    output wire k_smax,
    output wire k_lnorm,
    output wire k_att,
    output wire k_att_p1,
    output wire k_att_p2,
    output wire k_att_imp,
    // Function evaluation unit: working set, items in flight, row path
    output wire [`NH_FTAB_REGIONS-1:0] ws_regions,
    output wire ws_req,
    input wire ws_ready,
    input wire fn_busy,
    output wire fnu_row_valid,
    input wire fnu_row_ready,
    output wire [`NH_FNU_FN_W-1:0] fnu_row_fn,
    output wire [31:0] fnu_row_x,
    input wire fnu_row_out_valid,
    input wire [31:0] fnu_row_out_y,
    // Pipeline results (row passes, ATT_P1's chunks) and the attention re-entries'
    // operand
    input wire pr_valid,
    input wire pr_sel,
    input wire [VEC_LANES*32-1:0] pr_data,
    input wire [TC_W-1:0] pr_tcnt,
    input wire pr_last,
    input wire pr_max,
    input wire acc_rd,
    output wire [VEC_LANES*32-1:0] att_acc,
    // Attention sequencer: ATT_FLAG result and the token importance stream
    output wire att_flag_valid,
    output wire [MAX_HEADS-1:0] att_flag,
    output wire imp_tok_valid,
    input wire imp_tok_ready,
    output wire [TI_W-1:0] imp_tok_pair,
    output wire [1:0] imp_tok_mask,
    output wire [63:0] imp_tok_data
);

  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam integer COLS_EXP = $clog2(ARRAY_COLS + 1);
  localparam integer TC_EXP = $clog2(VEC_LANES + 1);

  generate
    if (WADDR_W != WADDR_EXP || COLS_W != COLS_EXP || L != VEC_SP_LANES || TC_W != TC_EXP ||
        RPV * ARRAY_COLS != VEC_LANES) begin : g_param_check
      $fatal(1, "nh_vec_vops: derived parameters overridden");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // VEC stream engine: operand walks and items
  // -------------------------------------------------------------------------
  // Responses due to the walks (checker)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] eng_rsp_due;
  /* verilator lint_on UNUSEDSIGNAL */
  // The function code is the fnu's per vector; k_fn only selects it_p1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire k_fn;
  /* verilator lint_on UNUSEDSIGNAL */

  // The stream engine's outputs that nh_vec_att's replace while it runs
  wire e_eng_active;
  wire [L-1:0] e_ord_valid;
  wire [L*WADDR_W-1:0] e_ord_addr;
  wire [L-1:0] e_rsp_due;
  wire e_it_valid;
  wire [VEC_LANES*32-1:0] e_it_x;
  wire [VEC_LANES*32-1:0] e_it_m;
  wire [VEC_LANES*32-1:0] e_it_a;
  wire [RPV*WADDR_W-1:0] e_it_row_word;
  wire [RPV-1:0] e_it_row_en;
  wire [RPV*COLS_W-1:0] e_it_cols;
  wire e_it_c_half;
  wire e_it_cpl;
  wire [`NH_ST_W-1:0] e_it_status;
  wire [`NH_FTAB_REGIONS-1:0] e_ws_regions;
  wire e_ws_req;
  wire e_row_valid;
  wire [`NH_FNU_FN_W-1:0] e_row_fn;
  wire [31:0] e_row_x;
  wire [`NH_FLT_INFO_W-1:0] e_pois_info;
  wire e_it_p1;
  // The command's path; an attention item computed on the lanes (its first
  // pass loops) takes the VEC floating-point path whatever the command's
  // raw-word items take
  wire e_k_vf;
  wire e_k_pass;
  wire [TC_W-1:0] e_it_tcnt;
  wire e_it_rend;
  // ATT_P1's reduction results and the row-pass
  // controller's multiplier and adder for its row scalars
  wire ar_valid;
  wire [31:0] ar_value;
  wire ar_tag;
  wire [2:0] xm_en;
  wire [31:0] xm_a;
  wire [31:0] xm_b;
  wire [3:0] xa_en;
  wire [31:0] xa_a;
  wire [31:0] xa_b;
  wire [31:0] x_p;
  wire [31:0] x_s;
  wire e_it_nowr;
  wire [2:0] e_it_pass;
  wire [31:0] e_it_s;

  // The attention lanes' input conversion: the stream engine's conversion
  // of B (idle while k_att)
  wire cx_valid;
  wire [VEC_LANES*32-1:0] cx_data;
  wire [VEC_LANES*32-1:0] cv_data;

  nh_vec_eng #(
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES)
  ) u_eng (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .cmd_desc      (cmd_desc),
      .eng_load      (veng_load),
      .eng_start     (veng_start && !k_att),
      .eng_active    (e_eng_active),
      .ord_valid     (e_ord_valid),
      .ord_addr      (e_ord_addr),
      .ord_take      (ord_take & {L{!k_att}}),
      .ord_grant     (ord_grant & {L{!k_att}}),
      .vec_rsp_valid (vec_rsp_valid),
      .vec_rsp_rdata (vec_rsp_rdata),
      .vec_rsp_poison(vec_rsp_poison),
      .rsp_due       (e_rsp_due),
      .it_valid      (e_it_valid),
      .it_take       (vinj && !k_att),
      .first_due     (first_due),
      .it_x          (e_it_x),
      .it_m          (e_it_m),
      .it_a          (e_it_a),
      .it_shift      (it_shift),
      .it_row_word   (e_it_row_word),
      .it_row_en     (e_it_row_en),
      .it_cols       (e_it_cols),
      .it_c_half     (e_it_c_half),
      .it_boff       (it_boff),
      .it_tcnt       (e_it_tcnt),
      .it_ct         (it_ct),
      .it_ctk        (it_ctk),
      .it_ctf        (it_ctf),
      .it_cte        (it_cte),
      .it_ctv        (it_ctv),
      .it_cst        (it_cst),
      .t_koff        (t_koff),
      .it_cpl        (e_it_cpl),
      .it_status     (e_it_status),
      .it_p1         (e_it_p1),
      .ws_regions    (e_ws_regions),
      .ws_req        (e_ws_req),
      .ws_ready      (ws_ready),
      .fn_busy       (fn_busy),
      .k_vf          (e_k_vf),
      .k_pass        (e_k_pass),
      .k_fmt         (k_fmt),
      .k_f8          (k_f8),
      .k_zp          (k_zp),
      .k_thr_hi      (k_thr_hi),
      .k_thr_lo      (k_thr_lo),
      .k_out_hi      (k_out_hi),
      .k_out_lo      (k_out_lo),
      .k_clip        (k_clip),
      .k_clip_lo     (k_clip_lo),
      .k_clip_hi     (k_clip_hi),
      .k_clip_inv    (k_clip_inv),
      .k_trans       (k_trans),
      .k_fn          (k_fn),
      .k_fnc         (k_fnc),
      .k_silu        (k_silu),
      .k_gelu        (k_gelu),
      .k_smax        (k_smax),
      .k_lnorm       (k_lnorm),
      .it_pass       (e_it_pass),
      .it_nowr       (e_it_nowr),
      .it_rend       (e_it_rend),
      .it_s          (e_it_s),
      .it_g          (it_g),
      .it_b          (it_b),
      .pr_valid      (pr_valid && (!k_att || k_att_p1)),
      .pr_sel        (pr_sel && (!k_att || k_att_p1)),
      .pr_data       (pr_data),
      .pr_tcnt       (pr_tcnt),
      .pr_last       (pr_last),
      .pr_max        (pr_max),
      .row_valid     (e_row_valid),
      .row_ready     (fnu_row_ready && !k_att),
      .row_fn        (e_row_fn),
      .row_x         (e_row_x),
      .row_out_valid (fnu_row_out_valid && !k_att),
      .row_out_y     (fnu_row_out_y),
      .pois_info     (e_pois_info),
      .k_att_p1      (k_att_p1),
      .ar_valid      (ar_valid),
      .ar_value      (ar_value),
      .ar_tag        (ar_tag),
      .xm_en         (xm_en),
      .xm_a          (xm_a),
      .xm_b          (xm_b),
      .xa_en         (xa_en),
      .xa_a          (xa_a),
      .xa_b          (xa_b),
      .x_p           (x_p),
      .x_s           (x_s),
      .cx_sel        (k_att),
      .cx_valid      (cx_valid),
      .cx_data       (cx_data),
      .cv_data       (cv_data)
  );

  // -------------------------------------------------------------------------
  // Attention VEC operations (nh_vec_att): ATT_P1, ATT_FLAG, ATT_P2,
  // ATT_IMP. While one is loaded (k_att) its items, reads, working-set
  // request, row-path requests and poison address replace the stream
  // engine's, which is not started; the lane path of nh_vec_fnu takes its
  // vectors (no function item is in the pipeline then).
  // -------------------------------------------------------------------------
  wire a_eng_active;
  wire [L-1:0] a_ord_valid;
  wire [L*WADDR_W-1:0] a_ord_addr;
  wire [L-1:0] a_rsp_due;
  wire a_it_valid;
  wire [VEC_LANES*32-1:0] a_it_x;
  wire [VEC_LANES*32-1:0] a_it_m;
  wire [31:0] a_it_a;
  wire [31:0] a_it_s;
  wire a_it_p1;
  wire [2:0] a_it_pass;
  wire a_it_nowr;
  wire [TC_W-1:0] a_it_tcnt;
  wire a_it_rend;
  wire a_it_blk;
  wire [RPV*WADDR_W-1:0] a_it_row_word;
  wire [RPV-1:0] a_it_row_en;
  wire [RPV*COLS_W-1:0] a_it_cols;
  wire a_it_c_half;
  wire a_it_cpl;
  wire [`NH_ST_W-1:0] a_it_status;
  wire a_ws_req;
  wire [`NH_FTAB_REGIONS-1:0] a_ws_regions;
  wire a_row_valid;
  wire [`NH_FNU_FN_W-1:0] a_row_fn;
  wire [31:0] a_row_x;
  wire [`NH_FLT_INFO_W-1:0] a_pois_info;

  nh_vec_att #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .MAX_HEADS   (MAX_HEADS),
      .TI_W        (TI_W)
  ) u_att (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .cmd_desc      (cmd_desc),
      .eng_load      (veng_load),
      .eng_start     (veng_start),
      .k_att         (k_att),
      .k_att_p1      (k_att_p1),
      .k_att_p2      (k_att_p2),
      .k_att_imp     (k_att_imp),
      .it_blk        (a_it_blk),
      .it_tcnt       (a_it_tcnt),
      .it_rend       (a_it_rend),
      .ar_valid      (ar_valid),
      .ar_value      (ar_value),
      .ar_tag        (ar_tag),
      .xm_en         (xm_en),
      .xm_a          (xm_a),
      .xm_b          (xm_b),
      .xa_en         (xa_en),
      .xa_a          (xa_a),
      .xa_b          (xa_b),
      .x_p           (x_p),
      .x_s           (x_s),
      .fn_busy       (fn_busy),
      .eng_active    (a_eng_active),
      .vec_progress  (a_progress),
      .ord_valid     (a_ord_valid),
      .ord_addr      (a_ord_addr),
      .ord_take      (ord_take & {L{k_att}}),
      .ord_grant     (ord_grant & {L{k_att}}),
      .vec_rsp_valid (vec_rsp_valid),
      .vec_rsp_rdata (vec_rsp_rdata),
      .vec_rsp_poison(vec_rsp_poison),
      .rsp_due       (a_rsp_due),
      .it_valid      (a_it_valid),
      .it_take       (vinj && k_att),
      .it_x          (a_it_x),
      .it_m          (a_it_m),
      .it_a          (a_it_a),
      .it_s          (a_it_s),
      .it_p1         (a_it_p1),
      .it_pass       (a_it_pass),
      .it_nowr       (a_it_nowr),
      .acc_rd        (acc_rd),
      .acc_v         (att_acc),
      .pr_valid      (pr_valid && k_att),
      .pr_data       (pr_data),
      .it_row_word   (a_it_row_word),
      .it_row_en     (a_it_row_en),
      .it_cols       (a_it_cols),
      .it_c_half     (a_it_c_half),
      .it_cpl        (a_it_cpl),
      .it_status     (a_it_status),
      .ws_req        (a_ws_req),
      .ws_regions    (a_ws_regions),
      .ws_ready      (ws_ready),
      .row_valid     (a_row_valid),
      .row_ready     (fnu_row_ready && k_att),
      .row_fn        (a_row_fn),
      .row_x         (a_row_x),
      .row_out_valid (fnu_row_out_valid && k_att),
      .row_out_y     (fnu_row_out_y),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag),
      .imp_tok_valid (imp_tok_valid),
      .imp_tok_ready (imp_tok_ready),
      .imp_tok_pair  (imp_tok_pair),
      .imp_tok_mask  (imp_tok_mask),
      .imp_tok_data  (imp_tok_data),
      .pois_info     (a_pois_info),
      .cx_valid      (cx_valid),
      .cx_data       (cx_data),
      .cv_data       (cv_data)
  );

  // Selects between the stream engine and nh_vec_att (k_att changes only
  // when a VEC is loaded, after the previous one completed)
  assign eng_active = e_eng_active || a_eng_active;
  assign ord_valid = k_att ? a_ord_valid : e_ord_valid;
  assign ord_addr = k_att ? a_ord_addr : e_ord_addr;
  assign eng_rsp_due = e_rsp_due | a_rsp_due;
  assign it_valid = k_att ? a_it_valid : e_it_valid;
  assign it_x = k_att ? a_it_x : e_it_x;
  assign it_m = k_att ? a_it_m : e_it_m;
  assign it_a = k_att ? {VEC_LANES{a_it_a}} : e_it_a;
  assign it_s = k_att ? a_it_s : e_it_s;
  assign it_p1 = k_att ? a_it_p1 : e_it_p1;
  assign it_pass = k_att ? a_it_pass : e_it_pass;
  assign it_nowr = k_att ? a_it_nowr : e_it_nowr;
  assign it_tcnt = k_att ? a_it_tcnt : e_it_tcnt;
  assign it_rend = k_att ? a_it_rend : e_it_rend;
  assign it_blk = k_att && a_it_blk;
  assign k_vf = e_k_vf || (k_att && a_it_p1);
  assign k_pass = e_k_pass && !(k_att && a_it_p1);
  assign it_row_word = k_att ? a_it_row_word : e_it_row_word;
  assign it_row_en = k_att ? a_it_row_en : e_it_row_en;
  assign it_cols = k_att ? a_it_cols : e_it_cols;
  assign it_c_half = k_att ? a_it_c_half : e_it_c_half;
  assign it_cpl = k_att ? a_it_cpl : e_it_cpl;
  assign it_status = k_att ? a_it_status : e_it_status;
  assign ws_req = e_ws_req || a_ws_req;
  assign ws_regions = k_att ? a_ws_regions : e_ws_regions;
  assign fnu_row_valid = k_att ? a_row_valid : e_row_valid;
  assign fnu_row_fn = k_att ? a_row_fn : e_row_fn;
  assign fnu_row_x = k_att ? a_row_x : e_row_x;
  assign veng_pois_info = k_att ? a_pois_info : e_pois_info;

endmodule
