// nh_vec_pipe: lane pipeline of the vector unit.
// Function: the metadata pipeline (the configuration and store information
// of each item beside its lane data, registers 1 to 10), register 1's data
// selects (drain, function re-entry, VEC item), VEC_LANES lanes
// (nh_vec_lane), the order of each item in the lanes' multiplier and adder,
// the function loop (a function item's first pass leaves in register 8 for
// nh_vec_fnu; NH_FNU_LAT cycles later its result re-enters register 1 with
// its metadata, or goes to register 9 (the clip) directly when it is the
// item's result; nh_vec_mpass holds the operands of multi-pass items) and
// the row-pass results for the reduction unit.
// Handshakes: none inside; every source enters only with its slots reserved
// and its order hazard and cycle clear (nh_vec_issue, from reent_next,
// reent_in4/5 and dslot_next).
// Latency: register 1 to the output stage, ten cycles; 8 + NH_FNU_LAT more
// per re-entering loop, NH_FNU_LAT more for a direct result.
// Abort: the stage valid bits and the function delay line clear in the
// cycle abort_req is high; no re-entry or row result leaves while it is.
`include "nh_defs.vh"

module nh_vec_pipe #(
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES = 32,
    parameter integer SPAD_KB = 512,
    parameter integer MAX_HEADS = 16,
    parameter integer WADDR_W = $clog2(SPAD_KB * 128),
    parameter integer COLS_W = $clog2(ARRAY_COLS + 1),
    parameter integer HI_W = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1,
    // Metadata word width (checked at elaboration; not to be overridden)
    parameter integer META_W =
        `NH_VEC_META_W(VEC_LANES / ARRAY_COLS, COLS_W, WADDR_W, $clog2(VEC_LANES + 1),
                       ARRAY_COLS, HI_W),
    parameter integer TC_W = $clog2(VEC_LANES + 1),
    parameter integer STAGES = 10
) (
    // Clock, reset and abort
    input wire clk,
    input wire abort_req,
    input wire rst,
    // VECTOR commands, stream engine and function table (nh_vec_seq)
    input wire [`NH_FNU_FN_W-1:0] fnu_row_fn,
    input wire fnu_row_valid,
    input wire [31:0] fnu_row_x,
    input wire [`NH_SPAD_WORD_W-1:0] ft_rd_data,
    input wire ft_rd_ready,
    input wire ft_rd_rvalid,
    input wire [VEC_LANES*32-1:0] it_a,
    input wire [VEC_LANES*32-1:0] it_b,
    input wire [VEC_LANES*32-1:0] it_g,
    input wire [VEC_LANES*32-1:0] it_m,
    input wire it_p1,
    input wire [2:0] it_pass,
    input wire [31:0] it_s,
    input wire [VEC_LANES*6-1:0] it_shift,
    input wire [VEC_LANES*32-1:0] it_x,
    // The loaded attention operation (ATT_P2 below; ATT_P1, ATT_IMP) runs
    // on the lanes: its items loop through nh_vec_mpass
    input wire k_att_p2,
    // ATT_P1 on the lanes: its chunk vectors to the reduction unit (s from
    // register 8 as MAX, e from the fnu as SUM)
    input wire k_att_p1,
    // ATT_IMP on the lanes: its partials for the re-entries announced by
    // acc_rd; its results leave at register 8 (pr_*)
    input wire k_att_imp,
    input wire [VEC_LANES*32-1:0] att_acc,
    output wire acc_rd,
    input wire [31:0] k_clip_hi,
    input wire k_clip_inv,
    input wire [31:0] k_clip_lo,
    input wire [`NH_FNU_FN_W-1:0] k_fnc,
    input wire k_gelu,
    input wire k_lnorm,
    input wire k_pass,
    input wire k_silu,
    input wire k_smax,
    input wire k_vf,
    input wire [`NH_FTAB_REGIONS-1:0] ld_regions,
    input wire ld_start,
    input wire [META_W-1:0] meta_vec,
    input wire veng_start,
    input wire [`NH_FTAB_REGIONS-1:0] ws_regions,
    input wire ws_req,
    output wire ft_rd_valid,
    output wire [`NH_FTAB_ADDR_W-1:0] ft_rd_addr,
    output wire ws_ready,
    output wire fn_busy,
    output wire pr_valid,
    // A row-pass result is presented, abort not applied (the data selects)
    output wire pr_sel,
    output wire [VEC_LANES*32-1:0] pr_data,
    output wire [TC_W-1:0] pr_tcnt,
    output wire pr_last,
    output wire pr_max,
    output wire fnu_row_ready,
    output wire fnu_row_out_valid,
    output wire [31:0] fnu_row_out_y,
    // Accumulator drain
    input wire [VEC_LANES*32-1:0] dr_data,
    input wire dr_valid,
    // Tile information and parameter reads (nh_vec_param)
    input wire tile_acc_en,
    input wire [ARRAY_COLS*32-1:0] tile_bias,
    input wire tile_bias_en,
    input wire tile_fp,
    input wire tile_in_fp32,
    input wire tile_int32,
    input wire [ARRAY_COLS*32-1:0] tile_mult,
    input wire [ARRAY_COLS*6-1:0] tile_shift,
    // Pipeline sources, credits and tile walk (nh_vec_issue)
    input wire [VEC_LANES*32-1:0] acc_head,
    input wire atok_inject,
    input wire dr_accept,
    input wire dr_ready,
    input wire [META_W-1:0] meta_tile,
    input wire vinj,
    output wire reent,
    output wire reent_next,
    output wire mp_room,
    // Order hazard (nh_vec_issue): the entering VEC item's order is AM;
    // re-entries due four and five cycles ahead; a direct function result
    // takes register 9 eight cycles ahead (this cycle's entry must leave at
    // register 8) and nine cycles ahead (next cycle's)
    output wire inj_am,
    output wire reent_in4,
    output wire reent_in5,
    output wire dslot,
    output wire dslot_next,
    // A direct function result enters register 9 (a VEC item there)
    output wire dir9,
    // Head sums, corner turn and stores (nh_vec_out)
    output reg [STAGES:1] kvec_reg,
    output reg [STAGES:1] katok_reg,
    output wire [META_W-1:0] m5,
    output wire [1:0] m5_fmt,
    output wire [META_W-1:0] m8,
    output wire [META_W-1:0] m9,
    output wire [VEC_LANES*32-1:0] lane_result,
    output wire [VEC_LANES*32-1:0] lane_fp,
    // Busy and ordering state (nh_vec_core)
    output wire [STAGES:1] stage_valid
);

  generate
    if (WADDR_W != ($clog2(
            SPAD_KB * 128
        )) || COLS_W != ($clog2(
            ARRAY_COLS + 1
        )) || HI_W != ((MAX_HEADS > 1) ? $clog2(
            MAX_HEADS
        ) : 1) || TC_W != ($clog2(
            VEC_LANES + 1
        )) || STAGES != (10)) begin : g_param_check
      $fatal(1, "nh_vec_pipe: derived parameters overridden");
    end
  endgenerate

  localparam integer RPV = VEC_LANES / ARRAY_COLS;
  `include "nh_vec_meta.vh"

  generate
    if (META_W != M_P1 + 1) begin : g_meta_check
      $fatal(1, "nh_vec_pipe: META_W does not match the metadata fields");
    end
  endgenerate
  localparam integer FNU_LAT = `NH_FNU_LAT;
  // The function evaluation unit's lane results
  wire [VEC_LANES*32-1:0] fnu_y;
  wire sel_fn;
  // A direct function result (k_dir) enters register 9
  wire k_dir;
  wire dir_sel;
  // -------------------------------------------------------------------------
  // Metadata pipeline: the configuration and store information of each item,
  // aligned with the lane registers of stages 1 to 5.
  // -------------------------------------------------------------------------
  // A re-entering function result takes its first pass's metadata.
  wire [META_W-1:0] meta_fn;
  wire [META_W-1:0] meta_in = reent ? meta_fn : (vinj ? meta_vec : meta_tile);

  // Item kind per stage register (control, reset): data vector or ARRAY
  // token. VECTOR tokens move in nh_vec_cmd's delay line.
  wire data_inject = dr_accept || vinj || reent;
  // The item in register 8 leaves for the reduction unit (nh_vec_mpass);
  // a data vector of register 8 that goes on to register 9
  wire red8;
  reg [META_W-1:0] meta_reg[1:STAGES];
  wire cont8 = kvec_reg[8] && !meta_reg[8][M_P1] && !red8;
  integer st;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      kvec_reg <= {STAGES{1'b0}};
      katok_reg <= {STAGES{1'b0}};
    end else begin
      // A first pass leaves after register 8 (the fnu takes its argument),
      // as does a row pass's result for the reduction unit.
      // A direct function result takes register 9 in a cycle whose item in
      // register 8, if any, leaves there (nh_vec_issue keeps it so).
      kvec_reg <= {
        kvec_reg[STAGES-1:9],
        cont8 || dir_sel,
        kvec_reg[7:1],
        data_inject
      };
      katok_reg <= {katok_reg[STAGES-1:1], atok_inject};
    end
  end

  assign stage_valid = kvec_reg | katok_reg;
  wire item_inject = data_inject || atok_inject;

  // Metadata of the item entering register 9: a direct function result's
  // is its first pass's, from the loop's delay line
  wire [META_W-1:0] fdl_last;
  wire [META_W-1:0] meta_9in = dir_sel ? fdl_last : meta_reg[8];

  always @(posedge clk) begin
    if (item_inject) begin
      meta_reg[1] <= meta_in;
    end
    for (st = 2; st <= STAGES; st = st + 1) begin
      if (st == 9) begin
        if (stage_valid[8] || dir_sel) begin
          meta_reg[9] <= meta_9in;
        end
      end else if (stage_valid[st-1]) begin
        meta_reg[st] <= meta_reg[st-1];
      end
    end
  end

  // Fields used by the lanes, per register, and of the last register
  wire m1_cvt = meta_reg[1][M_CVT];
  wire m4_int32 = meta_reg[4][M_INT32];
  wire [1:0] m8_fmt = meta_9in[M_FMT+:2];
  wire [1:0] m9_fmt = meta_reg[9][M_FMT+:2];
  wire [1:0] m8_f8 = meta_9in[M_F8+:2];
  wire [1:0] m9_f8 = meta_reg[9][M_F8+:2];
  wire m9_int = !meta_reg[9][M_FP] && !meta_reg[9][M_VF];
  wire m8_clip = meta_9in[M_CLIP];
  assign m5 = meta_reg[STAGES];
  wire [7:0] m5_out_lo = m5[M_OUT_LO+:8];
  wire [7:0] m5_out_hi = m5[M_OUT_HI+:8];
  wire [10:0] m5_thr_lo = m5[M_THR_LO+:11];
  wire [10:0] m5_thr_hi = m5[M_THR_HI+:11];
  wire [7:0] m5_zp = m5[M_ZP+:8];
  assign m5_fmt = m5[M_FMT+:2];
  // The FP8 byte passes as the wider words do
  wire m5_pass = (m5_fmt != `NH_OUT_INT8) || m5[M_F8];

  // Metadata of registers 8 and 9 (head sums, corner turn)
  assign m8 = meta_reg[8];
  assign m9 = meta_reg[9];

  // -------------------------------------------------------------------------
  // Lanes: lane l is row r0 + l / ARRAY_COLS, column l % ARRAY_COLS
  // -------------------------------------------------------------------------
  // VEC floating-point results of register 8 (function arguments)
  wire [VEC_LANES*32-1:0] lane_vf;
  // Floating-point output path's v of register 8 (head sums)
  // Path of the vector entering each lane register: register 1 takes the
  // presented tile's, register k the one held in register k - 1.
  // Order of the floating-point units per register: the drain's vectors are
  // AM, VEC items MA unless entered as AM (vam_reg), re-entries MA; vsq_reg
  // marks the AM items whose multiplier squares the adder's result.
  wire [STAGES-1:0] st_fp;
  wire [8:1] st_vf;
  wire [8:1] st_am;
  wire inj_sq;
  reg [8:1] vam_reg;
  reg [5:1] vsq_reg;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      vam_reg <= 8'd0;
      vsq_reg <= 5'd0;
    end else begin
      vam_reg <= {vam_reg[7:1], vinj && k_vf && inj_am};
      vsq_reg <= {vsq_reg[4:1], vinj && k_vf && inj_sq};
    end
  end

  assign st_fp[0] = tile_fp && !vinj;
  genvar sr;
  generate
    for (sr = 1; sr < STAGES; sr = sr + 1) begin : g_st_fp
      if (sr == 8) begin : g_s8
        // Register 9 takes a direct function result (a VEC item) or the
        // word of register 8
        assign st_fp[sr] = meta_9in[M_FP];
      end else begin : g_sk
        assign st_fp[sr] = meta_reg[sr][M_FP];
      end
    end
    for (sr = 1; sr <= 8; sr = sr + 1) begin : g_st_vf
      if (sr == 8) begin : g_s8
        assign st_vf[sr] = meta_9in[M_VF];
      end else begin : g_sk
        assign st_vf[sr] = meta_reg[sr][M_VF];
      end
      assign st_am[sr] = meta_reg[sr][M_FP] || vam_reg[sr];
    end
  endgenerate
  // Register 1 configuration of a VEC item: REQUANT adds the record's bias
  // as an INT32 sum does; the VEC floating-point path takes x, m and a
  // unchanged (in_fp32 keeps x out of the INT32 bias add); the raw CVT word
  // passes as an INT32 output with the multiplier 1.
  // Data selects of register 1, from flops and dr_valid only (the enables
  // carry the source decision): the drain's vector when it is offered to a
  // ready input, else the re-entering result when one is due, else the VEC
  // item. Whenever a source enters, its select is the one that is high (a
  // VEC item or a re-entry enters only without a drain transfer, and they
  // exclude each other), so the selects stay off the bias adder's path.
  wire sel_drain = dr_valid && dr_ready;
  wire s1_bias_en = sel_drain ? (tile_bias_en || tile_acc_en) : (sel_fn || !k_pass);
  wire s1_int32 = sel_drain ? tile_int32 : (!sel_fn && k_pass);
  wire s1_fp = sel_drain && tile_fp;
  // Adds of register 1: the drain's INT32 sums with BIAS_EN; a VEC item's
  // REQUANT bias (the VEC floating-point path and re-entries pass x)
  wire d_add = tile_acc_en || (tile_bias_en && !tile_in_fp32);
  wire x_add = !sel_fn && !k_pass && !k_vf;
  // Operands of register 1: a function result re-enters as x with m = 1.0
  // and a = -0 (t = y exactly), then the clip and the output stage.
  wire [VEC_LANES*32-1:0] v1_x = sel_fn ? fnu_y : it_x;
  wire [VEC_LANES*32-1:0] re_m;
  wire [VEC_LANES*32-1:0] re_a;
  wire [VEC_LANES*32-1:0] v1_m = sel_fn ? re_m : it_m;
  wire [VEC_LANES*32-1:0] v1_a = sel_fn ? re_a : it_a;
  genvar ln;
  generate
    for (ln = 0; ln < VEC_LANES; ln = ln + 1) begin : g_lane
      localparam integer COL = ln % ARRAY_COLS;
      nh_vec_lane u_lane (
          .clk       (clk),
          .st_en     ({kvec_reg[STAGES-1:9], kvec_reg[8] || dir_sel, kvec_reg[7:1], data_inject}),
          .st_fp     (st_fp),
          .st_vf     (st_vf),
          .st_am     (st_am),
          .s6_sq     (vsq_reg[5]),
          .s9_dir    (dir_sel),
          .dir_y     (fnu_y[ln*32+:32]),
          .s1_sel_d  (sel_drain),
          .d_acc     (dr_data[ln*32+:32]),
          .d_bias    (tile_acc_en ? acc_head[ln*32+:32] : tile_bias[COL*32+:32]),
          .d_add     (d_add),
          .x_acc     (v1_x[ln*32+:32]),
          .x_bias    (v1_a[ln*32+:32]),
          .x_add     (x_add),
          .s1_bias_en(s1_bias_en),
          .s1_mult   (sel_drain ? tile_mult[COL*32+:32] : v1_m[ln*32+:32]),
          .s1_shift  (sel_drain ? tile_shift[COL*6+:6] : it_shift[ln*6+:6]),
          .s1_int32  (s1_int32),
          .s1_fp     (s1_fp),
          .s2_cvt    (m1_cvt),
          .s5_int32  (m4_int32),
          .s9_fmt    (m8_fmt),
          .s9_f8     (m8_f8),
          .s10_fmt   (m9_fmt),
          .s10_f8    (m9_f8),
          .s10_int   (m9_int),
          .s9_clip   (m8_clip),
          .clip_lo   (k_clip_lo),
          .clip_hi   (k_clip_hi),
          .clip_inv  (k_clip_inv),
          .out_pass  (m5_pass),
          .out_zp    (m5_zp),
          .out_thr_hi(m5_thr_hi),
          .out_thr_lo(m5_thr_lo),
          .out_hi    (m5_out_hi),
          .out_lo    (m5_out_lo),
          .vf_result (lane_vf[ln*32+:32]),
          .fp_result (lane_fp[ln*32+:32]),
          .out_result(lane_result[ln*32+:32])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Function evaluation (EXP, RECIP, RSQRT): a function item's first pass
  // forms the argument (EXP: t = fl(x * LOG2E); RECIP, RSQRT: x) in the VEC
  // floating-point path; in register 8 it goes to nh_vec_fnu and leaves the
  // pipeline. FNU_LAT cycles later its result re-enters register 1 with the
  // first pass's metadata (its slots were reserved at the first pass); that
  // cycle is kept free of every other source (dr_ready is low in it).
  // -------------------------------------------------------------------------
  wire fnu_in = kvec_reg[8] && meta_reg[8][M_P1] && !abort_req;
  reg [FNU_LAT:1] fdl_valid_reg;
  // Next pass of the re-entering item, whether it loops again, and the fnu
  // function of the item in register 8 (nh_vec_mpass)
  wire [PS_W-1:0] re_pass;
  wire re_p1;
  wire [`NH_FNU_FN_W-1:0] fn8;
  reg [META_W-1:0] fdl_meta_reg[1:FNU_LAT];
  // First passes in registers 1 to 8, and row pass results bound for the
  // reduction unit from register 8
  reg [8:1] p1_reg;
  reg [8:1] r8_reg;
  wire inj_red8;
  wire re_red8;
  wire redf;
  integer fd;

  // The looping item's result re-enters register 1 (not a direct result and
  // not a SOFTMAX pass 2 sum for the reduction unit)
  reg [FNU_LAT:1] fre_reg;
  wire redf8;

  // The order hazard looks five cycles ahead for re-entries and the direct
  // results nine cycles ahead for register 1's entries.
  generate
    if (FNU_LAT < 10) begin : g_fnu_check
      $fatal(1, "nh_vec_pipe: the function evaluation latency must be at least 10");
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || abort_req) begin
      fdl_valid_reg <= {FNU_LAT{1'b0}};
      fre_reg <= {FNU_LAT{1'b0}};
      p1_reg <= 8'd0;
      r8_reg <= 8'd0;
    end else begin
      fdl_valid_reg <= {fdl_valid_reg[FNU_LAT-1:1], fnu_in};
      fre_reg <= {fre_reg[FNU_LAT-1:1], fnu_in && !redf8 && !k_dir};
      p1_reg <= {p1_reg[7:1], (vinj && it_p1) || (reent && re_p1)};
      r8_reg <= {r8_reg[7:1], (vinj && inj_red8) || (reent && re_red8)};
    end
  end

  always @(posedge clk) begin
    if (fnu_in) begin
      fdl_meta_reg[1] <= meta_reg[8];
    end
    for (fd = 2; fd <= FNU_LAT; fd = fd + 1) begin
      if (fdl_valid_reg[fd-1]) begin
        fdl_meta_reg[fd] <= fdl_meta_reg[fd-1];
      end
    end
  end

  // Metadata of the item at the fnu's output and of the one a cycle before it
  /* verilator lint_off UNUSEDSIGNAL */
  assign fdl_last = fdl_meta_reg[FNU_LAT];
  wire [META_W-1:0] fdl_prev = fdl_meta_reg[FNU_LAT-1];
  /* verilator lint_on UNUSEDSIGNAL */
  // A SOFTMAX pass 2 result goes to the reduction unit and a direct result
  // to register 9; the others re-enter register 1.
  assign sel_fn = fre_reg[FNU_LAT];
  assign reent = sel_fn && !abort_req;
  assign reent_next = fre_reg[FNU_LAT-1];
  assign reent_in4 = fre_reg[FNU_LAT-4];
  assign reent_in5 = fre_reg[FNU_LAT-5];
  // Direct results: every result of a one-loop OP (EXP, RECIP, RSQRT; k_dir
  // holds for the whole command, and the loop holds only its items). An
  // entry eight cycles before reaches register 8 with the result.
  assign dir_sel = fdl_valid_reg[FNU_LAT] && k_dir;
  assign dir9 = dir_sel && !abort_req;
  assign dslot = fdl_valid_reg[FNU_LAT-8] && k_dir;
  assign dslot_next = fdl_valid_reg[FNU_LAT-9] && k_dir;
  assign fn_busy = (|p1_reg) || (|fdl_valid_reg) || (|r8_reg);
  // Row pass results to the reduction unit: from register 8 (SOFTMAX pass
  // 1, LAYERNORM pass 2) or from the fnu (SOFTMAX pass 2); never both in a
  // cycle (a row's passes wait for each other's results). The data selects
  // take the abort-free terms, so abort_req reaches only pr_valid.
  wire pr_r8_sel = kvec_reg[8] && red8;
  wire pr_fo_sel = fdl_valid_reg[FNU_LAT] && redf;
  assign pr_sel = pr_r8_sel || pr_fo_sel;
  assign pr_valid = pr_sel && !abort_req;
  assign pr_data = pr_r8_sel ? lane_vf : fnu_y;
  assign pr_tcnt = pr_r8_sel ? meta_reg[8][M_TCNT+:TC_W] : fdl_last[M_TCNT+:TC_W];
  assign pr_last = pr_r8_sel ? meta_reg[8][M_REND] : fdl_last[M_REND];
  assign pr_max = pr_r8_sel && (k_smax || k_att_p1);
  // The re-entry takes the next pass and loops again unless it is the last.
  assign meta_fn = {re_p1, re_pass, fdl_last[M_PS-1:0]};

  nh_vec_mpass #(
      .LANES(VEC_LANES),
      .DEPTH(16),
      .PS_W (PS_W)
  ) u_mpass (
      .clk       (clk),
      .rst       (rst),
      .abort_req (abort_req),
      .cmd_start (veng_start),
      .k_silu    (k_silu),
      .k_gelu    (k_gelu),
      .k_fnc     (k_fnc),
      .k_smax    (k_smax),
      .k_lnorm   (k_lnorm),
      .k_att_p1  (k_att_p1),
      .k_att_p2  (k_att_p2),
      .k_att_imp (k_att_imp),
      .att_acc   (att_acc),
      .acc_rd    (acc_rd),
      .inj_valid (vinj && it_p1),
      .inj_pass  (it_pass),
      .inj_x     (it_x),
      .inj_s     (it_s),
      .inj_g     (it_g),
      .inj_b     (it_b),
      .inj_room  (mp_room),
      .inj_am    (inj_am),
      .inj_sq    (inj_sq),
      .k_dir     (k_dir),
      .p8_pass   (meta_reg[8][M_PS+:PS_W]),
      .p8_p1     (meta_reg[8][M_P1]),
      .fn8       (fn8),
      .red8      (red8),
      .redf8     (redf8),
      .inj_red8  (inj_red8),
      .re_red8   (re_red8),
      .fo_pass   (fdl_last[M_PS+:PS_W]),
      .redf      (redf),
      .re_y      (fnu_y),
      .rn_valid  (reent_next),
      .rn_pass   (fdl_prev[M_PS+:PS_W]),
      .re_pass_in(fdl_last[M_PS+:PS_W]),
      .re_pass   (re_pass),
      .re_p1     (re_p1),
      .re_m      (re_m),
      .re_a      (re_a)
  );
  // Lane-path results come exactly FNU_LAT cycles after in_valid: the delay
  // line above says when. The row path serves the row scalars.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fnu_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_vec_fnu #(
      .LANES(VEC_LANES)
  ) u_fnu (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .in_valid     (fnu_in),
      .in_fn        (fn8),
      .in_x         (lane_vf),
      .out_valid    (fnu_out_valid),
      .out_y        (fnu_y),
      .row_valid    (fnu_row_valid),
      .row_ready    (fnu_row_ready),
      .row_fn       (fnu_row_fn),
      .row_x        (fnu_row_x),
      .row_out_valid(fnu_row_out_valid),
      .row_out_y    (fnu_row_out_y),
      .ws_regions   (ws_regions),
      .ws_req       (ws_req),
      .ws_ready     (ws_ready),
      .inv_valid    (ld_start),
      .inv_regions  (ld_regions),
      .ft_rd_valid  (ft_rd_valid),
      .ft_rd_ready  (ft_rd_ready),
      .ft_rd_addr   (ft_rd_addr),
      .ft_rd_rvalid (ft_rd_rvalid),
      .ft_rd_data   (ft_rd_data)
  );

endmodule
