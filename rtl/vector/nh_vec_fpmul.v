// nh_vec_fpmul: FP32 multiplier of the vector lane.
// Function: p = fl(a * b) under the block's floating-point conventions
// (subnormal inputs are zero, results below 2^-126 flush to zero, overflow
// gives infinity, 0 * inf and any NaN input give 0x7FC00000).
// Latency: three registers. Stage 1 forms two 24 x 12 partial products of
// the significands and the exponent sum, stage 2 adds them into the exact
// 48-bit product, stage 3 normalizes by one bit, rounds to nearest even and
// applies overflow, flush and the special cases.
// Handshakes: none. Register k loads when en[k-1] is high; nothing stalls.
// Rounding is to 24 significant bits with an unbounded exponent; a result
// whose rounded magnitude is below 2^-126 is then replaced by zero.
`include "nh_defs.vh"

module nh_vec_fpmul (
    input wire clk,
    // Stage register enables (bit k-1 loads register k)
    input wire [2:0] en,
    // Operands, sampled by register 1
    input wire [31:0] a,
    input wire [31:0] b,
    // Result, held in register 3
    output wire [31:0] p
);

  localparam integer MANT_W = 24;
  localparam integer HALF_W = 12;
  localparam integer PP_W = MANT_W + HALF_W;
  localparam integer PROD_W = 2 * MANT_W;
  localparam [7:0] EXP_MAX = 8'hFF;
  localparam [9:0] EXP_BIAS = 10'd127;

  // -------------------------------------------------------------------------
  // Stage 1: unpack, special cases, exponent sum, partial products
  // -------------------------------------------------------------------------
  wire a_zero = a[30:23] == 8'd0;
  wire b_zero = b[30:23] == 8'd0;
  wire a_inf = (a[30:23] == EXP_MAX) && (a[22:0] == 23'd0);
  wire b_inf = (b[30:23] == EXP_MAX) && (b[22:0] == 23'd0);
  wire a_nan = (a[30:23] == EXP_MAX) && (a[22:0] != 23'd0);
  wire b_nan = (b[30:23] == EXP_MAX) && (b[22:0] != 23'd0);
  wire [MANT_W-1:0] a_m = {1'b1, a[22:0]};
  wire [MANT_W-1:0] b_m = {1'b1, b[22:0]};
  wire [PP_W-1:0] pp_lo_next = a_m * b_m[HALF_W-1:0];
  wire [PP_W-1:0] pp_hi_next = a_m * b_m[MANT_W-1:HALF_W];

  reg [PP_W-1:0] s1_pp_lo;
  reg [PP_W-1:0] s1_pp_hi;
  reg [9:0] s1_exp;
  reg s1_sign;
  reg s1_nan;
  reg s1_inf;
  reg s1_zero;

  always @(posedge clk) begin
    if (en[0]) begin
      s1_pp_lo <= pp_lo_next;
      s1_pp_hi <= pp_hi_next;
      // Biased exponent of the product's bit 46 (significand product in [1, 4))
      s1_exp <= {2'b00, a[30:23]} + {2'b00, b[30:23]} - EXP_BIAS;
      s1_sign <= a[31] ^ b[31];
      s1_nan <= a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
      s1_inf <= a_inf || b_inf;
      s1_zero <= a_zero || b_zero;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: exact 48-bit product of the significands
  // -------------------------------------------------------------------------
  wire [PROD_W-1:0] prod_next = {{(PROD_W - PP_W) {1'b0}}, s1_pp_lo} +
      {s1_pp_hi, {HALF_W{1'b0}}};

  reg [PROD_W-1:0] s2_prod;
  reg [9:0] s2_exp;
  reg s2_sign;
  reg s2_nan;
  reg s2_inf;
  reg s2_zero;

  always @(posedge clk) begin
    if (en[1]) begin
      s2_prod <= prod_next;
      s2_exp <= s1_exp;
      s2_sign <= s1_sign;
      s2_nan <= s1_nan;
      s2_inf <= s1_inf;
      s2_zero <= s1_zero;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: normalize by one bit, round to nearest even, range, specials
  // -------------------------------------------------------------------------
  wire top = s2_prod[PROD_W-1];
  wire [MANT_W-1:0] mant = top ? s2_prod[47:24] : s2_prod[46:23];
  wire rnd_guard = top ? s2_prod[23] : s2_prod[22];
  wire rnd_sticky = top ? (|s2_prod[22:0]) : (|s2_prod[21:0]);
  wire rnd_inc = rnd_guard && (rnd_sticky || mant[0]);
  wire [MANT_W:0] mant_rnd = {1'b0, mant} + {{MANT_W{1'b0}}, rnd_inc};
  wire [9:0] exp_rnd = s2_exp + {9'd0, top} + {9'd0, mant_rnd[MANT_W]};
  wire exp_over = !exp_rnd[9] && (exp_rnd[8:0] >= 9'd255);
  wire exp_under = exp_rnd[9] || (exp_rnd == 10'd0);
  reg [31:0] res_next;
  reg [31:0] res_reg;

  always @* begin
    res_next = {s2_sign, exp_rnd[7:0], mant_rnd[MANT_W-2:0]};
    if (s2_nan) begin
      res_next = `NH_FP32_QNAN;
    end else if (s2_inf) begin
      res_next = {s2_sign, 8'hFF, 23'd0};
    end else if (s2_zero || exp_under) begin
      res_next = {s2_sign, 31'd0};
    end else if (exp_over) begin
      res_next = {s2_sign, 8'hFF, 23'd0};
    end
  end

  always @(posedge clk) begin
    if (en[2]) begin
      res_reg <= res_next;
    end
  end

  assign p = res_reg;

endmodule
