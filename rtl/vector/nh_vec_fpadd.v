// nh_vec_fpadd: FP32 adder of the vector lane, also INT32 to FP32 conversion.
// Function: s = fl(a + b) under the block's floating-point conventions
// (subnormal inputs are zero, results below 2^-126 flush to zero, NaN
// results are 0x7FC00000, x + (-x) = +0, (-0) + (-0) = -0); with cvt high,
// s = fl(a) for a two's-complement INT32 a (b is not used).
// Latency: four registers. Stage 1 aligns (magnitude compare, swap, right
// shift with sticky), stage 2 adds the 27-bit significands (or takes |a|),
// stage 3 normalizes (leading-zero count, left shift), stage 4 rounds to
// nearest even and applies overflow, flush and the special cases.
// Handshakes: none. Register k loads when en[k-1] is high; nothing stalls.
// Rounding is to 24 significant bits with an unbounded exponent; a result
// whose rounded magnitude is below 2^-126 is then replaced by zero.
`include "nh_defs.vh"

module nh_vec_fpadd (
    input wire clk,
    // Stage register enables (bit k-1 loads register k)
    input wire [3:0] en,
    // Operands and mode, sampled by register 1
    input wire [31:0] a,
    input wire [31:0] b,
    input wire cvt,
    // Result, held in register 4
    output wire [31:0] s
);

  localparam integer MANT_W = 24;
  // Significand with guard, round and sticky bits
  localparam integer EXT_W = MANT_W + 3;
  localparam integer SUM_W = 32;
  localparam integer LZC_W = 6;
  localparam [7:0] EXP_MAX = 8'hFF;
  // Biased exponent of bit 31 of an INT32 magnitude (2^31)
  localparam [9:0] CVT_EXP = 10'd158;

  // -------------------------------------------------------------------------
  // Stage 1: unpack, flush subnormals, order by magnitude, align
  // -------------------------------------------------------------------------
  wire a_zero = a[30:23] == 8'd0;
  wire b_zero = b[30:23] == 8'd0;
  wire a_inf = (a[30:23] == EXP_MAX) && (a[22:0] == 23'd0);
  wire b_inf = (b[30:23] == EXP_MAX) && (b[22:0] == 23'd0);
  wire a_nan = (a[30:23] == EXP_MAX) && (a[22:0] != 23'd0);
  wire b_nan = (b[30:23] == EXP_MAX) && (b[22:0] != 23'd0);
  // Magnitudes compare as integers of bits 30:0; flushed inputs are zero.
  wire [30:0] a_mag = a_zero ? 31'd0 : a[30:0];
  wire [30:0] b_mag = b_zero ? 31'd0 : b[30:0];
  wire swap = b_mag > a_mag;
  wire [30:0] big_mag = swap ? b_mag : a_mag;
  wire [30:0] small_mag = swap ? a_mag : b_mag;
  wire big_sign = swap ? b[31] : a[31];
  wire eff_sub = a[31] ^ b[31];
  wire [7:0] big_exp = big_mag[30:23];
  wire [7:0] small_exp = small_mag[30:23];
  wire [MANT_W-1:0] big_m = (big_exp == 8'd0) ? {MANT_W{1'b0}} : {1'b1, big_mag[22:0]};
  wire [MANT_W-1:0] small_m = (small_exp == 8'd0) ? {MANT_W{1'b0}} : {1'b1, small_mag[22:0]};
  wire [7:0] exp_diff = big_exp - small_exp;
  // Right shift of the smaller significand with two extra bits, every bit
  // shifted out ORed into the sticky bit.
  wire [MANT_W+1:0] small_wide = {small_m, 2'b00};
  wire [2*(MANT_W+2)-1:0] small_shift = {small_wide, {(MANT_W + 2) {1'b0}}} >>
      ((exp_diff > 8'd26) ? 8'd26 : exp_diff);
  wire small_sticky = |small_shift[MANT_W+1:0];
  wire [EXT_W-1:0] small_al = {small_shift[2*(MANT_W+2)-1:MANT_W+2], small_sticky};

  reg [MANT_W-1:0] s1_big_m;
  reg [EXT_W-1:0] s1_small_al;
  reg [7:0] s1_exp;
  reg s1_sign;
  reg s1_sub;
  reg s1_nan;
  reg s1_inf;
  reg s1_inf_sign;
  reg s1_zero_sign;
  reg s1_cvt;
  reg [31:0] s1_int;

  always @(posedge clk) begin
    if (en[0]) begin
      s1_big_m <= big_m;
      s1_small_al <= small_al;
      s1_exp <= big_exp;
      s1_sign <= big_sign;
      s1_sub <= eff_sub;
      s1_nan <= a_nan || b_nan || (a_inf && b_inf && eff_sub);
      s1_inf <= a_inf || b_inf;
      s1_inf_sign <= a_inf ? a[31] : b[31];
      // Sign of an exact zero sum of two zeros: -0 only for (-0) + (-0)
      s1_zero_sign <= a[31] && b[31];
      s1_cvt <= cvt;
      s1_int <= a;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: significand add or subtract (|big| >= |small|, so no sign
  // change), or the magnitude of the INT32 operand
  // -------------------------------------------------------------------------
  wire [EXT_W-1:0] big_al = {s1_big_m, 3'b000};
  wire [EXT_W:0] sum_ext = s1_sub ? ({1'b0, big_al} - {1'b0, s1_small_al}) :
      ({1'b0, big_al} + {1'b0, s1_small_al});
  wire [31:0] int_mag = s1_int[31] ? (~s1_int + 32'd1) : s1_int;

  reg [SUM_W-1:0] s2_m;
  reg [9:0] s2_exp;
  reg s2_sign;
  reg s2_nan;
  reg s2_inf;
  reg s2_inf_sign;
  reg s2_zero_sign;

  always @(posedge clk) begin
    if (en[1]) begin
      // Bit 31 of the sum word carries exponent s1_exp + 1 (the carry bit).
      s2_m <= s1_cvt ? int_mag : {sum_ext, {(SUM_W - EXT_W - 1) {1'b0}}};
      s2_exp <= s1_cvt ? CVT_EXP : {2'b00, s1_exp} + 10'd1;
      s2_sign <= s1_cvt ? s1_int[31] : s1_sign;
      s2_nan <= !s1_cvt && s1_nan;
      s2_inf <= !s1_cvt && s1_inf;
      s2_inf_sign <= s1_inf_sign;
      s2_zero_sign <= !s1_cvt && s1_zero_sign && !s1_sub;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: normalize (leading one to bit 31)
  // -------------------------------------------------------------------------
  wire [LZC_W-1:0] lz;
  wire m_zero;

  nh_lzc #(
      .W(SUM_W)
  ) u_lzc (
      .in      (s2_m),
      .count   (lz),
      .all_zero(m_zero)
  );

  reg [SUM_W-1:0] s3_m;
  reg [9:0] s3_exp;
  reg s3_sign;
  reg s3_zero;
  reg s3_nan;
  reg s3_inf;
  reg s3_inf_sign;

  always @(posedge clk) begin
    if (en[2]) begin
      s3_m <= s2_m << lz[4:0];
      s3_exp <= s2_exp - {4'd0, lz};
      // An exact zero: +0, except (-0) + (-0)
      s3_sign <= m_zero ? s2_zero_sign : s2_sign;
      s3_zero <= m_zero;
      s3_nan <= s2_nan;
      s3_inf <= s2_inf;
      s3_inf_sign <= s2_inf_sign;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4: round to nearest even, overflow, flush to zero, special cases
  // -------------------------------------------------------------------------
  wire rnd_lsb = s3_m[8];
  wire rnd_guard = s3_m[7];
  wire rnd_sticky = |s3_m[6:0];
  wire rnd_inc = rnd_guard && (rnd_sticky || rnd_lsb);
  wire [MANT_W:0] mant_rnd = {1'b0, s3_m[31:8]} + {{MANT_W{1'b0}}, rnd_inc};
  // A carry out of the rounding makes the significand 1.0 one binade up.
  wire [9:0] exp_rnd = s3_exp + {9'd0, mant_rnd[MANT_W]};
  wire exp_over = !exp_rnd[9] && (exp_rnd[8:0] >= 9'd255);
  wire exp_under = exp_rnd[9] || (exp_rnd == 10'd0);
  reg [31:0] res_next;
  reg [31:0] res_reg;

  always @* begin
    res_next = {s3_sign, exp_rnd[7:0], mant_rnd[MANT_W-2:0]};
    if (s3_nan) begin
      res_next = `NH_FP32_QNAN;
    end else if (s3_inf) begin
      res_next = {s3_inf_sign, 8'hFF, 23'd0};
    end else if (s3_zero || exp_under) begin
      res_next = {s3_sign, 31'd0};
    end else if (exp_over) begin
      res_next = {s3_sign, 8'hFF, 23'd0};
    end
  end

  always @(posedge clk) begin
    if (en[3]) begin
      res_reg <= res_next;
    end
  end

  assign s = res_reg;

endmodule
