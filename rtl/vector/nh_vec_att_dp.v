// nh_vec_att_dp: vector datapath of the attention VEC operations.
// Function: per lane of an INT32 score vector, x = fl(a) (nh_vec_fpadd
// conversion), s = fl(x * SCALE) (-inf at a causally masked position), d =
// fl(s - m), t = fl(d * LOG2E), e = exp(t) on nh_vec_fnu's lane path. ATT_P1
// (in_p1): m is the row's running maximum m' = max(m, cm), cm the maximum of the enabled s (a tree
// of nh_vec_red_fmax, one level per register), with the loop m' -> m of the
// chunks of one row in one register; beside it dm = fl(m - m') and tm =
// fl(dm * LOG2E) (the rescale argument) leave as a chunk record, and cs =
// the pairwise tree sum of e (disabled positions +0; position 2i left of
// 2i + 1) leaves later. ATT_P2 and ATT_IMP: P = fl(e * r) (+0 for a row
// with m = -inf); ATT_IMP adds P to the position's partial sum of the
// previous rows (acc = fl(acc + P); before the first row +0 or, with DELTA,
// the position's delta word, from a FIFO of GRP vectors filled at admission).
// Latency: fixed, no stall: record at stage MP + 7, P at FO + 3, the IMP sum
// at FO + 7 and cs at FO + 1 + 4 * log2(LANES) (MP = 8 + log2(LANES), FO = MP +
// 7 + NH_FNU_LAT). Handshakes: none; the owner admits a vector only with
// room for its results.
// Hazard: an IMP vector reads its partial at FO + 3 and writes it at FO + 7,
// so two vectors of one partial index must enter at least 5 cycles apart
// (the owner's spacing rule).
`include "nh_defs.vh"

module nh_vec_att_dp #(
    parameter integer LANES = 32,
    parameter integer TAG_W = 8,
    parameter integer GRP   = 8,
    parameter integer GI_W  = 3
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Command constants
    input wire k_p1,
    input wire k_imp,
    input wire [31:0] k_scale,
    // Vector input (no back-pressure): INT32 scores, enables, the row's m
    // (ATT_P1: the stored m of a row's first chunk), recip(l), m = -inf,
    // first chunk of a row, partial index and first row (ATT_IMP), tag
    input wire in_valid,
    input wire [LANES*32-1:0] in_a,
    input wire [LANES-1:0] in_en,
    // Causally masked positions (MANY with CAUSAL): s = -inf
    input wire [LANES-1:0] in_cmask,
    input wire [31:0] in_m,
    input wire [31:0] in_r,
    input wire in_mninf,
    input wire in_cfirst,
    input wire [GI_W-1:0] in_gi,
    input wire in_gfirst,
    // DELTA: the first row's sums start from in_d (pushed at admission;
    // d_room: the FIFO has room)
    input wire in_dinit,
    input wire [LANES*32-1:0] in_d,
    output wire d_room,
    input wire [TAG_W-1:0] in_tag,
    // Function evaluation unit, lane path (EXP), result FNU_LAT later
    output wire fn_valid,
    output wire [LANES*32-1:0] fn_x,
    input wire [LANES*32-1:0] fn_y,
    // ATT_P1 chunk record: the chunk's m before it, m', the rescale argument
    output wire rec_valid,
    output wire [31:0] rec_m,
    output wire [31:0] rec_mp,
    output wire [31:0] rec_tm,
    output wire [TAG_W-1:0] rec_tag,
    // ATT_P1 chunk sum
    output wire cs_valid,
    output wire [31:0] cs_value,
    // ATT_P2 probabilities, ATT_IMP sums, with enables and tag
    output wire p_valid,
    output wire s_valid,
    output wire [LANES*32-1:0] out_v,
    output wire [LANES-1:0] out_en,
    output wire [TAG_W-1:0] out_tag,
    // Vectors in flight (quiesce)
    output wire busy
);

  localparam integer LV = $clog2(LANES);
  localparam integer MP = 8 + LV;
  localparam integer FO = MP + 7 + `NH_FNU_LAT;
  localparam integer NST = FO + 1 + 4 * LV;
  localparam integer NSTX = (NST > FO + 7) ? NST : FO + 7;
  // Carried per vector: enables, m, recip, m = -inf, first chunk, partial
  // index, first row, tag
  localparam integer CW = LANES + 32 + 32 + 1 + 1 + GI_W + 1 + 1 + TAG_W;
  localparam [31:0] FP_LOG2E = 32'h3FB8_AA3B;
  localparam [31:0] FP_NINF = 32'hFF80_0000;
  localparam [31:0] FP_QNAN = 32'h7FC0_0000;

  generate
    if (LANES < 4 || (1 << LV) != LANES || GRP < 5 || (1 << GI_W) < GRP) begin : g_param_check
      $fatal(1, "nh_vec_att_dp: LANES a power of two from 4, GRP at least 5");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Valid and carried fields per stage (control reset; data enabled)
  // -------------------------------------------------------------------------
  reg [NSTX:1] v_reg;
  reg [CW-1:0] c_reg[1:NSTX];
  wire [CW-1:0] c_in = {in_en, in_m, in_r, in_mninf, in_cfirst, in_gi, in_gfirst, in_dinit, in_tag};
  integer k;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      v_reg <= {NSTX{1'b0}};
    end else begin
      v_reg <= {v_reg[NSTX-1:1], in_valid};
    end
  end

  // The causal mask is needed up to stage 7 (s) only
  reg [LANES-1:0] cm_reg[1:7];

  always @(posedge clk) begin
    if (in_valid) begin
      cm_reg[1] <= in_cmask;
    end
    for (k = 2; k <= 7; k = k + 1) begin
      if (v_reg[k-1]) begin
        cm_reg[k] <= cm_reg[k-1];
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      c_reg[1] <= c_in;
    end
    for (k = 2; k <= NSTX; k = k + 1) begin
      if (v_reg[k-1]) begin
        c_reg[k] <= c_reg[k-1];
      end
    end
  end

  // Field selects of a carried word
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [LANES-1:0] f_en;
    input [CW-1:0] c;
    f_en = c[CW-1-:LANES];
  endfunction
  function automatic [31:0] f_m;
    input [CW-1:0] c;
    f_m = c[CW-LANES-1-:32];
  endfunction
  function automatic [31:0] f_r;
    input [CW-1:0] c;
    f_r = c[CW-LANES-33-:32];
  endfunction
  function automatic f_mninf;
    input [CW-1:0] c;
    f_mninf = c[TAG_W+GI_W+3];
  endfunction
  function automatic f_cfirst;
    input [CW-1:0] c;
    f_cfirst = c[TAG_W+GI_W+2];
  endfunction
  function automatic [GI_W-1:0] f_gi;
    input [CW-1:0] c;
    f_gi = c[TAG_W+2+:GI_W];
  endfunction
  function automatic f_gfirst;
    input [CW-1:0] c;
    f_gfirst = c[TAG_W+1];
  endfunction
  function automatic f_dinit;
    input [CW-1:0] c;
    f_dinit = c[TAG_W];
  endfunction
  function automatic [TAG_W-1:0] f_tag;
    input [CW-1:0] c;
    f_tag = c[TAG_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Stored m made canonical as the vector unit's max takes it: a zero
  // exponent field is a zero of its sign, a NaN the canonical NaN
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

  // -------------------------------------------------------------------------
  // Stages 1-4: x = fl(a); 5-7: s = fl(x * SCALE)
  // -------------------------------------------------------------------------
  wire [LANES*32-1:0] x_v;
  wire [LANES*32-1:0] s_v;
  wire [LANES*32-1:0] d_v;
  wire [LANES*32-1:0] t_v;
  wire [LANES*32-1:0] p_v;
  wire [LANES*32-1:0] acc_v;
  reg [LANES*32-1:0] e_v;
  reg [LANES*32-1:0] acc_in;
  reg [31:0] mp_reg;
  reg [31:0] mrun_reg;
  reg [31:0] min_reg;
  reg [LANES*32-1:0] sdl_reg[0:LV];
  reg [GI_W-1:0] gi_q;
  reg gf_q;
  reg [LANES*32-1:0] acc_reg[0:GRP-1];
  genvar ln;

  generate
    for (ln = 0; ln < LANES; ln = ln + 1) begin : g_lane
      nh_vec_fpadd u_cvt (
          .clk(clk),
          .en ({v_reg[3:1], in_valid}),
          .a  (in_a[ln*32+:32]),
          .b  (32'd0),
          .cvt(1'b1),
          .s  (x_v[ln*32+:32])
      );
      nh_vec_fpmul u_scale (
          .clk(clk),
          .en (v_reg[6:4]),
          .a  (x_v[ln*32+:32]),
          .b  (k_scale),
          .p  (s_v[ln*32+:32])
      );
      nh_vec_fpadd u_sub (
          .clk(clk),
          .en (v_reg[MP+3:MP]),
          .a  (sdl_reg[LV][ln*32+:32]),
          .b  (mp_reg ^ 32'h8000_0000),
          .cvt(1'b0),
          .s  (d_v[ln*32+:32])
      );
      nh_vec_fpmul u_log2e (
          .clk(clk),
          .en (v_reg[MP+6:MP+4]),
          .a  (d_v[ln*32+:32]),
          .b  (FP_LOG2E),
          .p  (t_v[ln*32+:32])
      );
      nh_vec_fpmul u_recip (
          .clk(clk),
          .en (v_reg[FO+2:FO]),
          .a  (e_v[ln*32+:32]),
          .b  (f_r(c_reg[FO])),
          .p  (p_v[ln*32+:32])
      );
      nh_vec_fpadd u_acc (
          .clk(clk),
          .en (v_reg[FO+6:FO+3]),
          .a  (acc_in[ln*32+:32]),
          .b  (f_mninf(c_reg[FO+3]) ? 32'd0 : p_v[ln*32+:32]),
          .cvt(1'b0),
          .s  (acc_v[ln*32+:32])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Stages 8 to 7 + LV: chunk maximum (disabled positions -inf); stage MP:
  // m' = max(m, cm), m the stored m at a row's first chunk, else the
  // previous chunk's m' (chunks of a row are consecutive)
  // -------------------------------------------------------------------------
  reg [LANES*32-1:0] mx_reg[1:LV];
  reg [LANES*32-1:0] mx1_in;
  // s with the causally masked positions -inf: in the chunk maximum, and in
  // d = fl(-inf - m') = -inf, so that exp gives +0 for them
  reg [LANES*32-1:0] sm_v;
  // Level inputs: level 1 the enabled s, level l the pairs of level l - 1
  wire [LANES*32-1:0] mx_in[1:LV];
  integer lv;
  integer e;

  always @* begin
    for (e = 0; e < LANES; e = e + 1) begin
      sm_v[e*32+:32] = cm_reg[7][e] ? FP_NINF : s_v[e*32+:32];
    end
  end

  always @* begin
    for (e = 0; e < LANES; e = e + 1) begin
      mx1_in[e*32+:32] = f_en(c_reg[7]) [e] ? sm_v[e*32+:32] : FP_NINF;
    end
  end
  assign mx_in[1] = mx1_in;

  genvar gl;
  genvar gp;
  generate
    for (gl = 2; gl <= LV; gl = gl + 1) begin : g_mx
      for (gp = 0; gp < (LANES >> (gl - 1)); gp = gp + 1) begin : g_pair
        wire [31:0] y;
        nh_vec_red_fmax u_fmax (
            .a(mx_reg[gl-1][(2*gp)*32+:32]),
            .b(mx_reg[gl-1][(2*gp+1)*32+:32]),
            .y(y)
        );
        assign mx_in[gl][gp*32+:32] = y;
      end
      localparam integer NPAD = (LANES - (LANES >> (gl - 1))) * 32;
      assign mx_in[gl][LANES*32-1:(LANES>>(gl-1))*32] = {NPAD{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    for (lv = 1; lv <= LV; lv = lv + 1) begin
      if (v_reg[6+lv]) begin
        mx_reg[lv] <= mx_in[lv];
      end
    end
    if (v_reg[7]) begin
      sdl_reg[0] <= sm_v;
    end
    for (lv = 1; lv <= LV; lv = lv + 1) begin
      if (v_reg[7+lv]) begin
        sdl_reg[lv] <= sdl_reg[lv-1];
      end
    end
  end

  wire [31:0] cm;
  nh_vec_red_fmax u_cm (
      .a(mx_reg[LV][0+:32]),
      .b(mx_reg[LV][32+:32]),
      .y(cm)
  );
  wire [CW-1:0] c_mx = c_reg[MP-1];
  wire [31:0] m_sel = (f_cfirst(c_mx) || !k_p1) ? canon(f_m(c_mx)) : mrun_reg;
  wire [31:0] mp_new;
  nh_vec_red_fmax u_mp (
      .a(m_sel),
      .b(cm),
      .y(mp_new)
  );

  // Register MP: m' (ATT_P2 and ATT_IMP: the row's m as stored) and the m
  // before the chunk
  always @(posedge clk) begin
    if (v_reg[MP-1]) begin
      mp_reg <= k_p1 ? mp_new : f_m(c_mx);
      mrun_reg <= mp_new;
      min_reg <= m_sel;
    end
  end

  // Rescale argument of ATT_P1: dm = fl(m - m'), tm = fl(dm * LOG2E)
  wire [31:0] dm;
  nh_vec_fpadd u_dm (
      .clk(clk),
      .en (v_reg[MP+3:MP]),
      .a  (min_reg),
      .b  (mp_reg ^ 32'h8000_0000),
      .cvt(1'b0),
      .s  (dm)
  );
  nh_vec_fpmul u_tm (
      .clk(clk),
      .en (v_reg[MP+6:MP+4]),
      .a  (dm),
      .b  (FP_LOG2E),
      .p  (rec_tm)
  );
  reg [31:0] rm_reg[MP+1:MP+7];
  reg [31:0] rmp_reg[MP+1:MP+7];

  always @(posedge clk) begin
    if (v_reg[MP]) begin
      rm_reg[MP+1] <= min_reg;
      rmp_reg[MP+1] <= mp_reg;
    end
    for (k = MP + 2; k <= MP + 7; k = k + 1) begin
      if (v_reg[k-1]) begin
        rm_reg[k] <= rm_reg[k-1];
        rmp_reg[k] <= rmp_reg[k-1];
      end
    end
  end

  assign rec_valid = v_reg[MP+7] && k_p1 && !abort_req;
  assign rec_m = rm_reg[MP+7];
  assign rec_mp = rmp_reg[MP+7];
  assign rec_tag = f_tag(c_reg[MP+7]);

  // -------------------------------------------------------------------------
  // Function evaluation: t of stage MP + 7 in, e at stage FO
  // -------------------------------------------------------------------------
  assign fn_valid = v_reg[MP+7] && !abort_req;
  assign fn_x = t_v;

  always @* begin
    for (e = 0; e < LANES; e = e + 1) begin
      e_v[e*32+:32] = f_en(c_reg[FO]) [e] ? fn_y[e*32+:32] : 32'd0;
    end
  end

  // -------------------------------------------------------------------------
  // ATT_P1: pairwise tree sum of e, one level per adder (4 registers)
  // -------------------------------------------------------------------------
  reg [LANES*32-1:0] e_reg;

  always @(posedge clk) begin
    if (v_reg[FO]) begin
      e_reg <= e_v;
    end
  end

  wire [LANES*32-1:0] ts_v[0:LV];
  assign ts_v[0] = e_reg;
  genvar tl;
  genvar tp;
  generate
    for (tl = 1; tl <= LV; tl = tl + 1) begin : g_ts
      localparam integer S0 = FO + 1 + 4 * (tl - 1);
      for (tp = 0; tp < (LANES >> tl); tp = tp + 1) begin : g_add
        nh_vec_fpadd u_add (
            .clk(clk),
            .en (v_reg[S0+3:S0]),
            .a  (ts_v[tl-1][(2*tp)*32+:32]),
            .b  (ts_v[tl-1][(2*tp+1)*32+:32]),
            .cvt(1'b0),
            .s  (ts_v[tl][tp*32+:32])
        );
      end
      if ((LANES >> tl) < LANES) begin : g_pad
        assign ts_v[tl][LANES*32-1:(LANES>>tl)*32] = {((LANES - (LANES >> tl)) * 32) {1'b0}};
      end
    end
  endgenerate

  // The tree's last adder holds cs in stage FO + 1 + 4 * LV
  assign cs_valid = v_reg[NST] && k_p1 && !abort_req;
  assign cs_value = ts_v[LV][0+:32];

  // -------------------------------------------------------------------------
  // ATT_P2: P in stage FO + 3; ATT_IMP: the position sums in FO + 7. The
  // partial of index gi is read in stage FO + 3 (+0 at the group's first
  // row) and written from stage FO + 7.
  // -------------------------------------------------------------------------
  // DELTA: the delta vectors of the first row's vectors, in admission
  // order; each leaves in stage FO + 3 of its vector
  wire [LANES*32-1:0] dq_out;
  wire dq_pop = v_reg[FO+3] && f_gfirst(c_reg[FO+3]) && f_dinit(c_reg[FO+3]);
  /* verilator lint_off UNUSEDSIGNAL */
  wire dq_valid;
  wire [$clog2(GRP+1)-1:0] dq_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_fifo_flop #(
      .W    (LANES * 32),
      .DEPTH(GRP)
  ) u_dq (
      .clk    (clk),
      .rst    (rst || abort_req),
      .s_valid(in_valid && in_dinit),
      .s_ready(d_room),
      .s_data (in_d),
      .m_valid(dq_valid),
      .m_ready(dq_pop),
      .m_data (dq_out),
      .count  (dq_cnt)
  );

  always @* begin
    acc_in = {(LANES * 32) {1'b0}};
    gi_q = f_gi(c_reg[FO+3]);
    gf_q = f_gfirst(c_reg[FO+3]);
    if (!gf_q) begin
      acc_in = acc_reg[gi_q];
    end else if (f_dinit(c_reg[FO+3])) begin
      acc_in = dq_out;
    end
  end

  always @(posedge clk) begin
    if (v_reg[FO+7]) begin
      acc_reg[f_gi(c_reg[FO+7])] <= acc_v;
    end
  end

  reg [LANES*32-1:0] pz_v;
  always @* begin
    pz_v = f_mninf(c_reg[FO+3]) ? {(LANES * 32) {1'b0}} : p_v;
  end

  assign p_valid = v_reg[FO+3] && !k_p1 && !k_imp && !abort_req;
  assign s_valid = v_reg[FO+7] && k_imp && !abort_req;
  assign out_v = p_valid ? pz_v : acc_v;
  assign out_en = p_valid ? f_en(c_reg[FO+3]) : f_en(c_reg[FO+7]);
  assign out_tag = p_valid ? f_tag(c_reg[FO+3]) : f_tag(c_reg[FO+7]);
  assign busy = |v_reg;

endmodule
