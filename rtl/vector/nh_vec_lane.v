// nh_vec_lane: one lane of the vector unit's pipeline.
// Function: the integer path (bias add with INT32 wrap, exact 64-bit product
// INT32 x Q31 multiplier, rounding shift by 31 + shift with ties toward
// +infinity, zero point, saturation to int8 or uint8 and clip, or the biased
// INT32 sum) and one FP32 multiplier and one FP32 adder shared by every
// floating-point item in one of two orders: AM, t = fl(fl(x + a) * m) (the
// drain's f = fl(acc + bias) or fl(v), then fl(f * scale); a VEC item's
// fl(fl(x + a) * m), m optionally the adder's result itself), or MA,
// t = fl(fl(x * m) + a) (VEC items and function re-entries); then the FP32
// clip of VEC items and the output conversion. A function result may enter
// at the clip (register 9) directly.
// Latency: ten registers; the output stage is the combinational out_result.
// Integer path: registers 1 to 5, four delay registers, register 10 (the
// conversion's output register, bypass). AM: adder in 2 to 5, multiplier in
// 6 to 8; MA: multiplier in 2 to 4, adder in 5 to 8; conversion 9 and 10.
// Handshakes: none. Register k loads when st_en[k-1] is high; there is no
// stall. The owner never lets two items take a unit's first register in one
// cycle (the order hazard of AM after MA and MA after AM).
`include "nh_defs.vh"

module nh_vec_lane (
    input wire clk,
    // Register enables: register k loads when st_en[k-1] is high; st_fp[k-1]
    // says that the vector entering register k takes the floating-point path
    // (the other path's registers of that stage hold, saving their toggles)
    input wire [9:0] st_en,
    input wire [9:0] st_fp,
    // The vector entering register k is a VEC item or re-entry of the
    // floating-point units (its clip and output conversion follow), and
    // whether a floating-point vector entering register k is in AM order
    // (adder first: every floating-point drain vector and the VEC items so
    // marked); the other floating-point vectors are in MA order
    input wire [8:1] st_vf,
    input wire [8:1] st_am,
    // The AM vector entering register 6 multiplies the adder's result by
    // itself (m = fl(x + a))
    input wire s6_sq,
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
    // Output formats (NH_OUT_*) and FP8 outputs ({E5M2, FP8}) of the vectors
    // in registers 8 and 9, and whether the vector in register 9 took the
    // integer path
    input wire [1:0] s9_fmt,
    input wire [1:0] s9_f8,
    input wire [1:0] s10_fmt,
    input wire [1:0] s10_f8,
    input wire s10_int,
    // A function result enters register 9 (through the clip) in place of
    // register 8's word, and that result
    input wire s9_dir,
    input wire [31:0] dir_y,
    // FP32 clip of the VEC item in register 8 (entering register 9) and the
    // command's bounds (held for the whole command)
    input wire s9_clip,
    input wire [31:0] clip_lo,
    input wire [31:0] clip_hi,
    // The command's CLIP_LO lies above CLIP_HI in the FP32 order (neither NaN)
    input wire clip_inv,
    // Output stage configuration (vector held in register 10): pass the word
    // whole (INT32, BF16, FP32, the FP8 byte), output zero point, the thresholds of u at
    // and above which the result is the upper bound and below which it is
    // the lower bound, and the bounds (saturation range, or the clip bounds
    // when CLIP_EN)
    input wire out_pass,
    input wire [7:0] out_zp,
    input wire [10:0] out_thr_hi,
    input wire [10:0] out_thr_lo,
    input wire [7:0] out_hi,
    input wire [7:0] out_lo,
    // Result of register 8 (before the clip): the multiplier's for an AM
    // vector, else the adder's (a function argument, a row-pass result)
    output wire [31:0] vf_result,
    // The multiplier's result (register 8 for an AM vector: the drain's v)
    output wire [31:0] fp_result,
    // Output stage result: the word (INT32, FP32, BF16 in bits 15:0, FP8 in
    // bits 7:0), or the output byte in bits 7:0 (bits 31:8 are then not used)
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
  // Floating-point units. One adder and one multiplier serve both orders:
  // AM takes the adder's first register one cycle after register 1 and the
  // multiplier's five cycles after it, MA the multiplier's one cycle after
  // and the adder's four cycles after. The source select keeps an AM vector
  // from entering three cycles after an MA vector and an MA vector four
  // cycles after an AM vector, so each unit's first register takes one
  // vector per cycle and the later registers follow it. The second operand
  // (AM: m, MA: a) travels in four registers beside the first unit.
  // -------------------------------------------------------------------------
  // Floating-point vector entering register k, in AM or in MA order
  wire [8:1] st_fpu = st_fp[8:1] | st_vf[8:1];
  wire [7:1] use_am = st_en[7:1] & st_fpu[7:1] & st_am[7:1];
  wire [7:1] use_ma = st_en[7:1] & st_fpu[7:1] & ~st_am[7:1];
  wire [31:0] add_s;
  wire [31:0] mul_p;
  reg [31:0] opb_reg[0:3];
  integer k;

  always @(posedge clk) begin
    if (st_en[1] && st_fpu[1]) begin
      opb_reg[0] <= st_am[1] ? mult_reg : fbias_reg;
    end
    for (k = 1; k < 4; k = k + 1) begin
      if (st_en[1+k] && st_fpu[1+k]) begin
        opb_reg[k] <= opb_reg[k-1];
      end
    end
  end

  // Adder: register 1's x and a (AM; the INT32 sum converted), or the
  // product of register 4 and its addend (MA)
  wire add_from_mul = use_ma[4];

  nh_vec_fpadd u_fpadd (
      .clk(clk),
      .en (use_am[4:1] | use_ma[7:4]),
      .a  (add_from_mul ? mul_p : v_reg),
      .b  (add_from_mul ? opb_reg[2] : fbias_reg),
      .cvt(s2_cvt && !add_from_mul),
      .s  (add_s)
  );

  // Multiplier: register 1's x and m (MA), or the sum of register 5 and its
  // scale, or the sum itself (AM)
  wire mul_from_add = use_am[5];

  nh_vec_fpmul u_fpmul (
      .clk(clk),
      .en (use_ma[3:1] | use_am[7:5]),
      .a  (mul_from_add ? add_s : v_reg),
      .b  (mul_from_add ? (s6_sq ? add_s : opb_reg[3]) : mult_reg),
      .p  (mul_p)
  );

  // Word of register 8: the multiplier's for an AM vector, else the adder's
  wire [31:0] vf_t = st_am[8] ? mul_p : add_s;

  assign vf_result = vf_t;
  assign fp_result = mul_p;

  // FP32 clip: t1 = lo if t < lo else t; then hi if t1 > hi else t1, under
  // the order with -0 < +0, a comparison with NaN false. t is a lane result
  // (no subnormal; NaN canonical); bounds with a zero exponent field are
  // zero of their sign. The second compare is taken on t or, when t is
  // replaced, on lo (precomputed as clip_inv), so both compares run in
  // parallel ahead of the conversion's shifter.
  wire [31:0] lo_z = (clip_lo[30:23] == 8'd0) ? {clip_lo[31], 31'd0} : clip_lo;
  wire [31:0] hi_z = (clip_hi[30:23] == 8'd0) ? {clip_hi[31], 31'd0} : clip_hi;
  // A direct function result takes register 8's place at the clip.
  wire [31:0] c_t = s9_dir ? dir_y : vf_t;
  wire t_nan = (c_t[30:23] == 8'hFF) && (c_t[22:0] != 23'd0);
  wire lo_nan = (lo_z[30:23] == 8'hFF) && (lo_z[22:0] != 23'd0);
  wire hi_nan = (hi_z[30:23] == 8'hFF) && (hi_z[22:0] != 23'd0);
  // Order keys: unsigned compare of the keys is the FP32 order
  wire [31:0] key_t = c_t[31] ? ~c_t : {1'b1, c_t[30:0]};
  wire [31:0] key_lo = lo_z[31] ? ~lo_z : {1'b1, lo_z[30:0]};
  wire [31:0] key_hi = hi_z[31] ? ~hi_z : {1'b1, hi_z[30:0]};
  wire t_below = !t_nan && !lo_nan && (key_t < key_lo);
  wire t_above = !t_nan && !hi_nan && (key_t > key_hi);
  reg [31:0] vf_clip;
  wire [31:0] word10;

  always @* begin
    vf_clip = c_t;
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
      .en      ({st_en[9], st_en[8] && st_fpu[8]}),
      .v       (vf_clip),
      .s1_fmt  (s9_fmt),
      .s1_f8   (s9_f8),
      .s2_fmt  (s10_fmt),
      .s2_f8   (s10_f8),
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
