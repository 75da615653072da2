// nh_vec_fpcvt: output conversion of an FP32 value in the vector lane.
// Function: per output format, the word that the lane's output stage takes:
// FP32 v itself; BF16 bf16(v) in bits 15:0 (round to nearest even on bit
// 16, overflow to infinity, NaN to 0x7FC0); INT32 int32(v) (round to
// nearest even, saturate, NaN to 0); FP8 E4M3 or E5M2 fp8(v) in bits 7:0
// (round to nearest even with subnormals, saturation to the largest finite
// value, NaN to 0x7F); INT8 u = 2 * int32(v) clamped to [-1024, 1022],
// sign-extended, for the output stage's byte (u >> 1) + OUT_ZP + u[0].
// Latency: two registers. Stage 1 shifts the significand to an integer with
// guard and sticky bits (INT32, INT8 and FP8: one shifter, FP8 by the
// format's shift, its exponent field beside), or rounds BF16; stage 2
// rounds in one add (-(m + inc) = ~m + !inc for a negative integer; FP8 is
// sign and magnitude), saturates and clamps, or takes the integer path's
// bypass word.
// Handshakes: none. Register k loads when en[k-1] is high; nothing stalls.
`include "nh_defs.vh"

module nh_vec_fpcvt (
    input wire clk,
    // Stage register enables (bit k-1 loads register k)
    input wire [1:0] en,
    // Value, output format (NH_OUT_*) and FP8 output ({E5M2, FP8}: FP8 with
    // the format NH_OUT_INT8, E4M3 unless E5M2), sampled by register 1
    input wire [31:0] v,
    input wire [1:0] s1_fmt,
    input wire [1:0] s1_f8,
    // Output format and FP8 output of the value in register 1 (sampled by
    // register 2), and the bypass: register 2 takes byp_word instead
    // (integer path)
    input wire [1:0] s2_fmt,
    input wire [1:0] s2_f8,
    input wire s2_byp,
    input wire [31:0] byp_word,
    // Result, held in register 2
    output wire [31:0] res
);

  localparam [7:0] EXP_MAX = 8'hFF;
  // Exponents: 2^31 and above saturate; below 2^-1 every value rounds to 0.
  localparam [7:0] EXP_SAT = 8'd158;
  localparam integer SH_W = 6;
  localparam integer U_W = 11;
  localparam [31:0] INT_MAX = 32'h7FFF_FFFF;
  localparam [31:0] INT_MIN = 32'h8000_0000;
  // FP8 formats (M mantissa bits, bias B): the FP32 exponent of the
  // smallest normal (127 - B + 1), the first exponent above the largest
  // normal (saturation), the shift of a normal (31 - M: N = 1.m in units of
  // the last place) and the base of a subnormal's shift ((e_min + 31 - M) - e)
  localparam [7:0] E4_MIN = 8'd121;
  localparam [7:0] E5_MIN = 8'd113;
  localparam [7:0] E4_SAT = 8'd136;
  localparam [7:0] E5_SAT = 8'd143;
  localparam [SH_W-1:0] E4_SH_NORM = 6'd28;
  localparam [SH_W-1:0] E5_SH_NORM = 6'd29;
  localparam [8:0] E4_SH_BASE = 9'd149;
  localparam [8:0] E5_SH_BASE = 9'd142;
  localparam [8:0] INT_SH_BASE = 9'd158;
  // Largest finite magnitudes (E4M3 S.1111.110 = 448, E5M2 S.11110.11 =
  // 57344) and the NaN of both formats
  localparam [6:0] E4_MAXF = 7'h7E;
  localparam [6:0] E5_MAXF = 7'h7B;
  localparam [7:0] F8_NAN = 8'h7F;

  // -------------------------------------------------------------------------
  // Stage 1: integer magnitude with guard and sticky; BF16 rounding
  // -------------------------------------------------------------------------
  wire s1_is_f8 = s1_f8[0];
  wire s1_is_e5 = s1_f8[1];
  wire v_nan = (v[30:23] == EXP_MAX) && (v[22:0] != 23'd0);
  wire v_zero = v[30:23] == 8'd0;
  wire [7:0] exp_sat = s1_is_f8 ? (s1_is_e5 ? E5_SAT : E4_SAT) : EXP_SAT;
  wire v_sat = v[30:23] >= exp_sat;
  // An FP8 normal: shifted by the format's constant, the exponent field
  // beside; below, a subnormal shifted by the exponent as the integers.
  wire f8_norm = s1_is_f8 && (v[30:23] >= (s1_is_e5 ? E5_MIN : E4_MIN));
  // The significand as a 32-bit fixed-point word scaled by 2^(e - 158),
  // shifted right by 158 - e (at least 1 below saturation, capped at 63);
  // an FP8 subnormal by 149 - e (E4M3) or 142 - e (E5M2).
  wire [31:0] sig = {1'b1, v[22:0], 8'd0};
  wire [8:0] sh_base = s1_is_f8 ? (s1_is_e5 ? E5_SH_BASE : E4_SH_BASE) : INT_SH_BASE;
  wire [8:0] sh_full = sh_base - {1'b0, v[30:23]};
  wire [SH_W-1:0] sh_cap = (sh_full > 9'd63) ? 6'd63 : sh_full[SH_W-1:0];
  wire [SH_W-1:0] sh = f8_norm ? (s1_is_e5 ? E5_SH_NORM : E4_SH_NORM) : sh_cap;
  wire [63:0] shifted = {sig, 32'd0} >> sh;
  wire bf_inc = v[15] && ((|v[14:0]) || v[16]);
  wire [15:0] bf_rnd = v[31:16] + {15'd0, bf_inc};
  // FP8 word below the rounding: {exponent field, mantissa} of a normal
  // (the field is e - 120 or e - 112, the low bits of e with the top one
  // inverted, in range), the integer N of a subnormal (below 2^M)
  wire [4:0] f8_exp = s1_is_e5 ? {~v[27], v[26:23]} : {1'b0, ~v[26], v[25:23]};
  wire [6:0] f8_norm_word = s1_is_e5 ? {f8_exp, shifted[33:32]} : {f8_exp[3:0], shifted[34:32]};
  wire [6:0] f8_word = f8_norm ? f8_norm_word : shifted[38:32];

  reg [31:0] s1_word;
  reg s1_guard;
  reg s1_sticky;
  reg s1_sign;
  reg s1_neg;
  reg s1_sat;
  reg s1_zero;
  reg s1_nan;

  always @(posedge clk) begin
    if (en[0]) begin
      if (s1_is_f8) begin
        s1_word <= {25'd0, f8_word};
      end else begin
        case (s1_fmt)
          `NH_OUT_FP32: s1_word <= v;
          `NH_OUT_BF16: s1_word <= {16'd0, v_nan ? `NH_BF16_QNAN : bf_rnd};
          default: s1_word <= shifted[63:32];
        endcase
      end
      s1_guard <= shifted[31];
      s1_sticky <= |shifted[30:0];
      s1_sign <= v[31];
      // FP8 rounds the magnitude: the add takes it as positive
      s1_neg <= v[31] && !s1_is_f8;
      s1_sat <= v_sat && !v_nan;
      s1_zero <= v_zero || v_nan;
      s1_nan <= v_nan;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: round to nearest even, sign, saturation, INT8 clamp, FP8 byte
  // -------------------------------------------------------------------------
  wire rnd_inc = s1_guard && (s1_sticky || s1_word[0]);
  // Below saturation the magnitude is under 2^31 - 2^7, so m + inc fits.
  wire [31:0] int_val = s1_neg ? (~s1_word + {31'd0, !rnd_inc}) :
      (s1_word + {31'd0, rnd_inc});
  reg [31:0] int_res;
  reg [U_W-1:0] u_res;
  reg [7:0] f8_res;
  reg [31:0] res_next;
  reg [31:0] res_reg;

  always @* begin
    int_res = int_val;
    if (s1_zero) begin
      int_res = 32'd0;
    end else if (s1_sat) begin
      int_res = s1_sign ? INT_MIN : INT_MAX;
    end
  end

  // int32 values outside [-512, 511] saturate for every zero point.
  always @* begin
    u_res = {int_res[U_W-2:0], 1'b0};
    if (int_res[31] && !(&int_res[30:U_W-2])) begin
      u_res = {1'b1, {(U_W - 1) {1'b0}}};
    end else if (!int_res[31] && (|int_res[30:U_W-2])) begin
      u_res = {1'b0, {(U_W - 2) {1'b1}}, 1'b0};
    end
  end

  // FP8: the rounded magnitude is at most 0x80 (a carry into the exponent
  // field is the next binade); above the largest finite value, and for an
  // exponent above the format's or an infinity, the largest finite value.
  wire [6:0] f8_maxf = s2_f8[1] ? E5_MAXF : E4_MAXF;
  wire f8_over = int_val[7] || (int_val[6:0] > f8_maxf);

  always @* begin
    if (s1_nan) begin
      f8_res = F8_NAN;
    end else if (s1_zero) begin
      f8_res = {s1_sign, 7'd0};
    end else if (s1_sat || f8_over) begin
      f8_res = {s1_sign, f8_maxf};
    end else begin
      f8_res = {s1_sign, int_val[6:0]};
    end
  end

  always @* begin
    if (s2_byp) begin
      res_next = byp_word;
    end else if (s2_f8[0]) begin
      res_next = {24'd0, f8_res};
    end else begin
      case (s2_fmt)
        `NH_OUT_INT8: res_next = {{(32 - U_W) {u_res[U_W-1]}}, u_res};
        `NH_OUT_INT32: res_next = int_res;
        default: res_next = s1_word;
      endcase
    end
  end

  always @(posedge clk) begin
    if (en[1]) begin
      res_reg <= res_next;
    end
  end

  assign res = res_reg;

endmodule
