// nh_vec_fnu_dec: argument decode of the function evaluation unit.
// Function: splits an FP32 argument into the table fraction F, the region,
// the scale2 exponent k, the result class and the sign flip. EXP (argument
// t): T = floor(t * 2^23), k = floor(T / 2^23), F = T mod 2^23; t >= 128
// gives +inf, t < -126 gives +0. RECIP: F of x, k = -E, flip = sign.
// RSQRT: F of x, region RSQRT_E for even E and RSQRT_O for odd E,
// k = -floor(E / 2). NaN, zeros, infinities and negative rsqrt arguments are
// classified here; PASS carries the argument unchanged in aux. Subnormal
// arguments are zero of their sign.
// Latency: two registers. Register 1 classifies and, for EXP, shifts the
// significand by the exponent into a 30-bit magnitude with a sticky bit;
// register 2 forms T (negation of a negative magnitude with the floor
// correction, one 32-bit add) or the exponent of the other functions.
// Handshakes: none. Register k loads when en[k-1] is high (on a clock
// gated by it, nh_cg_reg); nothing stalls.
// Outputs: aux holds the argument (PASS) or {flip, k} in bits 10:0.
`include "nh_defs.vh"

module nh_vec_fnu_dec (
    input wire clk,
    // Register enables (bit k-1 loads register k)
    input wire [1:0] en,
    // Function code and argument, sampled by register 1
    input wire [`NH_FNU_FN_W-1:0] fn,
    input wire [31:0] x,
    // Decoded argument, held in register 2
    output wire [22:0] frac,
    output wire [1:0] region,
    output wire [`NH_FNU_CLS_W-1:0] cls,
    output wire [31:0] aux
);

  localparam integer MAG_W = 30;
  localparam integer K_W = 10;
  localparam [7:0] EXP_MAX = 8'hFF;
  // Biased exponents: t >= 2^7 and the binade of t in [64, 128)
  localparam [7:0] EXP_BIG = 8'd134;
  localparam [7:0] EXP_64 = 8'd133;
  // Fraction of 126 = 1.96875 * 2^6: |t| > 126 when above it in that binade
  localparam [22:0] FRAC_126 = 23'h7C_0000;
  // Right shift of the significand placed at bits 29:6 (t * 2^23 for e = 133)
  localparam [7:0] SHIFT_BASE = 8'd133;
  localparam [7:0] SHIFT_MAX = 8'd30;

  // -------------------------------------------------------------------------
  // Register 1: classes, sign flip, EXP magnitude
  // -------------------------------------------------------------------------
  wire sgn = x[31];
  wire [7:0] bexp = x[30:23];
  wire [22:0] fld = x[22:0];
  wire is_zero = bexp == 8'd0;
  wire is_inf = (bexp == EXP_MAX) && (fld == 23'd0);
  wire is_nan = (bexp == EXP_MAX) && (fld != 23'd0);
  // t >= 128 (+inf included), |t| > 126
  wire t_big = bexp >= EXP_BIG;
  wire t_over126 = t_big || ((bexp == EXP_64) && (fld > FRAC_126));

  // |t| * 2^23 = M * 2^(e - 127) with M the 24-bit significand: M is placed
  // at bits 29:6 (exact for e = 133) and shifted right by 133 - e, clamped
  // to 30 (all of M in the sticky part). Only e <= 133 is used.
  wire [23:0] sig = is_zero ? 24'd0 : {1'b1, fld};
  wire [7:0] rsh = SHIFT_BASE - bexp;
  wire [4:0] rsh_c = (t_big || (rsh > SHIFT_MAX)) ? SHIFT_MAX[4:0] : rsh[4:0];
  wire [2*MAG_W-1:0] sig_sh = {sig, 6'd0, {MAG_W{1'b0}}} >> rsh_c;
  wire [MAG_W-1:0] t_mag = sig_sh[2*MAG_W-1:MAG_W];
  wire t_sticky = |sig_sh[MAG_W-1:0];

  reg [`NH_FNU_CLS_W-1:0] cls_next;
  reg flip_next;
  reg [31:0] word_next;

  always @* begin
    cls_next = `NH_FNU_CLS_NORM;
    flip_next = 1'b0;
    word_next = x;
    case (fn)
      `NH_FNU_EXP: begin
        // The word carries the sign, the sticky bit and the magnitude.
        word_next = {sgn, t_sticky, t_mag};
        if (is_nan) begin
          cls_next = `NH_FNU_CLS_NAN;
        end else if (!sgn && t_big) begin
          cls_next = `NH_FNU_CLS_INF;
        end else if (sgn && t_over126) begin
          cls_next = `NH_FNU_CLS_ZERO;
        end
      end
      `NH_FNU_RECIP: begin
        flip_next = sgn;
        if (is_nan) begin
          cls_next = `NH_FNU_CLS_NAN;
        end else if (is_zero) begin
          cls_next = `NH_FNU_CLS_INF;
        end else if (is_inf) begin
          cls_next = `NH_FNU_CLS_ZERO;
        end
      end
      `NH_FNU_RSQRT: begin
        // -0 gives -inf; any other negative argument gives NaN.
        flip_next = sgn;
        if (is_nan) begin
          cls_next = `NH_FNU_CLS_NAN;
        end else if (is_zero) begin
          cls_next = `NH_FNU_CLS_INF;
        end else if (sgn) begin
          cls_next = `NH_FNU_CLS_NAN;
        end else if (is_inf) begin
          cls_next = `NH_FNU_CLS_ZERO;
        end
      end
      default: begin
        cls_next = `NH_FNU_CLS_PASS;
      end
    endcase
  end

  localparam integer R1_W = `NH_FNU_FN_W + `NH_FNU_CLS_W + 1 + 32;
  wire [`NH_FNU_FN_W-1:0] r1_fn;
  wire [`NH_FNU_CLS_W-1:0] r1_cls;
  wire r1_flip;
  wire [31:0] r1_word;

  nh_cg_reg #(
      .W(R1_W)
  ) u_r1 (
      .clk(clk),
      .en (en[0]),
      .d  ({fn, cls_next, flip_next, word_next}),
      .q  ({r1_fn, r1_cls, r1_flip, r1_word})
  );

  // -------------------------------------------------------------------------
  // Register 2: T, F, k and the region
  // -------------------------------------------------------------------------
  // T = mag for t >= 0; T = -(mag + sticky) = ~mag + 1 - sticky for t < 0.
  wire [31:0] mag_ext = {2'b00, r1_word[MAG_W-1:0]};
  wire [31:0] t_int = r1_word[31] ? (~mag_ext + {31'd0, !r1_word[30]}) : mag_ext;
  wire [7:0] r1_bexp = r1_word[30:23];
  // RECIP: k = -E = 127 - e. RSQRT: k = -floor((e - 127) / 2) = (128 - e) >> 1
  // (arithmetic), exact for both parities.
  wire [K_W-1:0] k_recip = 10'd127 - {2'b00, r1_bexp};
  wire [K_W-1:0] k_rsqrt_full = 10'd128 - {2'b00, r1_bexp};
  wire [K_W-1:0] k_rsqrt = {k_rsqrt_full[K_W-1], k_rsqrt_full[K_W-1:1]};

  reg [22:0] frac_next;
  reg [1:0] region_next;
  reg [K_W-1:0] k_next;

  always @* begin
    frac_next = r1_word[22:0];
    region_next = `NH_FTAB_R_RECIP;
    k_next = k_recip;
    case (r1_fn)
      `NH_FNU_EXP: begin
        frac_next = t_int[22:0];
        region_next = `NH_FTAB_R_EXP2;
        k_next = {t_int[31], t_int[31:23]};
      end
      `NH_FNU_RSQRT: begin
        // E = e - 127 is even when e is odd.
        region_next = r1_bexp[0] ? `NH_FTAB_R_RSQRT_E : `NH_FTAB_R_RSQRT_O;
        k_next = k_rsqrt;
      end
      default: begin
      end
    endcase
  end

  localparam integer R2_W = 23 + 2 + `NH_FNU_CLS_W + 32;
  wire [31:0] aux_next = (r1_cls == `NH_FNU_CLS_PASS) ? r1_word : {21'd0, r1_flip, k_next};
  wire [22:0] r2_frac;
  wire [1:0] r2_region;
  wire [`NH_FNU_CLS_W-1:0] r2_cls;
  wire [31:0] r2_aux;

  nh_cg_reg #(
      .W(R2_W)
  ) u_r2 (
      .clk(clk),
      .en (en[1]),
      .d  ({frac_next, region_next, r1_cls, aux_next}),
      .q  ({r2_frac, r2_region, r2_cls, r2_aux})
  );

  assign frac = r2_frac;
  assign region = r2_region;
  assign cls = r2_cls;
  assign aux = r2_aux;

endmodule
