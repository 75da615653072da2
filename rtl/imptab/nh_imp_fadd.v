// nh_imp_fadd: FP32 adder of the importance-table update pipeline.
// sum = fl(a + b), round to nearest even, with the block's floating-point
// conventions: an input with a zero exponent field is a zero of its sign,
// a result below 2^-126 is a zero of the result's sign, overflow gives an
// infinity, inf - inf and any NaN input give the canonical NaN 0x7FC00000,
// x + (-x) is +0 and (-0) + (-0) is -0.
// Stage 1: special cases, magnitude swap, alignment shift with guard,
// round and sticky bits. Stage 2: 28-bit add or subtract, leading-zero
// count. Stage 3: normalization, rounding, flush to zero, overflow.
// Latency: in_valid with a and b in cycle t gives out_valid and sum in
// cycle t + 3 (three pipeline registers). One addition per cycle.
// Handshakes: none; the pipeline never stalls.
`include "nh_defs.vh"

module nh_imp_fadd (
    // Clock and reset
    input  wire        clk,
    input  wire        rst,
    // Operands
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    // Result
    output wire        out_valid,
    output wire [31:0] sum
);

  localparam [7:0] EXP_MAX = 8'hFF;
  localparam integer SIG_W = 24;  // significand with the hidden bit
  localparam integer ALN_W = 27;  // significand, guard, round, sticky
  localparam integer SUM_W = 28;  // aligned sum with its carry
  localparam [31:0] QNAN = `NH_FP32_QNAN;
  localparam [7:0] ALN_SHIFT_MAX = 8'd27;  // ALN_W: every bit shifted out

  // -------------------------------------------------------------------------
  // Stage 1 (combinational from the operands)
  // -------------------------------------------------------------------------
  wire [7:0] ea = a[30:23];
  wire [7:0] eb = b[30:23];
  wire a_zero = (ea == 8'd0);
  wire b_zero = (eb == 8'd0);
  wire a_nan = (ea == EXP_MAX) && (a[22:0] != 23'd0);
  wire b_nan = (eb == EXP_MAX) && (b[22:0] != 23'd0);
  wire a_inf = (ea == EXP_MAX) && (a[22:0] == 23'd0);
  wire b_inf = (eb == EXP_MAX) && (b[22:0] == 23'd0);
  // Magnitudes with subnormal inputs taken as zero
  wire [30:0] mag_a = a_zero ? 31'd0 : a[30:0];
  wire [30:0] mag_b = b_zero ? 31'd0 : b[30:0];
  wire swap = (mag_b > mag_a);
  wire [30:0] mag_big = swap ? mag_b : mag_a;
  wire [30:0] mag_small = swap ? mag_a : mag_b;
  wire sign_big = swap ? b[31] : a[31];
  wire s1_sub = a[31] ^ b[31];
  wire [7:0] e_big = mag_big[30:23];
  wire [7:0] e_small = mag_small[30:23];
  wire [SIG_W-1:0] sig_big = (e_big == 8'd0) ? {SIG_W{1'b0}} : {1'b1, mag_big[22:0]};
  wire [SIG_W-1:0] sig_small = (e_small == 8'd0) ? {SIG_W{1'b0}} : {1'b1, mag_small[22:0]};
  wire [7:0] e_diff = e_big - e_small;
  // Alignment: the small significand with three low bits, shifted right
  // by e_diff; the bits shifted out are ORed into the sticky bit.
  wire [2*ALN_W-1:0] aln_wide = {sig_small, 3'b000, {ALN_W{1'b0}}} >> e_diff;
  wire far = (e_diff >= ALN_SHIFT_MAX);
  wire [ALN_W-1:0] aln_small = far ? {{ALN_W - 1{1'b0}}, |sig_small} :
      {aln_wide[2*ALN_W-1:ALN_W+1], aln_wide[ALN_W] | (|aln_wide[ALN_W-1:0])};
  // Special results: NaN, infinities
  wire s1_nan = a_nan | b_nan | (a_inf & b_inf & s1_sub);
  wire s1_inf = ~s1_nan & (a_inf | b_inf);
  wire s1_inf_sign = a_inf ? a[31] : b[31];
  // Sign of an exact zero sum: negative only for (-0) + (-0)
  wire s1_zero_sign = a[31] & b[31];

  reg s1_valid_reg;
  reg s1_sub_reg;
  reg s1_sign_reg;
  reg [7:0] s1_exp_reg;
  reg [SIG_W-1:0] s1_big_reg;
  reg [ALN_W-1:0] s1_small_reg;
  reg s1_nan_reg;
  reg s1_inf_reg;
  reg s1_inf_sign_reg;
  reg s1_zero_sign_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_sub_reg <= s1_sub;
      s1_sign_reg <= sign_big;
      s1_exp_reg <= e_big;
      s1_big_reg <= sig_big;
      s1_small_reg <= aln_small;
      s1_nan_reg <= s1_nan;
      s1_inf_reg <= s1_inf;
      s1_inf_sign_reg <= s1_inf_sign;
      s1_zero_sign_reg <= s1_zero_sign;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: add or subtract, leading zeros
  // -------------------------------------------------------------------------
  wire [SUM_W-1:0] op_big = {1'b0, s1_big_reg, 3'b000};
  wire [SUM_W-1:0] op_small = {1'b0, s1_small_reg};
  // The big magnitude is at least the small one, so the difference is
  // never negative.
  wire [SUM_W-1:0] s2_sum = s1_sub_reg ? (op_big - op_small) : (op_big + op_small);
  wire [4:0] s2_lzc;
  wire s2_all_zero;

  nh_lzc #(
      .W(SUM_W)
  ) u_lzc (
      .in      (s2_sum),
      .count   (s2_lzc),
      .all_zero(s2_all_zero)
  );

  reg s2_valid_reg;
  reg [SUM_W-1:0] s2_sum_reg;
  reg [4:0] s2_lzc_reg;
  reg s2_zero_reg;
  reg s2_sign_reg;
  reg [7:0] s2_exp_reg;
  reg s2_nan_reg;
  reg s2_inf_reg;
  reg s2_inf_sign_reg;
  reg s2_zero_sign_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_sum_reg <= s2_sum;
      s2_lzc_reg <= s2_lzc;
      s2_zero_reg <= s2_all_zero;
      s2_sign_reg <= s1_sign_reg;
      s2_exp_reg <= s1_exp_reg;
      s2_nan_reg <= s1_nan_reg;
      s2_inf_reg <= s1_inf_reg;
      s2_inf_sign_reg <= s1_inf_sign_reg;
      s2_zero_sign_reg <= s1_zero_sign_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: normalize, round, exceptions
  // -------------------------------------------------------------------------
  // A carry (bit 27) shifts right by one; otherwise the leading one moves to
  // bit 26 by a left shift of lzc - 1. The exponent is computed in 10 bits
  // signed so that underflow (at or below 0) and overflow are visible.
  wire carry = s2_sum_reg[SUM_W-1];
  wire [4:0] lshift = s2_lzc_reg - 5'd1;
  wire [SUM_W-1:0] shl = s2_sum_reg << lshift;
  wire unused_shl = shl[SUM_W-1];
  wire [ALN_W-1:0] norm = carry ? {s2_sum_reg[SUM_W-1:2], s2_sum_reg[1] | s2_sum_reg[0]} :
      shl[ALN_W-1:0];
  wire signed [9:0] exp_norm = carry ? ($signed({2'b00, s2_exp_reg}) + 10'sd1) :
      ($signed({2'b00, s2_exp_reg}) - $signed({5'd0, lshift}));
  wire lsb = norm[3];
  wire guard = norm[2];
  wire rest = norm[1] | norm[0];
  wire round_up = guard & (rest | lsb);
  wire [SIG_W:0] sig_rnd = {1'b0, norm[ALN_W-1:3]} + {{SIG_W{1'b0}}, round_up};
  wire rnd_carry = sig_rnd[SIG_W];
  wire signed [9:0] exp_rnd = exp_norm + (rnd_carry ? 10'sd1 : 10'sd0);
  wire [22:0] frac_rnd = rnd_carry ? 23'd0 : sig_rnd[22:0];
  // Both inputs are normal or zero, so an exact result below 2^-126 is a
  // multiple of 2^-149 and stays below 2^-126 after rounding: flushed.
  wire underflow = (exp_norm <= 10'sd0);
  wire overflow = (exp_rnd >= 10'sd255);

  reg [31:0] s3_result;
  always @* begin
    s3_result = {s2_sign_reg, exp_rnd[7:0], frac_rnd};
    if (s2_nan_reg) begin
      s3_result = QNAN;
    end else if (s2_inf_reg) begin
      s3_result = {s2_inf_sign_reg, EXP_MAX, 23'd0};
    end else if (s2_zero_reg) begin
      s3_result = {s2_zero_sign_reg, 31'd0};
    end else if (underflow) begin
      s3_result = {s2_sign_reg, 31'd0};
    end else if (overflow) begin
      s3_result = {s2_sign_reg, EXP_MAX, 23'd0};
    end
  end

  reg s3_valid_reg;
  reg [31:0] s3_sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_sum_reg <= s3_result;
    end
  end

  assign out_valid = s3_valid_reg;
  assign sum = s3_sum_reg;

endmodule
