// nh_vec_eng: VEC stream engine (operand walks, vector join, item store info).
// Function: runs one VEC of CVT, ADD, MUL, AFFINE, REQUANT, EXP, RECIP,
// RSQRT, SILU, GELU, RMAX, RSUM, SOFTMAX or LAYERNORM. nh_vec_eng_walk walks
// A, B (tensor, or row 0 for every row) and the per-column records P (AFFINE
// with PCOL, REQUANT) and gathers the P vectors of one A vector;
// nh_vec_eng_item forms the lane operands. Elementwise: one item per A vector,
// per lane x and m, a of t = fl(fl(x * m) + a) (a function's first pass:
// its argument) or the REQUANT record. RMAX, RSUM: A's vectors go to
// nh_vec_red (nh_vec_eng_rred); each row result is an item of one element.
// SOFTMAX, LAYERNORM: B's reader walks A once (pass 1), A's twice (2, 3);
// nh_vec_rowp holds two rows' scalars. Items carry row addresses, column
// counts (or the transposed base or row group) and completion. The walks share each
// lane's operand read port of nh_vec_store in turns. A poisoned word stops the
// items: the other walks are read to their end and dropped, then an item with
// no row enabled completes with POISON.
// Handshakes: it_valid/it_take (taken against slot credits); ord_valid/
// ord_take/ord_grant per lane. Latency: read grant to item at least
// NH_SPAD_RD_LAT + 5 cycles; first_due: A's first vector at the join next.
// Abort: every walk, buffer, the reduction unit and every flag clear in the
// first cycle; active stays high until no read is in flight.
`include "nh_defs.vh"

module nh_vec_eng #(
    parameter integer ARRAY_COLS   = 16,
    parameter integer VEC_LANES    = 32,
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128),
    parameter integer COLS_W       = $clog2(ARRAY_COLS + 1),
    parameter integer L            = VEC_SP_LANES,
    parameter integer RPV          = VEC_LANES / ARRAY_COLS,
    parameter integer TC_W         = $clog2(VEC_LANES + 1)
) (
    input wire clk,
    input wire rst,
    // Abort (engine issue port)
    input wire abort_req,
    // Command: descriptor sampled at eng_load (acceptance), walks started at
    // eng_start (the next cycle)
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`NH_DESC_W-1:0] cmd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire eng_load,
    input wire eng_start,
    // Walks running or reads in flight (quiesce and the next start)
    output wire eng_active,
    // Operand read requests into the store's request registers, per lane
    output wire [L-1:0] ord_valid,
    output wire [L*WADDR_W-1:0] ord_addr,
    input wire [L-1:0] ord_take,
    input wire [L-1:0] ord_grant,
    // Scratchpad VEC client responses; the responses due to the walks (checker)
    input wire [L-1:0] vec_rsp_valid,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_poison,
    output wire [L-1:0] rsp_due,
    // Item: lane operands, path and store information
    output wire it_valid,
    input wire it_take,
    // A's first vector of the command enters its conversion's second
    // register in the next cycle (the elementwise first item may then be
    // valid; nh_vector reserves that cycle)
    output wire first_due,
    output wire [VEC_LANES*32-1:0] it_x,
    output wire [VEC_LANES*32-1:0] it_m,
    output wire [VEC_LANES*32-1:0] it_a,
    output wire [VEC_LANES*6-1:0] it_shift,
    output wire [RPV*WADDR_W-1:0] it_row_word,
    output wire [RPV-1:0] it_row_en,
    output wire [RPV*COLS_W-1:0] it_cols,
    output wire it_c_half,
    // Transposed store: element k at it_row_word[0] + t_koff[k], byte offset
    // it_boff, elements below it_tcnt
    output wire [2:0] it_boff,
    output wire [TC_W-1:0] it_tcnt,
    output wire [VEC_LANES*WADDR_W-1:0] t_koff,
    // Transposed store of whole words (corner-turn buffer): the item is a
    // vector of a row group, its index in the group, group first and last,
    // valid rows of the group, C's column stride in words
    output wire it_ct,
    output wire [2:0] it_ctk,
    output wire it_ctf,
    output wire it_cte,
    output wire [3:0] it_ctv,
    output wire [WADDR_W-1:0] it_cst,
    output wire it_cpl,
    output wire [`NH_ST_W-1:0] it_status,
    // Function item (EXP, RECIP, RSQRT): its first pass forms the argument
    // of the function evaluation unit and its result re-enters the pipeline
    output wire it_p1,
    // Function evaluation: working set request and ready, and function items
    // still in flight (the POISON item waits for them)
    output wire [`NH_FTAB_REGIONS-1:0] ws_regions,
    output wire ws_req,
    input wire ws_ready,
    input wire fn_busy,
    // Command constants (held from eng_load to the completion): path, output
    // format and the output stage's constants, FP32 clip
    output wire k_vf,
    output wire k_pass,
    output wire [1:0] k_fmt,
    // FP8 output {E5M2, FP8}: k_fmt is then NH_VF_INT8 (one byte)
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
    output wire k_fn,
    output wire [`NH_FNU_FN_W-1:0] k_fnc,
    // Multi-pass function items: SILU (three passes), GELU (six passes)
    output wire k_silu,
    output wire k_gelu,
    // Row operations: SOFTMAX, LAYERNORM; an item's pass code (nh_vec_mpass),
    // whether it writes no slot (passes 1 and 2), and the operands of its
    // re-entries: the row scalar (rl or rs) and LAYERNORM's gamma and beta
    output wire k_smax,
    output wire k_lnorm,
    output wire [2:0] it_pass,
    output wire it_nowr,
    output wire it_rend,
    output wire [31:0] it_s,
    output wire [VEC_LANES*32-1:0] it_g,
    output wire [VEC_LANES*32-1:0] it_b,
    // Pipeline results to the reduction unit (row passes; always taken):
    // elements below pr_tcnt, row end, MAX (SOFTMAX pass 1) or SUM
    input wire pr_valid,
    // pr_valid without the abort (selects the reduction unit's data)
    input wire pr_sel,
    input wire [VEC_LANES*32-1:0] pr_data,
    input wire [TC_W-1:0] pr_tcnt,
    input wire pr_last,
    input wire pr_max,
    // Function evaluation unit's row path
    output wire row_valid,
    input wire row_ready,
    output wire [`NH_FNU_FN_W-1:0] row_fn,
    output wire [31:0] row_x,
    input wire row_out_valid,
    input wire [31:0] row_out_y,
    // Byte address of the first poisoned word (valid with a POISON item)
    output wire [`NH_FLT_INFO_W-1:0] pois_info,
    // ATT_P1 (nh_vec_att) runs: the pipeline results are its chunk vectors
    // (one-vector rows, every result taken: ar_*), and the row-pass
    // controller's multiplier and adder serve its row scalars (x_*)
    input wire k_att_p1,
    output wire ar_valid,
    output wire [31:0] ar_value,
    output wire ar_tag,
    input wire [2:0] xm_en,
    input wire [31:0] xm_a,
    input wire [31:0] xm_b,
    input wire [3:0] xa_en,
    input wire [31:0] xa_a,
    input wire [31:0] xa_b,
    output wire [31:0] x_p,
    output wire [31:0] x_s,
    // The attention lanes' input conversion (nh_vec_att_lane) on B's
    // conversion while an attention operation is loaded (cx_sel, held for
    // the command; the walks are idle then): INT32 to fl(value), never
    // stalled, two cycles
    input wire cx_sel,
    input wire cx_valid,
    input wire [VEC_LANES*32-1:0] cx_data,
    output wire [VEC_LANES*32-1:0] cv_data
);

  localparam integer VL = VEC_LANES;
  // P vectors per A vector: two for FP32 pairs, four for ARRAY records
  localparam integer NPV = 4;
  // Operand readers: A, B and P
  localparam integer NS = 3;
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam integer COLS_EXP = $clog2(ARRAY_COLS + 1);

  generate
    if (L != VEC_SP_LANES || WADDR_W != WADDR_EXP || COLS_W != COLS_EXP ||
        RPV * ARRAY_COLS != VEC_LANES || VEC_LANES < 4 ||
        WADDR_W + 3 > `NH_FLT_INFO_W) begin : g_param_check
      $fatal(1, "nh_vec_eng: illegal lane, column or scratchpad parameters");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Command fields and constants, sampled at acceptance (nh_vec_eng_kfld)
  // -------------------------------------------------------------------------
  wire [7:0] op_reg;
  wire [1:0] a_fmt_reg;
  wire [1:0] b_fmt_reg;
  wire a_sgn_reg;
  wire b_sgn_reg;
  wire b_row_reg;
  wire pcol_reg;
  wire [15:0] rows_reg;
  wire [15:0] cols_reg;
  // Every row is one vector (the reduction unit's one-vector path)
  wire one_reg;
  wire [WADDR_W-1:0] a_word_reg;
  wire [WADDR_W-1:0] a_stride_reg;
  wire [WADDR_W-1:0] b_word_reg;
  wire [WADDR_W-1:0] b_stride_reg;
  wire [WADDR_W-1:0] c_word_reg;
  wire [WADDR_W-1:0] c_stride_reg;
  wire [WADDR_W-1:0] p_word_reg;
  wire [31:0] scale_reg;
  wire [31:0] bias_reg;
  wire k_rq;
  wire k_red;
  wire k_rmax;
  wire k_row;
  // Transposed store's mode (nh_vec_eng_ocfg)
  wire k_tct;
  wire [1:0] k_glg;

  nh_vec_eng_kfld #(
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES)
  ) u_kfld (
      .clk         (clk),
      .cmd_desc    (cmd_desc),
      .eng_load    (eng_load),
      .op_reg      (op_reg),
      .a_fmt_reg   (a_fmt_reg),
      .b_fmt_reg   (b_fmt_reg),
      .a_sgn_reg   (a_sgn_reg),
      .b_sgn_reg   (b_sgn_reg),
      .b_row_reg   (b_row_reg),
      .pcol_reg    (pcol_reg),
      .rows_reg    (rows_reg),
      .cols_reg    (cols_reg),
      .one_reg     (one_reg),
      .a_word_reg  (a_word_reg),
      .a_stride_reg(a_stride_reg),
      .b_word_reg  (b_word_reg),
      .b_stride_reg(b_stride_reg),
      .c_word_reg  (c_word_reg),
      .c_stride_reg(c_stride_reg),
      .p_word_reg  (p_word_reg),
      .scale_reg   (scale_reg),
      .bias_reg    (bias_reg),
      .k_vf        (k_vf),
      .k_pass      (k_pass),
      .k_rq        (k_rq),
      .k_red       (k_red),
      .k_rmax      (k_rmax),
      .k_row       (k_row),
      .k_fmt       (k_fmt),
      .k_fn        (k_fn),
      .k_fnc       (k_fnc),
      .k_silu      (k_silu),
      .k_gelu      (k_gelu),
      .k_smax      (k_smax),
      .k_lnorm     (k_lnorm),
      .k_f8        (k_f8),
      .k_zp        (k_zp),
      .k_thr_hi    (k_thr_hi),
      .k_thr_lo    (k_thr_lo),
      .k_out_hi    (k_out_hi),
      .k_out_lo    (k_out_lo),
      .k_clip      (k_clip),
      .k_clip_lo   (k_clip_lo),
      .k_clip_hi   (k_clip_hi),
      .k_clip_inv  (k_clip_inv),
      .k_trans     (k_trans),
      .k_tct       (k_tct),
      .k_glg       (k_glg)
  );


  wire op_add = op_reg == `NH_VOP_ADD;
  wire op_mul = op_reg == `NH_VOP_MUL;
  wire op_aff = op_reg == `NH_VOP_AFFINE;
  wire op_exp = op_reg == `NH_VOP_EXP;
  wire use_b = op_add || op_mul;
  // B's reader runs: B joined with A, or pass 1 of a row operation
  wire use_bw = use_b || k_row;
  wire use_p = (op_aff && pcol_reg) || k_rq || k_lnorm;

  // cross-module wires
  wire [NS-1:0] s_idle;
  wire [NS*WADDR_W-1:0] s_pois_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NS-1:0] u_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NS-1:0] u_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] c_valid;
  reg [1:0] c_ready;
  wire [2*VL*32-1:0] c_data;
  wire [1:0] c_row_end;
  wire [1:0] c_last;
  wire [1:0] c_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*VL-1:0] c_en;
  /* verilator lint_on UNUSEDSIGNAL */
  wire  pfull_reg;
  wire  ppois_reg;
  wire  plast_reg;
  wire  p_pop;
  wire [NPV*VL*32-1:0] pflat;
  wire [1:0] o_sz;

  nh_vec_eng_walk #(
      .VEC_LANES(VEC_LANES),
      .SPAD_KB(SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .WADDR_W(WADDR_W),
      .L(L)
  ) u_walk (
      .clk(clk),
      .abort_req(abort_req),
      .eng_start(eng_start),
      .ord_grant(ord_grant),
      .ord_take(ord_take),
      .rst(rst),
      .vec_rsp_poison(vec_rsp_poison),
      .vec_rsp_rdata(vec_rsp_rdata),
      .vec_rsp_valid(vec_rsp_valid),
      .a_fmt_reg(a_fmt_reg),
      .a_sgn_reg(a_sgn_reg),
      .a_stride_reg(a_stride_reg),
      .a_word_reg(a_word_reg),
      .b_fmt_reg(b_fmt_reg),
      .b_row_reg(b_row_reg),
      .b_sgn_reg(b_sgn_reg),
      .b_stride_reg(b_stride_reg),
      .b_word_reg(b_word_reg),
      .c_ready(c_ready),
      .cols_reg(cols_reg),
      .k_fmt(k_fmt),
      .k_row(k_row),
      .k_rq(k_rq),
      .k_tct(k_tct),
      .grp_lg(k_glg),
      .p_pop(p_pop),
      .p_word_reg(p_word_reg),
      .rows_reg(rows_reg),
      .use_b(use_bw),
      .use_p(use_p),
      .s_idle(s_idle),
      .s_pois_word(s_pois_word),
      .u_valid(u_valid),
      .u_ready(u_ready),
      .c_valid(c_valid),
      .c_data(c_data),
      .c_row_end(c_row_end),
      .c_last(c_last),
      .c_poison(c_poison),
      .c_en(c_en),
      .pfull_reg(pfull_reg),
      .ppois_reg(ppois_reg),
      .plast_reg(plast_reg),
      .pflat(pflat),
      .o_sz(o_sz),
      .ord_valid(ord_valid),
      .ord_addr(ord_addr),
      .rsp_due(rsp_due),
      .k_smax(k_smax),
      .first_due(first_due),
      .cx_sel(cx_sel),
      .cx_valid(cx_valid),
      .cx_data(cx_data),
      .cv_data(cv_data)
  );


  // -------------------------------------------------------------------------
  // Row passes (SOFTMAX, LAYERNORM): B's reader walks A once (stream 1:
  // pass 1 of each row), A's reader twice (stream 2: passes 2 and 3);
  // nh_vec_rowp holds two rows' scalars, so stream 1 runs a row ahead.
  // -------------------------------------------------------------------------
  localparam [1:0] RP3 = 2'd2;
  localparam [2:0] PS_ROW_P1 = 3'd6;
  localparam [2:0] PS_ROW_P2 = 3'd4;
  localparam [2:0] PS_ROW_P3 = 3'd0;
  // LAYERNORM's passes 2 and 3 enter in AM order (nh_vec_mpass)
  localparam [2:0] PS_LN_P2 = 3'd5;
  localparam [2:0] PS_LN_P3 = 3'd1;
  // A SOFTMAX pass 2 item taken in cycle c gives its sum vector to the
  // reduction unit from the fnu in c + 2 NH_FNU_LAT + 8 (two loops); a pass 1
  // item taken in c' gives its maximum vector from register 8 in c' + 8. The
  // unit has one input, so a pass 1 item is not taken 2 NH_FNU_LAT + 8
  // cycles after a pass 2 item.
  localparam integer PR_GAP = 2 * `NH_FNU_LAT + 8;
  wire [1:0] rp_pass;
  wire rp_go;
  wire rp_go1;
  wire rp_same;
  wire [31:0] rp_neg_c;
  wire rp_adv1;
  wire rp_adv2;
  wire rp_busy;
  wire red_out_valid;
  wire [31:0] red_out_value;
  wire red_out_tag;
  reg run_reg;
  reg pois_reg;
  // Stream 1 met a poisoned word: its row and later rows are not admitted
  reg s1_pois_reg;

  nh_vec_rowp u_rowp (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .start        (eng_start),
      .k_smax       (k_smax),
      .k_lnorm      (k_lnorm),
      .k_inv_n      (scale_reg),
      .k_eps        (bias_reg),
      .adv1         (rp_adv1),
      .adv2         (rp_adv2),
      .stop         (pois_reg),
      .go1          (rp_go1),
      .pass         (rp_pass),
      .go           (rp_go),
      .same_row     (rp_same),
      .neg_c        (rp_neg_c),
      .s_row        (it_s),
      .rr_valid     (k_row && red_out_valid),
      .rr_tag       (red_out_tag),
      .rr_value     (red_out_value),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_fn       (row_fn),
      .row_x        (row_x),
      .row_out_valid(row_out_valid),
      .row_out_y    (row_out_y),
      .busy         (rp_busy),
      .x_sel        (k_att_p1),
      .xm_en        (xm_en),
      .xm_a         (xm_a),
      .xm_b         (xm_b),
      .xa_en        (xa_en),
      .xa_a         (xa_a),
      .xa_b         (xa_b),
      .x_p          (x_p),
      .x_s          (x_s)
  );

  // -------------------------------------------------------------------------
  // Join: one item per A vector with its B vector and its P vectors; for a
  // row operation stream 2's items (A) and SOFTMAX's pass 1 items (B)
  // -------------------------------------------------------------------------
  reg [NS-1:0] end_reg;
  reg [WADDR_W-1:0] pois_word_reg;
  // The item writes slots: every OP but the row passes 1 and 2
  wire it_s1;
  wire it_wr = !k_row || (!it_s1 && (rp_pass == RP3));
  // P pairs with LAYERNORM's pass 3 only
  wire p_now = use_p && (!k_row || (rp_pass == RP3));
  wire a_v = c_valid[0];
  wire b_v = c_valid[1] || !use_b;
  wire p_v = pfull_reg || !p_now;
  wire a_p = c_poison[0];
  wire b_p = use_b && c_poison[1];
  wire p_p = p_now && ppois_reg;
  // A function item waits for the working set of its regions, a row pass
  // for its row scalars; stream 2 stops at the row whose pass 1 was
  // poisoned.
  wire ws_ok = !(k_fn || k_row) || ws_ready;
  wire s2_ok = !k_row || (rp_go && !(s1_pois_reg && rp_same));
  wire join_v = run_reg && !pois_reg && !k_red && a_v && b_v && p_v && ws_ok && s2_ok;
  wire join_pois = a_p || b_p || p_p;
  wire pois_hit_j = join_v && join_pois && !abort_req;
  // Stream 1 (pass 1 of the row operations): B's vectors while the row's
  // scalar set is free; SOFTMAX items away from a pass 2 result's cycle
  reg [PR_GAP:1] gap_reg;
  wire s1_v = run_reg && !pois_reg && !s1_pois_reg && k_row && c_valid[1] && rp_go1;
  wire s1_pois_hit = s1_v && c_poison[1] && !abort_req;
  wire s1_item_v = s1_v && !c_poison[1] && k_smax && ws_ok && !gap_reg[PR_GAP];
  // The item that ends the command with POISON (for RMAX and RSUM once the
  // rows before the poisoned one have left the reduction unit)
  wire it_end;
  wire take_n = it_take && !it_end && !abort_req;
  wire take_end = it_take && it_end && !abort_req;
  wire take1 = take_n && it_s1;
  wire take2 = take_n && !it_s1;
  assign it_s1 = s1_item_v && !it_end;

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      gap_reg <= {PR_GAP{1'b0}};
    end else begin
      gap_reg <= {gap_reg[PR_GAP-1:1], take2 && k_smax && (rp_pass != RP3)};
    end
  end

  // -------------------------------------------------------------------------
  // Row reductions (RMAX, RSUM from A; LAYERNORM's pass 1 from B): the
  // vectors go to nh_vec_red (nh_vec_eng_rred); RMAX and RSUM row results
  // are the items (one element, column 0 of C), their rows alternating
  // between the unit's two sets. A poisoned vector closes its RMAX or RSUM
  // row in the unit; that row's result is dropped. The row passes' pipeline
  // results (pr_*) take the unit's input first.
  // -------------------------------------------------------------------------
  wire red_idle;
  wire red_take;
  wire pois_hit_r;
  wire red_pre;
  wire red_last;
  // Row operations: the POISON stop comes when stream 2 reaches the row of
  // stream 1's poisoned word (at once when it is on that row)
  wire pois_hit_s = k_row && run_reg && s1_pois_reg && rp_same && !pois_reg && !abort_req;
  wire pois_hit = pois_hit_j || pois_hit_r || pois_hit_s;

  nh_vec_eng_rred #(
      .VEC_LANES(VEC_LANES)
  ) u_rred (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .eng_start    (eng_start),
      .k_row        (k_row),
      .k_red        (k_red),
      .k_rmax       (k_rmax),
      .k_lnorm      (k_lnorm),
      .k_att_p1     (k_att_p1),
      .k_one        (one_reg),
      .rows         (rows_reg),
      .run          (run_reg),
      .pois         (pois_reg),
      .s1_v         (s1_v),
      .take_n       (take_n),
      .take_end     (take_end),
      .pois_other   (pois_hit_j || pois_hit_s),
      .a_valid      (c_valid[0]),
      .c_data       (c_data),
      .c_en         (c_en),
      .c_row_end    (c_row_end),
      .c_poison     (c_poison),
      .pr_valid     (pr_valid),
      .pr_sel       (pr_sel),
      .pr_data      (pr_data),
      .pr_tcnt      (pr_tcnt),
      .pr_last      (pr_last),
      .pr_max       (pr_max),
      .red_take     (red_take),
      .pois_hit_r   (pois_hit_r),
      .red_pre      (red_pre),
      .it_end       (it_end),
      .red_last     (red_last),
      .red_out_valid(red_out_valid),
      .red_out_value(red_out_value),
      .red_out_tag  (red_out_tag),
      .red_idle     (red_idle)
  );

  assign ar_valid = red_out_valid && k_att_p1;
  assign ar_value = red_out_value;
  assign ar_tag = red_out_tag;

  // The vectors that end a row of stream 1 (SOFTMAX items, LAYERNORM
  // reductions) and a pass-row of stream 2
  wire cr_ln_take = red_take && k_row;
  assign rp_adv1 = k_row && (take1 || cr_ln_take) && c_row_end[1];
  assign rp_adv2 = k_row && take2 && c_row_end[0];

  // After a poisoned item every walk is read to its end and dropped; stream
  // 1's poisoned vector is dropped at once.
  wire [NS-1:0] s_have = {pfull_reg, c_valid[1], c_valid[0]};
  wire [NS-1:0] drain_pop = {NS{pois_reg}} & ~end_reg & s_have;
  wire [NS-1:0] pop = ({NS{take2 && !k_red || pois_hit_j}} & {p_now, use_b, 1'b1}) |
      {1'b0, take1 || cr_ln_take || s1_pois_hit, red_take && k_red} |
      (drain_pop & {NS{!abort_req}});
  wire [NS-1:0] pop_last = {plast_reg, c_last[1], c_last[0]};
  assign p_pop = pop[2];

  always @* begin
    c_ready = pop[1:0];
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      run_reg <= 1'b0;
      pois_reg <= 1'b0;
      s1_pois_reg <= 1'b0;
      end_reg <= {NS{1'b1}};
    end else if (eng_start) begin
      run_reg <= 1'b1;
      pois_reg <= 1'b0;
      s1_pois_reg <= 1'b0;
      end_reg <= {!use_p, !use_bw, 1'b0};
    end else begin
      if ((take_n && it_cpl) || take_end) begin
        run_reg <= 1'b0;
      end
      if (pois_hit) begin
        pois_reg <= 1'b1;
      end else if (take_end) begin
        pois_reg <= 1'b0;
      end
      if (s1_pois_hit) begin
        s1_pois_reg <= 1'b1;
      end
      end_reg <= end_reg | (pop & pop_last);
    end
  end

  // Word address of the first poisoned word: stream 1's, else A's, else
  // B's, else P's
  always @(posedge clk) begin
    if (s1_pois_hit) begin
      pois_word_reg <= s_pois_word[WADDR_W+:WADDR_W];
    end else if ((pois_hit_j || pois_hit_r) && !s1_pois_reg) begin
      pois_word_reg <= a_p ? s_pois_word[0+:WADDR_W] :
          (b_p ? s_pois_word[WADDR_W+:WADDR_W] : s_pois_word[2*WADDR_W+:WADDR_W]);
    end
  end


  assign pois_info = {{(`NH_FLT_INFO_W - WADDR_W - 3) {1'b0}}, pois_word_reg, 3'b000};
  assign it_valid = run_reg && (it_end ? ((&end_reg) && !fn_busy && !rp_busy) :
      (k_red ? red_pre : (s1_item_v || (join_v && !join_pois))));
  // LAYERNORM's pass 2 item (code 5) leaves register 8 for the reduction
  // unit without a loop
  assign it_p1 = !it_end && (k_row ? (!it_s1 && !(k_lnorm && (rp_pass != RP3))) : k_fn);
  assign it_pass = (!k_row || it_end) ? PS_ROW_P3 : (it_s1 ? PS_ROW_P1 :
      (k_lnorm ? ((rp_pass == RP3) ? PS_LN_P3 : PS_LN_P2) :
      ((rp_pass == RP3) ? PS_ROW_P3 : PS_ROW_P2)));
  // A transposed group's vectors before its last write no slot (the last
  // writes the group's 2 NB32 slots, the cost of a transposed item)
  assign it_nowr = !it_end && (!it_wr || (it_ct && !it_cte));
  assign it_rend = it_s1 ? c_row_end[1] : c_row_end[0];
  assign ws_req = eng_start && (k_fn || k_row);
  assign ws_regions = (k_silu || k_gelu) ? 4'b0011 : ((op_exp || k_smax) ? 4'b0001 :
      (k_lnorm ? 4'b0000 : ((k_fnc == `NH_FNU_RECIP) ? 4'b0010 : 4'b1100)));
  assign it_cpl = it_end || (k_red ? red_last : (c_last[0] && it_wr));
  assign it_status = it_end ? `NH_ST_POISON : `NH_ST_OK;
  assign eng_active = run_reg || !(&s_idle) || !red_idle || rp_busy;
  assign it_cst = c_stride_reg;
  nh_vec_eng_item #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES(VEC_LANES),
      .SPAD_KB(SPAD_KB),
      .WADDR_W(WADDR_W),
      .COLS_W(COLS_W),
      .RPV(RPV),
      .TC_W(TC_W)
  ) u_item (
      .clk(clk),
      .eng_start(eng_start),
      .bias_reg(bias_reg),
      .c_stride_reg(c_stride_reg),
      .c_word_reg(c_word_reg),
      .cols_reg(cols_reg),
      .it_end(it_end),
      .it_wr(it_wr),
      .k_gelu(k_gelu),
      .k_red(k_red),
      .k_row(k_row),
      .k_rq(k_rq),
      .k_silu(k_silu),
      .k_smax(k_smax),
      .k_trans(k_trans),
      .op_add(op_add),
      .op_aff(op_aff),
      .op_exp(op_exp),
      .op_mul(op_mul),
      .pcol_reg(pcol_reg),
      .red_out_value(red_out_value),
      .rp_neg_c(rp_neg_c),
      .rp_s(it_s),
      .it_s1(it_s1),
      .scale_reg(scale_reg),
      .take_n(take_n),
      .c_data(c_data),
      .c_row_end(c_row_end),
      .o_sz(o_sz),
      .pflat(pflat),
      .it_x(it_x),
      .it_m(it_m),
      .it_a(it_a),
      .it_shift(it_shift),
      .it_row_word(it_row_word),
      .it_row_en(it_row_en),
      .it_cols(it_cols),
      .it_c_half(it_c_half),
      .it_boff(it_boff),
      .it_tcnt(it_tcnt),
      .t_koff(t_koff),
      .k_tct(k_tct),
      .k_glg(k_glg),
      .rows_reg(rows_reg),
      .it_ct(it_ct),
      .it_ctk(it_ctk),
      .it_ctf(it_ctf),
      .it_cte(it_cte),
      .it_ctv(it_ctv),
      .it_g(it_g),
      .it_b(it_b)
  );

endmodule

