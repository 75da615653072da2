// nh_opseq_widen: FP8 to BF16 widening of one element, one byte of it.
// Function: with en, q is the low (hi = 0) or high (hi = 1) byte of w, the
// BF16 value of the FP8 byte x; without en, q is x. w is exact: E4M3 (e5 = 0:
// sign, 4 exponent bits of bias 7, 3 mantissa bits, no infinities, S.1111.111
// NaN) or E5M2 (e5 = 1: sign, 5 exponent bits of bias 15, 2 mantissa bits,
// exponent 31 infinity or NaN). Zeros keep their sign; a subnormal becomes
// the BF16 normal of the same value (its leading mantissa one becomes the
// hidden bit); E5M2 infinities keep their sign; every NaN gives the
// canonical NaN NH_BF16_QNAN.
// Latency: combinational (the emitter's E2 stage).
// Handshakes: none.
`include "nh_defs.vh"

module nh_opseq_widen (
    // Byte of the operand, FP8 element (en) and its format (0 E4M3, 1 E5M2)
    input  wire [7:0] x,
    input  wire       en,
    input  wire       e5,
    // Beat: the high byte of the BF16 value
    input  wire       hi,
    // Byte toward the array
    output wire [7:0] q
);

  // BF16 exponent of the smallest FP8 normal less one: E4M3 127 - 7, E5M2
  // 127 - 15; a normal's BF16 exponent is its exponent field plus these.
  localparam [7:0] E4_BIAS_ADJ = 8'd120;
  localparam [7:0] E5_BIAS_ADJ = 8'd112;
  // A subnormal m*2^-9 (E4M3) or m*2^-16 (E5M2) with its leading one at
  // mantissa bit p has the BF16 exponent SUB_BASE + p.
  localparam [7:0] E4_SUB_BASE = 8'd118;
  localparam [7:0] E5_SUB_BASE = 8'd111;
  localparam [7:0] BF_EXP_ONES = 8'hFF;

  wire       sgn = x[7];
  // E4M3 fields
  wire [3:0] e4_exp = x[6:3];
  wire [2:0] e4_man = x[2:0];
  // E5M2 fields
  wire [4:0] e5_exp = x[6:2];
  wire [1:0] e5_man = x[1:0];

  wire [15:0] w;
  reg  [7:0] e4_bexp;
  reg  [6:0] e4_bman;
  reg        e4_nan;
  reg  [7:0] e5_bexp;
  reg  [6:0] e5_bman;
  reg        e5_nan;

  // E4M3: exponent field 15 with mantissa 7 is the only NaN; every other
  // code with exponent 15 is a normal number (up to 448).
  always @* begin
    e4_nan  = (e4_exp == 4'hF) & (e4_man == 3'h7);
    e4_bexp = {4'd0, e4_exp} + E4_BIAS_ADJ;
    e4_bman = {e4_man, 4'd0};
    if (e4_exp == 4'd0) begin
      if (e4_man[2]) begin
        e4_bexp = E4_SUB_BASE + 8'd2;
        e4_bman = {e4_man[1:0], 5'd0};
      end else if (e4_man[1]) begin
        e4_bexp = E4_SUB_BASE + 8'd1;
        e4_bman = {e4_man[0], 6'd0};
      end else if (e4_man[0]) begin
        e4_bexp = E4_SUB_BASE;
        e4_bman = 7'd0;
      end else begin
        e4_bexp = 8'd0;
        e4_bman = 7'd0;
      end
    end
  end

  // E5M2: exponent field 31 is infinity (mantissa 0) or NaN.
  always @* begin
    e5_nan  = (e5_exp == 5'h1F) & (e5_man != 2'd0);
    e5_bexp = {3'd0, e5_exp} + E5_BIAS_ADJ;
    e5_bman = {e5_man, 5'd0};
    if (e5_exp == 5'h1F) begin
      e5_bexp = BF_EXP_ONES;
      e5_bman = 7'd0;
    end else if (e5_exp == 5'd0) begin
      if (e5_man[1]) begin
        e5_bexp = E5_SUB_BASE + 8'd1;
        e5_bman = {e5_man[0], 6'd0};
      end else if (e5_man[0]) begin
        e5_bexp = E5_SUB_BASE;
        e5_bman = 7'd0;
      end else begin
        e5_bexp = 8'd0;
        e5_bman = 7'd0;
      end
    end
  end

  assign w = (e5 ? e5_nan : e4_nan) ? `NH_BF16_QNAN :
      (e5 ? {sgn, e5_bexp, e5_bman} : {sgn, e4_bexp, e4_bman});
  assign q = !en ? x : (hi ? w[15:8] : w[7:0]);

endmodule
