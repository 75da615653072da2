// nh_vec_att_adm: operands and admission of the attention VEC operations.
// Function: the A and B readers (nh_vec_att_rd) with their walks
// (nh_vec_att_walk); the admission of A vectors (a + b with ATT_P1's B_MODE
// 1) into the datapath, each against the credits of its items, its lane
// items, ATT_P1's chunks in flight and ATT_IMP's result room, with its tag
// (row, first vector, element count, group's last row, the command's last
// vector, position), the causal mask (MANY with CAUSAL) and DELTA's start
// vector; the copy form of ATT_IMP (STREAM, or DELTA with no row taking
// part), whose vectors pass the datapath into the token unit or the items;
// and, after a poisoned vector, the drop of every walk's rest.
// Handshakes: ord_valid/ord_take/ord_grant per lane, st_offer/st_take/
// st_grant (the owner's state read on lane 0); adm and adm_cp pulse with
// an admitted vector (no ready: the credits are checked here); kb_take
// takes a keep-list vector of the B reader.
// Latency: a walk's first vector at least NH_SPAD_RD_LAT + 3 cycles after
// its start; a vector is admitted in the cycle it is offered with room.
// Abort: walks, readers and counters clear in the first cycle; no vector is
// admitted in it.
`include "nh_defs.vh"

module nh_vec_att_adm #(
    parameter integer VEC_LANES    = 32,
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    parameter integer NR           = 32,
    parameter integer RW           = 5,
    parameter integer GRP          = 8,
    parameter integer GI_W         = 3,
    // ATT_P1 chunks in flight; items of the raw-word FIFO
    parameter integer CAP          = 16,
    parameter integer IDEPTH       = 16,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128),
    parameter integer L            = VEC_SP_LANES,
    parameter integer CW           = $clog2(VEC_LANES + 1),
    parameter integer TAG_W        = RW + 1 + CW + 1 + 1 + 16,
    parameter integer CIF_W        = $clog2(CAP + 1),
    parameter integer ICNT_W       = $clog2(IDEPTH + 1) + 1
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire eng_start,
    // Walk phase, poison stop
    input wire main,
    input wire pois,
    // Command fields (held for the command)
    input wire op_p1,
    input wire op_p2,
    input wire op_imp,
    input wire withb,
    input wire klist,
    input wire dlt,
    input wire strm,
    input wire [15:0] vr,
    input wire [15:0] rows,
    input wire [15:0] cols,
    input wire causal,
    input wire [16:0] qpos,
    input wire [WADDR_W-1:0] b_word,
    input wire [WADDR_W-1:0] d_word,
    // Rows taking part, the first and last of them, row bases of A and B
    input wire [NR-1:0] tp,
    input wire [RW-1:0] tp_first,
    input wire [RW-1:0] tp_last,
    input wire tp_any,
    input wire [NR*WADDR_W-1:0] abase,
    input wire [NR*WADDR_W-1:0] bbase,
    // State read of the owner (lane 0)
    input wire st_offer,
    input wire [WADDR_W-1:0] st_addr,
    output wire st_take,
    output wire st_grant,
    // Operand read requests into the store's request registers, per lane
    output wire [L-1:0] ord_valid,
    output wire [L*WADDR_W-1:0] ord_addr,
    input wire [L-1:0] ord_take,
    input wire [L-1:0] ord_grant,
    input wire [L-1:0] vec_rsp_valid,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_poison,
    output wire [L-1:0] rd_due,
    // Room: the working set, lane items, ATT_IMP's item information,
    // DELTA's start vectors, ATT_IMP's results, the raw-word items (their
    // reservation count), ATT_P1's row state pushed and chunk updated
    input wire ws_ready,
    input wire l_room,
    input wire li_room,
    input wire d_room,
    input wire imp_room,
    input wire [ICNT_W-1:0] iocc,
    input wire st_push,
    input wire chunk_done,
    // Admission into the datapath: scores, lanes with an element, lanes
    // masked, tag, partial index, the group's first row, DELTA's start
    // vector (with dneed)
    output wire adm,
    output reg [VEC_LANES*32-1:0] av_si,
    output wire [VEC_LANES-1:0] av_en,
    output reg [VEC_LANES-1:0] av_cmask,
    output wire [TAG_W-1:0] in_tag,
    output wire [GI_W-1:0] gi,
    output wire av_gfirst,
    output wire dneed,
    output reg [VEC_LANES*32-1:0] bv_d,
    // The admitted vector's row, first column, element count, group's last
    // row, position; the items it reserves
    output wire [RW-1:0] av_row,
    output wire [15:0] c0,
    output wire [CW-1:0] av_cnt,
    output wire av_glast,
    output wire [15:0] av_pos,
    output wire [ICNT_W-1:0] adm_need,
    // Copy form of DELTA (dcp: no row takes part); a copied vector (lanes
    // past its count +0), its count and whether it is the last of COLS
    output wire dcp,
    output wire adm_cp,
    output reg [VEC_LANES*32-1:0] av_x,
    output wire [CW-1:0] cp_cnt,
    output wire cp_last,
    // Keep list of ATT_IMP (the B reader's vectors)
    output wire kb_valid,
    output wire kb_poison,
    output wire [VEC_LANES*32-1:0] kb_data,
    input wire kb_take,
    // Poison at admission: a poisoned A or B vector and its word; the B
    // reader's poisoned word
    output wire adm_pois,
    output wire [WADDR_W-1:0] adm_pois_word,
    output wire [WADDR_W-1:0] b_pois_word,
    // Walks and readers: every walk read out (walks_idle), the readers idle,
    // every walk generated, the A walks read out
    output wire walks_idle,
    output wire s_idle_all,
    output wire g_done,
    output wire a_idle
);

  localparam integer VL = VEC_LANES;
  localparam integer NS = 3;
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam integer CW_EXP = $clog2(VEC_LANES + 1);
  localparam [15:0] VL16 = VL[15:0];
  localparam [CW-1:0] VL_CW = VL[CW-1:0];
  localparam [ICNT_W-1:0] IDEPTH_C = IDEPTH[ICNT_W-1:0];
  localparam [CIF_W-1:0] CAP_C = CAP[CIF_W-1:0];

  generate
    if (L != VEC_SP_LANES || WADDR_W != WADDR_EXP || NR > 32 || RW < 1 || (1 << RW) < NR ||
        GI_W < 1 || (1 << GI_W) < GRP || CW != CW_EXP || TAG_W != RW + 1 + CW + 1 + 1 + 16)
    begin : g_param_check
      $fatal(1, "nh_vec_att_adm: illegal lane, row or width parameters");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Readers: A0, A1 (walks in turn) and B, and the state read (lane 0)
  // -------------------------------------------------------------------------
  wire [3*WADDR_W-1:0] s_word_f;
  wire [3*17-1:0] s_nwr_f;
  wire [3*18-1:0] s_cols_f;
  wire [NS-1:0] s_start;
  wire [NS-1:0] s_idle;
  wire [NS*WADDR_W-1:0] s_pois_word;
  wire [NS-1:0] u_valid;
  reg [NS-1:0] u_ready;
  wire [NS*VL*32-1:0] u_data;
  wire [NS*VL-1:0] u_en;
  wire [NS-1:0] u_last;
  wire [NS-1:0] u_poison;
  // Copy form of ATT_IMP (known from the base phase on): STREAM, or DELTA
  // when no row takes part (each position's start value is its result).
  // The A vectors of row 0 (DELTA: of the delta buffer) bypass the datapath
  // as the updates or items of their positions; positions from vup on get
  // +0. With rows taking part, DELTA's B walks read the delta words.
  assign dcp = dlt && !tp_any;
  wire cp = strm || dcp;
  wire dlt_n = dlt && tp_any;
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

  // -------------------------------------------------------------------------
  // Walk generation (nh_vec_att_walk)
  // -------------------------------------------------------------------------
  wire [1:0] a_busy;
  wire b_busy;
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
      .main      (main),
      .pois      (pois),
      .op_p1     (op_p1),
      .op_imp    (op_imp),
      .withb     (withb),
      .klist     (klist || dlt_n),
      .k32       (dlt_n),
      .k_lim     (dlt_n ? vr : cols),
      .nowalk    (cp && (vr == 16'd0)),
      .rows      (cp ? 16'd1 : rows),
      .cols      (cp ? vr : cols),
      .b_word    (dlt_n ? d_word : b_word),
      .tp        (cp ? {{(NR - 1) {1'b0}}, 1'b1} : tp),
      .tp_first  (cp ? {RW{1'b0}} : tp_first),
      .tp_last   (cp ? {RW{1'b0}} : tp_last),
      .abase     (dcp ? {abase[NR*WADDR_W-1:WADDR_W], d_word} : abase),
      .bbase     (bbase),
      .s_idle    (s_idle),
      .u_pop     (u_pop),
      .u_last    (u_last),
      .s_start   (s_start),
      .s_word    (s_word_f),
      .s_nwr     (s_nwr_f),
      .s_cols    (s_cols_f),
      .a_busy    (a_busy),
      .b_busy    (b_busy),
      .g_done_reg(g_done),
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

  assign walks_idle = (&s_idle) && (a_busy == 2'b00) && !b_busy;
  assign s_idle_all = &s_idle;
  assign a_idle = a_busy == 2'b00;

  // -------------------------------------------------------------------------
  // Admission of A vectors into the datapath
  // -------------------------------------------------------------------------
  reg acur_sel;
  reg [15:0] c0_reg;
  reg [GI_W-1:0] gi_reg;
  reg [CIF_W-1:0] cif_reg;
  wire [1:0] asel2 = {1'b0, acur_sel};
  assign av_row = wi_row[acur_sel];
  wire av_valid = u_valid[asel2];
  wire av_last = u_last[asel2];
  wire av_pois = u_poison[asel2];
  wire [VL*32-1:0] av_data = u_data[acur_sel*VL*32+:VL*32];
  assign av_en = u_en[acur_sel*VL+:VL];
  assign av_pos = wi_pos0[acur_sel] + c0_reg;
  assign av_gfirst = wi_gfirst[acur_sel];
  // DELTA: a vector of the first row taking part below INIT_FROM takes the
  // delta vector of its positions from the B reader into the datapath
  assign dneed = op_imp && dlt_n && wi_gfirst[acur_sel] && (av_pos < vr);
  wire bv_need = (op_p1 && withb) || dneed;
  wire bv_ok = !bv_need || u_valid[2];
  wire bv_pois = bv_need && u_poison[2];
  wire av_cfirst = c0_reg == 16'd0;
  wire [15:0] av_left = wi_ncols[acur_sel] - c0_reg;
  assign av_cnt = (av_left >= VL16) ? VL_CW : av_left[CW-1:0];
  assign av_glast = wi_glast[acur_sel];
  // Items per admitted vector: ATT_P2's P vector, ATT_P1's a + b and its
  // row state after the last chunk, DELTA's sums of a group's last row
  // (ATT_P2's and ATT_IMP's own items wait in the lane item FIFO)
  wire [1:0] i_need = ((op_p1 && withb) ? 2'd1 : 2'd0) +
      ((op_p1 && av_last) ? 2'd1 : 2'd0) + ((op_imp && dlt && av_glast) ? 2'd1 : 2'd0);
  wire [ICNT_W-1:0] i_need_w = {{(ICNT_W - 2) {1'b0}}, i_need};
  wire i_room = (iocc + i_need_w) <= IDEPTH_C;
  wire i_room1 = iocc < IDEPTH_C;
  wire r_room = !op_imp || dlt || !av_glast || imp_room;
  wire c_room = !op_p1 || (cif_reg < CAP_C);
  wire adm_base = main && !pois && av_valid && bv_ok && (cp || ws_ready) && !abort_req;
  wire adm_ok = adm_base && !av_pois && !bv_pois;
  assign adm_pois = adm_base && (av_pois || bv_pois);
  assign adm = adm_ok && !cp && i_room && r_room && c_room && l_room &&
      (op_p2 || li_room) && !(op_p1 && st_push) && (!dneed || d_room);
  // The copy form takes a vector past the datapath: STREAM into the token
  // unit's FIFO, DELTA as an item
  assign adm_cp = adm_ok && cp && (strm ? imp_room : i_room1);
  assign adm_need = adm ? i_need_w : {ICNT_W{1'b0}};
  assign adm_pois_word = av_pois ? s_pois_word[acur_sel*WADDR_W+:WADDR_W] :
      s_pois_word[2*WADDR_W+:WADDR_W];
  assign c0 = c0_reg;
  assign gi = gi_reg;
  assign b_pois_word = s_pois_word[2*WADDR_W+:WADDR_W];
  assign kb_valid = u_valid[2];
  assign kb_poison = u_poison[2];
  assign kb_data = u_data[2*VL*32+:VL*32];

  always @* begin
    u_ready = {NS{1'b0}};
    if (pois) begin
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
    end else if (adm || adm_cp || (pois && u_valid[asel2])) begin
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

  // ATT_P1 chunks in flight: from admission to the update of l
  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      cif_reg <= {CIF_W{1'b0}};
    end else begin
      cif_reg <= cif_reg + {{(CIF_W - 1) {1'b0}}, adm && op_p1} -
          {{(CIF_W - 1) {1'b0}}, chunk_done};
    end
  end

  // Scores: a, or a + b (wrapping) with ATT_P1's B_MODE 1. The B reader
  // also carries DELTA's start words, which go to the datapath's start FIFO
  // and are never added to a score.
  wire b_add = op_p1 && withb;
  integer e;

  always @* begin
    for (e = 0; e < VL; e = e + 1) begin
      av_si[e*32+:32] = av_data[e*32+:32] + (b_add ? u_data[2*VL*32+e*32+:32] : 32'd0);
    end
  end

  // Bit 16: ATT_IMP the command's last vector, ATT_P1 the row's last chunk
  wire av_end = op_imp ? (wi_clast[acur_sel] && av_last) : av_last;
  assign in_tag = {av_row, av_cfirst, av_cnt, av_glast, av_end, av_pos};

  // Lanes past the element count are +0: the delta words of the B reader
  // past INIT_FROM, a copied vector's lanes past VALID or INIT_FROM
  integer be;

  always @* begin
    for (be = 0; be < VL; be = be + 1) begin
      bv_d[be*32+:32] = u_en[2*VL+be] ? u_data[2*VL*32+be*32+:32] : 32'd0;
      av_x[be*32+:32] = av_en[be] ? av_data[be*32+:32] : 32'd0;
    end
  end
  // Positions of a copied vector within COLS (the token beats and items)
  wire [15:0] cp_left = cols - av_pos;
  assign cp_cnt = (cp_left >= VL16) ? VL_CW : cp_left[CW-1:0];
  assign cp_last = cp_left <= VL16;

  // CAUSAL (MANY): position t of row r is masked when t > QPOS + r, so lane
  // e of the vector at av_pos is masked when e > QPOS + r - av_pos (all
  // lanes when that difference is negative)
  wire signed [18:0] cm_diff = $signed({2'b00, qpos}) + $signed({{(19 - RW) {1'b0}}, av_row}) -
      $signed({3'b000, av_pos});
  integer cl;

  always @* begin
    for (cl = 0; cl < VL; cl = cl + 1) begin
      av_cmask[cl] = causal && ($signed({{13{cm_diff[18]}}, cm_diff}) < cl);
    end
  end

endmodule
