// nh_vec_att: the attention sequencer's VEC operations ATT_P1, ATT_FLAG,
// ATT_P2 and ATT_IMP (attention sequencer page, "VEC sub-operations").
// Function: at the start, one cycle per row, the row bases of A, B and C and
// the first and last row taking part (ROW_MASK); the state words (m, l) are
// read on scratchpad lane 0 (not for ATT_P1 with ATT_INIT). ATT_FLAG compares
// l with L_THR and completes; ATT_P2 and ATT_IMP first take recip(l) of every
// row on the row path. Then one walk per row (ATT_IMP: per group of GRP
// vectors and row, column-block-major, so that the per-position sums of a
// group interleave) through two A readers in turn and one B reader (low-plane
// scores, keep list, DELTA's start words). Each A vector (a + b with B_MODE
// 1) is converted and leaves as an item whose control words loop through
// the lanes (nh_vec_att_lane), with ATT_P1's chunk maximum and sum on the
// stream engine's nh_vec_red and its row scalars in nh_vec_att_scl (on
// nh_vec_rowp's multiplier and adder); STREAM's and a rowless DELTA's
// vectors bypass the lanes (copy form). Results leave as pipeline items
// (nh_vec_att_isrc): ATT_P1's a + b and row states, ATT_P2's P vectors,
// DELTA's sums; ATT_IMP's sums as token beats (nh_vec_att_tok); a last item
// completes the command.
// Handshakes: it_valid/it_take against slot credits; ord_valid/ord_take/
// ord_grant per lane; imp_tok_valid/ready.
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
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`NH_DESC_W-1:0] cmd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire eng_load,
    input wire eng_start,
    // An attention VEC is loaded (the item selects), and work or reads due
    output reg k_att,
    // The loaded operation's items are computed on the lanes
    output reg k_att_p1,
    output reg k_att_p2,
    output reg k_att_imp,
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
    output wire [`NH_FLT_INFO_W-1:0] pois_info
);

  localparam integer VL = VEC_LANES;
  localparam integer WORD_W = `NH_SPAD_WORD_W;
  // Rows: MAX_HEADS heads, or with MANY up to ARRAY_ROWS queries of a head
  localparam integer NR = (ARRAY_ROWS > MAX_HEADS) ? ARRAY_ROWS : MAX_HEADS;
  localparam integer RW = (NR > 1) ? $clog2(NR) : 1;
  localparam integer GRP = 8;
  localparam integer GI_W = 3;
  // ATT_P1 chunks in flight (admission to the update of l): a chunk's sum
  // comes about 90 (smallcell) to 100 (macrocell) cycles after its entry,
  // so 16 cover the update's 8 cycles a chunk
  localparam integer CAP = 16;
  localparam integer CIF_W = $clog2(CAP + 1);
  localparam integer IDEPTH = 16;
  localparam integer RDEPTH = 8;
  localparam integer CW = $clog2(VL + 1);
  localparam integer TAG_W = RW + 1 + CW + 1 + 1 + 16;
  localparam integer ICNT_W = $clog2(IDEPTH + 1) + 1;
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam [31:0] FP_ONE = 32'h3F80_0000;
  localparam [31:0] FP_255 = 32'h437F_0000;
  localparam [31:0] FP_NZERO = 32'h8000_0000;
  localparam [15:0] VL16 = VL[15:0];
  localparam [CW-1:0] VL_CW = VL[CW-1:0];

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
  // Command fields
  // -------------------------------------------------------------------------
  // Fields checked by nh_vec_cmd
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] w2 = cmd_desc[2*32+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] w3 = cmd_desc[3*32+:32];
  wire [7:0] d_op = w2[`NH_VEC_OP];
  wire d_att = (d_op[7:2] == 6'b001000);
  reg [1:0] op_reg;
  reg [15:0] rows_reg;
  reg [15:0] cols_reg;
  reg [WADDR_W-1:0] a_word_reg;
  reg [WADDR_W-1:0] a_str_reg;
  reg [WADDR_W-1:0] b_word_reg;
  reg [WADDR_W-1:0] b_str_reg;
  reg [WADDR_W-1:0] c_word_reg;
  reg [WADDR_W-1:0] c_str_reg;
  reg [WADDR_W-1:0] p_word_reg;
  reg [31:0] scale_reg;
  reg [31:0] mask_reg;
  reg many_reg;
  reg causal_reg;
  reg [16:0] qpos_reg;
  reg init_reg;
  reg klist_reg;
  reg withb_reg;
  // ATT_IMP with MANY: DELTA (sums from and to the delta buffer at d_word),
  // STREAM (the A words themselves as the updates); INIT_FROM or VALID, and
  // the positions read for it (vr = min(INIT_FROM or VALID, COLS), vup that
  // rounded up to whole vectors)
  reg dlt_reg;
  reg strm_reg;
  reg [15:0] vr_reg;
  reg [15:0] vup_reg;
  reg [WADDR_W-1:0] d_word_reg;
  wire [15:0] d_lim = cmd_desc[14*32+16+:16];
  wire [15:0] d_cols = w3[`NH_VEC_COLS];

  always @(posedge clk) begin
    if (rst) begin
      k_att <= 1'b0;
    end else if (eng_load) begin
      k_att <= d_att;
    end
  end

  // The operations on the lanes, as flops: they select the pipeline's
  // re-entry operands and the reduction unit's input
  always @(posedge clk) begin
    if (rst) begin
      k_att_p1 <= 1'b0;
      k_att_p2 <= 1'b0;
      k_att_imp <= 1'b0;
    end else if (eng_load) begin
      k_att_p1 <= d_att && (d_op[1:0] == 2'd0);
      k_att_p2 <= d_att && (d_op[1:0] == 2'd2);
      k_att_imp <= d_att && (d_op[1:0] == 2'd3);
    end
  end

  always @(posedge clk) begin
    if (eng_load) begin
      op_reg <= d_op[1:0];
      rows_reg <= w3[`NH_VEC_ROWS];
      cols_reg <= w3[`NH_VEC_COLS];
      a_word_reg <= cmd_desc[`NH_VEC_A_ADDR_WORD*32+3+:WADDR_W];
      a_str_reg <= cmd_desc[`NH_VEC_A_STRIDE_WORD*32+3+:WADDR_W];
      b_word_reg <= cmd_desc[`NH_VEC_B_ADDR_WORD*32+3+:WADDR_W];
      b_str_reg <= cmd_desc[`NH_VEC_B_STRIDE_WORD*32+3+:WADDR_W];
      c_word_reg <= cmd_desc[`NH_VEC_C_ADDR_WORD*32+3+:WADDR_W];
      c_str_reg <= cmd_desc[`NH_VEC_C_STRIDE_WORD*32+3+:WADDR_W];
      p_word_reg <= cmd_desc[`NH_VEC_P_ADDR_WORD*32+3+:WADDR_W];
      scale_reg <= cmd_desc[`NH_VEC_SCALE_WORD*32+:32];
      mask_reg <= cmd_desc[13*32+:32];
      many_reg <= cmd_desc[14*32];
      causal_reg <= cmd_desc[14*32+1];
      qpos_reg <= cmd_desc[12*32+:17];
      init_reg <= w2[22];
      klist_reg <= w2[23];
      withb_reg <= w2[`NH_VEC_B_MODE] == `NH_VB_TENSOR;
      dlt_reg <= cmd_desc[14*32+2];
      strm_reg <= cmd_desc[14*32+3];
      vr_reg <= (d_lim < d_cols) ? d_lim : d_cols;
      d_word_reg <= cmd_desc[15*32+3+:WADDR_W];
    end
  end

  always @(posedge clk) begin
    if (eng_start) begin
      vup_reg <= (vr_reg + VL16 - 16'd1) & ~(VL16 - 16'd1);
    end
  end

  wire op_p1 = op_reg == 2'd0;
  wire op_flag = op_reg == 2'd1;
  wire op_p2 = op_reg == 2'd2;
  wire op_imp = op_reg == 2'd3;

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------
  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_BASE = 3'd1;
  localparam [2:0] PH_STATE = 3'd2;
  localparam [2:0] PH_RCP = 3'd3;
  localparam [2:0] PH_MAIN = 3'd4;
  localparam [2:0] PH_END = 3'd5;
  localparam [2:0] PH_CPL = 3'd6;
  reg [2:0] ph_reg;
  reg [2:0] ph_next;
  reg pois_reg;
  reg [WADDR_W-1:0] pois_word_reg;
  wire pois_hit;
  wire [WADDR_W-1:0] pois_hit_word;

  // -------------------------------------------------------------------------
  // Row bases, rows taking part, state reads, recips, ATT_FLAG
  // -------------------------------------------------------------------------
  wire r_end;
  wire [NR*WADDR_W-1:0] abase_f;
  wire [NR*WADDR_W-1:0] bbase_f;
  wire [NR*WADDR_W-1:0] cbase_f;
  wire [NR-1:0] tp_reg;
  wire [RW-1:0] tp_first_reg;
  wire [RW-1:0] tp_last_reg;
  wire tp_any_reg;
  wire [WADDR_W-1:0] st_addr;
  wire st_offer;
  wire st_take;
  wire st_grant;
  wire st_rsp;
  wire sissue_done_reg;
  wire st_idle;
  wire st_pois;
  wire [WADDR_W-1:0] st_pois_word;
  wire [NR*32-1:0] st_m_f;
  wire [NR*32-1:0] st_l_f;
  wire [NR*32-1:0] st_r_f;
  wire ext_valid;
  wire ext_ready;
  wire [31:0] ext_x;
  wire rs_valid;
  wire [31:0] rs_y;
  wire rcp_done;
  wire flag_go;
  // Rows at or above FLAG_W have no flag bit (MANY's ATT_FLAG has fewer rows)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NR-1:0] flag_rows;
  /* verilator lint_on UNUSEDSIGNAL */
  assign att_flag = flag_rows[FLAG_W-1:0];

  nh_vec_att_rows #(
      .NR     (NR),
      .RW     (RW),
      .WADDR_W(WADDR_W)
  ) u_rows (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .eng_start     (eng_start),
      .rows          (rows_reg),
      .mask          (mask_reg),
      .many          (many_reg),
      .a_word        (a_word_reg),
      .a_str         (a_str_reg),
      .b_word        (b_word_reg),
      .b_str         (b_str_reg),
      .c_word        (c_word_reg),
      .c_str         (c_str_reg),
      .p_word        (p_word_reg),
      .l_thr         (scale_reg),
      .ph_base       (ph_reg == PH_BASE),
      .ph_state      (ph_reg == PH_STATE),
      .ph_rcp        (ph_reg == PH_RCP),
      .base_end      (r_end),
      .abase         (abase_f),
      .bbase         (bbase_f),
      .cbase         (cbase_f),
      .tp            (tp_reg),
      .tp_first      (tp_first_reg),
      .tp_last       (tp_last_reg),
      .tp_any        (tp_any_reg),
      .st_offer      (st_offer),
      .st_addr       (st_addr),
      .st_take       (st_take),
      .st_grant      (st_grant),
      .rsp0_rdata    (vec_rsp_rdata[0+:WORD_W]),
      .rsp0_poison   (vec_rsp_poison[0]),
      .st_rsp        (st_rsp),
      .st_issued     (sissue_done_reg),
      .st_idle       (st_idle),
      .st_pois       (st_pois),
      .st_pois_word  (st_pois_word),
      .st_m          (st_m_f),
      .st_l          (st_l_f),
      .st_r          (st_r_f),
      .ext_valid     (ext_valid),
      .ext_ready     (ext_ready),
      .ext_x         (ext_x),
      .rs_valid      (rs_valid),
      .rs_y          (rs_y),
      .rcp_done      (rcp_done),
      .flag_go       (flag_go),
      .att_flag_valid(att_flag_valid),
      .att_flag      (flag_rows)
  );


  // -------------------------------------------------------------------------
  // Readers: A0, A1 (walks in turn) and B, and the state read (lane 0)
  // -------------------------------------------------------------------------
  localparam integer NS = 3;
  wire [NS-1:0] s_start;
  wire [3*WADDR_W-1:0] s_word_f;
  wire [3*17-1:0] s_nwr_f;
  wire [3*18-1:0] s_cols_f;
  wire [NS-1:0] s_idle;
  wire [NS*WADDR_W-1:0] s_pois_word;
  wire [NS-1:0] u_valid;
  reg [NS-1:0] u_ready;
  wire [NS*VL*32-1:0] u_data;
  wire [NS*VL-1:0] u_en;
  wire [NS-1:0] u_last;
  wire [NS-1:0] u_poison;
  wire [L-1:0] rd_due;
  // Copy form of ATT_IMP (known from the base phase on): STREAM, or DELTA
  // when no row takes part (each position's start value is its result).
  // The A vectors of row 0 (DELTA: of the delta buffer) bypass the datapath
  // as the updates or items of their positions; positions from vup on get
  // +0. With rows taking part, DELTA's B walks read the delta words.
  wire dcp = dlt_reg && !tp_any_reg;
  wire cp = strm_reg || dcp;
  wire dlt_n = dlt_reg && tp_any_reg;
  // Element sizes: INT32 scores and FP32 delta words (NH_VSZ 2), the u16
  // keep list (1)
  wire [NS*2-1:0] s_sz = {(op_p1 || dlt_n) ? 2'd2 : 2'd1, 2'd2, 2'd2};

  nh_vec_att_rd #(
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES)
  ) u_rd (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .s_start       (s_start),
      .s_word        (s_word_f),
      .s_nwr         (s_nwr_f),
      .s_cols        (s_cols_f),
      .s_sz          (s_sz),
      .s_idle        (s_idle),
      .s_pois_word   (s_pois_word),
      .u_valid       (u_valid),
      .u_ready       (u_ready),
      .u_data        (u_data),
      .u_en          (u_en),
      .u_last        (u_last),
      .u_poison      (u_poison),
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
      .rsp_due       (rd_due)
  );

  assign rsp_due = rd_due | {{(L - 1) {1'b0}}, st_rsp};


  // -------------------------------------------------------------------------
  // Walk generation (nh_vec_att_walk)
  // -------------------------------------------------------------------------
  wire [1:0] a_busy_reg;
  wire b_busy_reg;
  wire g_done_reg;
  wire [2*RW-1:0] wi_row_f;
  wire [1:0] wi_gfirst;
  wire [1:0] wi_glast;
  wire [1:0] wi_clast;
  wire [2*16-1:0] wi_ncols_f;
  wire [2*16-1:0] wi_pos0_f;
  wire [NS-1:0] u_pop = u_valid & u_ready;

  nh_vec_att_walk #(
      .VEC_LANES(VEC_LANES),
      .NR       (NR),
      .GRP      (GRP),
      .WADDR_W  (WADDR_W),
      .RW       (RW)
  ) u_walk (
      .clk       (clk),
      .rst       (rst),
      .abort_req (abort_req),
      .eng_start (eng_start),
      .main      (ph_reg == PH_MAIN),
      .pois      (pois_reg),
      .op_p1     (op_p1),
      .op_imp    (op_imp),
      .withb     (withb_reg),
      .klist     (klist_reg || dlt_n),
      .k32       (dlt_n),
      .k_lim     (dlt_n ? vr_reg : cols_reg),
      .nowalk    (cp && (vr_reg == 16'd0)),
      .rows      (cp ? 16'd1 : rows_reg),
      .cols      (cp ? vr_reg : cols_reg),
      .b_word    (dlt_n ? d_word_reg : b_word_reg),
      .tp        (cp ? {{(NR - 1) {1'b0}}, 1'b1} : tp_reg),
      .tp_first  (cp ? {RW{1'b0}} : tp_first_reg),
      .tp_last   (cp ? {RW{1'b0}} : tp_last_reg),
      .abase     (dcp ? {abase_f[NR*WADDR_W-1:WADDR_W], d_word_reg} : abase_f),
      .bbase     (bbase_f),
      .s_idle    (s_idle),
      .u_pop     (u_pop),
      .u_last    (u_last),
      .s_start   (s_start),
      .s_word    (s_word_f),
      .s_nwr     (s_nwr_f),
      .s_cols    (s_cols_f),
      .a_busy    (a_busy_reg),
      .b_busy    (b_busy_reg),
      .g_done_reg(g_done_reg),
      .wi_row    (wi_row_f),
      .wi_gfirst (wi_gfirst),
      .wi_glast  (wi_glast),
      .wi_clast  (wi_clast),
      .wi_ncols  (wi_ncols_f),
      .wi_pos0   (wi_pos0_f)
  );

  wire [RW-1:0] wi_row[0:1];
  wire [15:0] wi_ncols[0:1];
  wire [15:0] wi_pos0[0:1];
  assign wi_row[0] = wi_row_f[0+:RW];
  assign wi_row[1] = wi_row_f[RW+:RW];
  assign wi_ncols[0] = wi_ncols_f[0+:16];
  assign wi_ncols[1] = wi_ncols_f[16+:16];
  assign wi_pos0[0] = wi_pos0_f[0+:16];
  assign wi_pos0[1] = wi_pos0_f[16+:16];

  // -------------------------------------------------------------------------
  // Admission of A vectors into the datapath
  // -------------------------------------------------------------------------
  reg acur_sel;
  reg [15:0] c0_reg;
  reg [GI_W-1:0] gi_reg;
  reg [CIF_W-1:0] cif_reg;
  wire [ICNT_W-1:0] iocc_reg;
  wire st_push;
  wire chunk_done;
  wire imp_room;
  wire kb_take;
  wire kl_pois;
  wire [1:0] asel2 = {1'b0, acur_sel};
  wire [RW-1:0] av_row = wi_row[acur_sel];
  wire av_valid = u_valid[asel2];
  wire av_last = u_last[asel2];
  wire av_pois = u_poison[asel2];
  wire [VL*32-1:0] av_data = u_data[acur_sel*VL*32+:VL*32];
  wire [VL-1:0] av_en = u_en[acur_sel*VL+:VL];
  wire [15:0] av_pos = wi_pos0[acur_sel] + c0_reg;
  // DELTA: a vector of the first row taking part below INIT_FROM takes the
  // delta vector of its positions from the B reader into the datapath
  wire d_room;
  // Room in the lane items (ATT_P2, ATT_IMP) and ATT_IMP's item information
  wire l_room;
  wire li_room;
  wire dneed = op_imp && dlt_n && wi_gfirst[acur_sel] && (av_pos < vr_reg);
  wire bv_need = (op_p1 && withb_reg) || dneed;
  wire bv_ok = !bv_need || u_valid[2];
  wire bv_pois = bv_need && u_poison[2];
  wire av_cfirst = c0_reg == 16'd0;
  wire [15:0] av_left = wi_ncols[acur_sel] - c0_reg;
  wire [CW-1:0] av_cnt = (av_left >= VL16) ? VL_CW : av_left[CW-1:0];
  wire av_glast = wi_glast[acur_sel];
  // Items per admitted vector: ATT_P2's P vector, ATT_P1's a + b and its
  // row state after the last chunk, DELTA's sums of a group's last row
  // (ATT_P2's and ATT_IMP's own items wait in the lane item FIFO)
  wire [1:0] i_need = ((op_p1 && withb_reg) ? 2'd1 : 2'd0) +
      ((op_p1 && av_last) ? 2'd1 : 2'd0) + ((op_imp && dlt_reg && av_glast) ? 2'd1 : 2'd0);
  wire [ICNT_W-1:0] i_need_w = {{(ICNT_W - 2) {1'b0}}, i_need};
  localparam [ICNT_W-1:0] IDEPTH_C = IDEPTH[ICNT_W-1:0];
  wire i_room = (iocc_reg + i_need_w) <= IDEPTH_C;
  wire i_room1 = iocc_reg < IDEPTH_C;
  localparam [CIF_W-1:0] CAP_C = CAP[CIF_W-1:0];
  wire r_room = !op_imp || dlt_reg || !av_glast || imp_room;
  wire c_room = !op_p1 || (cif_reg < CAP_C);
  wire adm_base = (ph_reg == PH_MAIN) && !pois_reg && av_valid && bv_ok && (cp || ws_ready) &&
      !abort_req;
  wire adm_pois = adm_base && (av_pois || bv_pois);
  wire adm_ok = adm_base && !av_pois && !bv_pois;
  wire adm = adm_ok && !cp && i_room && r_room && c_room && l_room &&
      (op_p2 || li_room) && !(op_p1 && st_push) && (!dneed || d_room);
  // The copy form takes a vector past the datapath: STREAM into the token
  // unit's FIFO, DELTA as an item
  wire adm_cp = adm_ok && cp && (strm_reg ? imp_room : i_room1);
  assign pois_hit = adm_pois || st_pois;
  assign vec_progress = adm || adm_cp;
  assign pois_hit_word = st_pois ? st_pois_word :
      (av_pois ? s_pois_word[acur_sel*WADDR_W+:WADDR_W] : s_pois_word[2*WADDR_W+:WADDR_W]);

  always @* begin
    u_ready = {NS{1'b0}};
    if (pois_reg) begin
      // After a poisoned vector every walk is read to its end and dropped
      u_ready = {NS{1'b1}};
    end else begin
      u_ready[0] = (adm || adm_cp) && !acur_sel;
      u_ready[1] = (adm || adm_cp) && acur_sel;
      // B: the low-plane scores with their A vector, the keep list with
      // the token beats of its sums
      u_ready[2] = (adm && bv_need) || kb_take;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      acur_sel <= 1'b0;
      c0_reg <= 16'd0;
      gi_reg <= {GI_W{1'b0}};
    end else if (adm || adm_cp || (pois_reg && u_valid[asel2])) begin
      if (av_last) begin
        acur_sel <= !acur_sel;
        c0_reg <= 16'd0;
        gi_reg <= {GI_W{1'b0}};
      end else begin
        c0_reg <= c0_reg + VL16;
        gi_reg <= gi_reg + {{(GI_W - 1) {1'b0}}, 1'b1};
      end
    end
  end


  // Scores: a, or a + b (wrapping) with ATT_P1's B_MODE 1. The B reader
  // also carries DELTA's start words, which go to the datapath's start FIFO
  // and are never added to a score.
  wire b_add = op_p1 && withb_reg;
  reg [VL*32-1:0] av_si;
  integer e;

  always @* begin
    for (e = 0; e < VL; e = e + 1) begin
      av_si[e*32+:32] = av_data[e*32+:32] + (b_add ? u_data[2*VL*32+e*32+:32] : 32'd0);
    end
  end

  // Bit 16: ATT_IMP the command's last vector, ATT_P1 the row's last chunk
  wire av_end = op_imp ? (wi_clast[acur_sel] && av_last) : av_last;
  wire [TAG_W-1:0] in_tag = {av_row, av_cfirst, av_cnt, av_glast, av_end, av_pos};

  // Lanes past the element count are +0: the delta words of the B reader
  // past INIT_FROM, a copied vector's lanes past VALID or INIT_FROM
  reg [VL*32-1:0] bv_d;
  reg [VL*32-1:0] av_x;
  integer be;

  always @* begin
    for (be = 0; be < VL; be = be + 1) begin
      bv_d[be*32+:32] = u_en[2*VL+be] ? u_data[2*VL*32+be*32+:32] : 32'd0;
      av_x[be*32+:32] = av_en[be] ? av_data[be*32+:32] : 32'd0;
    end
  end
  // Positions of a copied vector within COLS (the token beats and items)
  wire [15:0] cp_left = cols_reg - av_pos;
  wire [CW-1:0] cp_cnt = (cp_left >= VL16) ? VL_CW : cp_left[CW-1:0];
  wire cp_last = cp_left <= VL16;

  // CAUSAL (MANY): position t of row r is masked when t > QPOS + r, so lane
  // e of the vector at av_pos is masked when e > QPOS + r - av_pos (all
  // lanes when that difference is negative)
  wire signed [18:0] cm_diff = $signed({2'b00, qpos_reg}) + $signed({{(19 - RW) {1'b0}}, av_row}) -
      $signed({3'b000, av_pos});
  reg [VL-1:0] av_cmask;
  integer cl;

  always @* begin
    for (cl = 0; cl < VL; cl = cl + 1) begin
      av_cmask[cl] = causal_reg && ($signed({{13{cm_diff[18]}}, cm_diff}) < cl);
    end
  end

  // -------------------------------------------------------------------------
  // Datapath and row scalars
  // -------------------------------------------------------------------------
  wire rec_valid;
  wire [RW-1:0] rec_row;
  wire rec_cfirst;
  wire rec_clast;
  wire [31:0] rec_m;
  wire [31:0] rec_mp;
  wire cs_valid;
  wire [31:0] cs_value;
  wire scl_busy;
  wire [RW-1:0] lq_row;
  wire [RW-1:0] st_row;
  wire [31:0] st_m;
  wire [31:0] st_l;
  wire [31:0] lq_l = init_reg ? 32'd0 : st_l_f[lq_row*32+:32];

  // -------------------------------------------------------------------------
  // The lanes (nh_vec_att_lane): converted score vectors as items that loop
  // through the lanes, ATT_P1's chunk maxima and records, ATT_IMP's partials
  // and results of register 8
  // -------------------------------------------------------------------------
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
  wire l_busy;
  // Checker signals: an ATT_IMP item's entry and its partial index
  /* verilator lint_off UNUSEDSIGNAL */
  wire l_ent;
  wire [GI_W-1:0] l_ent_gi;
  wire dq_pop;
  wire dq_valid;
  wire mq_late;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .k_init     (init_reg),
      .k_scale    (scale_reg),
      .cbase      (cbase_f),
      .row_m      (st_m_f),
      .row_r      (st_r_f),
      .in_valid   (adm),
      .in_a       (av_si),
      .in_en      (av_en),
      .in_cmask   (av_cmask),
      .in_tag     (in_tag),
      .in_gi      (gi_reg),
      .in_gfirst  (wi_gfirst[acur_sel]),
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
      .acc_rd     (acc_rd),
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
      .busy       (l_busy)
  );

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

  nh_vec_att_scl #(
      .RW (RW),
      .CAP(CAP)
  ) u_scl (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .k_p1         (op_p1),
      .rec_valid    (rec_valid),
      .rec_row      (rec_row),
      .rec_cfirst   (rec_cfirst),
      .rec_clast    (rec_clast),
      .rec_m        (rec_m),
      .rec_mp       (rec_mp),
      .cs_valid     (cs_valid),
      .cs_value     (cs_value),
      .lq_row       (lq_row),
      .lq_l         (lq_l),
      .st_valid     (st_push),
      .st_row       (st_row),
      .st_m         (st_m),
      .st_l         (st_l),
      .chunk_done   (chunk_done),
      .ext_valid    (ext_valid),
      .ext_ready    (ext_ready),
      .ext_fn       (`NH_FNU_RECIP),
      .ext_x        (ext_x),
      .rs_valid     (rs_valid),
      .rs_y         (rs_y),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_fn       (row_fn),
      .row_x        (row_x),
      .row_out_valid(row_out_valid),
      .row_out_y    (row_out_y),
      .busy         (scl_busy),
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
  // Items (nh_vec_att_isrc): ATT_P1 a + b rows (at admission) and row
  // states, ATT_P2 P vectors, DELTA's sums and copies, the zero items, the
  // completion item; row-major, size 4 or 1 bytes
  // -------------------------------------------------------------------------
  wire all_done;
  wire z2_due;
  reg cpl_push;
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
      .many       (many_reg),
      .dcp        (dcp),
      .vup        (vup_reg),
      .rows       (rows_reg),
      .cols       (cols_reg),
      .cbase      (cbase_f),
      .tp         (tp_reg),
      .p_word     (p_word_reg),
      .d_word     (d_word_reg),
      .pois       (pois_reg),
      .ph_end     (ph_reg == PH_END),
      .all_done   (all_done),
      .cpl_push   (cpl_push),
      .st_push    (st_push),
      .st_row     (st_row),
      .st_m       (st_m),
      .st_l       (st_l),
      .ab_push    (adm && op_p1 && withb_reg),
      .ab_x       (av_si),
      .av_row     (av_row),
      .av_c0      (c0_reg),
      .av_cnt     (av_cnt),
      .ds_push    (ls_valid && ot_glast && dlt_reg),
      .out_v      (ls_v),
      .ot_cnt     (ot_cnt),
      .ot_pos0    (ot_pos0),
      .dc_push    (adm_cp && dcp),
      .dc_x       (av_x),
      .dc_pos     (av_pos),
      .dc_cnt     (cp_cnt),
      .adm_need   (adm ? i_need_w : {ICNT_W{1'b0}}),
      .iocc       (iocc_reg),
      .z_due      (z2_due),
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

  // Items to the pipeline: a lane item (its pass code 0 loops) or an item of
  // nh_vec_att_isrc, which passes its word, fl(fl(x * m) + -0) with m =
  // 255.0 for ATT_P2's zero items (pq = 0) and 1.0 for every raw word. An
  // item offered and not taken stays offered (sel_reg).
  reg sel_reg;
  reg sel_hold_reg;
  wire sel_l = sel_hold_reg ? sel_reg : l_valid;
  assign it_valid = sel_l ? l_valid : i_valid;
  assign l_take = it_take && sel_l;
  assign i_take = it_take && !sel_l;

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      sel_hold_reg <= 1'b0;
      sel_reg <= 1'b0;
    end else begin
      sel_hold_reg <= it_valid && !it_take;
      sel_reg <= sel_l;
    end
  end

  assign it_x = sel_l ? l_x : i_x;
  assign it_m = sel_l ? l_m : {VL{op_p2 ? FP_255 : FP_ONE}};
  assign it_a = sel_l ? l_a : FP_NZERO;
  assign it_s = l_s;
  assign it_p1 = sel_l;
  assign it_pass = 3'd0;
  assign it_nowr = sel_l && (op_imp || op_p1);
  assign it_tcnt = sel_l ? l_tcnt : {CW{1'b0}};
  assign it_rend = sel_l;
  assign it_blk = sel_l && l_blk;
  assign it_row_word = sel_l ? l_row_word : i_row_word;
  assign it_row_en = sel_l ? l_row_en : i_row_en;
  assign it_cols = sel_l ? l_cols : i_cols;
  assign it_c_half = sel_l ? l_c_half : i_c_half;
  assign it_cpl = !sel_l && i_cpl;
  assign it_status = sel_l ? `NH_ST_OK : i_status;

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      cif_reg <= {CIF_W{1'b0}};
    end else begin
      cif_reg <= cif_reg + {{(CIF_W - 1) {1'b0}}, adm && op_p1} -
          {{(CIF_W - 1) {1'b0}}, chunk_done};
    end
  end

  // -------------------------------------------------------------------------
  // ATT_IMP: sums of a group's last row (or +0 when no row takes part) to
  // token beats (keep-list tokens from the B reader)
  // -------------------------------------------------------------------------
  wire imp_busy;
  // +0 updates: decode form with no row taking part (every position), STREAM
  // past VALID once its copies are in the FIFO
  wire z_go = (ph_reg == PH_MAIN) && op_imp && ((!tp_any_reg && !dlt_reg && !strm_reg) ||
      (strm_reg && g_done_reg && (a_busy_reg == 2'b00)));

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
      .k_klist      (klist_reg),
      .pois         (pois_reg),
      .z_go         (z_go),
      .z_from       (strm_reg ? vup_reg : 16'd0),
      .cols         (cols_reg),
      .adm_glast    (adm && op_imp && av_glast && !dlt_reg),
      .r_room       (imp_room),
      .s_valid      (ls_valid && ot_glast && !dlt_reg),
      .s_v          (ls_v),
      .s_cnt        (ot_cnt),
      .s_pos0       (ot_pos0),
      .s_last       (ot_last),
      .c_push       (adm_cp && strm_reg),
      .c_v          (av_x),
      .c_cnt        (cp_cnt),
      .c_pos0       (av_pos),
      .c_last       (cp_last),
      .kb_valid     (u_valid[2]),
      .kb_poison    (u_poison[2]),
      .kb_data      (u_data[2*VL*32+:VL*32]),
      .kb_take      (kb_take),
      .kl_pois      (kl_pois),
      .busy         (imp_busy),
      .imp_tok_valid(imp_tok_valid),
      .imp_tok_ready(imp_tok_ready),
      .imp_tok_pair (imp_tok_pair),
      .imp_tok_mask (imp_tok_mask),
      .imp_tok_data (imp_tok_data)
  );


  // -------------------------------------------------------------------------
  // Phase control
  // -------------------------------------------------------------------------
  wire walks_idle = (&s_idle) && (a_busy_reg == 2'b00) && !b_busy_reg;
  assign all_done = walks_idle && !scl_busy && !it_valid && (iocc_reg == 0) &&
      !imp_busy && st_idle && !l_busy;
  assign flag_go = (ph_reg == PH_STATE) && op_flag && sissue_done_reg && st_idle && !pois_reg;

  always @* begin
    ph_next = ph_reg;
    cpl_push = 1'b0;
    case (ph_reg)
      PH_IDLE: if (eng_start && k_att) ph_next = PH_BASE;
      PH_BASE: if (r_end) ph_next = ((op_p1 && init_reg) || strm_reg) ? PH_MAIN : PH_STATE;
      PH_STATE: begin
        if (pois_reg) begin
          ph_next = PH_END;
        end else if (sissue_done_reg && st_idle) begin
          ph_next = op_flag ? PH_END : (op_p1 ? PH_MAIN : PH_RCP);
        end
      end
      PH_RCP: if (rcp_done && !scl_busy) ph_next = PH_MAIN;
      PH_MAIN: if (pois_reg || (g_done_reg && all_done)) ph_next = PH_END;
      PH_END: begin
        // The completion follows every item still looping on the lanes
        if (all_done && !z2_due && !fn_busy) begin
          cpl_push = 1'b1;
          ph_next = PH_CPL;
        end
      end
      PH_CPL: if (it_valid && it_take) ph_next = PH_IDLE;
      default: ph_next = PH_IDLE;
    endcase
  end


  always @(posedge clk) begin
    if (rst || abort_req) begin
      ph_reg <= PH_IDLE;
    end else begin
      ph_reg <= ph_next;
    end
  end


  // Poison: the first poisoned word stops the command
  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      pois_reg <= 1'b0;
    end else if ((pois_hit || kl_pois) && (ph_reg != PH_IDLE)) begin
      pois_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if ((pois_hit || kl_pois) && !pois_reg) begin
      pois_word_reg <= kl_pois && !pois_hit ? s_pois_word[2*WADDR_W+:WADDR_W] : pois_hit_word;
    end
  end

  assign pois_info = {{(`NH_FLT_INFO_W - WADDR_W - 3) {1'b0}}, pois_word_reg, 3'b000};


  // Function table working set: EXP2 (ATT_P1), EXP2 and RECIP (ATT_P2,
  // ATT_IMP); ATT_FLAG needs none
  // ATT_IMP with STREAM needs none (no exp or recip)
  assign ws_req = eng_start && k_att && !op_flag && !strm_reg;
  assign ws_regions = op_p1 ? 4'b0001 : 4'b0011;

  assign eng_active = (ph_reg != PH_IDLE) || !(&s_idle) || scl_busy || !st_idle ||
      imp_busy || l_busy;

endmodule
