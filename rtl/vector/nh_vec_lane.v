// nh_vec_lane: one lane of the vector unit's drain post-processing pipeline.
// Function: the integer path (bias add with INT32 wrap, exact 64-bit product
// INT32 x Q31 multiplier, rounding shift by 31 + shift with ties toward
// +infinity, zero point, saturation to int8 or uint8 and clip, or the biased
// INT32 sum) and the floating-point path (f = fl(acc + bias) for FP32 sums
// or f = fl(wrap32(acc + bias)) for INT32 sums, v = fl(f * scale), then
// FP32, BF16, INT32 or INT8 output). VEC items take the integer path
// (REQUANT, and the raw word of a CVT to FP32) or the VEC floating-point
// path: t = fl(fl(x * m) + a) in a multiplier and an adder of their own,
// the FP32 clip, then the output conversion shared with the drain.
// Latency: ten registers; the output stage is the combinational result
// out_result, which the store captures into its output slots. Integer path:
// registers 1 to 5, then four delay registers and register 10 (the output
// register of nh_vec_fpcvt, which takes the integer word as a bypass).
// Floating-point path: register 1, adder (fl(acc + bias) or fl(v)) 2 to 5,
// multiplier 6 to 8, output conversion 9 and 10. VEC floating-point path:
// register 1, multiplier 2 to 4, adder 5 to 8, clip and conversion 9, 10.
// Handshakes: none. Register k loads when st_en[k-1] is high (the stage
// holds a data vector); there is no stall. Per-vector configuration comes
// from the owner's metadata pipeline, aligned by stage.
`include "nh_defs.vh"

module nh_vec_lane (
    input wire clk,
    // Register enables: register k loads when st_en[k-1] is high; st_fp[k-1]
    // says that the vector entering register k takes the floating-point path
    // (the other path's registers of that stage hold, saving their toggles)
    input wire [9:0] st_en,
    input wire [9:0] st_fp,
    // The vector entering register k takes the VEC floating-point path
    input wire [9:0] st_vf,
    // Register 1 operands. The drain's sum and its addend (the column's bias,
    // or with ACC_C the element's partial plus bias) have an adder of their
    // own, so that the drain select (from dr_valid, late) follows the add:
    // s1_sel_d picks the drain's operands, else those of a VEC item or a
    // function re-entry (x_*). d_add and x_add: add in register 1 (INT32
    // sums; FP32 sums take their bias in the floating-point adder).
    input wire s1_sel_d,
    input wire [31:0] d_acc,
    input wire [31:0] d_bias,
    input wire d_add,
    input wire [31:0] x_acc,
    input wire [31:0] x_bias,
    input wire x_add,
    // Bias enable of the selected source (the floating-point adder's addend)
    input wire s1_bias_en,
    // Q31 multiplier (integer path) or FP32 scale (floating-point path)
    input wire [31:0] s1_mult,
    // Shift byte clamped to 63 (every shift above 33 gives the same result)
    input wire [5:0] s1_shift,
    input wire s1_int32,
    // Floating-point path
    input wire s1_fp,
    // Adder mode of the vector in register 1: convert the INT32 sum
    input wire s2_cvt,
    // Integer path stage 5 configuration (vector held in register 4)
    input wire s5_int32,
    // Output formats (NH_OUT_*) of the vectors in registers 8 and 9, and
    // whether the vector in register 9 took the integer path
    input wire [1:0] s9_fmt,
    input wire [1:0] s10_fmt,
    input wire s10_int,
    // FP32 clip of the VEC item in register 8 (entering register 9) and the
    // command's bounds (held for the whole command)
    input wire s9_clip,
    input wire [31:0] clip_lo,
    input wire [31:0] clip_hi,
    // The command's CLIP_LO lies above CLIP_HI in the FP32 order (neither NaN)
    input wire clip_inv,
    // Output stage configuration (vector held in register 10): pass the word
    // whole (INT32, BF16, FP32), output zero point, the thresholds of u at
    // and above which the result is the upper bound and below which it is
    // the lower bound, and the bounds (saturation range, or the clip bounds
    // when CLIP_EN)
    input wire out_pass,
    input wire [7:0] out_zp,
    input wire [10:0] out_thr_hi,
    input wire [10:0] out_thr_lo,
    input wire [7:0] out_hi,
    input wire [7:0] out_lo,
    // VEC floating-point path result of register 8 (before the clip): the
    // reduced argument of a function item, for the function evaluation unit
    output wire [31:0] vf_result,
    // Floating-point output path's v (register 8, before the conversion)
    output wire [31:0] fp_result,
    // Output stage result: the word (INT32, FP32, BF16 in bits 15:0), or
    // the output byte in bits 7:0 (bits 31:8 are then not used)
    output wire [31:0] out_result
);

  localparam integer HALF_W = 16;
  localparam integer MID_W = 34;
  localparam integer PROD_W = 64;
  // Product bits 63:30 hold floor(p / 2^30); the rounding shift is taken from there.
  localparam integer PRE_LSB = 30;
  localparam integer PRE_W = PROD_W - PRE_LSB;
  // Pre-rounding value clamped to 11 bits: outside [-1024, 1023] the rounded
  // result saturates for every zero point, so the clamp is exact.
  localparam integer CLAMP_W = 11;

  // -------------------------------------------------------------------------
  // Stage 1: bias add, multiplier select
  // -------------------------------------------------------------------------
  reg [31:0] v_reg;
  reg [31:0] v_next;
  reg [31:0] mult_reg;
  reg [31:0] mult_next;
  reg [5:0] shift1_reg;

  reg [31:0] fbias_reg;
  reg [31:0] fbias_next;

  // FP32 sums take the bias in the adder: the sum passes unchanged here.
  // Both sources' adds run in parallel ahead of the select.
  wire [31:0] d_v = d_add ? d_acc + d_bias : d_acc;
  wire [31:0] x_v = x_add ? x_acc + x_bias : x_acc;

  always @* begin
    v_next = s1_sel_d ? d_v : x_v;
  end

  // Without BIAS_EN the adder adds -0, which leaves every FP32 sum unchanged.
  always @* begin
    fbias_next = s1_sel_d ? d_bias : x_bias;
    if (!s1_bias_en) begin
      fbias_next = {1'b1, 31'd0};
    end
  end

  always @* begin
    mult_next = s1_mult;
    if (s1_int32 && !s1_fp) begin
      mult_next = 32'd1;
    end
  end

  always @(posedge clk) begin
    if (st_en[0]) begin
      v_reg <= v_next;
      fbias_reg <= fbias_next;
      mult_reg <= mult_next;
      shift1_reg <= s1_shift;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: four 16 x 16 partial products (low halves unsigned, high signed)
  // -------------------------------------------------------------------------
  reg [31:0] pp_ll_reg;
  reg signed [32:0] pp_lh_reg;
  reg signed [32:0] pp_hl_reg;
  reg signed [31:0] pp_hh_reg;
  reg [5:0] shift2_reg;

  wire [HALF_W-1:0] v_lo = v_reg[HALF_W-1:0];
  wire signed [HALF_W-1:0] v_hi = v_reg[31:HALF_W];
  wire [HALF_W-1:0] m_lo = mult_reg[HALF_W-1:0];
  wire signed [HALF_W-1:0] m_hi = mult_reg[31:HALF_W];
  wire signed [HALF_W:0] v_lo_s = {1'b0, v_lo};
  wire signed [HALF_W:0] m_lo_s = {1'b0, m_lo};

  wire [31:0] pp_ll_next = v_lo * m_lo;
  wire signed [32:0] pp_lh_next = v_lo_s * m_hi;
  wire signed [32:0] pp_hl_next = v_hi * m_lo_s;
  wire signed [31:0] pp_hh_next = v_hi * m_hi;

  always @(posedge clk) begin
    if (st_en[1] && !st_fp[1]) begin
      pp_ll_reg <= pp_ll_next;
      pp_lh_reg <= pp_lh_next;
      pp_hl_reg <= pp_hl_next;
      pp_hh_reg <= pp_hh_next;
      shift2_reg <= shift1_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: middle partial sum; the outer products do not overlap
  // -------------------------------------------------------------------------
  reg signed [MID_W-1:0] mid_reg;
  reg [PROD_W-1:0] hilo_reg;
  reg [5:0] shift3_reg;

  wire signed [MID_W-1:0] mid_next = {pp_lh_reg[32], pp_lh_reg} + {pp_hl_reg[32], pp_hl_reg};
  wire [PROD_W-1:0] hilo_next = {pp_hh_reg, pp_ll_reg};

  always @(posedge clk) begin
    if (st_en[2] && !st_fp[2]) begin
      mid_reg <= mid_next;
      hilo_reg <= hilo_next;
      shift3_reg <= shift2_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4: product = outer products + middle sum << 16 (one 64-bit add)
  // -------------------------------------------------------------------------
  reg [PROD_W-1:0] prod_reg;
  reg [5:0] shift4_reg;

  wire [PROD_W-1:0] mid_ext = {{(PROD_W - MID_W - HALF_W) {mid_reg[MID_W-1]}}, mid_reg, 16'd0};
  wire [PROD_W-1:0] prod_next = hilo_reg + mid_ext;

  always @(posedge clk) begin
    if (st_en[3] && !st_fp[3]) begin
      prod_reg <= prod_next;
      shift4_reg <= shift3_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 5: u = floor(p / 2^(30 + shift)), clamped to 11 bits; or the INT32 sum
  // -------------------------------------------------------------------------
  reg [31:0] pre_reg;
  reg [31:0] pre_next;

  wire signed [PRE_W-1:0] prod_hi = prod_reg[PROD_W-1:PRE_LSB];
  wire signed [PRE_W-1:0] pre_shifted = prod_hi >>> shift4_reg;
  // In range when every bit above the clamp width equals the sign bit.
  wire pre_all_zero = ~|pre_shifted[PRE_W-1:CLAMP_W-1];
  wire pre_all_one = &pre_shifted[PRE_W-1:CLAMP_W-1];
  reg [CLAMP_W-1:0] pre_clamped;

  always @* begin
    pre_clamped = pre_shifted[CLAMP_W-1:0];
    if (!pre_all_zero && !pre_all_one) begin
      pre_clamped = pre_shifted[PRE_W-1] ? {1'b1, {(CLAMP_W - 1) {1'b0}}} :
          {1'b0, {(CLAMP_W - 1) {1'b1}}};
    end
  end

  always @* begin
    pre_next = {{(32 - CLAMP_W) {pre_clamped[CLAMP_W-1]}}, pre_clamped};
    if (s5_int32) begin
      pre_next = prod_reg[31:0];
    end
  end

  always @(posedge clk) begin
    if (st_en[4] && !st_fp[4]) begin
      pre_reg <= pre_next;
    end
  end

  // -------------------------------------------------------------------------
  // Integer path: registers 6 to 9 delay the stage 5 word to register 10
  // -------------------------------------------------------------------------
  localparam integer DLY = 4;
  reg [31:0] dly_reg[0:DLY-1];
  integer d;

  always @(posedge clk) begin
    if (st_en[5] && !st_fp[5]) begin
      dly_reg[0] <= pre_reg;
    end
    for (d = 1; d < DLY; d = d + 1) begin
      if (st_en[5+d] && !st_fp[5+d]) begin
        dly_reg[d] <= dly_reg[d-1];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Floating-point path: f (registers 2 to 5), v (6 to 8), output word (9,
  // 10; register 10 also takes the integer path's word)
  // -------------------------------------------------------------------------
  wire [31:0] fp_f;
  wire [31:0] fp_v;
  wire [31:0] word10;

  nh_vec_fpadd u_fpadd (
      .clk(clk),
      .en (st_en[4:1] & st_fp[4:1]),
      .a  (v_reg),
      .b  (fbias_reg),
      .cvt(s2_cvt),
      .s  (fp_f)
  );

  // The scale travels beside the adder from register 1 to the multiplier.
  reg [31:0] scale_reg[0:3];
  integer k;

  always @(posedge clk) begin
    if (st_en[1] && st_fp[1]) begin
      scale_reg[0] <= mult_reg;
    end
    for (k = 1; k < 4; k = k + 1) begin
      if (st_en[1+k] && st_fp[1+k]) begin
        scale_reg[k] <= scale_reg[k-1];
      end
    end
  end

  nh_vec_fpmul u_fpmul (
      .clk(clk),
      .en (st_en[7:5] & st_fp[7:5]),
      .a  (fp_f),
      .b  (scale_reg[3]),
      .p  (fp_v)
  );

  // -------------------------------------------------------------------------
  // VEC floating-point path: t = fl(fl(x * m) + a); x in v_reg, m in
  // mult_reg, a in fbias_reg (register 1). The addend travels beside the
  // multiplier (registers 2 to 4) to meet the product at the adder.
  // -------------------------------------------------------------------------
  wire [31:0] vf_p;
  wire [31:0] vf_t;
  reg [31:0] vadd_reg[0:2];
  integer q;

  nh_vec_fpmul u_vf_mul (
      .clk(clk),
      .en (st_en[3:1] & st_vf[3:1]),
      .a  (v_reg),
      .b  (mult_reg),
      .p  (vf_p)
  );

  always @(posedge clk) begin
    if (st_en[1] && st_vf[1]) begin
      vadd_reg[0] <= fbias_reg;
    end
    for (q = 1; q < 3; q = q + 1) begin
      if (st_en[1+q] && st_vf[1+q]) begin
        vadd_reg[q] <= vadd_reg[q-1];
      end
    end
  end

  nh_vec_fpadd u_vf_add (
      .clk(clk),
      .en (st_en[7:4] & st_vf[7:4]),
      .a  (vf_p),
      .b  (vadd_reg[2]),
      .cvt(1'b0),
      .s  (vf_t)
  );

  assign vf_result = vf_t;
  assign fp_result = fp_v;

  // FP32 clip: t1 = lo if t < lo else t; then hi if t1 > hi else t1, under
  // the order with -0 < +0, a comparison with NaN false. t is a lane result
  // (no subnormal; NaN canonical); bounds with a zero exponent field are
  // zero of their sign. The second compare is taken on t or, when t is
  // replaced, on lo (precomputed as clip_inv), so both compares run in
  // parallel ahead of the conversion's shifter.
  wire [31:0] lo_z = (clip_lo[30:23] == 8'd0) ? {clip_lo[31], 31'd0} : clip_lo;
  wire [31:0] hi_z = (clip_hi[30:23] == 8'd0) ? {clip_hi[31], 31'd0} : clip_hi;
  wire t_nan = (vf_t[30:23] == 8'hFF) && (vf_t[22:0] != 23'd0);
  wire lo_nan = (lo_z[30:23] == 8'hFF) && (lo_z[22:0] != 23'd0);
  wire hi_nan = (hi_z[30:23] == 8'hFF) && (hi_z[22:0] != 23'd0);
  // Order keys: unsigned compare of the keys is the FP32 order
  wire [31:0] key_t = vf_t[31] ? ~vf_t : {1'b1, vf_t[30:0]};
  wire [31:0] key_lo = lo_z[31] ? ~lo_z : {1'b1, lo_z[30:0]};
  wire [31:0] key_hi = hi_z[31] ? ~hi_z : {1'b1, hi_z[30:0]};
  wire t_below = !t_nan && !lo_nan && (key_t < key_lo);
  wire t_above = !t_nan && !hi_nan && (key_t > key_hi);
  reg [31:0] vf_clip;

  always @* begin
    vf_clip = vf_t;
    if (s9_clip) begin
      if (t_below ? clip_inv : t_above) begin
        vf_clip = hi_z;
      end else if (t_below) begin
        vf_clip = lo_z;
      end
    end
  end

  nh_vec_fpcvt u_fpcvt (
      .clk     (clk),
      .en      ({st_en[9], st_en[8] && (st_fp[8] || st_vf[8])}),
      .v       (st_vf[8] ? vf_clip : fp_v),
      .s1_fmt  (s9_fmt),
      .s2_fmt  (s10_fmt),
      .s2_byp  (s10_int),
      .byp_word(dly_reg[DLY-1]),
      .res     (word10)
  );

  // -------------------------------------------------------------------------
  // Output stage (combinational): q = (u + 1) >> 1 = (u >> 1) + u[0], so the
  // byte of r = q + OUT_ZP is one 8-bit add with carry in u[0]. The bound
  // checks compare u itself with per-tile thresholds, in parallel with that
  // add: r > HI when u >= 2 * (HI - OUT_ZP) + 1 and r < LO when
  // u < 2 * (LO - OUT_ZP) - 1. Saturation followed by the clip of the
  // specification (max with CLIP_LO, then min with CLIP_HI) equals one
  // min(max(r, LO), HI) with LO and HI the effective bounds; LO above HI
  // yields HI, which the threshold of HI encodes as -1024. The
  // floating-point path's INT8 word is u = 2 * int32(v), clamped, so the
  // same logic forms int32(v) + OUT_ZP with its saturation and clip.
  // -------------------------------------------------------------------------
  wire signed [CLAMP_W-1:0] u = word10[CLAMP_W-1:0];
  wire [7:0] r_byte = word10[8:1] + out_zp + {7'd0, word10[0]};
  wire at_hi = u >= $signed(out_thr_hi);
  wire below_lo = u < $signed(out_thr_lo);
  reg [7:0] out_byte;

  always @* begin
    out_byte = r_byte;
    if (at_hi) begin
      out_byte = out_hi;
    end else if (below_lo) begin
      out_byte = out_lo;
    end
  end

  // Only bits 7:0 differ between the formats: bits 31:8 pass in all.
  assign out_result = {word10[31:8], out_pass ? word10[7:0] : out_byte};

endmodule
