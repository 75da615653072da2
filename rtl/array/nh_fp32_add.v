// nh_fp32_add: FP32 adder, four pipeline stages, with the block's
// floating-point conventions: inputs with a zero exponent are zero (DAZ),
// results below 2^-126 after rounding become zero of their sign (FTZ),
// round to nearest even, overflow to infinity, every NaN result 0x7FC00000,
// x + (-x) = +0 and (-0) + (-0) = -0.
// Stages: 1 decode, magnitude compare, swap, exponent difference; 2
// alignment with guard, round and sticky bits and the 27-bit add or
// subtract; 3 leading-zero count and normalisation; 4 rounding, exponent
// range and special cases. Stages 1 to 3 end in registers; stage 4 is
// combinational from the stage-3 registers, so the caller registers the
// result (the PE pair writes it straight into a partial-sum register).
// Latency: sum valid 3 cycles after in_valid (combinational output).
// Handshakes: none; one addition per cycle, a tag travels with each.
`include "nh_defs.vh"

module nh_fp32_add #(
    parameter integer TAG_W = 1
) (
    // Clock and reset
    input  wire             clk,
    input  wire             rst,
    // Operands (stage 1 is combinational on them)
    input  wire             in_valid,
    input  wire [     31:0] in_a,
    input  wire [     31:0] in_b,
    input  wire [TAG_W-1:0] in_tag,
    // Result, combinational from the stage-3 registers
    output wire             out_valid,
    output reg  [     31:0] out_sum,
    output wire [TAG_W-1:0] out_tag
);

  localparam integer SIG_W = 24;
  localparam integer EXT_W = 27;
  localparam integer SUM_W = 28;
  localparam integer EXP_W = 10;
  localparam [7:0] EXP_MAX = 8'hFF;
  localparam [31:0] QNAN = 32'h7FC0_0000;
  // Alignment window: the smaller significand shifted by up to 31 places
  // keeps every bit inside SIG_W + 2 + 32 bits, so the sticky OR sees all
  // bits that fall below the round position.
  localparam integer ALN_W = SIG_W + 2 + 32;

  generate
    if (TAG_W < 1) begin : g_check_params
      $fatal(1, "nh_fp32_add: TAG_W must be at least 1");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Stage 1: decode, compare, swap
  // -------------------------------------------------------------------------
  wire [       7:0] ea = in_a[30:23];
  wire [       7:0] eb = in_b[30:23];
  wire              a_zero = (ea == 8'd0);
  wire              b_zero = (eb == 8'd0);
  wire              a_inf = (ea == EXP_MAX) & (in_a[22:0] == 23'd0);
  wire              b_inf = (eb == EXP_MAX) & (in_b[22:0] == 23'd0);
  wire              a_nan = (ea == EXP_MAX) & (in_a[22:0] != 23'd0);
  wire              b_nan = (eb == EXP_MAX) & (in_b[22:0] != 23'd0);
  wire [      30:0] mag_a = a_zero ? 31'd0 : in_a[30:0];
  wire [      30:0] mag_b = b_zero ? 31'd0 : in_b[30:0];
  wire              a_ge = (mag_a >= mag_b);
  wire [      30:0] mag_l = a_ge ? mag_a : mag_b;
  wire [      30:0] mag_s = a_ge ? mag_b : mag_a;
  reg               s1_valid_reg;
  reg  [ SIG_W-1:0] s1_sig_l_reg;
  reg  [ SIG_W-1:0] s1_sig_s_reg;
  reg  [       7:0] s1_exp_reg;
  reg  [       7:0] s1_diff_reg;
  reg               s1_sign_reg;
  reg               s1_sub_reg;
  reg               s1_nan_reg;
  reg               s1_inf_reg;
  reg               s1_inf_sign_reg;
  reg               s1_zero_sign_reg;
  reg  [TAG_W-1:0]  s1_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  // A zero magnitude has a zero exponent field, so its significand is zero
  // and the exponent difference is the larger operand's exponent.
  always @(posedge clk) begin
    if (in_valid) begin
      s1_sig_l_reg     <= {(mag_l[30:23] != 8'd0), mag_l[22:0]};
      s1_sig_s_reg     <= {(mag_s[30:23] != 8'd0), mag_s[22:0]};
      s1_exp_reg       <= mag_l[30:23];
      s1_diff_reg      <= mag_l[30:23] - mag_s[30:23];
      s1_sign_reg      <= a_ge ? in_a[31] : in_b[31];
      s1_sub_reg       <= in_a[31] ^ in_b[31];
      s1_nan_reg       <= a_nan | b_nan | (a_inf & b_inf & (in_a[31] ^ in_b[31]));
      s1_inf_reg       <= a_inf | b_inf;
      s1_inf_sign_reg  <= a_inf ? in_a[31] : in_b[31];
      s1_zero_sign_reg <= in_a[31] & in_b[31];
      s1_tag_reg       <= in_tag;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: align and add
  // -------------------------------------------------------------------------
  wire [       4:0] shamt = (s1_diff_reg > 8'd31) ? 5'd31 : s1_diff_reg[4:0];
  wire [ALN_W-1:0] aligned = {s1_sig_s_reg, {(ALN_W - SIG_W) {1'b0}}} >> shamt;
  wire [ EXT_W-1:0] ext_s = {aligned[ALN_W-1-:(EXT_W-1)], |aligned[31:0]};
  wire [ EXT_W-1:0] ext_l = {s1_sig_l_reg, 3'b000};
  wire [ SUM_W-1:0] sum_next = s1_sub_reg ? ({1'b0, ext_l} - {1'b0, ext_s}) :
      ({1'b0, ext_l} + {1'b0, ext_s});
  reg               s2_valid_reg;
  reg  [ SUM_W-1:0] s2_sum_reg;
  reg  [       7:0] s2_exp_reg;
  reg               s2_sign_reg;
  reg               s2_nan_reg;
  reg               s2_inf_reg;
  reg               s2_inf_sign_reg;
  reg               s2_zero_sign_reg;
  reg  [TAG_W-1:0]  s2_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_sum_reg       <= sum_next;
      s2_exp_reg       <= s1_exp_reg;
      s2_sign_reg      <= s1_sign_reg;
      s2_nan_reg       <= s1_nan_reg;
      s2_inf_reg       <= s1_inf_reg;
      s2_inf_sign_reg  <= s1_inf_sign_reg;
      s2_zero_sign_reg <= s1_zero_sign_reg;
      s2_tag_reg       <= s1_tag_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: normalise. A carry shifts right by one (its lost bit joins the
  // sticky); otherwise the leading one moves to the hidden-bit position.
  // Left shifts of two or more happen only when the operands were aligned
  // by at most one place, so no sticky bit is lost then.
  // -------------------------------------------------------------------------
  wire [       4:0] lz;
  wire              lz_all;
  wire [ EXT_W-1:0] norm = s2_sum_reg[EXT_W-1:0] << lz;
  reg  [ SIG_W-1:0] sig_n;
  reg               guard_n;
  reg               sticky_n;
  reg  [ EXP_W-1:0] exp_n;

  nh_lzc #(
      .W(EXT_W)
  ) u_lzc (
      .in      (s2_sum_reg[EXT_W-1:0]),
      .count   (lz),
      .all_zero(lz_all)
  );

  always @* begin
    if (s2_sum_reg[SUM_W-1]) begin
      sig_n    = s2_sum_reg[SUM_W-1-:SIG_W];
      guard_n  = s2_sum_reg[3];
      sticky_n = |s2_sum_reg[2:0];
      exp_n    = {2'b00, s2_exp_reg} + 10'd1;
    end else begin
      sig_n    = norm[EXT_W-1-:SIG_W];
      guard_n  = norm[2];
      sticky_n = |norm[1:0];
      exp_n    = {2'b00, s2_exp_reg} - {5'd0, lz};
    end
  end

  reg              s3_valid_reg;
  reg [ SIG_W-1:0] s3_sig_reg;
  reg              s3_guard_reg;
  reg              s3_sticky_reg;
  reg [ EXP_W-1:0] s3_exp_reg;
  reg              s3_sign_reg;
  reg              s3_zero_reg;
  reg              s3_nan_reg;
  reg              s3_inf_reg;
  reg              s3_inf_sign_reg;
  reg              s3_zero_sign_reg;
  reg [TAG_W-1:0]  s3_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_sig_reg       <= sig_n;
      s3_guard_reg     <= guard_n;
      s3_sticky_reg    <= sticky_n;
      s3_exp_reg       <= exp_n;
      s3_sign_reg      <= s2_sign_reg;
      s3_zero_reg      <= lz_all & ~s2_sum_reg[SUM_W-1];
      s3_nan_reg       <= s2_nan_reg;
      s3_inf_reg       <= s2_inf_reg;
      s3_inf_sign_reg  <= s2_inf_sign_reg;
      s3_zero_sign_reg <= s2_zero_sign_reg;
      s3_tag_reg       <= s2_tag_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4 (combinational): round to nearest even and the result cases. A
  // zero sum is exact cancellation or two zeros: +0 unless both were -0.
  // -------------------------------------------------------------------------
  wire             round_up = s3_guard_reg & (s3_sticky_reg | s3_sig_reg[0]);
  wire [SIG_W:0]   sig_r = {1'b0, s3_sig_reg} + {{SIG_W{1'b0}}, round_up};
  wire [EXP_W-1:0] exp_r = s3_exp_reg + {{(EXP_W - 1) {1'b0}}, sig_r[SIG_W]};
  wire [     22:0] frac_r = sig_r[SIG_W] ? 23'd0 : sig_r[22:0];
  wire             exp_over = ~exp_r[EXP_W-1] & (exp_r[EXP_W-2:0] >= {1'b0, EXP_MAX});
  wire             exp_under = exp_r[EXP_W-1] | (exp_r == {EXP_W{1'b0}});

  always @* begin
    if (s3_nan_reg) begin
      out_sum = QNAN;
    end else if (s3_inf_reg) begin
      out_sum = {s3_inf_sign_reg, EXP_MAX, 23'd0};
    end else if (s3_zero_reg) begin
      out_sum = {s3_zero_sign_reg, 31'd0};
    end else if (exp_over) begin
      out_sum = {s3_sign_reg, EXP_MAX, 23'd0};
    end else if (exp_under) begin
      out_sum = {s3_sign_reg, 31'd0};
    end else begin
      out_sum = {s3_sign_reg, exp_r[7:0], frac_r};
    end
  end

  assign out_valid = s3_valid_reg;
  assign out_tag   = s3_tag_reg;

endmodule
