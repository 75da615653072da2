// nh_opseq: operand sequencer, the ARRAY engine's issue port.
// Function: accepts MATMUL, CONV and DWCONV descriptors, checks their fields
// (an illegal one yields one tile information entry with ti_desc_err and
// ti_last and an NH_FLT_DESC event), computes the command's stride products
// by shift and add, then walks output tiles (nh_opseq_tile) and k-step
// groups (nh_opseq_kloop), fetches A and B through the OPA and OPB lanes
// into double-buffered corner-turn registers (nh_opseq_fetch) and emits
// skewed, zero-point corrected operands into the array (nh_opseq_emit).
// Tile information goes to the vector unit in tile order through a FIFO;
// the command's last entry waits until every operand read has returned, so
// a poisoned word anywhere in the command sets its ti_poison.
// Latency: setup (at most 16 cycles), the first tile walk and the first
// group's load: 62 cycles from acceptance to the first k-step in macrocell.
// Handshakes: cmd_valid/cmd_ready; ti_valid/ti_ready; scratchpad lanes as in
// the specification; one bank credit per accumulator bank (credit_ret).
// Abort: drops all work, issues no read, pushes no tile information and
// raises quiesced when no read is outstanding.
`include "nh_defs.vh"

module nh_opseq #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32,
    parameter integer SPAD_KB    = 512,
    parameter integer OPA_LANES  = 4,
    parameter integer OPB_LANES  = 2
) (
    // Clock and reset
    input  wire                                     clk,
    input  wire                                     rst,
    // ARRAY engine issue port (completion is issued by the vector unit)
    input  wire                                     cmd_valid,
    output wire                                     cmd_ready,
    input  wire [                  `NH_DESC_W-1:0]  cmd_desc,
    input  wire [                             3:0]  cmd_tag,
    output wire                                     busy,
    output wire                                     progress,
    input  wire                                     abort_req,
    output wire                                     quiesced,
    // Scratchpad client OPA (A operand)
    output wire [                   OPA_LANES-1:0]  opa_req_valid,
    input  wire [                   OPA_LANES-1:0]  opa_req_ready,
    output wire [                   OPA_LANES-1:0]  opa_req_write,
    output wire [OPA_LANES*($clog2(SPAD_KB*128))-1:0] opa_req_addr,
    output wire [                OPA_LANES*64-1:0]  opa_req_wdata,
    output wire [                 OPA_LANES*8-1:0]  opa_req_wmask,
    input  wire [                   OPA_LANES-1:0]  opa_rsp_valid,
    input  wire [                OPA_LANES*64-1:0]  opa_rsp_rdata,
    input  wire [                   OPA_LANES-1:0]  opa_rsp_poison,
    // Scratchpad client OPB (B operand and B zero points)
    output wire [                   OPB_LANES-1:0]  opb_req_valid,
    input  wire [                   OPB_LANES-1:0]  opb_req_ready,
    output wire [                   OPB_LANES-1:0]  opb_req_write,
    output wire [OPB_LANES*($clog2(SPAD_KB*128))-1:0] opb_req_addr,
    output wire [                OPB_LANES*64-1:0]  opb_req_wdata,
    output wire [                 OPB_LANES*8-1:0]  opb_req_wmask,
    input  wire [                   OPB_LANES-1:0]  opb_rsp_valid,
    input  wire [                OPB_LANES*64-1:0]  opb_rsp_rdata,
    input  wire [                   OPB_LANES-1:0]  opb_rsp_poison,
    // Fault events
    output wire                                     flt_valid,
    output wire [                   `NH_FLT_W-1:0]  flt_src,
    output wire [                             7:0]  flt_job,
    output wire [              `NH_FLT_INFO_W-1:0]  flt_info,
    // Tile information to the vector unit
    output wire                                     ti_valid,
    input  wire                                     ti_ready,
    output wire [     $clog2(SPAD_KB*128)+3-1:0]    ti_c_addr,
    output wire [     $clog2(SPAD_KB*128)+3-1:0]    ti_c_stride,
    output wire [     $clog2(SPAD_KB*128)+3-1:0]    ti_p_addr,
    output wire [          $clog2(ARRAY_ROWS+1)-1:0] ti_rows,
    output wire [          $clog2(ARRAY_COLS+1)-1:0] ti_cols,
    output wire [                             1:0]  ti_out_fmt,
    output wire                                     ti_out_signed,
    output wire                                     ti_bias_en,
    output wire                                     ti_clip_en,
    output wire [                             7:0]  ti_out_zp,
    output wire [                             7:0]  ti_clip_lo,
    output wire [                             7:0]  ti_clip_hi,
    output wire                                     ti_last,
    output wire                                     ti_poison,
    output wire [                             7:0]  ti_job,
    output wire                                     ti_desc_err,
    // Array edge (skewed operands and k-step flags)
    output wire [                ARRAY_ROWS*9-1:0]  arr_a,
    output wire [                  ARRAY_ROWS-1:0]  arr_a_valid,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_valid,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_first,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_last,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_bank,
    output wire [                ARRAY_COLS*9-1:0]  arr_b,
    output wire [                  ARRAY_COLS-1:0]  arr_b_valid,
    // Bank credit from the accumulator drain
    input  wire                                     credit_ret
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer WA_W = $clog2(SPAD_KB * 128);
  localparam integer BA_W = WA_W + 3;
  localparam integer OPD_W = 9;
  localparam integer RCNT_W = $clog2(ROWS + 1);
  localparam integer CCNT_W = $clog2(COLS + 1);
  localparam integer TI_W = 3 * BA_W + RCNT_W + CCNT_W + 2 + 3 + 24 + 2 + 8 + 1;
  localparam integer TI_DEPTH = 4;
  localparam integer OPA_EXP = (ROWS >= 8) ? ROWS / 8 : 1;
  localparam integer OPB_EXP = (COLS >= 8) ? COLS / 8 : 1;
  // Command states
  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_SETUP = 2'd1;
  localparam [1:0] S_RUN = 2'd2;
  localparam [1:0] S_DERR = 2'd3;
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
  localparam integer CHK_W = 9;

  generate
    if (ROWS < 4 || COLS < 4 || (ROWS & (ROWS - 1)) != 0 || (COLS & (COLS - 1)) != 0 ||
        VEC_LANES < COLS || (VEC_LANES % COLS) != 0 || (ROWS % (VEC_LANES / COLS)) != 0 ||
        OPA_LANES != OPA_EXP || OPB_LANES != OPB_EXP || SPAD_KB < 1 ||
        (SPAD_KB & (SPAD_KB - 1)) != 0) begin : g_check_params
      $fatal(1, "nh_opseq: illegal ARRAY_ROWS, ARRAY_COLS, VEC_LANES, SPAD_KB or lane counts");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Descriptor fields and checks
  // -------------------------------------------------------------------------
  wire [31:0] w0 = cmd_desc[`NH_DW(0)];
  wire [31:0] w2 = cmd_desc[`NH_DW(`NH_AR_FLAGS_WORD)];
  wire [31:0] w3 = cmd_desc[`NH_DW(`NH_AR_CLIP_WORD)];
  wire [31:0] w4 = cmd_desc[`NH_DW(`NH_AR_A_ADDR_WORD)];
  wire [31:0] w5 = cmd_desc[`NH_DW(`NH_AR_B_ADDR_WORD)];
  wire [31:0] w6 = cmd_desc[`NH_DW(`NH_AR_C_ADDR_WORD)];
  wire [31:0] w7 = cmd_desc[`NH_DW(`NH_AR_P_ADDR_WORD)];
  wire [31:0] w8 = cmd_desc[`NH_DW(`NH_AR_A_STRIDE_WORD)];
  wire [31:0] w9 = cmd_desc[`NH_DW(`NH_AR_B_STRIDE_WORD)];
  wire [31:0] w10 = cmd_desc[`NH_DW(`NH_AR_C_STRIDE_WORD)];
  wire [31:0] w11 = cmd_desc[`NH_DW(`NH_AR_DIM0_WORD)];
  wire [31:0] w12 = cmd_desc[`NH_DW(`NH_AR_DIM1_WORD)];
  wire [31:0] w13 = cmd_desc[`NH_DW(`NH_AR_KERN_WORD)];
  wire [31:0] w14 = cmd_desc[`NH_DW(`NH_AR_OUT_WORD)];
  wire [31:0] w15 = cmd_desc[`NH_DW(`NH_AR_IMG_WORD)];
  wire [`NH_OP_W-1:0] d_op = w0[`NH_HDR_OPCODE];
  wire d_mm = (d_op == `NH_OP_MATMUL);
  wire d_cv = (d_op == `NH_OP_CONV);
  wire d_dw = (d_op == `NH_OP_DWCONV);
  wire d_conv = d_cv | d_dw;
  wire [15:0] d_pitch = w3[`NH_AR_C_PITCH];
  wire [15:0] d_n = w11[`NH_AR_N];
  wire [15:0] d_k = w12[`NH_AR_K];
  wire [23:0] d_kern = w13[23:0];
  reg [CHK_W-1:0] chk;
  integer q;

  always @* begin
    chk = {CHK_W{1'b0}};
    chk[CHK_OPCODE] = ~(d_mm | d_conv);
    chk[CHK_ALIGN] = (|w4[2:0]) | (|w5[2:0]) | (|w6[2:0]) | (|w7[2:0]) | (|w8[2:0]) |
        (|w9[2:0]) | (|w10[2:0]) | (d_conv & (|w15[2:0]));
    chk[CHK_PITCH] = d_conv & ((|d_pitch[2:0]) | (d_pitch < d_k));
    chk[CHK_ZERO] = (d_n == 16'd0) | (d_k == 16'd0) |
        (d_mm & (w11[`NH_AR_M] == 16'd0)) |
        (d_conv & ((w12[`NH_AR_BATCH] == 16'd0) | (w14[`NH_AR_OH] == 16'd0) |
                   (w14[`NH_AR_OW] == 16'd0)));
    for (q = 0; q < 6; q = q + 1) begin
      if (d_conv && d_kern[q*4+:4] == 4'd0) begin
        chk[CHK_ZERO] = 1'b1;
      end
    end
    chk[CHK_IN_FMT] = (w2[`NH_AR_IN_FMT] != `NH_FMT_INT8);
    chk[CHK_SPARSE] = w2[`NH_AR_SPARSE];
    chk[CHK_OUT_FMT] = (w2[`NH_AR_OUT_FMT] != `NH_OUT_INT8) &
        (w2[`NH_AR_OUT_FMT] != `NH_OUT_INT32);
    chk[CHK_DW_N] = d_dw & (d_n != d_k);
    chk[CHK_RSVD] = (|w2[15:14]) | (d_conv & (|w13[31:24]));
  end

  // -------------------------------------------------------------------------
  // Command state and registered command fields
  // -------------------------------------------------------------------------
  reg  [           1:0] state_reg;
  reg  [           1:0] state_next;
  reg  [           7:0] job_reg;
  reg                   conv_reg;
  reg                   dw_reg;
  reg                   a_signed_reg;
  reg                   b_signed_reg;
  reg                   a_kmajor_reg;
  reg                   b_kmajor_reg;
  reg  [           1:0] out_fmt_reg;
  reg                   out_signed_reg;
  reg                   bias_en_reg;
  reg                   clip_en_reg;
  reg  [           7:0] a_zp_reg;
  reg  [           7:0] out_zp_reg;
  reg  [           7:0] clip_lo_reg;
  reg  [           7:0] clip_hi_reg;
  reg  [      BA_W-1:0] a_base_reg;
  reg  [      BA_W-1:0] b_base_reg;
  reg  [      BA_W-1:0] c_base_reg;
  reg  [      BA_W-1:0] p_base_reg;
  reg  [      BA_W-1:0] a_stride_reg;
  reg  [      BA_W-1:0] b_stride_reg;
  reg  [      BA_W-1:0] c_stride_reg;
  reg  [      BA_W-1:0] img_stride_reg;
  reg  [          15:0] pitch16_reg;
  wire [   BA_W+16-1:0] pitch_wide;
  wire [      BA_W-1:0] pitch_reg;
  reg  [          15:0] m_reg;
  reg  [          15:0] n_reg;
  reg  [          15:0] k_reg;
  reg  [          15:0] batch_reg;
  reg  [          15:0] oh_reg;
  reg  [          15:0] ow_reg;
  reg  [           3:0] kh_reg;
  reg  [           3:0] kw_reg;
  reg  [           3:0] sh_reg;
  reg  [           3:0] sw_reg;
  reg  [           3:0] dh_reg;
  reg  [           3:0] dwl_reg;
  reg                   setup_wait_reg;
  reg                   pace_reg;
  reg                   poison_reg;
  reg                   hold_valid_reg;
  reg  [    RCNT_W-1:0] hold_rows_reg;
  reg  [    CCNT_W-1:0] hold_cols_reg;
  reg  [      BA_W-1:0] hold_c_addr_reg;
  reg  [      BA_W-1:0] hold_p_addr_reg;
  wire                  accept;
  wire                  cmd_err;
  wire                  flush;
  wire                  setup_done;
  wire                  run_done;
  wire                  tile_go;
  wire                  ti_fifo_ready;

  assign flush      = abort_req;
  assign pitch_wide = {{BA_W{1'b0}}, pitch16_reg};
  assign pitch_reg  = pitch_wide[BA_W-1:0];
  assign accept  = cmd_valid & cmd_ready;
  assign cmd_err = |chk;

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
          state_next = S_RUN;
        end
      end
      S_RUN: begin
        if (run_done) begin
          state_next = S_IDLE;
        end
      end
      default: begin
        if (ti_fifo_ready) begin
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

  always @(posedge clk) begin
    if (accept) begin
      job_reg        <= w0[`NH_HDR_JOB];
      conv_reg       <= d_conv;
      dw_reg         <= d_dw;
      a_signed_reg   <= w2[`NH_AR_A_SIGNED];
      b_signed_reg   <= w2[`NH_AR_B_SIGNED];
      a_kmajor_reg   <= d_mm & w2[`NH_AR_A_KMAJOR];
      pace_reg       <= ~d_dw & ((d_mm & w2[`NH_AR_A_KMAJOR]) == w2[`NH_AR_B_KMAJOR]) &
          ((d_mm & w2[`NH_AR_A_KMAJOR]) | (ROWS / OPA_LANES == COLS / OPB_LANES));
      b_kmajor_reg   <= ~d_dw & w2[`NH_AR_B_KMAJOR];
      out_fmt_reg    <= w2[`NH_AR_OUT_FMT];
      out_signed_reg <= w2[`NH_AR_OUT_SIGNED];
      bias_en_reg    <= w2[`NH_AR_BIAS_EN];
      clip_en_reg    <= w2[`NH_AR_CLIP_EN];
      a_zp_reg       <= w2[`NH_AR_A_ZP];
      out_zp_reg     <= w2[`NH_AR_OUT_ZP];
      clip_lo_reg    <= w3[`NH_AR_CLIP_LO];
      clip_hi_reg    <= w3[`NH_AR_CLIP_HI];
      a_base_reg     <= w4[BA_W-1:0];
      b_base_reg     <= w5[BA_W-1:0];
      c_base_reg     <= w6[BA_W-1:0];
      p_base_reg     <= w7[BA_W-1:0];
      a_stride_reg   <= w8[BA_W-1:0];
      b_stride_reg   <= w9[BA_W-1:0];
      c_stride_reg   <= w10[BA_W-1:0];
      img_stride_reg <= w15[BA_W-1:0];
      pitch16_reg    <= d_pitch;
      m_reg          <= w11[`NH_AR_M];
      n_reg          <= d_n;
      k_reg          <= d_k;
      batch_reg      <= w12[`NH_AR_BATCH];
      oh_reg         <= w14[`NH_AR_OH];
      ow_reg         <= w14[`NH_AR_OW];
      kh_reg         <= w13[`NH_AR_KH];
      kw_reg         <= w13[`NH_AR_KW];
      sh_reg         <= w13[`NH_AR_SH];
      sw_reg         <= w13[`NH_AR_SW];
      dh_reg         <= w13[`NH_AR_DH];
      dwl_reg        <= w13[`NH_AR_DW];
    end
  end

  // -------------------------------------------------------------------------
  // Setup: stride products by shift and add
  // -------------------------------------------------------------------------
  wire [BA_W-1:0] sh_as;
  wire [BA_W-1:0] sw_cp;
  wire [BA_W-1:0] dh_as;
  wire [BA_W-1:0] dw_cp;
  wire [BA_W-1:0] cp_bs;
  wire [     4:0] smul_done;

  nh_opseq_smul #(
      .AW(BA_W),
      .MW(16)
  ) u_mul_sh_as (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  (a_stride_reg),
      .mplier ({12'd0, sh_reg}),
      .done   (smul_done[0]),
      .product(sh_as)
  );

  nh_opseq_smul #(
      .AW(BA_W),
      .MW(16)
  ) u_mul_sw_cp (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  (pitch_reg),
      .mplier ({12'd0, sw_reg}),
      .done   (smul_done[1]),
      .product(sw_cp)
  );

  nh_opseq_smul #(
      .AW(BA_W),
      .MW(16)
  ) u_mul_dh_as (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  (a_stride_reg),
      .mplier ({12'd0, dh_reg}),
      .done   (smul_done[2]),
      .product(dh_as)
  );

  nh_opseq_smul #(
      .AW(BA_W),
      .MW(16)
  ) u_mul_dw_cp (
      .clk    (clk),
      .rst    (rst),
      .start  (setup_wait_reg),
      .mcand  (pitch_reg),
      .mplier ({12'd0, dwl_reg}),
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
      .mcand  (b_stride_reg),
      .mplier (pitch16_reg),
      .done   (smul_done[4]),
      .product(cp_bs)
  );

  assign setup_done = (state_reg == S_SETUP) & ~setup_wait_reg & (&smul_done);
  assign tile_go    = setup_done;

  // -------------------------------------------------------------------------
  // Tile loop, k-step loop, operand sides and emitter
  // -------------------------------------------------------------------------
  wire                     tile_done;
  wire                     ta_wr_valid;
  wire                     ta_wr_sel;
  wire [$clog2(ROWS)-1:0]  ta_wr_idx;
  wire [        BA_W-1:0]  ta_wr_addr;
  wire                     tb_wr_valid;
  wire                     tb_wr_sel;
  wire [$clog2(COLS)-1:0]  tb_wr_idx;
  wire [        BA_W-1:0]  tb_wr_addr;
  wire                     rel_a_valid;
  wire                     rel_a_sel;
  wire                     rel_b_valid;
  wire                     rel_b_sel;
  wire                     t_valid;
  wire                     t_ready;
  wire                     t_sel;
  wire [      RCNT_W-1:0]  t_rows;
  wire [      CCNT_W-1:0]  t_cols;
  wire [              15:0] t_n0;
  wire [        BA_W-1:0]  t_a_mbase;
  wire [        BA_W-1:0]  t_b_nbase;
  wire [        BA_W-1:0]  t_p_nbase;
  wire [        BA_W-1:0]  t_c_addr;
  wire                     t_last;
  wire                     t_block_first;

  nh_opseq_tile #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .BA_W      (BA_W)
  ) u_tile (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .start        (tile_go),
      .conv         (conv_reg),
      .out_int32    (out_fmt_reg == `NH_OUT_INT32),
      .a_base       (a_base_reg),
      .b_base       (b_base_reg),
      .c_base       (c_base_reg),
      .p_base       (p_base_reg),
      .a_stride     (a_stride_reg),
      .b_stride     (b_stride_reg),
      .c_stride     (c_stride_reg),
      .img_stride   (img_stride_reg),
      .sh_as        (sh_as),
      .sw_cp        (sw_cp),
      .dim_m        (m_reg),
      .dim_n        (n_reg),
      .dim_batch    (batch_reg),
      .dim_oh       (oh_reg),
      .dim_ow       (ow_reg),
      .done         (tile_done),
      .ta_wr_valid  (ta_wr_valid),
      .ta_wr_sel    (ta_wr_sel),
      .ta_wr_idx    (ta_wr_idx),
      .ta_wr_addr   (ta_wr_addr),
      .tb_wr_valid  (tb_wr_valid),
      .tb_wr_sel    (tb_wr_sel),
      .tb_wr_idx    (tb_wr_idx),
      .tb_wr_addr   (tb_wr_addr),
      .rel_a_valid  (rel_a_valid),
      .rel_a_sel    (rel_a_sel),
      .rel_b_valid  (rel_b_valid),
      .rel_b_sel    (rel_b_sel),
      .t_valid      (t_valid),
      .t_ready      (t_ready),
      .t_sel        (t_sel),
      .t_rows       (t_rows),
      .t_cols       (t_cols),
      .t_n0         (t_n0),
      .t_a_mbase    (t_a_mbase),
      .t_b_nbase    (t_b_nbase),
      .t_p_nbase    (t_p_nbase),
      .t_c_addr     (t_c_addr),
      .t_last       (t_last),
      .t_block_first(t_block_first)
  );

  wire                    kloop_idle;
  wire                    ga_valid;
  wire                    ga_ready;
  wire [             1:0] ga_kind;
  wire [        BA_W-1:0] ga_goff;
  wire [             3:0] ga_len;
  wire [             2:0] ga_sb;
  wire [      RCNT_W-1:0] ga_lines;
  wire                    ga_tsel;
  wire                    ga_last;
  wire                    gb_valid;
  wire                    gb_ready;
  wire [             1:0] gb_kind;
  wire [        BA_W-1:0] gb_goff;
  wire [             3:0] gb_len;
  wire [             2:0] gb_sb;
  wire [      CCNT_W-1:0] gb_lines;
  wire                    gb_tsel;
  wire                    gb_last;
  wire                    ge_valid;
  wire                    ge_ready;
  wire [             2:0] ge_sb;
  wire [             3:0] ge_len;
  wire [$clog2(COLS)-1:0] ge_cb;
  wire                    ge_tfirst;
  wire                    ge_tlast;
  wire [      RCNT_W-1:0] ge_rows;
  wire [      CCNT_W-1:0] ge_cols;
  wire [        BA_W-1:0] ge_c_addr;
  wire [        BA_W-1:0] ge_p_addr;
  wire                    ge_cmd_last;
  wire                    ge_block_first;

  nh_opseq_kloop #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .BA_W      (BA_W)
  ) u_kloop (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .conv          (conv_reg),
      .dw            (dw_reg),
      .a_kmajor      (a_kmajor_reg),
      .b_kmajor      (b_kmajor_reg),
      .dim_k         (k_reg),
      .dim_kh        (kh_reg),
      .dim_kw        (kw_reg),
      .b_base        (b_base_reg),
      .b_stride      (b_stride_reg),
      .c_pitch       (pitch_reg),
      .dh_as         (dh_as),
      .dw_cp         (dw_cp),
      .cp_bs         (cp_bs),
      .as8           ({a_stride_reg[BA_W-4:0], 3'b000}),
      .bs8           ({b_stride_reg[BA_W-4:0], 3'b000}),
      .idle          (kloop_idle),
      .t_valid       (t_valid),
      .t_ready       (t_ready),
      .t_sel         (t_sel),
      .t_rows        (t_rows),
      .t_cols        (t_cols),
      .t_n0          (t_n0),
      .t_a_mbase     (t_a_mbase),
      .t_b_nbase     (t_b_nbase),
      .t_p_nbase     (t_p_nbase),
      .t_c_addr      (t_c_addr),
      .t_last        (t_last),
      .t_block_first (t_block_first),
      .ga_valid      (ga_valid),
      .ga_ready      (ga_ready),
      .ga_kind       (ga_kind),
      .ga_goff       (ga_goff),
      .ga_len        (ga_len),
      .ga_sb         (ga_sb),
      .ga_lines      (ga_lines),
      .ga_tsel       (ga_tsel),
      .ga_last       (ga_last),
      .gb_valid      (gb_valid),
      .gb_ready      (gb_ready),
      .gb_kind       (gb_kind),
      .gb_goff       (gb_goff),
      .gb_len        (gb_len),
      .gb_sb         (gb_sb),
      .gb_lines      (gb_lines),
      .gb_tsel       (gb_tsel),
      .gb_last       (gb_last),
      .ge_valid      (ge_valid),
      .ge_ready      (ge_ready),
      .ge_sb         (ge_sb),
      .ge_len        (ge_len),
      .ge_cb         (ge_cb),
      .ge_tfirst     (ge_tfirst),
      .ge_tlast      (ge_tlast),
      .ge_rows       (ge_rows),
      .ge_cols       (ge_cols),
      .ge_c_addr     (ge_c_addr),
      .ge_p_addr     (ge_p_addr),
      .ge_cmd_last   (ge_cmd_last),
      .ge_block_first(ge_block_first)
  );

  wire [        2:0] emit_e;
  wire               release_cur;
  wire               a_cur_valid;
  wire [ROWS*8-1:0]  a_bytes;
  wire               b_cur_valid;
  wire [COLS*8-1:0]  b_bytes;
  wire [ROWS*8-1:0]  a_zb_unused;
  wire               a_zb_full;
  wire [COLS*8-1:0]  zb_next;
  wire               zb_full;
  wire               zb_take;
  wire               a_poison_valid;
  wire [  BA_W-1:0]  a_poison_addr;
  wire               b_poison_valid;
  wire [  BA_W-1:0]  b_poison_addr;
  wire               a_idle;
  wire               b_idle;
  wire               a_outstanding;
  wire               b_outstanding;
  wire               a_progress;
  wire               b_progress;
  wire               a_self_ok;
  wire               a_self_zp;
  wire               b_self_ok;
  wire               b_self_zp;

  nh_opseq_fetch #(
      .LINES(ROWS),
      .LANES(OPA_LANES),
      .BA_W (BA_W)
  ) u_fetch_a (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .tbl_wr_valid (ta_wr_valid),
      .tbl_wr_sel   (ta_wr_sel),
      .tbl_wr_idx   (ta_wr_idx),
      .tbl_wr_addr  (ta_wr_addr),
      .tbl_rel_valid(rel_a_valid),
      .tbl_rel_sel  (rel_a_sel),
      .g_valid      (ga_valid),
      .g_ready      (ga_ready),
      .g_kind       (ga_kind),
      .g_goff       (ga_goff),
      .g_len        (ga_len),
      .g_sb         (ga_sb),
      .g_lines      (ga_lines),
      .g_tsel       (ga_tsel),
      .g_last       (ga_last),
      .slot_step    (a_stride_reg),
      .pace_en      (pace_reg),
      .peer_ok      (b_self_ok),
      .peer_zp      (b_self_zp),
      .self_ok      (a_self_ok),
      .self_zp      (a_self_zp),
      .req_valid    (opa_req_valid),
      .req_ready    (opa_req_ready),
      .req_addr     (opa_req_addr),
      .rsp_valid    (opa_rsp_valid),
      .rsp_rdata    (opa_rsp_rdata),
      .rsp_poison   (opa_rsp_poison),
      .emit_e       (emit_e),
      .emit_bytes   (a_bytes),
      .cur_valid    (a_cur_valid),
      .release_cur  (release_cur),
      .zb_next      (a_zb_unused),
      .zb_full      (a_zb_full),
      .zb_take      (1'b0),
      .poison_valid (a_poison_valid),
      .poison_addr  (a_poison_addr),
      .idle         (a_idle),
      .outstanding  (a_outstanding),
      .progress     (a_progress)
  );

  nh_opseq_fetch #(
      .LINES    (COLS),
      .LANES    (OPB_LANES),
      .BA_W     (BA_W),
      .ROW_ORDER(1)
  ) u_fetch_b (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .tbl_wr_valid (tb_wr_valid),
      .tbl_wr_sel   (tb_wr_sel),
      .tbl_wr_idx   (tb_wr_idx),
      .tbl_wr_addr  (tb_wr_addr),
      .tbl_rel_valid(rel_b_valid),
      .tbl_rel_sel  (rel_b_sel),
      .g_valid      (gb_valid),
      .g_ready      (gb_ready),
      .g_kind       (gb_kind),
      .g_goff       (gb_goff),
      .g_len        (gb_len),
      .g_sb         (gb_sb),
      .g_lines      (gb_lines),
      .g_tsel       (gb_tsel),
      .g_last       (gb_last),
      .slot_step    (b_stride_reg),
      .pace_en      (pace_reg),
      .peer_ok      (a_self_ok),
      .peer_zp      (a_self_zp),
      .self_ok      (b_self_ok),
      .self_zp      (b_self_zp),
      .req_valid    (opb_req_valid),
      .req_ready    (opb_req_ready),
      .req_addr     (opb_req_addr),
      .rsp_valid    (opb_rsp_valid),
      .rsp_rdata    (opb_rsp_rdata),
      .rsp_poison   (opb_rsp_poison),
      .emit_e       (emit_e),
      .emit_bytes   (b_bytes),
      .cur_valid    (b_cur_valid),
      .release_cur  (release_cur),
      .zb_next      (zb_next),
      .zb_full      (zb_full),
      .zb_take      (zb_take),
      .poison_valid (b_poison_valid),
      .poison_addr  (b_poison_addr),
      .idle         (b_idle),
      .outstanding  (b_outstanding),
      .progress     (b_progress)
  );

  wire              ti_ok;
  wire              tile_start;
  wire [RCNT_W-1:0] ts_rows;
  wire [CCNT_W-1:0] ts_cols;
  wire [  BA_W-1:0] ts_c_addr;
  wire [  BA_W-1:0] ts_p_addr;
  wire              ts_last;
  wire              emit_idle;
  wire              emit_progress;

  nh_opseq_emit #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .BA_W      (BA_W),
      .OPD_W     (OPD_W)
  ) u_emit (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .a_signed      (a_signed_reg),
      .b_signed      (b_signed_reg),
      .a_zp          (a_zp_reg),
      .dw            (dw_reg),
      .ge_valid      (ge_valid),
      .ge_ready      (ge_ready),
      .ge_sb         (ge_sb),
      .ge_len        (ge_len),
      .ge_cb         (ge_cb),
      .ge_tfirst     (ge_tfirst),
      .ge_tlast      (ge_tlast),
      .ge_rows       (ge_rows),
      .ge_cols       (ge_cols),
      .ge_c_addr     (ge_c_addr),
      .ge_p_addr     (ge_p_addr),
      .ge_cmd_last   (ge_cmd_last),
      .ge_block_first(ge_block_first),
      .a_cur_valid   (a_cur_valid),
      .a_bytes       (a_bytes),
      .b_cur_valid   (b_cur_valid),
      .b_bytes       (b_bytes),
      .emit_e        (emit_e),
      .release_cur   (release_cur),
      .zb_next       (zb_next),
      .zb_full       (zb_full),
      .zb_take       (zb_take),
      .credit_ret    (credit_ret),
      .ti_ok         (ti_ok),
      .tile_start    (tile_start),
      .ts_rows       (ts_rows),
      .ts_cols       (ts_cols),
      .ts_c_addr     (ts_c_addr),
      .ts_p_addr     (ts_p_addr),
      .ts_last       (ts_last),
      .a_edge        (arr_a),
      .a_valid_edge  (arr_a_valid),
      .k_valid_edge  (arr_k_valid),
      .k_first_edge  (arr_k_first),
      .k_last_edge   (arr_k_last),
      .k_bank_edge   (arr_k_bank),
      .b_edge        (arr_b),
      .b_valid_edge  (arr_b_valid),
      .idle          (emit_idle),
      .progress      (emit_progress)
  );

  // -------------------------------------------------------------------------
  // Tile information FIFO
  // -------------------------------------------------------------------------
  reg               ti_push;
  reg  [RCNT_W-1:0] ti_in_rows;
  reg  [CCNT_W-1:0] ti_in_cols;
  reg  [  BA_W-1:0] ti_in_c_addr;
  reg  [  BA_W-1:0] ti_in_p_addr;
  reg               ti_in_last;
  reg               ti_in_err;
  wire              ti_in_poison;
  wire [  TI_W-1:0] ti_fifo_out;
  wire [$clog2(TI_DEPTH+1)-1:0] ti_count;
  wire              fetch_quiet;
  wire              hold_push;
  wire              poison_any;
  wire [  BA_W-1:0] poison_addr_any;

  // Every read of the command has returned, every group has been emitted.
  assign fetch_quiet = tile_done & kloop_idle & a_idle & b_idle & emit_idle;
  assign hold_push   = (state_reg == S_RUN) & hold_valid_reg & fetch_quiet;
  assign run_done    = hold_push & ti_fifo_ready;
  // The command's last entry waits in the hold register; other entries go
  // straight in when their tile starts.
  assign ti_ok       = ts_last | ti_fifo_ready;

  always @* begin
    ti_push      = 1'b0;
    ti_in_rows   = ts_rows;
    ti_in_cols   = ts_cols;
    ti_in_c_addr = ts_c_addr;
    ti_in_p_addr = ts_p_addr;
    ti_in_last   = 1'b0;
    ti_in_err    = 1'b0;
    if (state_reg == S_DERR) begin
      ti_push      = 1'b1;
      ti_in_rows   = {RCNT_W{1'b0}};
      ti_in_cols   = {CCNT_W{1'b0}};
      ti_in_c_addr = c_base_reg;
      ti_in_p_addr = p_base_reg;
      ti_in_last   = 1'b1;
      ti_in_err    = 1'b1;
    end else if (hold_push) begin
      ti_push      = 1'b1;
      ti_in_rows   = hold_rows_reg;
      ti_in_cols   = hold_cols_reg;
      ti_in_c_addr = hold_c_addr_reg;
      ti_in_p_addr = hold_p_addr_reg;
      ti_in_last   = 1'b1;
    end else if (tile_start && !ts_last) begin
      ti_push = 1'b1;
    end
  end

  assign ti_in_poison = poison_reg | poison_any;

  nh_fifo_flop #(
      .W    (TI_W),
      .DEPTH(TI_DEPTH)
  ) u_ti_fifo (
      .clk    (clk),
      .rst    (rst | flush),
      .s_valid(ti_push),
      .s_ready(ti_fifo_ready),
      .s_data ({
        ti_in_c_addr,
        c_stride_reg,
        ti_in_p_addr,
        ti_in_rows,
        ti_in_cols,
        out_fmt_reg,
        out_signed_reg,
        bias_en_reg,
        clip_en_reg,
        out_zp_reg,
        clip_lo_reg,
        clip_hi_reg,
        ti_in_last,
        ti_in_poison,
        job_reg,
        ti_in_err
      }),
      .m_valid(ti_valid),
      .m_ready(ti_ready),
      .m_data (ti_fifo_out),
      .count  (ti_count)
  );

  assign {ti_c_addr, ti_c_stride, ti_p_addr, ti_rows, ti_cols, ti_out_fmt, ti_out_signed,
          ti_bias_en, ti_clip_en, ti_out_zp, ti_clip_lo, ti_clip_hi, ti_last, ti_poison,
          ti_job, ti_desc_err} = ti_fifo_out;

  // Hold register for the command's last tile information entry.
  always @(posedge clk) begin
    if (rst || flush) begin
      hold_valid_reg <= 1'b0;
    end else if (tile_start && ts_last) begin
      hold_valid_reg <= 1'b1;
    end else if (hold_push && ti_fifo_ready) begin
      hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tile_start && ts_last) begin
      hold_rows_reg   <= ts_rows;
      hold_cols_reg   <= ts_cols;
      hold_c_addr_reg <= ts_c_addr;
      hold_p_addr_reg <= ts_p_addr;
    end
  end

  // -------------------------------------------------------------------------
  // Poison and fault events
  // -------------------------------------------------------------------------
  reg                      flt_valid_reg;
  reg  [    `NH_FLT_W-1:0] flt_src_reg;
  reg  [              7:0] flt_job_reg;
  reg  [`NH_FLT_INFO_W-1:0] flt_info_reg;
  reg                      quiesced_reg;
  reg                      busy_reg;
  reg                      progress_reg;

  assign poison_any      = (state_reg == S_RUN) & (a_poison_valid | b_poison_valid);
  assign poison_addr_any = a_poison_valid ? a_poison_addr : b_poison_addr;

  always @(posedge clk) begin
    if (rst || flush) begin
      poison_reg <= 1'b0;
    end else if (accept) begin
      poison_reg <= 1'b0;
    end else if (poison_any) begin
      poison_reg <= 1'b1;
    end
  end

  // One NH_FLT_POISON event per command, for its first poisoned word; the
  // descriptor event is raised at acceptance, when no read is outstanding.
  always @(posedge clk) begin
    if (rst) begin
      flt_valid_reg <= 1'b0;
    end else begin
      flt_valid_reg <= (accept & cmd_err) | (poison_any & ~poison_reg);
    end
  end

  always @(posedge clk) begin
    if (accept && cmd_err) begin
      flt_src_reg  <= `NH_FLT_DESC;
      flt_job_reg  <= w0[`NH_HDR_JOB];
      flt_info_reg <= {{(`NH_FLT_INFO_W - CHK_W) {1'b0}}, chk};
    end else if (poison_any && !poison_reg) begin
      flt_src_reg  <= `NH_FLT_POISON;
      flt_job_reg  <= job_reg;
      flt_info_reg <= {{(`NH_FLT_INFO_W - BA_W) {1'b0}}, poison_addr_any};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      quiesced_reg <= 1'b0;
      busy_reg     <= 1'b0;
      progress_reg <= 1'b0;
    end else begin
      quiesced_reg <= abort_req & ~a_outstanding & ~b_outstanding;
      busy_reg     <= (state_next != S_IDLE) & ~flush;
      progress_reg <= a_progress | b_progress | emit_progress;
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign cmd_ready     = (state_reg == S_IDLE) & ~abort_req;
  assign busy          = busy_reg;
  assign progress      = progress_reg;
  assign quiesced      = quiesced_reg;
  assign flt_valid     = flt_valid_reg;
  assign flt_src       = flt_src_reg;
  assign flt_job       = flt_job_reg;
  assign flt_info      = flt_info_reg;
  assign opa_req_write = {OPA_LANES{1'b0}};
  assign opa_req_wdata = {OPA_LANES * 64{1'b0}};
  assign opa_req_wmask = {OPA_LANES * 8{1'b0}};
  assign opb_req_write = {OPB_LANES{1'b0}};
  assign opb_req_wdata = {OPB_LANES * 64{1'b0}};
  assign opb_req_wmask = {OPB_LANES * 8{1'b0}};

  // Fields the sequencer does not use: the queue slot (completions come from
  // the vector unit in order), header fields of the command processor and
  // the address bits above the scratchpad size (addresses wrap modulo the
  // scratchpad, as for the DMA).
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = (^cmd_tag) ^ (^cmd_desc) ^ (^ti_count) ^ (^a_zb_unused) ^ a_zb_full ^
      (^pitch_wide) ^ (^w0) ^ (^w4) ^ (^w5) ^ (^w6) ^ (^w7) ^ (^w8) ^ (^w9) ^ (^w10) ^ (^w15);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
