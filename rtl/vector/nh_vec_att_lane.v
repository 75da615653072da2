// nh_vec_att_lane: ATT_P1, ATT_P2 and ATT_IMP on the lanes (nh_vec_att).
// Function: converts each admitted INT32 score vector, x = fl(fp32(a))
// (the stream engine's nh_vec_incvt of B, through cx_* and cv_*; a
// causally masked lane or one past the count gets x =
// -inf, and multiplies by 1.0, so s = -inf), and holds it as an item whose
// control words loop through the lanes and nh_vec_fnu (nh_vec_mpass). ATT_P1:
// s = fl(x * SCALE) to nh_vec_red (MAX: cm), m' = max(m, cm) here, then d =
// fl(s + (-m')), t, e to nh_vec_red (SUM: cs); records (row, m, m') and cs
// to nh_vec_att_scl. ATT_P2 and ATT_IMP: d = fl(fl(x * SCALE) + (-m)), t =
// fl(d * LOG2E), e = exp(t), then P = fl(e * r) and fl(P * 255) to the u8
// store, or fl(fl(e * r) + acc) out of register 8 (a row with m = -inf
// enters as fl(fl(+0 * +0) + -inf), r = +0). ATT_IMP's acc is the position's
// partial (+0 at a group's first row, or DELTA's start vector).
// Handshakes: in_valid only with l_room, i_room (and d_room with in_dinit);
// li_valid/li_take, li_blk; acc_rd, pr_valid and ar_valid have no ready.
// Latency: conversion 2 cycles. An item entering in cycle T: ATT_P1's MAX at
// T + 8, -m' used at T + 37, SUM at T + 76; ATT_IMP's partial read at T +
// 37 and result at T + 46 (an item of the same partial enters 11 cycles
// later at the earliest).
// Abort: conversion, FIFOs, counters and the history clear in the cycle.
`include "nh_defs.vh"

module nh_vec_att_lane #(
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32,
    parameter integer SPAD_KB    = 512,
    parameter integer NR         = 32,
    parameter integer RW         = 5,
    parameter integer TAG_W      = 28,
    parameter integer GRP        = 8,
    parameter integer GI_W       = 3,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W    = $clog2(SPAD_KB * 128),
    parameter integer COLS_W     = $clog2(ARRAY_COLS + 1),
    parameter integer RPV        = VEC_LANES / ARRAY_COLS,
    parameter integer CW         = $clog2(VEC_LANES + 1)
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire eng_start,
    // Command constants: ATT_P1, ATT_IMP (else ATT_P2), ATT_INIT and SCALE;
    // row bases of C and the rows' m and recip(l)
    input wire k_p1,
    input wire k_imp,
    input wire k_init,
    input wire [31:0] k_scale,
    input wire [NR*WADDR_W-1:0] cbase,
    input wire [NR*32-1:0] row_m,
    input wire [NR*32-1:0] row_r,
    // Admitted vector: INT32 scores, enables, causal mask, tag (row, first
    // vector of the walk, count, last row of the group, last vector,
    // position), partial index, group's first row, DELTA start vector
    input wire in_valid,
    input wire [VEC_LANES*32-1:0] in_a,
    input wire [VEC_LANES-1:0] in_en,
    input wire [VEC_LANES-1:0] in_cmask,
    input wire [TAG_W-1:0] in_tag,
    input wire [GI_W-1:0] in_gi,
    input wire in_gfirst,
    input wire in_dinit,
    input wire [VEC_LANES*32-1:0] in_d,
    output wire l_room,
    output wire i_room,
    output wire d_room,
    // Item to the pipeline: lane operands, r for a later pass, u8 store
    // information (ATT_P2), no slot (ATT_IMP)
    output wire li_valid,
    input wire li_take,
    output wire [VEC_LANES*32-1:0] li_x,
    output wire [VEC_LANES*32-1:0] li_m,
    output wire [31:0] li_a,
    output wire [31:0] li_s,
    output wire [RPV*WADDR_W-1:0] li_row_word,
    output wire [RPV-1:0] li_row_en,
    output wire [RPV*COLS_W-1:0] li_cols,
    output wire li_c_half,
    // The item's element count; it may not enter in this cycle (ATT_P1)
    output wire [CW-1:0] li_tcnt,
    output wire li_blk,
    // ATT_IMP: the next re-entry takes acc_v (nh_vec_mpass), results of
    // register 8 in item order
    input wire acc_rd,
    output reg [VEC_LANES*32-1:0] acc_v,
    input wire pr_valid,
    input wire [VEC_LANES*32-1:0] pr_data,
    // ATT_P1: the reduction unit's results (tag 0 MAX, 1 SUM) in chunk
    // order; each chunk's record for the row scalars and its sum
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
    // ATT_IMP sums of a group's last row, with the vector's tag
    output wire s_valid,
    output wire [VEC_LANES*32-1:0] s_v,
    output wire [TAG_W-1:0] s_tag,
    // Checker: an ATT_IMP item enters with its partial index
    output wire ent,
    output wire [GI_W-1:0] ent_gi,
    output wire dq_pop,
    output wire dq_valid,
    output wire mq_empty_rd,
    // Input conversion (INT32 to FP32) of the admitted vector, in the stream
    // engine: its input (every admitted vector, no ready: the conversion is
    // never stalled) and its output exactly two cycles later
    output wire cx_valid,
    output wire [VEC_LANES*32-1:0] cx_data,
    input wire [VEC_LANES*32-1:0] cv_data,
    // Work in flight
    output wire busy
);

  localparam integer VL = VEC_LANES;
  localparam integer LDEPTH = 8;
  localparam integer IDEPTH = 16;
  localparam integer HZ = 10;
  localparam integer LC_W = $clog2(LDEPTH + 1);
  localparam integer IC_W = $clog2(IDEPTH + 1);
  localparam integer IP_W = $clog2(IDEPTH);
  localparam integer IFW = GI_W + 2 + TAG_W;
  localparam [LC_W-1:0] LDEPTH_C = LDEPTH[LC_W-1:0];
  localparam [IC_W-1:0] IDEPTH_C = IDEPTH[IC_W-1:0];
  localparam [31:0] FP_NINF = 32'hFF80_0000;
  localparam [31:0] FP_ONE = 32'h3F80_0000;
  localparam [31:0] FP_NZERO = 32'h8000_0000;
  localparam [31:0] FP_QNAN = 32'h7FC0_0000;
  // -m' of the ATT_P1 chunks between their maximum and their re-entry (at
  // most the owner's 16 chunks in flight)
  localparam integer MDEPTH = 16;
  // An ATT_P1 item's SUM leaves the fnu 3 * (8 + NH_FNU_LAT) + NH_FNU_LAT
  // cycles after its entry, its MAX register 8 eight cycles after: no item
  // enters P1_GAP cycles after another, so the two never meet
  localparam integer P1_GAP = 3 * (8 + `NH_FNU_LAT) + `NH_FNU_LAT;
  localparam [15:0] VL16 = VL[15:0];
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);

  generate
    if (WADDR_W != WADDR_EXP || RPV * ARRAY_COLS != VEC_LANES || (1 << RW) < NR ||
        (1 << GI_W) < GRP || TAG_W < RW + CW + 19) begin : g_param_check
      $fatal(1, "nh_vec_att_lane: illegal width parameters");
    end
  endgenerate

  wire clr = rst || abort_req || eng_start;

  // -------------------------------------------------------------------------
  // Input conversion (never stalled) with the tag and partial index beside
  // -------------------------------------------------------------------------
  // The conversion is the stream engine's B conversion (nh_vec_incvt in
  // nh_vec_eng_walk), which is idle while an attention operation is loaded:
  // INT32 to fl(value), never stalled, two cycles, cleared by abort as
  // cvv_reg is (and empty at eng_start), so its output is valid exactly
  // when cvv_reg[2] is. The element enables wait beside it.
  reg [2:1] cvv_reg;
  reg [TAG_W+GI_W-1:0] cvt_reg[1:2];
  reg [VL-1:0] cven_reg[1:2];

  assign cx_valid = in_valid;
  assign cx_data = in_a;

  always @(posedge clk) begin
    if (clr) begin
      cvv_reg <= 2'b00;
    end else begin
      cvv_reg <= {cvv_reg[1], in_valid};
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      cvt_reg[1] <= {in_tag, in_gi};
      cven_reg[1] <= in_en & ~in_cmask;
    end
    if (cvv_reg[1]) begin
      cvt_reg[2] <= cvt_reg[1];
      cven_reg[2] <= cven_reg[1];
    end
  end

  reg [VL*32-1:0] cv_x;
  integer ce;

  always @* begin
    for (ce = 0; ce < VL; ce = ce + 1) begin
      cv_x[ce*32+:32] = cven_reg[2][ce] ? cv_data[ce*32+:32] : FP_NINF;
    end
  end

  // Tag fields of the converted vector: row, first vector of its walk, count
  wire [TAG_W-1:0] cv_tag = cvt_reg[2][GI_W+:TAG_W];
  wire [GI_W-1:0] cv_gi = cvt_reg[2][GI_W-1:0];
  wire [RW-1:0] cv_row = cv_tag[TAG_W-1-:RW];
  wire cv_cfirst = cv_tag[TAG_W-RW-1];
  wire [CW-1:0] cv_cnt = cv_tag[TAG_W-RW-2-:CW];
  wire cv_push = cvv_reg[2] && !abort_req;

  // Column of an ATT_P2 vector within its row (the row's vectors in order)
  reg [15:0] oc0_reg;
  wire [15:0] cv_c0 = cv_cfirst ? 16'd0 : oc0_reg;

  always @(posedge clk) begin
    if (clr) begin
      oc0_reg <= 16'd0;
    end else if (cv_push) begin
      oc0_reg <= cv_c0 + VL16;
    end
  end

  // -------------------------------------------------------------------------
  // Item FIFO (with the row and partial index) and its reservations
  // -------------------------------------------------------------------------
  reg [LC_W-1:0] locc_reg;
  wire f_valid;
  wire [VL*32-1:0] f_x;
  wire [RW+GI_W+CW-1:0] f_aux;
  // The FIFO's completion and status fields are not used by lane items
  /* verilator lint_off UNUSEDSIGNAL */
  wire f_cpl;
  wire [`NH_ST_W-1:0] f_st;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_vec_att_item #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES),
      .SPAD_KB   (SPAD_KB),
      .DEPTH     (LDEPTH),
      .AUX_W     (RW + GI_W + CW)
  ) u_item (
      .clk        (clk),
      .rst        (clr),
      .in_push    (cv_push),
      .in_x       (cv_x),
      .in_base    (cbase[cv_row*WADDR_W+:WADDR_W]),
      .in_c0      (cv_c0),
      .in_cnt     (cv_cnt),
      .in_b1      (1'b1),
      .in_cpl     (1'b0),
      .in_status  (`NH_ST_OK),
      .in_aux     ({cv_row, cv_gi, cv_cnt}),
      .it_valid   (f_valid),
      .it_take    (li_take),
      .it_x       (f_x),
      .it_row_word(li_row_word),
      .it_row_en  (li_row_en),
      .it_cols    (li_cols),
      .it_c_half  (li_c_half),
      .it_cpl     (f_cpl),
      .it_status  (f_st),
      .it_aux     (f_aux)
  );

  // Reserved from admission (conversion included) to the take
  always @(posedge clk) begin
    if (clr) begin
      locc_reg <= {LC_W{1'b0}};
    end else begin
      locc_reg <= locc_reg + {{(LC_W - 1) {1'b0}}, in_valid} -
          {{(LC_W - 1) {1'b0}}, li_take && !abort_req};
    end
  end

  assign l_room = locc_reg < LDEPTH_C;

  // -------------------------------------------------------------------------
  // Lane operands of the item at the head. A masked lane (x = -inf)
  // multiplies by 1.0, so s = -inf exactly.
  // -------------------------------------------------------------------------
  wire [RW-1:0] f_row = f_aux[GI_W+CW+:RW];
  wire [GI_W-1:0] f_gi = f_aux[CW+:GI_W];
  assign li_tcnt = f_aux[CW-1:0];
  wire [31:0] f_m = row_m[f_row*32+:32];
  // ATT_P1 enters as s = fl(fl(x * SCALE) + -0)
  wire f_ninf = !k_p1 && (f_m == FP_NINF);
  reg [VL*32-1:0] f_xo;
  reg [VL*32-1:0] f_mo;
  integer fe;

  always @* begin
    for (fe = 0; fe < VL; fe = fe + 1) begin
      f_xo[fe*32+:32] = f_ninf ? 32'd0 : f_x[fe*32+:32];
      if (f_ninf) begin
        f_mo[fe*32+:32] = 32'd0;
      end else begin
        f_mo[fe*32+:32] = (f_x[fe*32+:32] == FP_NINF) ? FP_ONE : k_scale;
      end
    end
  end

  assign li_x = f_xo;
  assign li_m = f_mo;
  assign li_a = k_p1 ? FP_NZERO : (f_ninf ? FP_NINF : (f_m ^ FP_NZERO));
  assign li_s = f_ninf ? 32'd0 : row_r[f_row*32+:32];

  // -------------------------------------------------------------------------
  // ATT_IMP entry spacing: an item waits while an item of its partial index
  // entered in the last HZ cycles (its partial read then follows the
  // previous row's write by two cycles or more)
  // -------------------------------------------------------------------------
  reg [GI_W:0] hz_reg[1:HZ];
  reg hz_hit;
  integer hk;

  always @* begin
    hz_hit = 1'b0;
    for (hk = 1; hk <= HZ; hk = hk + 1) begin
      if (hz_reg[hk][GI_W] && (hz_reg[hk][GI_W-1:0] == f_gi)) begin
        hz_hit = 1'b1;
      end
    end
  end

  assign li_valid = f_valid && !(k_imp && hz_hit);

  // ATT_P1 entry spacing (li_blk: the item stays offered)
  reg [P1_GAP:1] gap_reg;

  always @(posedge clk) begin
    if (clr) begin
      gap_reg <= {P1_GAP{1'b0}};
    end else begin
      gap_reg <= {gap_reg[P1_GAP-1:1], li_take && k_p1 && !abort_req};
    end
  end

  assign li_blk = k_p1 && gap_reg[P1_GAP];
  assign ent = li_take && k_imp && !abort_req;
  assign ent_gi = f_gi;

  always @(posedge clk) begin
    if (clr) begin
      for (hk = 1; hk <= HZ; hk = hk + 1) begin
        hz_reg[hk] <= {(GI_W + 1) {1'b0}};
      end
    end else begin
      hz_reg[1] <= {ent, f_gi};
      for (hk = 2; hk <= HZ; hk = hk + 1) begin
        hz_reg[hk] <= hz_reg[hk-1];
      end
    end
  end

  // -------------------------------------------------------------------------
  // ATT_IMP item information in admission order (= item and result order):
  // read once at the partial read (ra) and once at the result (rb); at most
  // IDEPTH items from admission to result
  // -------------------------------------------------------------------------
  reg [IFW-1:0] inf_reg[0:IDEPTH-1];
  reg [IP_W-1:0] iw_ptr_reg;
  reg [IP_W-1:0] ia_ptr_reg;
  reg [IP_W-1:0] ib_ptr_reg;
  reg [IC_W-1:0] icnt_reg;
  wire i_in = in_valid && (k_imp || k_p1);
  wire p1_max = ar_valid && !ar_tag && k_p1;
  wire i_res = (pr_valid && k_imp) || p1_max;
  wire [IP_W-1:0] ip_one = {{(IP_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (i_in) begin
      inf_reg[iw_ptr_reg] <= {in_gi, in_gfirst, in_dinit, in_tag};
    end
  end

  always @(posedge clk) begin
    if (clr) begin
      iw_ptr_reg <= {IP_W{1'b0}};
      ia_ptr_reg <= {IP_W{1'b0}};
      ib_ptr_reg <= {IP_W{1'b0}};
      icnt_reg <= {IC_W{1'b0}};
    end else begin
      if (i_in) begin
        iw_ptr_reg <= iw_ptr_reg + ip_one;
      end
      if (acc_rd && k_imp) begin
        // ATT_P1's -m' comes from its own FIFO
        ia_ptr_reg <= ia_ptr_reg + ip_one;
      end
      if (i_res) begin
        ib_ptr_reg <= ib_ptr_reg + ip_one;
      end
      icnt_reg <= icnt_reg + {{(IC_W - 1) {1'b0}}, i_in} - {{(IC_W - 1) {1'b0}}, i_res};
    end
  end

  assign i_room = icnt_reg < IDEPTH_C;

  wire [IFW-1:0] inf_a = inf_reg[ia_ptr_reg];
  // The result takes the index and the tag of its item's information
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IFW-1:0] inf_b = inf_reg[ib_ptr_reg];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GI_W-1:0] a_gi = inf_a[IFW-1-:GI_W];
  wire a_gfirst = inf_a[TAG_W+1];
  wire a_dinit = inf_a[TAG_W];
  wire [GI_W-1:0] b_gi = inf_b[IFW-1-:GI_W];
  assign s_tag = inf_b[TAG_W-1:0];
  // Tag bit 17: the vector is of the group's last row; ATT_P1: bit 16 the
  // row's last chunk
  wire b_glast = inf_b[17];
  wire [RW-1:0] b_row = inf_b[TAG_W-1-:RW];
  wire b_cfirst = inf_b[TAG_W-RW-1];
  wire b_clast = inf_b[16];

  // -------------------------------------------------------------------------
  // DELTA's start vectors (first row of a group, in admission order) and the
  // partials of the group's vectors
  // -------------------------------------------------------------------------
  wire [VL*32-1:0] dq_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(GRP+1)-1:0] dq_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  assign dq_pop = acc_rd && k_imp && a_gfirst && a_dinit && !abort_req;

  nh_fifo_flop #(
      .W    (VL * 32),
      .DEPTH(GRP)
  ) u_dq (
      .clk    (clk),
      .rst    (clr),
      .s_valid(in_valid && in_dinit),
      .s_ready(d_room),
      .s_data (in_d),
      .m_valid(dq_valid),
      .m_ready(dq_pop),
      .m_data (dq_out),
      .count  (dq_cnt)
  );

  reg [VL*32-1:0] acc_reg[0:GRP-1];

  always @(posedge clk) begin
    if (i_res && k_imp) begin
      acc_reg[b_gi] <= pr_data;
    end
  end

  // -------------------------------------------------------------------------
  // ATT_P1: m' = max(m, cm) at each chunk's maximum (m the row's stored m
  // made canonical, -inf with ATT_INIT, at its first chunk, else the
  // previous chunk's m'); -m' waits for the chunk's re-entry
  // -------------------------------------------------------------------------
  function automatic [31:0] canon;
    input [31:0] x;
    begin
      if (x[30:23] == 8'd0) begin
        canon = {x[31], 31'd0};
      end else if ((x[30:23] == 8'hFF) && (x[22:0] != 23'd0)) begin
        canon = FP_QNAN;
      end else begin
        canon = x;
      end
    end
  endfunction

  reg [31:0] mrun_reg;
  wire [31:0] m_first = k_init ? FP_NINF : canon(row_m[b_row*32+:32]);
  wire [31:0] m_sel = b_cfirst ? m_first : mrun_reg;
  wire [31:0] m_new;

  nh_vec_red_fmax u_mp (
      .a(m_sel),
      .b(ar_value),
      .y(m_new)
  );

  always @(posedge clk) begin
    if (p1_max) begin
      mrun_reg <= m_new;
    end
  end

  wire mq_valid;
  wire [31:0] mq_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire mq_s_ready;
  wire [$clog2(MDEPTH+1)-1:0] mq_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mq_pop = acc_rd && k_p1 && !abort_req;

  nh_fifo_flop #(
      .W    (32),
      .DEPTH(MDEPTH)
  ) u_mq (
      .clk    (clk),
      .rst    (clr),
      .s_valid(p1_max && !abort_req),
      .s_ready(mq_s_ready),
      .s_data (m_new ^ FP_NZERO),
      .m_valid(mq_valid),
      .m_ready(mq_pop),
      .m_data (mq_out),
      .count  (mq_cnt)
  );

  assign rec_valid = p1_max && !abort_req;
  assign rec_row = b_row;
  assign rec_cfirst = b_cfirst;
  assign rec_clast = b_clast;
  assign rec_m = m_sel;
  assign rec_mp = m_new;
  assign cs_valid = ar_valid && ar_tag && k_p1 && !abort_req;
  assign cs_value = ar_value;

  always @(posedge clk) begin
    if (k_p1 && acc_rd) begin
      acc_v <= {VL{mq_out}};
    end else if (acc_rd) begin
      if (!a_gfirst) begin
        acc_v <= acc_reg[a_gi];
      end else if (a_dinit) begin
        acc_v <= dq_out;
      end else begin
        acc_v <= {(VL * 32) {1'b0}};
      end
    end
  end

  assign s_valid = i_res && k_imp && b_glast && !abort_req;
  assign mq_empty_rd = mq_pop && !mq_valid;
  assign s_v = pr_data;
  assign busy = (cvv_reg != 2'b00) || (locc_reg != {LC_W{1'b0}}) ||
      (icnt_reg != {IC_W{1'b0}});

endmodule
