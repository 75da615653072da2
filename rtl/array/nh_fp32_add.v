// nh_fp32_add: FP32 adder, four logic stages, with the block's
// floating-point conventions: inputs with a zero exponent are zero (DAZ),
// results below 2^-126 after rounding become zero of their sign (FTZ),
// round to nearest even, overflow to infinity, every NaN result 0x7FC00000,
// x + (-x) = +0 and (-0) + (-0) = -0.
// Stages: 1 decode, magnitude compare, swap, exponent difference; 2
// alignment with guard, round and sticky bits and the 27-bit add or
// subtract; 3 leading-zero count and normalisation; 4 rounding, exponent
// range and special cases. STAGE_REGS bit i-1 puts a register after stage
// i (i = 1..3); stage 4 is always combinational from the last of them, so
// the caller registers the result (the PE pair writes it straight into a
// partial-sum register). The drain uses all three registers; the PE pair
// only the one after stage 2, so its accumulation is two clock stages.
// Latency: out_valid follows in_valid by the number of STAGE_REGS bits set
// (combinational output).
// Handshakes: none; one addition per cycle, a tag travels with each.
`include "nh_defs.vh"

module nh_fp32_add #(
    parameter integer       TAG_W      = 1,
    parameter         [2:0] STAGE_REGS = 3'b111
) (
    // Clock and reset
    input  wire             clk,
    input  wire             rst,
    // Operands (stage 1 is combinational on them)
    input  wire             in_valid,
    input  wire [     31:0] in_a,
    input  wire [     31:0] in_b,
    input  wire [TAG_W-1:0] in_tag,
    // Result, combinational from the last stage register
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
  // Special-case flags carried by every stage: NaN, infinity, the
  // infinity's sign and the sign of a zero sum.
  localparam integer SPC_W = 4;
  // Stage register contents: stage 1 (larger and smaller significand,
  // exponent, exponent difference, sign, subtract), stage 2 (sum, exponent,
  // sign), stage 3 (significand, guard, sticky, exponent, sign, zero).
  localparam integer S1_W = 2 * SIG_W + 8 + 8 + 2 + SPC_W + TAG_W;
  localparam integer S2_W = SUM_W + 8 + 1 + SPC_W + TAG_W;
  localparam integer S3_W = SIG_W + 2 + EXP_W + 2 + SPC_W + TAG_W;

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
  wire              a_inf = (ea == EXP_MAX) & (in_a[22:0] == 23'd0);
  wire              b_inf = (eb == EXP_MAX) & (in_b[22:0] == 23'd0);
  wire              a_nan = (ea == EXP_MAX) & (in_a[22:0] != 23'd0);
  wire              b_nan = (eb == EXP_MAX) & (in_b[22:0] != 23'd0);
  // DAZ: the compare and swap use the raw magnitudes (an operand with a
  // zero exponent field is smaller than any other with a nonzero one, and
  // two of them give a zero sum either way); the fraction of a swapped
  // operand with a zero exponent field is then cleared with its hidden bit.
  wire              a_ge = (in_a[30:0] >= in_b[30:0]);
  wire [      30:0] mag_l = a_ge ? in_a[30:0] : in_b[30:0];
  wire [      30:0] mag_s = a_ge ? in_b[30:0] : in_a[30:0];
  wire              hid_l = (mag_l[30:23] != 8'd0);
  wire              hid_s = (mag_s[30:23] != 8'd0);
  wire [ SPC_W-1:0] spc_in;
  wire [  S1_W-1:0] s1_d;
  wire [  S1_W-1:0] s1_q;
  wire              s1_valid;

  // A zero or DAZ operand has a zero exponent field, so its significand is
  // zero and the exponent difference is the larger operand's exponent.
  assign spc_in = {
    a_nan | b_nan | (a_inf & b_inf & (in_a[31] ^ in_b[31])),
    a_inf | b_inf,
    a_inf ? in_a[31] : in_b[31],
    in_a[31] & in_b[31]
  };
  assign s1_d = {
    hid_l,
    mag_l[22:0] & {23{hid_l}},
    hid_s,
    mag_s[22:0] & {23{hid_s}},
    mag_l[30:23],
    mag_l[30:23] - mag_s[30:23],
    a_ge ? in_a[31] : in_b[31],
    in_a[31] ^ in_b[31],
    spc_in,
    in_tag
  };

  // Stage registers: valid is control state, the contents a datapath
  // register loaded with a valid operation, on a clock gated by that valid
  // (nh_cg_reg: no hold multiplexer). Without the register the stage's
  // outputs pass straight to the next stage.
  generate
    if (STAGE_REGS[0]) begin : g_s1_reg
      reg            valid_reg;
      wire [S1_W-1:0] data_reg;
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= in_valid;
        end
      end
      nh_cg_reg #(
          .W(S1_W)
      ) u_data_reg (
          .clk(clk),
          .en (in_valid),
          .d  (s1_d),
          .q  (data_reg)
      );
      assign s1_valid = valid_reg;
      assign s1_q     = data_reg;
    end else begin : g_s1_pass
      assign s1_valid = in_valid;
      assign s1_q     = s1_d;
    end
  endgenerate

  wire [ SIG_W-1:0] s1_sig_l = s1_q[S1_W-1-:SIG_W];
  wire [ SIG_W-1:0] s1_sig_s = s1_q[S1_W-1-SIG_W-:SIG_W];
  wire [       7:0] s1_exp = s1_q[S1_W-1-2*SIG_W-:8];
  wire [       7:0] s1_diff = s1_q[S1_W-1-2*SIG_W-8-:8];
  wire              s1_sign = s1_q[SPC_W+TAG_W+1];
  wire              s1_sub = s1_q[SPC_W+TAG_W];
  wire [ SPC_W-1:0] s1_spc = s1_q[TAG_W+:SPC_W];
  wire [ TAG_W-1:0] s1_tag = s1_q[0+:TAG_W];

  // -------------------------------------------------------------------------
  // Stage 2: align and add
  // -------------------------------------------------------------------------
  wire [       4:0] shamt = (s1_diff > 8'd31) ? 5'd31 : s1_diff[4:0];
  wire [ ALN_W-1:0] aligned = {s1_sig_s, {(ALN_W - SIG_W) {1'b0}}} >> shamt;
  wire [ EXT_W-1:0] ext_s = {aligned[ALN_W-1-:(EXT_W-1)], |aligned[31:0]};
  wire [ EXT_W-1:0] ext_l = {s1_sig_l, 3'b000};
  wire [ SUM_W-1:0] sum_next;
  // The larger magnitude minus the smaller is never negative, so the
  // subtract is the add of the complement plus one, without a carry out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              sum_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_add_bk #(
      .W(SUM_W)
  ) u_sig_add (
      .a ({1'b0, ext_l}),
      .b ({1'b0, ext_s} ^ {SUM_W{s1_sub}}),
      .ci(s1_sub),
      .s (sum_next),
      .co(sum_carry)
  );
  wire [  S2_W-1:0] s2_d = {sum_next, s1_exp, s1_sign, s1_spc, s1_tag};
  wire [  S2_W-1:0] s2_q;
  wire              s2_valid;

  generate
    if (STAGE_REGS[1]) begin : g_s2_reg
      reg            valid_reg;
      wire [S2_W-1:0] data_reg;
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= s1_valid;
        end
      end
      nh_cg_reg #(
          .W(S2_W)
      ) u_data_reg (
          .clk(clk),
          .en (s1_valid),
          .d  (s2_d),
          .q  (data_reg)
      );
      assign s2_valid = valid_reg;
      assign s2_q     = data_reg;
    end else begin : g_s2_pass
      assign s2_valid = s1_valid;
      assign s2_q     = s2_d;
    end
  endgenerate

  wire [ SUM_W-1:0] s2_sum = s2_q[S2_W-1-:SUM_W];
  wire [       7:0] s2_exp = s2_q[S2_W-1-SUM_W-:8];
  wire              s2_sign = s2_q[SPC_W+TAG_W];
  wire [ SPC_W-1:0] s2_spc = s2_q[TAG_W+:SPC_W];
  wire [ TAG_W-1:0] s2_tag = s2_q[0+:TAG_W];

  // -------------------------------------------------------------------------
  // Stage 3: normalise. A carry shifts right by one (its lost bit joins the
  // sticky); otherwise the leading one moves to the hidden-bit position.
  // Left shifts of two or more happen only when the operands were aligned
  // by at most one place, so no sticky bit is lost then.
  // -------------------------------------------------------------------------
  wire [       4:0] lz;
  wire              lz_all;
  wire [ EXT_W-1:0] norm = s2_sum[EXT_W-1:0] << lz;
  reg  [ SIG_W-1:0] sig_n;
  reg               guard_n;
  reg               sticky_n;
  reg  [ EXP_W-1:0] exp_n;

  nh_lzc #(
      .W(EXT_W)
  ) u_lzc (
      .in      (s2_sum[EXT_W-1:0]),
      .count   (lz),
      .all_zero(lz_all)
  );

  always @* begin
    if (s2_sum[SUM_W-1]) begin
      sig_n    = s2_sum[SUM_W-1-:SIG_W];
      guard_n  = s2_sum[3];
      sticky_n = |s2_sum[2:0];
      exp_n    = {2'b00, s2_exp} + 10'd1;
    end else begin
      sig_n    = norm[EXT_W-1-:SIG_W];
      guard_n  = norm[2];
      sticky_n = |norm[1:0];
      exp_n    = {2'b00, s2_exp} - {5'd0, lz};
    end
  end

  wire [S3_W-1:0] s3_d = {
    sig_n, guard_n, sticky_n, exp_n, s2_sign, lz_all & ~s2_sum[SUM_W-1], s2_spc, s2_tag
  };
  wire [S3_W-1:0] s3_q;
  wire            s3_valid;

  generate
    if (STAGE_REGS[2]) begin : g_s3_reg
      reg            valid_reg;
      wire [S3_W-1:0] data_reg;
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= s2_valid;
        end
      end
      nh_cg_reg #(
          .W(S3_W)
      ) u_data_reg (
          .clk(clk),
          .en (s2_valid),
          .d  (s3_d),
          .q  (data_reg)
      );
      assign s3_valid = valid_reg;
      assign s3_q     = data_reg;
    end else begin : g_s3_pass
      assign s3_valid = s2_valid;
      assign s3_q     = s3_d;
    end
  endgenerate

  wire [ SIG_W-1:0] s3_sig = s3_q[S3_W-1-:SIG_W];
  wire              s3_guard = s3_q[S3_W-1-SIG_W];
  wire              s3_sticky = s3_q[S3_W-2-SIG_W];
  wire [ EXP_W-1:0] s3_exp = s3_q[S3_W-3-SIG_W-:EXP_W];
  wire              s3_sign = s3_q[SPC_W+TAG_W+1];
  wire              s3_zero = s3_q[SPC_W+TAG_W];
  wire              s3_nan = s3_q[TAG_W+3];
  wire              s3_inf = s3_q[TAG_W+2];
  wire              s3_inf_sign = s3_q[TAG_W+1];
  wire              s3_zero_sign = s3_q[TAG_W];

  // -------------------------------------------------------------------------
  // Stage 4 (combinational): round to nearest even and the result cases. A
  // zero sum is exact cancellation or two zeros: +0 unless both were -0.
  // -------------------------------------------------------------------------
  wire              round_up = s3_guard & (s3_sticky | s3_sig[0]);
  wire [   SIG_W:0] sig_r;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              round_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_add_bk #(
      .W(SIG_W + 1)
  ) u_round_inc (
      .a ({1'b0, s3_sig}),
      .b ({(SIG_W + 1) {1'b0}}),
      .ci(round_up),
      .s (sig_r),
      .co(round_carry)
  );
  wire [ EXP_W-1:0] exp_r = s3_exp + {{(EXP_W - 1) {1'b0}}, sig_r[SIG_W]};
  wire [      22:0] frac_r = sig_r[SIG_W] ? 23'd0 : sig_r[22:0];
  wire              exp_over = ~exp_r[EXP_W-1] & (exp_r[EXP_W-2:0] >= {1'b0, EXP_MAX});
  wire              exp_under = exp_r[EXP_W-1] | (exp_r == {EXP_W{1'b0}});

  always @* begin
    if (s3_nan) begin
      out_sum = QNAN;
    end else if (s3_inf) begin
      out_sum = {s3_inf_sign, EXP_MAX, 23'd0};
    end else if (s3_zero) begin
      out_sum = {s3_zero_sign, 31'd0};
    end else if (exp_over) begin
      out_sum = {s3_sign, EXP_MAX, 23'd0};
    end else if (exp_under) begin
      out_sum = {s3_sign, 31'd0};
    end else begin
      out_sum = {s3_sign, exp_r[7:0], frac_r};
    end
  end

  assign out_valid = s3_valid;
  assign out_tag   = s3_q[0+:TAG_W];

endmodule
