// nh_opseq_cmd: command intake of the operand sequencer.
// Function: accepts an ARRAY descriptor in the idle state, checks its fields
// in the acceptance cycle (chk: one bit per failed check, the info field of
// the NH_FLT_DESC event), registers the fields that the tile loop, the
// k-step loop, the operand sides and the emitter use, and forms the stride
// products SH*A_stride, SW*C_PITCH, DH*A_stride, DW*C_PITCH and
// C_PITCH*B_stride with five shift-and-add units. A BF16 command is run as
// byte steps: its K (MATMUL) or C (CONV) is registered doubled, so every
// address formula holds in bytes. An FP8 command (f8) keeps K or C in
// elements (one byte each, the INT8 walk) and the BF16 checks. The command
// states and the fields of MATMUL words 13 to 15 are listed below the ports.
// Latency: tile_go pulses at most 17 cycles after acceptance; the next
// command is accepted in the cycle after run_done or derr_taken.
// Handshakes: cmd_valid/cmd_ready (ready in the idle state without abort);
// every output field is held from acceptance until the next acceptance.
// Abort (flush): returns to idle; the fields are not cleared.
`include "nh_defs.vh"

module nh_opseq_cmd #(
    parameter integer BA_W  = 19,
    parameter integer CHK_W = 12,
    // Slots per ROW group of the A and B sides: both sides are paced when
    // their slot counts per group are equal
    parameter integer A_ROW_SLOTS = 8,
    parameter integer B_ROW_SLOTS = 8,
    // Array columns: the head size of a column head mask is a multiple
    parameter integer ARRAY_COLS  = 16
) (
    // Clock, reset and abort flush
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  flush,
    // Issue port
    input  wire                  cmd_valid,
    output wire                  cmd_ready,
    input  wire [`NH_DESC_W-1:0] cmd_desc,
    output wire                  accept,
    output wire                  cmd_err,
    output wire [     CHK_W-1:0] chk,
    output wire                  busy,
    // Keep-list header (nh_opseq_klhdr): read done, COUNT above the rows
    input  wire                  kl_done,
    input  wire                  kl_err,
    output wire                  late_derr,
    // BF16 record check failed at a column block's start (datapath), reads
    // outstanding; the early end of the command
    input  wire                  zb_fail,
    input  wire                  rd_outstanding,
    output wire                  run_derr,
    output wire                  drop,
    // Command state
    input  wire                  run_done,
    input  wire                  derr_taken,
    output wire                  tile_go,
    output wire                  in_run,
    output wire                  in_derr,
    // Command fields
    output reg                   conv,
    output reg                   dw,
    output reg                   bf16,
    // FP8 A and B: E4M3, or E5M2 with f8_e5
    output reg                   f8,
    output reg                   f8_e5,
    output reg                   i4,
    output reg                   a_signed,
    output reg                   b_signed,
    output reg                   a_kmajor,
    output reg                   b_kmajor,
    output reg                   pace,
    output reg                   pace_lead,
    // MATMUL mode word: grouped columns, A nibble plane (1 high, signed; 2
    // low, unsigned), transposed output, k-steps per group
    output reg                   grouped,
    output reg  [           1:0] a_plane,
    output reg                   c_trans,
    output reg  [          15:0] group_k,
    // Grouped A K-major per group (A_GKMAJOR) with the byte step between
    // groups, groups of B a B stride apart (B_GSTRIDE), skipped groups
    output reg                   a_gkmajor,
    output reg  [      BA_W-1:0] a_gstride,
    output reg                   b_gstride,
    output reg  [          15:0] group_skip,
    // INT32 partial added by the drain (ACC_C): base and stride
    output reg                   acc_en,
    output reg  [      BA_W-1:0] acc_base,
    output reg  [      BA_W-1:0] acc_stride,
    output reg  [           1:0] out_shift,
    output reg  [           7:0] a_zp,
    output reg  [      BA_W-1:0] a_base,
    output reg  [      BA_W-1:0] b_base,
    output reg  [      BA_W-1:0] c_base,
    output reg  [      BA_W-1:0] p_base,
    output reg  [      BA_W-1:0] a_stride,
    output reg  [      BA_W-1:0] b_stride,
    output reg  [      BA_W-1:0] c_stride,
    output reg  [      BA_W-1:0] img_stride,
    output wire [      BA_W-1:0] c_pitch,
    output reg  [          15:0] dim_m,
    output reg  [          15:0] dim_n,
    output reg  [          15:0] dim_k,
    output reg  [          15:0] dim_batch,
    output reg  [          15:0] dim_oh,
    output reg  [          15:0] dim_ow,
    output reg  [           3:0] dim_kh,
    output reg  [           3:0] dim_kw,
    // Stride products (valid from tile_go until the next acceptance)
    output wire [      BA_W-1:0] sh_as,
    output wire [      BA_W-1:0] sw_cp,
    output wire [      BA_W-1:0] dh_as,
    output wire [      BA_W-1:0] dw_cp,
    output wire [      BA_W-1:0] cp_bs
);

  // Command states: idle, setup (products, keep-list header), run (tiles until
  // run_done), drop (the datapath cleared after a BF16 record with a nonzero B
  // zero point, zb_fail: run_derr, check bit 4), descriptor error (one tile
  // information entry until derr_taken); a keep-list COUNT above the row count
  // (check bit 9) and a GROUPED MATMUL whose K differs from N*GROUP_K (check bit
  // 11) are found in setup (late_derr). MATMUL word 13 is the mode word
  // (GROUPED, A_PLANE, C_TRANS, A_GKMAJOR, B_GSTRIDE, ACC_C, FP_PATH, IMP_HEAD,
  // GROUP_K); with GROUPED, word 14 holds GROUP_SKIP and A_GSTRIDE, word 15 ACC,
  // word 3 ACC_STRIDE; with IMP_HEAD and without GROUPED, word 14 bits 7:0
  // hold IMP_HIDX.

  // Command states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_SETUP = 3'd1;
  localparam [2:0] S_RUN = 3'd2;
  localparam [2:0] S_DERR = 3'd3;
  localparam [2:0] S_DROP = 3'd4;
  // Descriptor checks: bit positions of the NH_FLT_DESC event's info field
  localparam integer CHK_OPCODE = 0;
  localparam integer CHK_ALIGN = 1;
  localparam integer CHK_PITCH = 2;
  localparam integer CHK_ZERO = 3;
  localparam integer CHK_IN_FMT = 4;
  localparam integer CHK_SPARSE = 5;
  localparam integer CHK_OUT_FMT = 6;
  localparam integer CHK_DW_N = 7;
  localparam integer CHK_RSVD = 8;
  localparam integer CHK_KL = 9;
  localparam integer CHK_MODE = 10;
  localparam integer CHK_GK = 11;
  localparam integer CHK_NUM = 12;
  // MATMUL mode word (word 13) fields
  localparam integer MODE_GROUPED = 0;
  localparam integer MODE_A_PLANE_LO = 1;
  localparam integer MODE_C_TRANS = 3;
  localparam integer MODE_A_GKMAJOR = 4;
  localparam integer MODE_B_GSTRIDE = 5;
  localparam integer MODE_ACC_C = 6;
  localparam integer MODE_IMP_HEAD = 8;
  localparam integer MODE_RSVD_LO = 9;
  localparam integer MODE_RSVD_HI = 15;
  localparam integer MODE_GROUP_K_LO = 16;
  localparam [1:0] PLANE_RSVD = 2'd3;
  // Kernel word fields that must be nonzero for CONV and DWCONV
  localparam integer KERN_FIELDS = 6;
  localparam integer SMUL_NUM = 6;
  // ROW groups of eight k-steps take eight slots on both sides: paced
  localparam ROW_PACE = (A_ROW_SLOTS == B_ROW_SLOTS) && (A_ROW_SLOTS >= 8);
  localparam [15:0] COLS_MASK = ARRAY_COLS[15:0] - 16'd1;
  // INT4 weights: a column block is 2*ARRAY_COLS channels
  localparam [15:0] COLS2_MASK = {ARRAY_COLS[14:0], 1'b0} - 16'd1;

  generate
    if (CHK_W != CHK_NUM || BA_W < 8 || BA_W > 32) begin : g_check_params
      $fatal(1, "nh_opseq_cmd: CHK_W must be 12 and BA_W in 8..32");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Descriptor fields and checks (combinational on cmd_desc)
  // -------------------------------------------------------------------------
  wire [      31:0] w0 = cmd_desc[`NH_DW(0)];
  wire [      31:0] w1 = cmd_desc[`NH_DW(1)];
  wire [      31:0] w2 = cmd_desc[`NH_DW(`NH_AR_FLAGS_WORD)];
  wire [      31:0] w3 = cmd_desc[`NH_DW(`NH_AR_CLIP_WORD)];
  wire [      31:0] w4 = cmd_desc[`NH_DW(`NH_AR_A_ADDR_WORD)];
  wire [      31:0] w5 = cmd_desc[`NH_DW(`NH_AR_B_ADDR_WORD)];
  wire [      31:0] w6 = cmd_desc[`NH_DW(`NH_AR_C_ADDR_WORD)];
  wire [      31:0] w7 = cmd_desc[`NH_DW(`NH_AR_P_ADDR_WORD)];
  wire [      31:0] w8 = cmd_desc[`NH_DW(`NH_AR_A_STRIDE_WORD)];
  wire [      31:0] w9 = cmd_desc[`NH_DW(`NH_AR_B_STRIDE_WORD)];
  wire [      31:0] w10 = cmd_desc[`NH_DW(`NH_AR_C_STRIDE_WORD)];
  wire [      31:0] w11 = cmd_desc[`NH_DW(`NH_AR_DIM0_WORD)];
  wire [      31:0] w12 = cmd_desc[`NH_DW(`NH_AR_DIM1_WORD)];
  wire [      31:0] w13 = cmd_desc[`NH_DW(`NH_AR_KERN_WORD)];
  wire [      31:0] w14 = cmd_desc[`NH_DW(`NH_AR_OUT_WORD)];
  wire [      31:0] w15 = cmd_desc[`NH_DW(`NH_AR_IMG_WORD)];
  wire [`NH_OP_W-1:0] d_op = w0[`NH_HDR_OPCODE];
  wire d_mm = (d_op == `NH_OP_MATMUL);
  wire d_cv = (d_op == `NH_OP_CONV);
  wire d_dw = (d_op == `NH_OP_DWCONV);
  wire d_conv = d_cv | d_dw;
  wire d_a_kmajor = d_mm & w2[`NH_AR_A_KMAJOR];
  wire d_b_kmajor = ~d_dw & w2[`NH_AR_B_KMAJOR];
  wire [      15:0] d_pitch = w3[`NH_AR_C_PITCH];
  wire [      15:0] d_n = w11[`NH_AR_N];
  wire [      15:0] d_k = w12[`NH_AR_K];
  wire [      15:0] d_head_n = w14[`NH_AR_HEAD_N];
  wire [      15:0] d_head_k = w14[`NH_AR_HEAD_K];
  // BF16 (every ARRAY opcode and layout): elements of two
  // bytes, no zero points, K or C below 2^15 so that the byte count fits.
  // FP8 (E4M3, E5M2): one byte per element, the BF16 checks and modes.
  wire              d_bf16 = (w2[`NH_AR_IN_FMT] == `NH_FMT_BF16);
  wire              d_f8e5 = (w2[`NH_AR_IN_FMT] == `NH_FMT_FP8E5M2);
  wire              d_f8 = (w2[`NH_AR_IN_FMT] == `NH_FMT_FP8E4M3) | d_f8e5;
  wire              d_fpin = d_bf16 | d_f8;
  wire              d_fp_bad = d_fpin & ((w2[`NH_AR_A_ZP] != 8'd0) | w2[`NH_AR_A_SIGNED] |
      w2[`NH_AR_B_SIGNED] | d_k[15]);
  wire [      15:0] d_kb = d_bf16 ? {d_k[14:0], 1'b0} : d_k;
  // INT4 weights: not with GROUPED (whose B is an activation) or a nibble
  // plane; with HM_N a block of 2*ARRAY_COLS channels lies in one head.
  wire              d_i4 = (w2[`NH_AR_IN_FMT] == `NH_FMT_INT4);
  // FP8 output (header OUT_F8): OUT_FMT E4M3 or E5M2, 2 and 3 reserved
  wire              d_out_f8 = w1[`NH_HDR_OUT_F8];
  wire              d_f8_fmt_bad = d_out_f8 & (w2[`NH_AR_OUT_FMT] != `NH_OUT_F8_E4M3) &
      (w2[`NH_AR_OUT_FMT] != `NH_OUT_F8_E5M2);
  // log2 of the output element size: INT8 and FP8 1 byte, BF16 2, INT32 and
  // FP32 4
  reg  [       1:0] out_shift_d;

  always @* begin
    case (w2[`NH_AR_OUT_FMT])
      `NH_OUT_INT8: out_shift_d = 2'd0;
      `NH_OUT_BF16: out_shift_d = 2'd1;
      default:      out_shift_d = 2'd2;
    endcase
    if (d_out_f8) begin
      out_shift_d = 2'd0;
    end
  end
  wire [      23:0] d_kern = w13[23:0];
  // MATMUL mode word (CONV and DWCONV keep the kernel fields in word 13)
  wire              d_grouped = d_mm & w13[MODE_GROUPED];
  wire [       1:0] d_plane = d_mm ? w13[MODE_A_PLANE_LO+:2] : 2'd0;
  wire              d_c_trans = d_mm & w13[MODE_C_TRANS];
  wire [      15:0] d_group_k = d_mm ? w13[MODE_GROUP_K_LO+:16] : 16'd0;
  // Attention extensions (GROUPED only, except FP_PATH): word 14 is
  // GROUP_SKIP and A_GSTRIDE, word 15 ACC and word 3 bits 31:16 ACC_STRIDE.
  wire              d_a_gk = d_mm & w13[MODE_A_GKMAJOR];
  wire              d_b_gs = d_mm & w13[MODE_B_GSTRIDE];
  wire              d_acc_c = d_mm & w13[MODE_ACC_C];
  wire              d_imp_head = d_mm & w13[MODE_IMP_HEAD];
  wire [      15:0] d_a_gstride = w14[31:16];
  wire [      15:0] d_acc_stride = w3[31:16];
  // A_GKMAJOR: A_GSTRIDE is a byte step between the groups' row vectors,
  // which must start on whole words as every A address (alignment check).
  wire              d_ext_align = d_grouped & ((d_a_gk & (|d_a_gstride[2:0])) |
      (d_acc_c & ((|w15[2:0]) | (|d_acc_stride[2:0]))));
  // GROUPED-only bits without GROUPED; A_GSTRIDE without A_GKMAJOR;
  // A_GKMAJOR with a nibble plane. ACC_C needs INT8 input, which GROUPED
  // already requires. IMP_HEAD without GROUPED (every column to head
  // IMP_HIDX): word 14 bits 31:8 zero, no HM_N or HM_K, and not INT4 (whose
  // two entries per tile interleave the column blocks).
  wire              d_imp_one_bad = ~d_grouped & d_imp_head & ((|w14[31:8]) | d_i4 |
      w2[`NH_AR_HM_N] | w2[`NH_AR_HM_K]);
  wire              d_ext_bad = d_mm & ((~d_grouped & (d_a_gk | d_b_gs | d_acc_c)) |
      (d_grouped & ~d_a_gk & (d_a_gstride != 16'd0)) | (d_a_gk & (d_plane != 2'd0)) |
      (d_acc_c & d_fpin) | d_imp_one_bad);
  wire              d_mode_rsvd = d_mm & ((|w13[MODE_RSVD_HI:MODE_RSVD_LO]) |
      (d_plane == PLANE_RSVD));
  // A nibble plane: no A zero point, row-major A, INT8. GROUPED: a nonzero
  // GROUP_K, row-major A, INT8, no HM_N or HM_K; GROUP_K only with GROUPED.
  wire              d_mode_bad = ((d_plane != 2'd0) & ((w2[`NH_AR_A_ZP] != 8'd0) |
      w2[`NH_AR_A_KMAJOR] | d_fpin)) |
      (d_grouped & ((d_group_k == 16'd0) | w2[`NH_AR_A_KMAJOR] | d_fpin | w2[`NH_AR_HM_N] |
                    w2[`NH_AR_HM_K])) | (~d_grouped & (d_group_k != 16'd0)) | d_ext_bad;
  reg  [CHK_NUM-1:0] chk_v;
  integer q;

  always @* begin
    chk_v = {CHK_NUM{1'b0}};
    chk_v[CHK_OPCODE] = ~(d_mm | d_conv);
    chk_v[CHK_ALIGN] = (|w4[2:0]) | (|w5[2:0]) | (|w6[2:0]) | (|w7[2:0]) | (|w8[2:0]) |
        (|w9[2:0]) | (|w10[2:0]) | (d_conv & (|w15[2:0])) | d_ext_align;
    chk_v[CHK_PITCH] = d_conv & ((|d_pitch[2:0]) | ({1'b0, d_pitch} < {d_bf16 & d_k[15], d_kb}));
    chk_v[CHK_ZERO] = (d_n == 16'd0) | (d_k == 16'd0) |
        (d_mm & (w11[`NH_AR_M] == 16'd0)) |
        (d_conv & ((w12[`NH_AR_BATCH] == 16'd0) | (w14[`NH_AR_OH] == 16'd0) |
                   (w14[`NH_AR_OW] == 16'd0)));
    for (q = 0; q < KERN_FIELDS; q = q + 1) begin
      if (d_conv && d_kern[q*4+:4] == 4'd0) begin
        chk_v[CHK_ZERO] = 1'b1;
      end
    end
    chk_v[CHK_IN_FMT] = ((w2[`NH_AR_IN_FMT] != `NH_FMT_INT8) & ~d_bf16 & ~d_i4 & ~d_f8) |
        d_fp_bad;
    chk_v[CHK_SPARSE] = w2[`NH_AR_SPARSE];
    // Without OUT_F8 every OUT_FMT code is defined (BF16 and FP32 take the
    // vector unit's floating-point output path); with it, E4M3 and E5M2.
    chk_v[CHK_OUT_FMT] = d_f8_fmt_bad;
    chk_v[CHK_DW_N] = d_dw & (d_n != d_k);
    // Keep-list flags: KL_TOKENS or KL_HEADS only with KL_EN; KL_HEADS only on
    // a MATMUL and with HM_N or HM_K, HM_N only with KL_HEADS and a HEAD_N
    // that is a nonzero multiple of ARRAY_COLS, HM_K only with KL_HEADS and a
    // HEAD_K that is a nonzero multiple of 8.
    // A GROUPED MATMUL takes KL_HEADS as a mask of its columns (one head per
    // column) without HM_N or HM_K.
    chk_v[CHK_RSVD] = (d_conv & (|w13[31:24])) | d_mode_rsvd |
        ((w1[`NH_HDR_KL_TOKENS] | w1[`NH_HDR_KL_HEADS]) & ~w1[`NH_HDR_KL_EN]) |
        (w1[`NH_HDR_KL_HEADS] & (d_conv | ~(w2[`NH_AR_HM_N] | w2[`NH_AR_HM_K] | d_grouped))) |
        (w2[`NH_AR_HM_N] & (~w1[`NH_HDR_KL_HEADS] | d_conv | (d_head_n == 16'd0) |
                            ((d_head_n & COLS_MASK) != 16'd0))) |
        (w2[`NH_AR_HM_K] & (~w1[`NH_HDR_KL_HEADS] | d_conv | (d_head_k == 16'd0) |
                            (d_head_k[2:0] != 3'd0))) |
        (d_i4 & w2[`NH_AR_HM_N] & ((d_head_n & COLS2_MASK) != 16'd0));
    chk_v[CHK_MODE] = d_mode_bad | (d_i4 & (d_grouped | (d_plane != 2'd0)));
    // Found in setup (late_derr)
    chk_v[CHK_GK] = 1'b0;
  end

  // -------------------------------------------------------------------------
  // Command state
  // -------------------------------------------------------------------------
  reg  [        2:0] state_reg;
  reg  [        2:0] state_next;
  reg                setup_wait_reg;
  reg                busy_reg;
  reg  [       15:0] pitch16_reg;
  reg  [        3:0] sh_reg;
  reg  [        3:0] sw_reg;
  reg  [        3:0] dh_reg;
  reg  [        3:0] dwl_reg;
  wire [BA_W+16-1:0] pitch_wide;
  wire [SMUL_NUM-1:0] smul_done;
  wire               setup_done;
  wire [       31:0] gk_prod;
  wire               gk_err;

  assign accept  = cmd_valid & cmd_ready;
  assign cmd_err = |chk_v;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (accept) begin
          state_next = cmd_err ? S_DERR : S_SETUP;
        end
      end
      S_SETUP: begin
        if (setup_done) begin
          state_next = (kl_err || gk_err) ? S_DERR : S_RUN;
        end
      end
      S_RUN: begin
        if (run_done) begin
          state_next = S_IDLE;
        end else if (zb_fail) begin
          state_next = S_DROP;
        end
      end
      // The datapath is cleared while the reads of the ended command return
      // (their responses are dropped), so nothing of it survives into the
      // descriptor error entry or the next command.
      S_DROP: begin
        if (!rd_outstanding) begin
          state_next = S_DERR;
        end
      end
      default: begin
        if (derr_taken) begin
          state_next = S_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg      <= S_IDLE;
      setup_wait_reg <= 1'b0;
    end else begin
      state_reg      <= state_next;
      setup_wait_reg <= accept & ~cmd_err;
    end
  end

  // busy is registered: high from the cycle after acceptance until the cycle
  // after the command's last tile information entry was pushed.
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
    end else begin
      busy_reg <= (state_next != S_IDLE) & ~flush;
    end
  end

  // -------------------------------------------------------------------------
  // Registered command fields
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (accept) begin
      conv      <= d_conv;
      dw        <= d_dw;
      bf16      <= d_bf16;
      f8        <= d_f8;
      f8_e5     <= d_f8e5;
      i4        <= d_i4;
      a_signed  <= w2[`NH_AR_A_SIGNED];
      b_signed  <= w2[`NH_AR_B_SIGNED];
      a_kmajor  <= d_a_kmajor;
      b_kmajor  <= d_b_kmajor;
      // Paced sides issue their slots together, so the bank schedule of two
      // fully used sides holds. DWCONV (BCAST B) is never paced, and neither
      // are sides of different kinds or ROW sides that do not need every
      // cycle (fewer than eight slots per group of eight k-steps): such
      // sides take their grants independently and absorb a conflict.
      pace      <= ~d_dw & ~d_grouped & (d_a_kmajor == d_b_kmajor) & (d_a_kmajor | ROW_PACE);
      // Paced ROW sides with a row stride that is a multiple of 512 bytes
      // (64 words: the rows of one word column fall in at most four banks)
      // run with the B side one group ahead, so that a slot's A and B reads
      // are in different word columns and therefore in different banks.
      pace_lead <= ~d_dw & ~d_grouped & ~d_a_kmajor & ~d_b_kmajor & ROW_PACE &
          ((w8[8:3] == 6'd0) | (w9[8:3] == 6'd0));
      out_shift <= out_shift_d;
      a_zp      <= w2[`NH_AR_A_ZP];
      grouped   <= d_grouped;
      a_plane   <= d_plane;
      c_trans   <= d_c_trans;
      group_k   <= d_group_k;
      a_gkmajor <= d_grouped & d_a_gk;
      b_gstride <= d_grouped & d_b_gs;
      acc_en    <= d_grouped & d_acc_c;
      // GROUP_SKIP and A_GSTRIDE share word 14 with HEAD_N and HEAD_K, which
      // a GROUPED MATMUL does not use.
      group_skip <= d_grouped ? w14[15:0] : 16'd0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      a_base     <= w4[BA_W-1:0];
      b_base     <= w5[BA_W-1:0];
      c_base     <= w6[BA_W-1:0];
      p_base     <= w7[BA_W-1:0];
      a_stride   <= w8[BA_W-1:0];
      b_stride   <= w9[BA_W-1:0];
      c_stride   <= w10[BA_W-1:0];
      img_stride <= w15[BA_W-1:0];
      acc_base   <= w15[BA_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      pitch16_reg <= d_pitch;
      dim_m       <= w11[`NH_AR_M];
      dim_n       <= d_n;
      dim_k       <= d_kb;
      dim_batch   <= w12[`NH_AR_BATCH];
      dim_oh      <= w14[`NH_AR_OH];
      dim_ow      <= w14[`NH_AR_OW];
      dim_kh      <= w13[`NH_AR_KH];
      dim_kw      <= w13[`NH_AR_KW];
      sh_reg      <= w13[`NH_AR_SH];
      sw_reg      <= w13[`NH_AR_SW];
      dh_reg      <= w13[`NH_AR_DH];
      dwl_reg     <= w13[`NH_AR_DW];
    end
  end

  // Byte steps of 16 bits widened (or cut) to the scratchpad address width.
  wire [BA_W+16-1:0] a_gstride_wide = {{BA_W{1'b0}}, (d_grouped & d_a_gk) ? d_a_gstride : 16'd0};
  wire [BA_W+16-1:0] acc_stride_wide = {{BA_W{1'b0}}, d_acc_stride};

  always @(posedge clk) begin
    if (accept) begin
      a_gstride  <= a_gstride_wide[BA_W-1:0];
      acc_stride <= acc_stride_wide[BA_W-1:0];
    end
  end

  // The pixel pitch is 16 bits; addresses wrap modulo the scratchpad size.
  assign pitch_wide = {{BA_W{1'b0}}, pitch16_reg};
  assign c_pitch    = pitch_wide[BA_W-1:0];

  // -------------------------------------------------------------------------
  // Setup: stride products by shift and add, all five in parallel
  // -------------------------------------------------------------------------
  // The stride and dilation factors are 4-bit fields, so their multipliers
  // are 4 bits wide (the cycle count depends on the factor's value only).
  nh_opseq_smul #(
      .AW(BA_W),
      .MW(4)
  ) u_mul_sh_as (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  (a_stride),
      .mplier (sh_reg),
      .done   (smul_done[0]),
      .product(sh_as)
  );

  nh_opseq_smul #(
      .AW(BA_W),
      .MW(4)
  ) u_mul_sw_cp (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  (c_pitch),
      .mplier (sw_reg),
      .done   (smul_done[1]),
      .product(sw_cp)
  );

  nh_opseq_smul #(
      .AW(BA_W),
      .MW(4)
  ) u_mul_dh_as (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  (a_stride),
      .mplier (dh_reg),
      .done   (smul_done[2]),
      .product(dh_as)
  );

  nh_opseq_smul #(
      .AW(BA_W),
      .MW(4)
  ) u_mul_dw_cp (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  (c_pitch),
      .mplier (dwl_reg),
      .done   (smul_done[3]),
      .product(dw_cp)
  );

  nh_opseq_smul #(
      .AW(BA_W),
      .MW(16)
  ) u_mul_cp_bs (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  (b_stride),
      .mplier (pitch16_reg),
      .done   (smul_done[4]),
      .product(cp_bs)
  );

  // GROUPED: N*GROUP_K must equal K (32-bit product, so no wrap hides a
  // difference).
  nh_opseq_smul #(
      .AW(32),
      .MW(16)
  ) u_mul_gk (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  ({16'd0, dim_n}),
      .mplier (group_k),
      .done   (smul_done[5]),
      .product(gk_prod)
  );

  assign gk_err     = grouped & (gk_prod != {16'd0, dim_k});
  assign setup_done = (state_reg == S_SETUP) & ~setup_wait_reg & (&smul_done) & kl_done;

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign cmd_ready = (state_reg == S_IDLE) & ~flush;
  assign chk       = late_derr ? (({{(CHK_NUM - 1) {1'b0}}, kl_err} << CHK_KL) |
      ({{(CHK_NUM - 1) {1'b0}}, gk_err} << CHK_GK)) :
      (run_derr ? ({{(CHK_NUM - 1) {1'b0}}, 1'b1} << CHK_IN_FMT) : chk_v);
  assign busy      = busy_reg;
  assign tile_go   = setup_done & ~kl_err & ~gk_err;
  assign late_derr = setup_done & (kl_err | gk_err);
  assign in_run    = (state_reg == S_RUN);
  assign in_derr   = (state_reg == S_DERR);
  assign run_derr  = (state_reg == S_RUN) & zb_fail;
  assign drop      = (state_reg == S_DROP);

  // Header fields of the command processor, the job id (registered by the
  // tile information block) and address bits above the scratchpad size are
  // not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = (^cmd_desc) ^ (^pitch_wide) ^ (^w0) ^ (^w1) ^ (^w4) ^ (^w5) ^ (^w6) ^ (^w7) ^
      (^w8) ^ (^w9) ^ (^w10) ^ (^w15) ^ (^w2) ^ (^w3) ^ (^a_gstride_wide) ^ (^acc_stride_wide);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
