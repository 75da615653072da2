// nh_vec_eng_ocfg: output configuration of a VEC command (VEC stream engine).
// Function: decodes, at acceptance, the output stage's constants of the
// command (as nh_vec_param forms them for a tile: zero point, saturation or
// REQUANT byte-clip bounds and the two thresholds), the FP8 output format
// (header OUT_F8 with OUT_FMT E4M3 or E5M2; stored as one-byte elements),
// the FP32 clip bounds with their order, and the transposed store's mode:
// whole words through the corner-turn buffer (CVT to REQUANT, EXP, RECIP or
// RSQRT whose rows are whole vectors and whose A and B vectors are whole
// beats) in row groups of 2^k_glg rows, else one element per word.
// Latency: the registers load with eng_load (the acceptance cycle) and hold
// until the next command. Handshakes: none.
`include "nh_defs.vh"

module nh_vec_eng_ocfg #(
    parameter integer VEC_LANES    = 32,
    parameter integer VEC_SP_LANES = 4
) (
    input wire clk,
    // Descriptor, sampled at acceptance
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`NH_DESC_W-1:0] cmd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire eng_load,
    // FP8 output {E5M2, FP8}
    output reg [1:0] k_f8,
    // Output stage: zero point, thresholds, bounds; FP32 clip
    output reg [7:0] k_zp,
    output reg [10:0] k_thr_hi,
    output reg [10:0] k_thr_lo,
    output reg [7:0] k_out_hi,
    output reg [7:0] k_out_lo,
    output reg k_clip,
    output reg [31:0] k_clip_lo,
    output reg [31:0] k_clip_hi,
    output reg k_clip_inv,
    // Transposed store, and of whole words in row groups of 2^k_glg rows
    output reg k_trans,
    output reg k_tct,
    output reg [1:0] k_glg
);

  localparam integer L = VEC_SP_LANES;
  localparam [15:0] VL_COLS = VEC_LANES[15:0];
  // The row group's slots: 2 NB32 beats of L words
  localparam integer NBT = VEC_LANES / L;

  generate
    if (NBT < 4 || VEC_LANES < 4 || VEC_LANES > 256) begin : g_param_check
      $fatal(1, "nh_vec_eng_ocfg: illegal VEC_LANES or VEC_SP_LANES");
    end
  endgenerate

  // Reserved bits and the other fields are nh_vec_cmd's and nh_vec_eng's
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] w1 = cmd_desc[1*32+:32];
  wire [31:0] w2 = cmd_desc[2*32+:32];
  wire [31:0] w3 = cmd_desc[3*32+:32];
  wire [31:0] w15 = cmd_desc[`NH_VEC_Q_WORD*32+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] d_op = w2[`NH_VEC_OP];
  wire [1:0] d_out_fmt = w2[`NH_VEC_OUT_FMT];
  wire d_clip_en = w2[`NH_VEC_CLIP_EN];
  wire d_rq = d_op == `NH_VOP_REQUANT;
  // FP8 output: a one-byte element (the INT8 size) of the floating-point
  // output stage; never on the attention operations (a descriptor error)
  wire d_f8 = w1[`NH_HDR_OUT_F8] && (d_op < `NH_VOP_ATT_P1);
  wire d_f8_e5 = d_out_fmt == `NH_OUT_F8_E5M2;

  // Output stage constants: values in the output's signedness, 10 bits;
  // thresholds 2 * (HI - ZP) + 1 and 2 * (LO - ZP) - 1; LO above HI yields
  // HI (upper threshold least value). REQUANT clips with the byte bounds;
  // every other OP saturates only.
  localparam integer THR_W = 11;
  localparam integer OV_W = THR_W - 1;
  localparam [THR_W-1:0] THR_MIN = {1'b1, {(THR_W - 1) {1'b0}}};
  localparam [OV_W-1:0] SAT_LO_S = -128;
  localparam [OV_W-1:0] SAT_HI_S = 127;
  localparam [OV_W-1:0] SAT_LO_U = 0;
  localparam [OV_W-1:0] SAT_HI_U = 255;
  wire d_osgn = w2[`NH_VEC_OUT_SIGNED];
  wire [7:0] d_zp8 = w15[`NH_VEC_OUT_ZP];
  wire [7:0] d_qlo8 = w15[`NH_VEC_QCLIP_LO];
  wire [7:0] d_qhi8 = w15[`NH_VEC_QCLIP_HI];
  wire [OV_W-1:0] d_zp = {{(OV_W - 8) {d_osgn && d_zp8[7]}}, d_zp8};
  wire [OV_W-1:0] d_qlo = {{(OV_W - 8) {d_osgn && d_qlo8[7]}}, d_qlo8};
  wire [OV_W-1:0] d_qhi = {{(OV_W - 8) {d_osgn && d_qhi8[7]}}, d_qhi8};
  wire d_qclip = d_rq && d_clip_en;
  wire [OV_W-1:0] d_lo = d_qclip ? d_qlo : (d_osgn ? SAT_LO_S : SAT_LO_U);
  wire [OV_W-1:0] d_hi = d_qclip ? d_qhi : (d_osgn ? SAT_HI_S : SAT_HI_U);
  wire d_inv = $signed(d_lo) > $signed(d_hi);
  wire [OV_W-1:0] d_hi_diff = d_hi - d_zp;
  wire [OV_W-1:0] d_lo_diff = d_lo + ~d_zp;

  // FP32 clip bounds: zero exponent fields are zeros; CLIP_LO above CLIP_HI
  // (neither NaN) is precomputed for the lanes' second compare.
  wire [31:0] d_clo = cmd_desc[`NH_VEC_CLIP_LO_WORD*32+:32];
  wire [31:0] d_chi = cmd_desc[`NH_VEC_CLIP_HI_WORD*32+:32];
  wire [31:0] d_clo_z = (d_clo[30:23] == 8'd0) ? {d_clo[31], 31'd0} : d_clo;
  wire [31:0] d_chi_z = (d_chi[30:23] == 8'd0) ? {d_chi[31], 31'd0} : d_chi;
  wire d_clo_nan = (d_clo_z[30:23] == 8'hFF) && (d_clo_z[22:0] != 23'd0);
  wire d_chi_nan = (d_chi_z[30:23] == 8'hFF) && (d_chi_z[22:0] != 23'd0);
  wire [31:0] d_key_lo = d_clo_z[31] ? ~d_clo_z : {1'b1, d_clo_z[30:0]};
  wire [31:0] d_key_hi = d_chi_z[31] ? ~d_chi_z : {1'b1, d_chi_z[30:0]};

  // Transposed store of whole words: rows in groups of GR = 8 / size (INT8:
  // at most NBT, the slots of a transposed group)
  localparam [1:0] GLG8 = (NBT >= 8) ? 2'd3 : 2'd2;
  localparam OK1 = VEC_LANES >= 8 * L;
  localparam OK2 = 2 * VEC_LANES >= 8 * L;
  // SILU and GELU keep one element per word: their items hold the operand
  // FIFOs' entries (16) until their last pass, and a group's vectors before
  // its last would cost no slot to bound them.
  wire d_fn = (d_op == `NH_VOP_EXP) || (d_op == `NH_VOP_RECIP) || (d_op == `NH_VOP_RSQRT);
  wire d_ew = (d_op <= `NH_VOP_REQUANT) || d_fn;
  wire [1:0] d_a_fmt = w2[`NH_VEC_A_FMT];
  wire [1:0] d_b_fmt = w2[`NH_VEC_B_FMT];
  wire d_a_ok = (d_a_fmt == `NH_VF_INT8) ? OK1 : ((d_a_fmt == `NH_VF_BF16) ? OK2 : 1'b1);
  wire d_b_ok = (d_b_fmt == `NH_VF_INT8) ? OK1 : ((d_b_fmt == `NH_VF_BF16) ? OK2 : 1'b1);
  wire d_b_used = (d_op == `NH_VOP_ADD) || (d_op == `NH_VOP_MUL);
  wire d_whole = (w3[`NH_VEC_COLS] & (VL_COLS - 16'd1)) == 16'd0;
  wire d_tct = w2[`NH_VEC_TRANSPOSE] && d_ew && d_whole && d_a_ok && (d_b_ok || !d_b_used);
  wire [1:0] d_glg = ((d_out_fmt == `NH_VF_INT8) || d_f8) ? GLG8 :
      ((d_out_fmt == `NH_VF_BF16) ? 2'd2 : 2'd1);

  always @(posedge clk) begin
    if (eng_load) begin
      k_f8 <= {d_f8 && d_f8_e5, d_f8};
      k_zp <= d_zp8;
      k_thr_hi <= d_inv ? THR_MIN : {d_hi_diff, 1'b1};
      k_thr_lo <= {d_lo_diff, 1'b1};
      k_out_hi <= d_hi[7:0];
      k_out_lo <= d_lo[7:0];
      k_clip <= d_clip_en && !d_rq;
      k_clip_lo <= d_clo;
      k_clip_hi <= d_chi;
      k_clip_inv <= !d_clo_nan && !d_chi_nan && (d_key_lo > d_key_hi);
      k_trans <= w2[`NH_VEC_TRANSPOSE];
      k_tct <= d_tct;
      k_glg <= d_glg;
    end
  end

endmodule
