// nh_vec_fpcvt: output conversion of an FP32 value in the vector lane.
// Function: per output format, the word that the lane's output stage takes:
// FP32 v itself; BF16 bf16(v) in bits 15:0 (round to nearest even on bit
// 16, overflow to infinity, NaN to 0x7FC0); INT32 int32(v) (round to
// nearest even, saturate, NaN to 0); INT8 u = 2 * int32(v) clamped to
// [-1024, 1022], sign-extended: the output stage forms the byte
// (u >> 1) + OUT_ZP + u[0] with its thresholds exactly as for the integer
// path (u[0] is 0 here, and outside [-512, 511] every zero point saturates).
// Latency: two registers. Stage 1 shifts the significand to an integer with
// guard and sticky bits (and rounds BF16), stage 2 rounds, applies the sign
// in one add (-(m + inc) = ~m + !inc), saturates and clamps; or takes the
// bypass word of the integer path.
// Handshakes: none. Register k loads when en[k-1] is high; nothing stalls.
`include "nh_defs.vh"

module nh_vec_fpcvt (
    input wire clk,
    // Stage register enables (bit k-1 loads register k)
    input wire [1:0] en,
    // Value and output format (NH_OUT_*), sampled by register 1
    input wire [31:0] v,
    input wire [1:0] s1_fmt,
    // Output format of the value in register 1 (sampled by register 2), and
    // the bypass: register 2 takes byp_word instead (integer path)
    input wire [1:0] s2_fmt,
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

  // -------------------------------------------------------------------------
  // Stage 1: integer magnitude with guard and sticky; BF16 rounding
  // -------------------------------------------------------------------------
  wire v_nan = (v[30:23] == EXP_MAX) && (v[22:0] != 23'd0);
  wire v_zero = v[30:23] == 8'd0;
  wire v_sat = v[30:23] >= EXP_SAT;
  // The significand as a 32-bit fixed-point word scaled by 2^(e - 158),
  // shifted right by 158 - e (at least 1 below saturation, capped at 63).
  wire [31:0] sig = {1'b1, v[22:0], 8'd0};
  wire [8:0] sh_full = 9'd158 - {1'b0, v[30:23]};
  wire [SH_W-1:0] sh = (sh_full > 9'd63) ? 6'd63 : sh_full[SH_W-1:0];
  wire [63:0] shifted = {sig, 32'd0} >> sh;
  wire bf_inc = v[15] && ((|v[14:0]) || v[16]);
  wire [15:0] bf_rnd = v[31:16] + {15'd0, bf_inc};

  reg [31:0] s1_word;
  reg s1_guard;
  reg s1_sticky;
  reg s1_sign;
  reg s1_sat;
  reg s1_zero;

  always @(posedge clk) begin
    if (en[0]) begin
      case (s1_fmt)
        `NH_OUT_FP32: s1_word <= v;
        `NH_OUT_BF16: s1_word <= {16'd0, v_nan ? `NH_BF16_QNAN : bf_rnd};
        default: s1_word <= shifted[63:32];
      endcase
      s1_guard <= shifted[31];
      s1_sticky <= |shifted[30:0];
      s1_sign <= v[31];
      s1_sat <= v_sat && !v_nan;
      s1_zero <= v_zero || v_nan;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: round to nearest even, sign, saturation, INT8 clamp
  // -------------------------------------------------------------------------
  wire rnd_inc = s1_guard && (s1_sticky || s1_word[0]);
  // Below saturation the magnitude is under 2^31 - 2^7, so m + inc fits.
  wire [31:0] int_val = s1_sign ? (~s1_word + {31'd0, !rnd_inc}) :
      (s1_word + {31'd0, rnd_inc});
  reg [31:0] int_res;
  reg [U_W-1:0] u_res;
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

  always @* begin
    if (s2_byp) begin
      res_next = byp_word;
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
