// nh_vec_att: the attention sequencer's VEC operations ATT_P1, ATT_FLAG,
// ATT_P2 and ATT_IMP (attention sequencer page, "VEC sub-operations").
// Function: nh_vec_att_ctl holds the command fields, the phases (row bases
// and rows taking part, state reads of (m, l), ATT_FLAG's compare, recip(l)
// of every row, the walks, the end), ATT_P1's row scalars and the poison
// stop; nh_vec_att_adm the A and B readers with their walks (one per row;
// ATT_IMP per group of GRP vectors and row, column-block-major) and the
// admission of A vectors with its credits, the causal mask and the copy
// form of DELTA and STREAM; nh_vec_att_dp holds nh_vec_att_lane (the
// converted score vectors as items that loop through the lanes, ATT_P1's
// chunk maximum and sum on the stream engine's nh_vec_red) and
// nh_vec_att_out (the items to the pipeline and ATT_IMP's token beats). A
// last item completes the command.
// Handshakes: it_valid/it_take against slot credits; ord_valid/ord_take/
// ord_grant per lane; row_valid/row_ready; imp_tok_valid/ready.
// Latency: start to first A read about ROWS + 2 cycles (+ state reads).
// Abort: walks, FIFOs and counters clear in the first cycle; active stays
// high while reads or row results are due.
`include "nh_defs.vh"

module nh_vec_att #(
    parameter integer ARRAY_ROWS   = 32,
    parameter integer ARRAY_COLS   = 16,
    parameter integer VEC_LANES    = 32,
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    parameter integer MAX_HEADS    = 16,
    parameter integer TI_W         = 11,
    // att_flag bits (rows 0 to FLAG_W - 1; MANY's ATT_FLAG is checked to
    // have at most FLAG_W rows)
    parameter integer FLAG_W       = MAX_HEADS,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128),
    parameter integer COLS_W       = $clog2(ARRAY_COLS + 1),
    parameter integer L            = VEC_SP_LANES,
    parameter integer RPV          = VEC_LANES / ARRAY_COLS
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Command: descriptor sampled at eng_load, run from eng_start
    input wire [`NH_DESC_W-1:0] cmd_desc,
    input wire eng_load,
    input wire eng_start,
    // An attention VEC is loaded (the item selects), and work or reads due
    output wire k_att,
    // The loaded operation's items are computed on the lanes
    output wire k_att_p1,
    output wire k_att_p2,
    output wire k_att_imp,
    // Items of the pipeline still loop through the function unit
    input wire fn_busy,
    output wire eng_active,
    // A vector entered the datapath (progress of the VECTOR engine)
    output wire vec_progress,
    // Operand read requests into the store's request registers, per lane
    output wire [L-1:0] ord_valid,
    output wire [L*WADDR_W-1:0] ord_addr,
    input wire [L-1:0] ord_take,
    input wire [L-1:0] ord_grant,
    input wire [L-1:0] vec_rsp_valid,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_poison,
    output wire [L-1:0] rsp_due,
    // Items (row-major store): lane operands x, m and a of t = fl(fl(x * m)
    // + a), the row scalar of a later pass, whether the item loops (its
    // first pass code)
    output wire it_valid,
    input wire it_take,
    output wire [VEC_LANES*32-1:0] it_x,
    output wire [VEC_LANES*32-1:0] it_m,
    output wire [31:0] it_a,
    output wire [31:0] it_s,
    output wire it_p1,
    output wire [2:0] it_pass,
    output wire it_nowr,
    // Element count and row end of the item (ATT_P1's chunk to the
    // reduction unit); the item may not enter in this cycle
    output wire [$clog2(VEC_LANES+1)-1:0] it_tcnt,
    output wire it_rend,
    output wire it_blk,
    output wire [RPV*WADDR_W-1:0] it_row_word,
    output wire [RPV-1:0] it_row_en,
    output wire [RPV*COLS_W-1:0] it_cols,
    output wire it_c_half,
    output wire it_cpl,
    output wire [`NH_ST_W-1:0] it_status,
    // ATT_IMP on the lanes: the next re-entry takes acc_v; the items'
    // results of register 8
    input wire acc_rd,
    output wire [VEC_LANES*32-1:0] acc_v,
    input wire pr_valid,
    input wire [VEC_LANES*32-1:0] pr_data,
    // Function evaluation unit: working set, lane path, row path
    output wire ws_req,
    output wire [`NH_FTAB_REGIONS-1:0] ws_regions,
    input wire ws_ready,
    // ATT_P1: the reduction unit's results (tag 0 MAX, 1 SUM) and
    // nh_vec_rowp's multiplier and adder
    input wire ar_valid,
    input wire [31:0] ar_value,
    input wire ar_tag,
    output wire [2:0] xm_en,
    output wire [31:0] xm_a,
    output wire [31:0] xm_b,
    output wire [3:0] xa_en,
    output wire [31:0] xa_a,
    output wire [31:0] xa_b,
    input wire [31:0] x_p,
    input wire [31:0] x_s,
    output wire row_valid,
    input wire row_ready,
    output wire [`NH_FNU_FN_W-1:0] row_fn,
    output wire [31:0] row_x,
    input wire row_out_valid,
    input wire [31:0] row_out_y,
    // ATT_FLAG result (pulse before the completion)
    output wire att_flag_valid,
    output wire [FLAG_W-1:0] att_flag,
    // Token importance stream (ATT_IMP)
    output wire imp_tok_valid,
    input wire imp_tok_ready,
    output wire [TI_W-1:0] imp_tok_pair,
    output wire [1:0] imp_tok_mask,
    output wire [63:0] imp_tok_data,
    // Byte address of the first poisoned word (with a POISON completion)
    output wire [`NH_FLT_INFO_W-1:0] pois_info,
    // The lanes' INT32-to-FP32 input conversion, in the stream engine
    // (nh_vec_att_lane): its input and output
    output wire cx_valid,
    output wire [VEC_LANES*32-1:0] cx_data,
    input wire [VEC_LANES*32-1:0] cv_data
);

  localparam integer VL = VEC_LANES;
  localparam integer WORD_W = `NH_SPAD_WORD_W;
  // Rows: MAX_HEADS heads, or with MANY up to ARRAY_ROWS queries of a head
  localparam integer NR = (ARRAY_ROWS > MAX_HEADS) ? ARRAY_ROWS : MAX_HEADS;
  localparam integer RW = (NR > 1) ? $clog2(NR) : 1;
  localparam integer GRP = 8;
  localparam integer GI_W = 3;
  // ATT_P1 chunks in flight (admission to their join into an update chain of
  // nh_vec_att_scl): a chunk's sum comes about 105 cycles after its
  // admission in the macrocell, 26 chunks at four read beats a vector
  localparam integer CAP = 32;
  localparam integer IDEPTH = 16;
  localparam integer RDEPTH = 8;
  localparam integer CW = $clog2(VL + 1);
  localparam integer TAG_W = RW + 1 + CW + 1 + 1 + 16;
  localparam integer ICNT_W = $clog2(IDEPTH + 1) + 1;
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);

  generate
    if (VEC_LANES != ARRAY_ROWS || L != VEC_SP_LANES || WADDR_W != WADDR_EXP ||
        RPV * ARRAY_COLS != VEC_LANES || NR > 32 || FLAG_W < MAX_HEADS || FLAG_W > NR ||
        TI_W > 15 ||
        WADDR_W + 3 > `NH_FLT_INFO_W) begin : g_param_check
      // One numeric chunk of ATT_P1 (R = ARRAY_ROWS positions) is one lane vector
      $fatal(1, "nh_vec_att: VEC_LANES must equal ARRAY_ROWS; illegal lane parameters");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Command fields, phases, rows, row scalars and poison (nh_vec_att_ctl)
  // -------------------------------------------------------------------------
  wire op_p1;
  wire op_p2;
  wire op_imp;
  wire [15:0] rows;
  wire [15:0] cols;
  wire [WADDR_W-1:0] b_word;
  wire [WADDR_W-1:0] p_word;
  wire [31:0] scale;
  wire many;
  wire causal;
  wire [16:0] qpos;
  wire init;
  wire klist;
  wire withb;
  wire dlt;
  wire strm;
  wire [15:0] vr;
  wire [15:0] vup;
  wire [WADDR_W-1:0] d_word;
  wire ph_main;
  wire ph_end;
  wire [NR*WADDR_W-1:0] abase_f;
  wire [NR*WADDR_W-1:0] bbase_f;
  wire [NR*WADDR_W-1:0] cbase;
  wire [NR-1:0] tp;
  wire [RW-1:0] tp_first;
  wire [RW-1:0] tp_last;
  wire tp_any;
  wire st_offer;
  wire [WADDR_W-1:0] st_addr;
  wire st_take;
  wire st_grant;
  wire st_rsp;
  wire [NR*32-1:0] row_m;
  wire [NR*32-1:0] row_r;
  wire rec_valid;
  wire [RW-1:0] rec_row;
  wire rec_cfirst;
  wire rec_clast;
  wire [31:0] rec_m;
  wire [31:0] rec_mp;
  wire cs_valid;
  wire [31:0] cs_value;
  wire st_push;
  wire [RW-1:0] st_row;
  wire [31:0] st_m;
  wire [31:0] st_l;
  wire chunk_done;
  wire walks_idle;
  wire s_idle_all;
  wire g_done;
  wire [ICNT_W-1:0] iocc;
  wire imp_busy;
  wire l_busy;
  // ATT_P1's second-entry buffer holds work
  wire w_busy;
  wire z2_due;
  wire all_done;
  wire cpl_push;
  wire adm_pois;
  wire [WADDR_W-1:0] adm_pois_word;
  wire kl_pois;
  wire [WADDR_W-1:0] b_pois_word;
  wire pois;
  // Rows at or above FLAG_W have no flag bit (MANY's ATT_FLAG has fewer rows)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NR-1:0] flag_rows;
  /* verilator lint_on UNUSEDSIGNAL */
  assign att_flag = flag_rows[FLAG_W-1:0];

  nh_vec_att_ctl #(
      .VEC_LANES(VEC_LANES),
      .NR       (NR),
      .RW       (RW),
      .WADDR_W  (WADDR_W),
      .CAP      (CAP)
  ) u_ctl (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .cmd_desc      (cmd_desc),
      .eng_load      (eng_load),
      .eng_start     (eng_start),
      .k_att         (k_att),
      .k_att_p1      (k_att_p1),
      .k_att_p2      (k_att_p2),
      .k_att_imp     (k_att_imp),
      .op_p1         (op_p1),
      .op_p2         (op_p2),
      .op_imp        (op_imp),
      .rows          (rows),
      .cols          (cols),
      .b_word        (b_word),
      .p_word        (p_word),
      .scale         (scale),
      .many          (many),
      .causal        (causal),
      .qpos          (qpos),
      .init          (init),
      .klist         (klist),
      .withb         (withb),
      .dlt           (dlt),
      .strm          (strm),
      .vr            (vr),
      .vup           (vup),
      .d_word        (d_word),
      .ph_main       (ph_main),
      .ph_end        (ph_end),
      .abase         (abase_f),
      .bbase         (bbase_f),
      .cbase         (cbase),
      .tp            (tp),
      .tp_first      (tp_first),
      .tp_last       (tp_last),
      .tp_any        (tp_any),
      .st_offer      (st_offer),
      .st_addr       (st_addr),
      .st_take       (st_take),
      .st_grant      (st_grant),
      .rsp0_rdata    (vec_rsp_rdata[0+:WORD_W]),
      .rsp0_poison   (vec_rsp_poison[0]),
      .st_rsp        (st_rsp),
      .row_m         (row_m),
      .row_r         (row_r),
      .rec_valid     (rec_valid),
      .rec_row       (rec_row),
      .rec_cfirst    (rec_cfirst),
      .rec_clast     (rec_clast),
      .rec_m         (rec_m),
      .rec_mp        (rec_mp),
      .cs_valid      (cs_valid),
      .cs_value      (cs_value),
      .st_push       (st_push),
      .st_row        (st_row),
      .st_m          (st_m),
      .st_l          (st_l),
      .chunk_done    (chunk_done),
      .row_valid     (row_valid),
      .row_ready     (row_ready),
      .row_fn        (row_fn),
      .row_x         (row_x),
      .row_out_valid (row_out_valid),
      .row_out_y     (row_out_y),
      .xm_en         (xm_en),
      .xm_a          (xm_a),
      .xm_b          (xm_b),
      .xa_en         (xa_en),
      .xa_a          (xa_a),
      .xa_b          (xa_b),
      .x_p           (x_p),
      .x_s           (x_s),
      .att_flag_valid(att_flag_valid),
      .att_flag      (flag_rows),
      .walks_idle    (walks_idle),
      .s_idle_all    (s_idle_all),
      .g_done        (g_done),
      .it_valid      (it_valid),
      .it_take       (it_take),
      .iocc_zero     (iocc == 0),
      .imp_busy      (imp_busy),
      .l_busy        (l_busy || w_busy),
      .z_due         (z2_due),
      .fn_busy       (fn_busy),
      .all_done      (all_done),
      .cpl_push      (cpl_push),
      .adm_pois      (adm_pois),
      .adm_pois_word (adm_pois_word),
      .kl_pois       (kl_pois),
      .b_pois_word   (b_pois_word),
      .pois          (pois),
      .pois_info     (pois_info),
      .ws_req        (ws_req),
      .ws_regions    (ws_regions),
      .eng_active    (eng_active)
  );

  // -------------------------------------------------------------------------
  // Readers, walks and the admission of A vectors (nh_vec_att_adm)
  // -------------------------------------------------------------------------
  wire [L-1:0] rd_due;
  wire l_room;
  wire li_room;
  wire d_room;
  wire imp_room;
  wire adm;
  wire [VL*32-1:0] av_si;
  wire [VL-1:0] av_en;
  wire [VL-1:0] av_cmask;
  wire [TAG_W-1:0] in_tag;
  wire [GI_W-1:0] gi;
  wire av_gfirst;
  wire dneed;
  wire [VL*32-1:0] bv_d;
  wire [RW-1:0] av_row;
  wire [15:0] c0;
  wire [CW-1:0] av_cnt;
  wire av_glast;
  wire [15:0] av_pos;
  wire [ICNT_W-1:0] adm_need;
  wire dcp;
  wire adm_cp;
  wire [VL*32-1:0] av_x;
  wire [CW-1:0] cp_cnt;
  wire cp_last;
  wire kb_valid;
  wire kb_poison;
  wire [VL*32-1:0] kb_data;
  wire kb_take;
  wire a_idle;

  nh_vec_att_adm #(
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .NR          (NR),
      .RW          (RW),
      .GRP         (GRP),
      .GI_W        (GI_W),
      .CAP         (CAP),
      .IDEPTH      (IDEPTH)
  ) u_adm (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .eng_start     (eng_start),
      .main          (ph_main),
      .pois          (pois),
      .op_p1         (op_p1),
      .op_p2         (op_p2),
      .op_imp        (op_imp),
      .withb         (withb),
      .klist         (klist),
      .dlt           (dlt),
      .strm          (strm),
      .vr            (vr),
      .rows          (rows),
      .cols          (cols),
      .causal        (causal),
      .qpos          (qpos),
      .b_word        (b_word),
      .d_word        (d_word),
      .tp            (tp),
      .tp_first      (tp_first),
      .tp_last       (tp_last),
      .tp_any        (tp_any),
      .abase         (abase_f),
      .bbase         (bbase_f),
      .st_offer      (st_offer),
      .st_addr       (st_addr),
      .st_take       (st_take),
      .st_grant      (st_grant),
      .ord_valid     (ord_valid),
      .ord_addr      (ord_addr),
      .ord_take      (ord_take),
      .ord_grant     (ord_grant),
      .vec_rsp_valid (vec_rsp_valid),
      .vec_rsp_rdata (vec_rsp_rdata),
      .vec_rsp_poison(vec_rsp_poison),
      .rd_due        (rd_due),
      .ws_ready      (ws_ready),
      .l_room        (l_room),
      .li_room       (li_room),
      .d_room        (d_room),
      .imp_room      (imp_room),
      .iocc          (iocc),
      .st_push       (st_push),
      .chunk_done    (chunk_done),
      .adm           (adm),
      .av_si         (av_si),
      .av_en         (av_en),
      .av_cmask      (av_cmask),
      .in_tag        (in_tag),
      .gi            (gi),
      .av_gfirst     (av_gfirst),
      .dneed         (dneed),
      .bv_d          (bv_d),
      .av_row        (av_row),
      .c0            (c0),
      .av_cnt        (av_cnt),
      .av_glast      (av_glast),
      .av_pos        (av_pos),
      .adm_need      (adm_need),
      .dcp           (dcp),
      .adm_cp        (adm_cp),
      .av_x          (av_x),
      .cp_cnt        (cp_cnt),
      .cp_last       (cp_last),
      .kb_valid      (kb_valid),
      .kb_poison     (kb_poison),
      .kb_data       (kb_data),
      .kb_take       (kb_take),
      .adm_pois      (adm_pois),
      .adm_pois_word (adm_pois_word),
      .b_pois_word   (b_pois_word),
      .walks_idle    (walks_idle),
      .s_idle_all    (s_idle_all),
      .g_done        (g_done),
      .a_idle        (a_idle)
  );

  assign rsp_due = rd_due | {{(L - 1) {1'b0}}, st_rsp};
  assign vec_progress = adm || adm_cp;

  // -------------------------------------------------------------------------
  // Item datapath (nh_vec_att_dp): the lanes (nh_vec_att_lane) with the
  // converted score vectors as items that loop through the lanes, ATT_P1's
  // chunk maxima and records, ATT_IMP's partials and results of register 8;
  // the results (nh_vec_att_out): items to the pipeline, token beats
  // -------------------------------------------------------------------------
  nh_vec_att_dp #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES),
      .SPAD_KB   (SPAD_KB),
      .NR        (NR),
      .RW        (RW),
      .TAG_W     (TAG_W),
      .GRP       (GRP),
      .GI_W      (GI_W),
      .TI_W      (TI_W),
      .IDEPTH    (IDEPTH),
      .RDEPTH    (RDEPTH)
  ) u_dp (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .eng_start    (eng_start),
      .op_p1        (op_p1),
      .op_p2        (op_p2),
      .op_imp       (op_imp),
      .init         (init),
      .scale        (scale),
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
      .row_m        (row_m),
      .row_r        (row_r),
      .st_push      (st_push),
      .st_row       (st_row),
      .st_m         (st_m),
      .st_l         (st_l),
      .adm          (adm),
      .av_si        (av_si),
      .av_en        (av_en),
      .av_cmask     (av_cmask),
      .in_tag       (in_tag),
      .gi           (gi),
      .av_gfirst    (av_gfirst),
      .dneed        (dneed),
      .bv_d         (bv_d),
      .av_row       (av_row),
      .c0           (c0),
      .av_cnt       (av_cnt),
      .av_glast     (av_glast),
      .av_pos       (av_pos),
      .adm_need     (adm_need),
      .dcp          (dcp),
      .adm_cp       (adm_cp),
      .av_x         (av_x),
      .cp_cnt       (cp_cnt),
      .cp_last      (cp_last),
      .g_done       (g_done),
      .a_idle       (a_idle),
      .l_room       (l_room),
      .li_room      (li_room),
      .d_room       (d_room),
      .imp_room     (imp_room),
      .iocc         (iocc),
      .z2_due       (z2_due),
      .kb_valid     (kb_valid),
      .kb_poison    (kb_poison),
      .kb_data      (kb_data),
      .kb_take      (kb_take),
      .kl_pois      (kl_pois),
      .pr_valid     (pr_valid),
      .pr_data      (pr_data),
      .ar_valid     (ar_valid),
      .ar_value     (ar_value),
      .ar_tag       (ar_tag),
      .rec_valid    (rec_valid),
      .rec_row      (rec_row),
      .rec_cfirst   (rec_cfirst),
      .rec_clast    (rec_clast),
      .rec_m        (rec_m),
      .rec_mp       (rec_mp),
      .cs_valid     (cs_valid),
      .cs_value     (cs_value),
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
      .acc_rd       (acc_rd),
      .acc_v        (acc_v),
      .imp_tok_valid(imp_tok_valid),
      .imp_tok_ready(imp_tok_ready),
      .imp_tok_pair (imp_tok_pair),
      .imp_tok_mask (imp_tok_mask),
      .imp_tok_data (imp_tok_data),
      .l_busy       (l_busy),
      .w_busy       (w_busy),
      .imp_busy     (imp_busy),
      .cx_valid     (cx_valid),
      .cx_data      (cx_data),
      .cv_data      (cv_data)
  );

endmodule
