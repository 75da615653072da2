// nh_vec_eng_kfld: command fields and constants of the VEC stream engine.
// Function: samples a VEC descriptor at its acceptance (eng_load): the
// operation, the operand formats and signs, B's mode, the sizes, the word
// addresses and strides of A, B, C and P (a row operation walks A a second
// time in B's reader), scale and bias, and the command constants (path,
// output format, function code, operation flags, one-vector rows), and
// holds nh_vec_eng_ocfg (output stage constants, FP32 clip, transposed
// store's mode). Every output is sampled at eng_load and held until the
// next eng_load.
// Latency: outputs valid in the cycle after eng_load. Handshakes: none.
// Reset: none needed; every output is written at eng_load before a walk
// starts (eng_start comes in the next cycle).
`include "nh_defs.vh"

module nh_vec_eng_kfld #(
    parameter integer VEC_LANES    = 32,
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    // Derived width (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128)
) (
    input wire clk,
    // Descriptor, sampled at eng_load (the reserved bits are nh_vec_cmd's)
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`NH_DESC_W-1:0] cmd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire eng_load,
    // Operation, operand formats and signs, B in row mode, P per column
    output reg [7:0] op_reg,
    output reg [1:0] a_fmt_reg,
    output reg [1:0] b_fmt_reg,
    output reg a_sgn_reg,
    output reg b_sgn_reg,
    output reg b_row_reg,
    output reg pcol_reg,
    // Sizes; every row is one vector
    output reg [15:0] rows_reg,
    output reg [15:0] cols_reg,
    output reg one_reg,
    // Word addresses and strides of the operands and of C
    output reg [WADDR_W-1:0] a_word_reg,
    output reg [WADDR_W-1:0] a_stride_reg,
    output reg [WADDR_W-1:0] b_word_reg,
    output reg [WADDR_W-1:0] b_stride_reg,
    output reg [WADDR_W-1:0] c_word_reg,
    output reg [WADDR_W-1:0] c_stride_reg,
    output reg [WADDR_W-1:0] p_word_reg,
    // Scale and bias words (AFFINE; the row operations' 1/N and epsilon)
    output reg [31:0] scale_reg,
    output reg [31:0] bias_reg,
    // Command constants: path, output format, function and operation flags
    output reg k_vf,
    output reg k_pass,
    output reg k_rq,
    output reg k_red,
    output reg k_rmax,
    output reg k_row,
    output reg [1:0] k_fmt,
    output reg k_fn,
    output reg [`NH_FNU_FN_W-1:0] k_fnc,
    output reg k_silu,
    output reg k_gelu,
    output reg k_smax,
    output reg k_lnorm,
    // Output stage constants, FP32 clip, transposed store (nh_vec_eng_ocfg)
    output wire [1:0] k_f8,
    output wire [7:0] k_zp,
    output wire [10:0] k_thr_hi,
    output wire [10:0] k_thr_lo,
    output wire [7:0] k_out_hi,
    output wire [7:0] k_out_lo,
    output wire k_clip,
    output wire [31:0] k_clip_lo,
    output wire [31:0] k_clip_hi,
    output wire k_clip_inv,
    output wire k_trans,
    output wire k_tct,
    output wire [1:0] k_glg
);

  localparam integer VL = VEC_LANES;
  localparam [15:0] VL_COLS = VL[15:0];

  generate
    if (WADDR_W != $clog2(SPAD_KB * 128) || VEC_LANES < 4) begin : g_param_check
      $fatal(1, "nh_vec_eng_kfld: illegal lane or scratchpad parameters");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Command fields, sampled at acceptance
  // -------------------------------------------------------------------------
  // The reserved bits are nh_vec_cmd's
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] w2 = cmd_desc[2*32+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] w3 = cmd_desc[3*32+:32];
  wire [7:0] d_op = w2[`NH_VEC_OP];
  wire [1:0] d_out_fmt = w2[`NH_VEC_OUT_FMT];
  // An FP8 output (header OUT_F8) is stored as one-byte elements
  wire d_out_f8 = cmd_desc[32+`NH_HDR_OUT_F8];
  wire d_clip_en = w2[`NH_VEC_CLIP_EN];
  wire d_rq = d_op == `NH_VOP_REQUANT;
  wire d_mp = (d_op == `NH_VOP_SILU) || (d_op == `NH_VOP_GELU);
  wire d_fn = (d_op == `NH_VOP_EXP) || (d_op == `NH_VOP_RECIP) || (d_op == `NH_VOP_RSQRT) ||
      d_mp;
  wire d_red = (d_op == `NH_VOP_RMAX) || (d_op == `NH_VOP_RSUM);
  wire d_row = (d_op == `NH_VOP_SOFTMAX) || (d_op == `NH_VOP_LAYERNORM);
  // The word itself is stored (a NaN keeps its payload): CVT, RMAX and RSUM
  // to FP32 without the clip
  // ATT_P1 items (nh_vec_att) store raw 32-bit words the same way.
  // ATT_P1 (scores, states) and ATT_IMP (DELTA's sums) store raw words
  wire d_att_p1 = (d_op == `NH_VOP_ATT_P1) || (d_op == `NH_VOP_ATT_IMP);
  wire d_pass = (((d_op == `NH_VOP_CVT) || d_red) && (d_out_fmt == `NH_VF_FP32) && !d_clip_en) ||
      d_att_p1;

  always @(posedge clk) begin
    if (eng_load) begin
      op_reg <= d_op;
      a_fmt_reg <= w2[`NH_VEC_A_FMT];
      // The row operations walk A a second time in B's reader: pass 1
      b_fmt_reg <= d_row ? w2[`NH_VEC_A_FMT] : w2[`NH_VEC_B_FMT];
      a_sgn_reg <= w2[`NH_VEC_A_SIGNED];
      b_sgn_reg <= d_row ? w2[`NH_VEC_A_SIGNED] : w2[`NH_VEC_B_SIGNED];
      b_row_reg <= !d_row && (w2[`NH_VEC_B_MODE] == `NH_VB_ROW);
      pcol_reg <= w2[`NH_VEC_PCOL];
      rows_reg <= w3[`NH_VEC_ROWS];
      cols_reg <= w3[`NH_VEC_COLS];
      a_word_reg <= cmd_desc[`NH_VEC_A_ADDR_WORD*32+3+:WADDR_W];
      a_stride_reg <= cmd_desc[`NH_VEC_A_STRIDE_WORD*32+3+:WADDR_W];
      b_word_reg <= d_row ? cmd_desc[`NH_VEC_A_ADDR_WORD*32+3+:WADDR_W] :
          cmd_desc[`NH_VEC_B_ADDR_WORD*32+3+:WADDR_W];
      b_stride_reg <= d_row ? cmd_desc[`NH_VEC_A_STRIDE_WORD*32+3+:WADDR_W] :
          cmd_desc[`NH_VEC_B_STRIDE_WORD*32+3+:WADDR_W];
      one_reg <= w3[`NH_VEC_COLS] <= VL_COLS;
      c_word_reg <= cmd_desc[`NH_VEC_C_ADDR_WORD*32+3+:WADDR_W];
      c_stride_reg <= cmd_desc[`NH_VEC_C_STRIDE_WORD*32+3+:WADDR_W];
      p_word_reg <= cmd_desc[`NH_VEC_P_ADDR_WORD*32+3+:WADDR_W];
      scale_reg <= cmd_desc[`NH_VEC_SCALE_WORD*32+:32];
      bias_reg <= cmd_desc[`NH_VEC_BIAS_WORD*32+:32];
    end
  end

  // Output stage constants, FP32 clip and the transposed store's mode
  nh_vec_eng_ocfg #(
      .VEC_LANES   (VEC_LANES),
      .VEC_SP_LANES(VEC_SP_LANES)
  ) u_ocfg (
      .clk       (clk),
      .cmd_desc  (cmd_desc),
      .eng_load  (eng_load),
      .k_f8      (k_f8),
      .k_zp      (k_zp),
      .k_thr_hi  (k_thr_hi),
      .k_thr_lo  (k_thr_lo),
      .k_out_hi  (k_out_hi),
      .k_out_lo  (k_out_lo),
      .k_clip    (k_clip),
      .k_clip_lo (k_clip_lo),
      .k_clip_hi (k_clip_hi),
      .k_clip_inv(k_clip_inv),
      .k_trans   (k_trans),
      .k_tct     (k_tct),
      .k_glg     (k_glg)
  );

  always @(posedge clk) begin
    if (eng_load) begin
      k_vf <= !d_rq && !d_pass;
      k_red <= d_red;
      k_rmax <= d_op == `NH_VOP_RMAX;
      k_pass <= d_pass;
      k_rq <= d_rq;
      k_fmt <= d_att_p1 ? `NH_VF_FP32 : (d_out_f8 ? `NH_VF_INT8 : d_out_fmt);
      k_fn <= d_fn;
      k_fnc <= (d_op == `NH_VOP_EXP) ? `NH_FNU_EXP :
          ((d_op == `NH_VOP_RECIP) ? `NH_FNU_RECIP : `NH_FNU_RSQRT);
      k_silu <= d_op == `NH_VOP_SILU;
      k_gelu <= d_op == `NH_VOP_GELU;
      k_smax <= d_op == `NH_VOP_SOFTMAX;
      k_lnorm <= d_op == `NH_VOP_LAYERNORM;
      k_row <= d_row;
    end
  end

endmodule
