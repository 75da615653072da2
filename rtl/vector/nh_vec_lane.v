// nh_vec_lane: one lane of the vector unit's drain post-processing pipeline.
// Function: bias add (INT32 wrap), exact 64-bit product INT32 x Q31 multiplier
// (four 16 x 16 partial products, two adds), rounding shift by 31 + shift
// with ties toward +infinity, output zero point, saturation to int8 or uint8
// and clip; or the biased INT32 sum unchanged.
// Latency: five registers (stages 1 to 5); stage 6 is the combinational
// result s6_result, which the store captures into its output slots.
// Handshakes: none. The stage k register loads when sk_en is high (the stage
// holds a data vector); there is no stall inside the pipeline. Per-vector
// configuration comes from the owner's metadata pipeline, aligned by stage;
// the zero point and the bounds arrive as per-tile constants (s6_*).
// INT32 output runs through the same multiplier with the multiplier forced
// to 1, so the product register carries the biased sum to stage 5.
`include "nh_defs.vh"

module nh_vec_lane (
    input wire clk,
    // Stage enables: register k loads when sk_en is high
    input wire s1_en,
    input wire s2_en,
    input wire s3_en,
    input wire s4_en,
    input wire s5_en,
    // Stage 1 operands (the accepted drain vector and its column's parameters)
    input wire [31:0] s1_acc,
    input wire [31:0] s1_bias,
    input wire s1_bias_en,
    input wire [31:0] s1_mult,
    // Shift byte clamped to 63 (every shift above 33 gives the same result)
    input wire [5:0] s1_shift,
    input wire s1_int32,
    // Stage 5 configuration (vector held in the stage 4 register)
    input wire s5_int32,
    // Stage 6 configuration (vector held in the stage 5 register): output
    // zero point, the thresholds of u at and above which the result is the
    // upper bound and below which it is the lower bound, and the bounds
    // (saturation range, or the clip bounds when CLIP_EN)
    input wire s6_int32,
    input wire [7:0] s6_zp,
    input wire [10:0] s6_thr_hi,
    input wire [10:0] s6_thr_lo,
    input wire [7:0] s6_out_hi,
    input wire [7:0] s6_out_lo,
    // Stage 6 result: the INT32 sum, or the output byte in bits 7:0 (bits
    // 31:8 are then not used)
    output wire [31:0] s6_result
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

  always @* begin
    v_next = s1_acc;
    if (s1_bias_en) begin
      v_next = s1_acc + s1_bias;
    end
  end

  always @* begin
    mult_next = s1_mult;
    if (s1_int32) begin
      mult_next = 32'd1;
    end
  end

  always @(posedge clk) begin
    if (s1_en) begin
      v_reg <= v_next;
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
    if (s2_en) begin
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
    if (s3_en) begin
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
    if (s4_en) begin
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
    if (s5_en) begin
      pre_reg <= pre_next;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 6 (combinational): q = (u + 1) >> 1 = (u >> 1) + u[0], so the
  // byte of r = q + OUT_ZP is one 8-bit add with carry in u[0]. The bound
  // checks compare u itself with per-tile thresholds, in parallel with that
  // add: r > HI when u >= 2 * (HI - OUT_ZP) + 1 and r < LO when
  // u < 2 * (LO - OUT_ZP) - 1. Saturation followed by the clip of the
  // specification (max with CLIP_LO, then min with CLIP_HI) equals one
  // min(max(r, LO), HI) with LO and HI the effective bounds; LO above HI
  // yields HI, which the threshold of HI encodes as -1024.
  // -------------------------------------------------------------------------
  wire signed [CLAMP_W-1:0] u = pre_reg[CLAMP_W-1:0];
  wire [7:0] r_byte = pre_reg[8:1] + s6_zp + {7'd0, pre_reg[0]};
  wire at_hi = u >= $signed(s6_thr_hi);
  wire below_lo = u < $signed(s6_thr_lo);
  reg [7:0] out_byte;

  always @* begin
    out_byte = r_byte;
    if (at_hi) begin
      out_byte = s6_out_hi;
    end else if (below_lo) begin
      out_byte = s6_out_lo;
    end
  end

  // Only bits 7:0 differ between the formats: bits 31:8 pass in both.
  assign s6_result = {pre_reg[31:8], s6_int32 ? pre_reg[7:0] : out_byte};

endmodule
