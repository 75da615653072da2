// nh_vec_att_out: results of the attention VEC operations.
// Function: the items to the pipeline, ATT_P1's second entry of a chunk
// (nh_vec_att_p1w), a lane item of nh_vec_att_lane (its pass code 0 loops;
// ATT_P1's first entry, code 6, does not) or an item of nh_vec_att_isrc
// (ATT_P1's a + b at
// admission and row states, DELTA's sums and copies, the zero items, the
// completion item; a raw word passes as fl(fl(x * m) + -0) with m = 255.0
// for ATT_P2's zero items and 1.0 for every other); and ATT_IMP's sums of a
// group's last row, STREAM's copies and the +0 vectors of a command in
// which no row takes part (or of STREAM past VALID) as token beats
// (nh_vec_att_imp, keep-list tokens from the B reader).
// Handshakes: it_valid/it_take (an item offered and not taken stays
// offered); imp_tok_valid/imp_tok_ready; pushes have no ready (the
// admission reserves their room: iocc, imp_room); kb_take takes a keep-list
// vector.
// Latency: an item pushed in cycle t is offered from t + 1.
// Abort: the item FIFO, its counter, the select and the token unit clear in
// the first cycle.
`include "nh_defs.vh"

module nh_vec_att_out #(
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32,
    parameter integer SPAD_KB    = 512,
    parameter integer NR         = 32,
    parameter integer RW         = 5,
    parameter integer TI_W       = 11,
    // Raw-word items; ATT_IMP's results
    parameter integer IDEPTH     = 16,
    parameter integer RDEPTH     = 8,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W    = $clog2(SPAD_KB * 128),
    parameter integer COLS_W     = $clog2(ARRAY_COLS + 1),
    parameter integer RPV        = VEC_LANES / ARRAY_COLS,
    parameter integer CW         = $clog2(VEC_LANES + 1),
    parameter integer TAG_W      = RW + 1 + CW + 1 + 1 + 16,
    parameter integer ICNT_W     = $clog2(IDEPTH + 1) + 1
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire eng_start,
    // Command fields (held for the command)
    input wire op_p1,
    input wire op_p2,
    input wire op_imp,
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
    // Row bases of C, rows taking part
    input wire [NR*WADDR_W-1:0] cbase,
    input wire [NR-1:0] tp,
    input wire tp_any,
    // Phases: walks, end, every item out, the completion item; poison stop;
    // every walk generated, the A walks read out
    input wire ph_main,
    input wire ph_end,
    input wire all_done,
    input wire cpl_push,
    input wire pois,
    input wire g_done,
    input wire a_idle,
    // ATT_P1 row state after its last chunk
    input wire st_push,
    input wire [RW-1:0] st_row,
    input wire [31:0] st_m,
    input wire [31:0] st_l,
    // Admitted vector: its scores (a + b), row, first column, element count,
    // group's last row, the items it reserves
    input wire adm,
    input wire [VEC_LANES*32-1:0] av_si,
    input wire [RW-1:0] av_row,
    input wire [15:0] c0,
    input wire [CW-1:0] av_cnt,
    input wire av_glast,
    input wire [ICNT_W-1:0] adm_need,
    output wire [ICNT_W-1:0] iocc,
    // Zero items still to generate
    output wire z_due,
    // Copy form: DELTA's (dcp), a copied vector, its position and count,
    // whether it is the last of COLS
    input wire dcp,
    input wire adm_cp,
    input wire [VEC_LANES*32-1:0] av_x,
    input wire [15:0] av_pos,
    input wire [CW-1:0] cp_cnt,
    input wire cp_last,
    // Lane items of nh_vec_att_lane
    input wire l_valid,
    output wire l_take,
    input wire [VEC_LANES*32-1:0] l_x,
    input wire [VEC_LANES*32-1:0] l_m,
    input wire [31:0] l_a,
    input wire [31:0] l_s,
    input wire [RPV*WADDR_W-1:0] l_row_word,
    input wire [RPV-1:0] l_row_en,
    input wire [RPV*COLS_W-1:0] l_cols,
    input wire l_c_half,
    input wire [CW-1:0] l_tcnt,
    input wire l_blk,
    // ATT_P1: SCALE, each chunk's m' in chunk order (second entries)
    input wire [31:0] k_scale,
    input wire mp_valid,
    input wire [31:0] mp_value,
    output wire w_busy,
    // ATT_IMP's sums of the lanes with their tags
    input wire ls_valid,
    input wire [VEC_LANES*32-1:0] ls_v,
    input wire [TAG_W-1:0] ls_tag,
    // Items to the pipeline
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
    // ATT_IMP: room for a group's sums, the keep list of the B reader, a
    // poisoned keep-list word, work in flight
    output wire imp_room,
    input wire kb_valid,
    input wire kb_poison,
    input wire [VEC_LANES*32-1:0] kb_data,
    output wire kb_take,
    output wire kl_pois,
    output wire imp_busy,
    // Token importance stream
    output wire imp_tok_valid,
    input wire imp_tok_ready,
    output wire [TI_W-1:0] imp_tok_pair,
    output wire [1:0] imp_tok_mask,
    output wire [63:0] imp_tok_data
);

  localparam integer VL = VEC_LANES;
  localparam [31:0] FP_ONE = 32'h3F80_0000;
  localparam [31:0] FP_255 = 32'h437F_0000;
  localparam [31:0] FP_NZERO = 32'h8000_0000;

  localparam integer CW_EXP = $clog2(VEC_LANES + 1);

  generate
    if (RPV * ARRAY_COLS != VEC_LANES || NR > 32 || RW < 1 || (1 << RW) < NR || TI_W > 15 ||
        CW != CW_EXP || TAG_W != RW + 1 + CW + 1 + 1 + 16) begin : g_param_check
      $fatal(1, "nh_vec_att_out: illegal lane, row or width parameters");
    end
  endgenerate

  // ATT_IMP's sums of a group's last row: to the token unit, or DELTA's
  // items (their row and first-vector bits are not needed)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAG_W-1:0] r_tag = ls_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tag fields: row, first vector of the walk, element count, last row of a
  // group, the command's last vector, position of lane 0
  wire [CW-1:0] ot_cnt = r_tag[TAG_W-RW-2-:CW];
  wire ot_glast = r_tag[17];
  wire ot_last = r_tag[16];
  wire [15:0] ot_pos0 = r_tag[15:0];

  // -------------------------------------------------------------------------
  // Items (nh_vec_att_isrc): ATT_P1 a + b rows (at admission) and row
  // states, ATT_P2 P vectors, DELTA's sums and copies, the zero items, the
  // completion item; row-major, size 4 or 1 bytes
  // -------------------------------------------------------------------------
  wire i_valid;
  wire i_take;
  wire [VL*32-1:0] i_x;
  wire [RPV*WADDR_W-1:0] i_row_word;
  wire [RPV-1:0] i_row_en;
  wire [RPV*COLS_W-1:0] i_cols;
  wire i_c_half;
  wire i_cpl;
  wire [`NH_ST_W-1:0] i_status;

  nh_vec_att_isrc #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES),
      .SPAD_KB   (SPAD_KB),
      .NR        (NR),
      .RW        (RW),
      .DEPTH     (IDEPTH)
  ) u_isrc (
      .clk        (clk),
      .rst        (rst || abort_req || eng_start),
      .op_p2      (op_p2),
      .many       (many),
      .dcp        (dcp),
      .vup        (vup),
      .rows       (rows),
      .cols       (cols),
      .cbase      (cbase),
      .tp         (tp),
      .p_word     (p_word),
      .d_word     (d_word),
      .pois       (pois),
      .ph_end     (ph_end),
      .all_done   (all_done),
      .cpl_push   (cpl_push),
      .st_push    (st_push),
      .st_row     (st_row),
      .st_m       (st_m),
      .st_l       (st_l),
      .ab_push    (adm && op_p1 && withb),
      .ab_x       (av_si),
      .av_row     (av_row),
      .av_c0      (c0),
      .av_cnt     (av_cnt),
      .ds_push    (ls_valid && ot_glast && dlt),
      .out_v      (ls_v),
      .ot_cnt     (ot_cnt),
      .ot_pos0    (ot_pos0),
      .dc_push    (adm_cp && dcp),
      .dc_x       (av_x),
      .dc_pos     (av_pos),
      .dc_cnt     (cp_cnt),
      .adm_need   (adm_need),
      .iocc       (iocc),
      .z_due      (z_due),
      .it_valid   (i_valid),
      .it_take    (i_take),
      .it_x       (i_x),
      .it_row_word(i_row_word),
      .it_row_en  (i_row_en),
      .it_cols    (i_cols),
      .it_c_half  (i_c_half),
      .it_cpl     (i_cpl),
      .it_status  (i_status)
  );

  // -------------------------------------------------------------------------
  // ATT_P1's second entries: x from the first entry, -m' of the chunk
  // -------------------------------------------------------------------------
  wire w_room;
  wire w_blk;
  wire b_valid;
  wire b_take;
  wire [VL*32-1:0] b_x;
  wire [VL*32-1:0] b_m;
  wire [31:0] b_a;
  wire [CW-1:0] b_cnt;
  // A refused push, for the checker (nh_vec_att_chk)
  /* verilator lint_off UNUSEDSIGNAL */
  wire w_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_vec_att_p1w #(
      .VEC_LANES(VEC_LANES)
  ) u_p1w (
      .clk      (clk),
      .rst      (rst),
      .abort_req(abort_req),
      .eng_start(eng_start),
      .k_scale  (k_scale),
      .a_room   (w_room),
      .a_take   (l_take && op_p1),
      .a_x      (l_x),
      .a_cnt    (l_tcnt),
      .a_blk    (w_blk),
      .mp_valid (mp_valid && op_p1),
      .mp_value (mp_value),
      .b_valid  (b_valid),
      .b_take   (b_take),
      .b_x      (b_x),
      .b_m      (b_m),
      .b_a      (b_a),
      .b_cnt    (b_cnt),
      .lost     (w_lost),
      .busy     (w_busy)
  );

  // Items to the pipeline: ATT_P1's second entry (code 2, loops), a lane
  // item (code 0 loops; ATT_P1's first entry code 6, to the chunk maximum
  // only, no loop, offered with room for its x) or an item of nh_vec_att_isrc, which
  // passes its word, fl(fl(x * m) + -0) with m = 255.0 for ATT_P2's zero
  // items (pq = 0) and 1.0 for every raw word; in that order. An item
  // offered and not taken stays offered (sel_*_reg).
  localparam [2:0] PS_P1_FIRST = 3'd6;
  localparam [2:0] PS_P1_SECOND = 3'd2;
  reg selb_reg;
  reg sell_reg;
  reg sel_hold_reg;
  wire l_ok = l_valid && (!op_p1 || w_room);
  wire sel_b = sel_hold_reg ? selb_reg : b_valid;
  wire sel_l = sel_hold_reg ? sell_reg : (!b_valid && l_ok);
  assign it_valid = sel_b ? b_valid : (sel_l ? l_valid : i_valid);
  assign b_take = it_take && sel_b;
  assign l_take = it_take && sel_l;
  assign i_take = it_take && !sel_l && !sel_b;

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      sel_hold_reg <= 1'b0;
      selb_reg <= 1'b0;
      sell_reg <= 1'b0;
    end else begin
      sel_hold_reg <= it_valid && !it_take;
      selb_reg <= sel_b;
      sell_reg <= sel_l;
    end
  end

  wire sel_bl = sel_b || sel_l;
  assign it_x = sel_b ? b_x : (sel_l ? l_x : i_x);
  assign it_m = sel_b ? b_m : (sel_l ? l_m : {VL{op_p2 ? FP_255 : FP_ONE}});
  assign it_a = sel_b ? b_a : (sel_l ? l_a : FP_NZERO);
  assign it_s = l_s;
  // ATT_P1's first entry takes the floating-point path too (it_p1); its
  // fnu result is dropped (nh_vec_mpass), so it does not loop
  assign it_p1 = sel_bl;
  assign it_pass = sel_b ? PS_P1_SECOND : ((sel_l && op_p1) ? PS_P1_FIRST : 3'd0);
  assign it_nowr = sel_bl && (op_imp || op_p1);
  assign it_tcnt = sel_b ? b_cnt : (sel_l ? l_tcnt : {CW{1'b0}});
  assign it_rend = sel_bl;
  assign it_blk = sel_l && (l_blk || (op_p1 && w_blk));
  assign it_row_word = sel_bl ? l_row_word : i_row_word;
  assign it_row_en = sel_bl ? l_row_en : i_row_en;
  assign it_cols = sel_bl ? l_cols : i_cols;
  assign it_c_half = sel_bl ? l_c_half : i_c_half;
  assign it_cpl = !sel_bl && i_cpl;
  assign it_status = sel_bl ? `NH_ST_OK : i_status;

  // -------------------------------------------------------------------------
  // ATT_IMP: sums of a group's last row (or +0 when no row takes part) to
  // token beats (keep-list tokens from the B reader)
  // -------------------------------------------------------------------------
  // +0 updates: decode form with no row taking part (every position), STREAM
  // past VALID once its copies are in the FIFO
  wire z_go = ph_main && op_imp && ((!tp_any && !dlt && !strm) || (strm && g_done && a_idle));

  nh_vec_att_imp #(
      .LANES(VEC_LANES),
      .TI_W (TI_W),
      .DEPTH(RDEPTH)
  ) u_imp (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .eng_start    (eng_start),
      .k_imp        (op_imp),
      .k_klist      (klist),
      .pois         (pois),
      .z_go         (z_go),
      .z_from       (strm ? vup : 16'd0),
      .cols         (cols),
      .adm_glast    (adm && op_imp && av_glast && !dlt),
      .r_room       (imp_room),
      .s_valid      (ls_valid && ot_glast && !dlt),
      .s_v          (ls_v),
      .s_cnt        (ot_cnt),
      .s_pos0       (ot_pos0),
      .s_last       (ot_last),
      .c_push       (adm_cp && strm),
      .c_v          (av_x),
      .c_cnt        (cp_cnt),
      .c_pos0       (av_pos),
      .c_last       (cp_last),
      .kb_valid     (kb_valid),
      .kb_poison    (kb_poison),
      .kb_data      (kb_data),
      .kb_take      (kb_take),
      .kl_pois      (kl_pois),
      .busy         (imp_busy),
      .imp_tok_valid(imp_tok_valid),
      .imp_tok_ready(imp_tok_ready),
      .imp_tok_pair (imp_tok_pair),
      .imp_tok_mask (imp_tok_mask),
      .imp_tok_data (imp_tok_data)
  );

endmodule
