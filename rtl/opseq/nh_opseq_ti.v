// nh_opseq_ti: tile information, poison and fault events of the operand sequencer.
// Function: pushes one tile information entry per tile into a FIFO toward
// the vector unit, in the cycle the tile's last k-step is emitted, so the
// entry's ti_poison covers every operand word of that tile and of the
// command before it. The command's last entry waits in a hold register until
// every read of the command has returned and every group has been emitted
// (fetch_quiet). A descriptor error gives one entry with ti_desc_err and
// ti_last (after the entries already pushed when a BF16 record check ends
// the command in the run, run_derr). Raises NH_FLT_DESC (info: the failed
// checks), one NH_FLT_POISON per command for its first poisoned word (info:
// its byte address) and NH_FLT_CHECKSUM for each tile whose drained sum
// differs from its operand checksum. Each entry carries the command's
// C_TRANS, ACC_C, ACC_STRIDE, FP_PATH, IMP_HEAD (and without GROUPED its
// one head IMP_HIDX), the FP8 output format (ti_out_fmt INT8 with it), the
// tile's written columns (ti_col_mask), partial address and first column;
// an INT4 tile is two entries.
// Latency: an entry is visible on ti_* the cycle after its push; events are
// registered (one cycle after the cause, an abort meanwhile or not); a
// checksum event that meets a descriptor or poison event waits one cycle.
// Handshakes: ti_valid/ti_ready (nh_fifo_rf, four entries); ti_ok: room.
// Abort (flush): empties the FIFO and the hold register, pushes nothing.
`include "nh_defs.vh"

module nh_opseq_ti #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer BA_W       = 19,
    parameter integer CHK_W      = 9
) (
    // Clock, reset and abort flush
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            flush,
    // Command intake
    input  wire [          `NH_DESC_W-1:0] cmd_desc,
    input  wire                            accept,
    input  wire                            cmd_err,
    input  wire [               CHK_W-1:0] chk,
    input  wire                            late_derr,
    // A BF16 record with a nonzero B zero point ends the running command
    // (pulse; the descriptor error entry follows in_derr)
    input  wire                            run_derr,
    // The command writes no row (keep list COUNT 0, a poisoned header, or
    // HM_N with every head that has columns pruned): its one tile reads and
    // computes nothing and its entry has zero rows and zero columns
    input  wire                            zero_rows,
    input  wire                            in_run,
    input  wire                            in_derr,
    input  wire [                BA_W-1:0] c_base,
    input  wire [                BA_W-1:0] p_base,
    input  wire [                BA_W-1:0] c_stride,
    // INT4 weights: a tile of 2*ARRAY_COLS channels gives two entries, the
    // lower half (channels n0..) and the upper half (n0 + ARRAY_COLS..)
    input  wire                            i4,
    input  wire [                    15:0] dim_n,
    input  wire [                     1:0] out_shift,
    output wire                            run_done,
    output wire                            derr_taken,
    // Completion of the command's reads and groups
    input  wire                            fetch_quiet,
    // Tile end from the emitter
    input  wire                            tile_end,
    // The same without the abort term (push select of the FIFO)
    input  wire                            tile_end_sel,
    input  wire [$clog2(ARRAY_ROWS+1)-1:0] ts_rows,
    input  wire [$clog2(ARRAY_COLS+1)-1:0] ts_cols,
    input  wire [                BA_W-1:0] ts_c_addr,
    input  wire [                BA_W-1:0] ts_p_addr,
    input  wire                            ts_last,
    input  wire [          ARRAY_COLS-1:0] ts_cmask,
    input  wire [                BA_W-1:0] ts_acc_addr,
    input  wire [                    15:0] ts_col0,
    // N - ts_col0 above ARRAY_COLS (formed with the tile order entry)
    input  wire                            ts_past,
    output wire                            ti_ok,
    // Poisoned responses of the operand sides
    input  wire                            a_poison_valid,
    input  wire [                BA_W-1:0] a_poison_addr,
    input  wire                            b_poison_valid,
    input  wire [                BA_W-1:0] b_poison_addr,
    // Poisoned keep-list header word (in setup)
    input  wire                            kl_poison_valid,
    input  wire [                BA_W-1:0] kl_poison_addr,
    // Checksum mismatch events and the job of the running command
    input  wire                            cs_err_valid,
    input  wire [      `NH_FLT_INFO_W-1:0] cs_err_info,
    input  wire [                     7:0] cs_err_job,
    output wire [                     7:0] cmd_job,
    // Tile information to the vector unit
    output wire                            ti_valid,
    input  wire                            ti_ready,
    output wire [                BA_W-1:0] ti_c_addr,
    output wire [                BA_W-1:0] ti_c_stride,
    output wire [                BA_W-1:0] ti_p_addr,
    output wire [$clog2(ARRAY_ROWS+1)-1:0] ti_rows,
    output wire [$clog2(ARRAY_COLS+1)-1:0] ti_cols,
    output wire [                     1:0] ti_out_fmt,
    output wire                            ti_out_f8,
    output wire                            ti_out_e5,
    output wire                            ti_out_signed,
    output wire                            ti_bias_en,
    output wire                            ti_clip_en,
    output wire [                     7:0] ti_out_zp,
    output wire [                     7:0] ti_clip_lo,
    output wire [                     7:0] ti_clip_hi,
    output wire                            ti_last,
    output wire                            ti_poison,
    output wire [                     7:0] ti_job,
    output wire                            ti_desc_err,
    output wire [                     3:0] ti_in_fmt,
    output wire                            ti_c_trans,
    output wire [          ARRAY_COLS-1:0] ti_col_mask,
    output wire                            ti_acc_en,
    output wire [                BA_W-1:0] ti_acc_addr,
    output wire [                BA_W-1:0] ti_acc_stride,
    output wire                            ti_fp_path,
    output wire                            ti_imp_head,
    output wire                            ti_imp_one,
    output wire [                     7:0] ti_imp_hidx,
    output wire [                    15:0] ti_col0,
    // Fault events
    output wire                            flt_valid,
    output wire [           `NH_FLT_W-1:0] flt_src,
    output wire [                     7:0] flt_job,
    output wire [      `NH_FLT_INFO_W-1:0] flt_info
);

  localparam integer RCNT_W = $clog2(ARRAY_ROWS + 1);
  localparam integer CCNT_W = $clog2(ARRAY_COLS + 1);
  localparam integer TI_W = 4 + 3 * BA_W + RCNT_W + CCNT_W + 2 + 3 + 24 + 2 + 8 + 1 + 1 +
      ARRAY_COLS + 3 + 2 * BA_W + 16 + 9 + 2;
  localparam integer TI_DEPTH = 4;
  localparam [15:0] COLS16 = ARRAY_COLS[15:0];
  localparam integer CB_LOG = $clog2(ARRAY_COLS);
  localparam [BA_W-1:0] COLS_B = ARRAY_COLS[BA_W-1:0];

  generate
    if (ARRAY_ROWS < 4 || ARRAY_COLS < 4 || BA_W < 8 || CHK_W > `NH_FLT_INFO_W ||
        BA_W > `NH_FLT_INFO_W) begin : g_check_params
      $fatal(1, "nh_opseq_ti: array of at least 4 x 4, addresses within the info field");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Command fields carried by every entry
  // -------------------------------------------------------------------------
  wire [31:0] w0 = cmd_desc[`NH_DW(0)];
  wire [31:0] w1 = cmd_desc[`NH_DW(1)];
  wire [31:0] w2 = cmd_desc[`NH_DW(`NH_AR_FLAGS_WORD)];
  wire [31:0] w3 = cmd_desc[`NH_DW(`NH_AR_CLIP_WORD)];
  wire [31:0] w13 = cmd_desc[`NH_DW(`NH_AR_KERN_WORD)];
  wire [31:0] w14 = cmd_desc[`NH_DW(`NH_AR_OUT_WORD)];
  // MATMUL mode word bit 3: C_TRANS (CONV and DWCONV have kernel fields there)
  localparam integer MODE_C_TRANS = 3;
  // GROUPED MATMUL: ACC_C; any MATMUL: FP_PATH and IMP_HEAD (without
  // GROUPED every column is head IMP_HIDX, word 14 bits 7:0)
  localparam integer MODE_GROUPED = 0;
  localparam integer MODE_ACC_C = 6;
  localparam integer MODE_FP_PATH = 7;
  localparam integer MODE_IMP_HEAD = 8;
  wire        d_mm = (w0[`NH_HDR_OPCODE] == `NH_OP_MATMUL);
  wire        d_grp = d_mm & w13[MODE_GROUPED];
  // ACC_STRIDE (word 3 bits 31:16) in the scratchpad address width
  wire [BA_W+16-1:0] acc_stride_wide = {{BA_W{1'b0}}, w3[31:16]};
  reg         acc_en_reg;
  reg         fp_path_reg;
  reg         imp_head_reg;
  reg         imp_one_reg;
  reg  [ 7:0] imp_hidx_reg;
  reg  [BA_W-1:0] acc_stride_reg;
  reg         c_trans_reg;
  reg  [ 7:0] job_reg;
  reg  [ 1:0] out_fmt_reg;
  reg         out_f8_reg;
  reg         out_e5_reg;
  reg  [ 3:0] in_fmt_reg;
  reg         out_signed_reg;
  reg         bias_en_reg;
  reg         clip_en_reg;
  reg  [ 7:0] out_zp_reg;
  reg  [ 7:0] clip_lo_reg;
  reg  [ 7:0] clip_hi_reg;

  always @(posedge clk) begin
    if (accept) begin
      job_reg        <= w0[`NH_HDR_JOB];
      // An FP8 output is stored as INT8 elements (one byte each).
      out_fmt_reg    <= w1[`NH_HDR_OUT_F8] ? `NH_OUT_INT8 : w2[`NH_AR_OUT_FMT];
      out_f8_reg     <= w1[`NH_HDR_OUT_F8];
      out_e5_reg     <= w1[`NH_HDR_OUT_F8] & (w2[`NH_AR_OUT_FMT] == `NH_OUT_F8_E5M2);
      // An FP8 command is widened to BF16 before the array, so the drain
      // and the vector unit take its tiles as BF16 tiles.
      in_fmt_reg     <= ((w2[`NH_AR_IN_FMT] == `NH_FMT_FP8E4M3) ||
                         (w2[`NH_AR_IN_FMT] == `NH_FMT_FP8E5M2)) ? `NH_FMT_BF16 :
          w2[`NH_AR_IN_FMT];
      out_signed_reg <= w2[`NH_AR_OUT_SIGNED];
      bias_en_reg    <= w2[`NH_AR_BIAS_EN];
      clip_en_reg    <= w2[`NH_AR_CLIP_EN];
      out_zp_reg     <= w2[`NH_AR_OUT_ZP];
      clip_lo_reg    <= w3[`NH_AR_CLIP_LO];
      clip_hi_reg    <= w3[`NH_AR_CLIP_HI];
      c_trans_reg    <= (w0[`NH_HDR_OPCODE] == `NH_OP_MATMUL) & w13[MODE_C_TRANS];
      acc_en_reg     <= d_grp & w13[MODE_ACC_C];
      fp_path_reg    <= d_mm & w13[MODE_FP_PATH];
      imp_head_reg   <= d_mm & w13[MODE_IMP_HEAD];
      imp_one_reg    <= d_mm & ~d_grp & w13[MODE_IMP_HEAD];
      imp_hidx_reg   <= (d_mm & ~d_grp & w13[MODE_IMP_HEAD]) ? w14[7:0] : 8'd0;
      acc_stride_reg <= acc_stride_wide[BA_W-1:0];
    end
  end

  // -------------------------------------------------------------------------
  // Entry selection: descriptor error, held last entry, or a tile ending
  // -------------------------------------------------------------------------
  reg               hold_valid_reg;
  reg  [RCNT_W-1:0] hold_rows_reg;
  reg  [CCNT_W-1:0] hold_cols_reg;
  reg  [  BA_W-1:0] hold_c_addr_reg;
  reg  [  BA_W-1:0] hold_p_addr_reg;
  reg  [ARRAY_COLS-1:0] hold_cmask_reg;
  reg  [ARRAY_COLS-1:0] ti_in_cmask;
  reg  [  BA_W-1:0] hold_acc_addr_reg;
  reg  [      15:0] hold_col0_reg;
  reg  [  BA_W-1:0] ti_in_acc_addr;
  reg  [      15:0] ti_in_col0;
  reg               poison_reg;
  reg               ti_push;
  reg  [RCNT_W-1:0] ti_in_rows;
  reg  [CCNT_W-1:0] ti_in_cols;
  reg  [  BA_W-1:0] ti_in_c_addr;
  reg  [  BA_W-1:0] ti_in_p_addr;
  reg               ti_in_last;
  reg               ti_in_err;
  wire              ti_in_poison;
  wire              fifo_ready;
  wire              hold_push;
  wire              poison_any;
  wire [  BA_W-1:0] poison_addr_any;
  wire [  TI_W-1:0] fifo_out;
  wire [$clog2(TI_DEPTH+1)-1:0] fifo_count;

  // INT4 tile ending now: its channels (N - n0, at most 2*ARRAY_COLS), and
  // whether it has an upper half; the upper half's fields.
  reg               up_valid_reg;
  reg  [RCNT_W-1:0] up_rows_reg;
  reg  [CCNT_W-1:0] up_cols_reg;
  reg  [  BA_W-1:0] up_c_addr_reg;
  reg  [  BA_W-1:0] up_p_addr_reg;
  reg  [      15:0] up_col0_reg;
  reg  [ARRAY_COLS-1:0] up_cmask_reg;
  wire [      15:0] i4_left;
  wire              i4_wide;
  wire              no_cols;
  wire [CCNT_W-1:0] lo_cols;
  wire [CCNT_W-1:0] hi_cols;
  wire [  BA_W-1:0] hi_c_addr;
  wire [  BA_W-1:0] hi_p_addr;
  wire [      15:0] hi_col0;
  wire              room2;
  reg  [ARRAY_COLS-1:0] lo_cmask;
  reg  [ARRAY_COLS-1:0] hi_cmask;
  integer ci;

  // A tile without columns (a command without output rows) has one entry
  // of no column in every format.
  assign no_cols   = (ts_cols == {CCNT_W{1'b0}});
  assign i4_left   = dim_n - ts_col0;
  assign i4_wide   = i4 & ~no_cols & ts_past;
  assign lo_cols   = (i4 && !i4_wide && !no_cols) ? i4_left[CCNT_W-1:0] :
      ((i4 && !no_cols) ? ARRAY_COLS[CCNT_W-1:0] : ts_cols);
  assign hi_cols   = (i4_left - COLS16 >= COLS16) ? ARRAY_COLS[CCNT_W-1:0] :
      i4_left[CCNT_W-1:0] - ARRAY_COLS[CCNT_W-1:0];
  assign hi_c_addr = ts_c_addr + (c_trans_reg ? (c_stride << CB_LOG) : (COLS_B << out_shift));
  assign hi_p_addr = ts_p_addr + {COLS_B[BA_W-5:0], 4'b0000};
  assign hi_col0   = ts_col0 + COLS16;

  // INT4 halves write their channels below ti_cols (the k loop's mask
  // counts packed columns); other tiles keep the k loop's mask.
  always @* begin
    for (ci = 0; ci < ARRAY_COLS; ci = ci + 1) begin
      lo_cmask[ci] = (i4 | no_cols) ? (ci < lo_cols) : ts_cmask[ci];
      hi_cmask[ci] = ci < hi_cols;
    end
  end
  assign room2     = (fifo_count <= TI_DEPTH[$clog2(TI_DEPTH+1)-1:0] - 2'd2);

  assign hold_push = in_run & hold_valid_reg & fetch_quiet;
  // The command's last entry goes to the hold register, so its tile never
  // waits for FIFO room; other tiles end only when the FIFO has room. A
  // wide INT4 tile pushes its lower half at its end and its upper half in
  // the next cycle (or holds it when last): it needs room for both, and no
  // tile ends while an upper half waits.
  assign ti_ok     = ~up_valid_reg & (ts_last ? (~i4_wide | fifo_ready) :
                                      (i4_wide ? room2 : fifo_ready));

  always @* begin
    ti_push      = 1'b0;
    ti_in_rows   = ts_rows;
    ti_in_cols   = ts_cols;
    ti_in_c_addr = ts_c_addr;
    ti_in_p_addr = ts_p_addr;
    ti_in_cmask  = ts_cmask;
    ti_in_acc_addr = ts_acc_addr;
    ti_in_col0   = ts_col0;
    ti_in_last   = 1'b0;
    ti_in_err    = 1'b0;
    if (in_derr) begin
      ti_push      = 1'b1;
      ti_in_rows   = {RCNT_W{1'b0}};
      ti_in_cols   = {CCNT_W{1'b0}};
      ti_in_c_addr = c_base;
      ti_in_p_addr = p_base;
      ti_in_cmask  = {ARRAY_COLS{1'b0}};
      ti_in_acc_addr = {BA_W{1'b0}};
      ti_in_col0   = 16'd0;
      ti_in_last   = 1'b1;
      ti_in_err    = 1'b1;
    end else if (hold_push) begin
      ti_push      = 1'b1;
      ti_in_rows   = hold_rows_reg;
      ti_in_cols   = hold_cols_reg;
      ti_in_c_addr = hold_c_addr_reg;
      ti_in_p_addr = hold_p_addr_reg;
      ti_in_cmask  = hold_cmask_reg;
      ti_in_acc_addr = hold_acc_addr_reg;
      ti_in_col0   = hold_col0_reg;
      ti_in_last   = 1'b1;
    end else if (up_valid_reg) begin
      // The upper half of a wide INT4 tile, the cycle after its lower half.
      ti_push      = 1'b1;
      ti_in_rows   = up_rows_reg;
      ti_in_cols   = up_cols_reg;
      ti_in_c_addr = up_c_addr_reg;
      ti_in_p_addr = up_p_addr_reg;
      ti_in_cmask  = up_cmask_reg;
      ti_in_col0   = up_col0_reg;
    end else if (tile_end_sel && (!ts_last || i4_wide)) begin
      // Without the abort term: an abort empties the FIFO at the same edge
      // (its reset wins), so nothing is pushed during an abort, and the
      // entries' clock gates are enabled from registers alone, well before
      // the gates' latches open.
      ti_push    = 1'b1;
      ti_in_rows  = zero_rows ? {RCNT_W{1'b0}} : ts_rows;
      ti_in_cols  = lo_cols;
      ti_in_cmask = lo_cmask;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      up_valid_reg <= 1'b0;
    end else begin
      up_valid_reg <= tile_end & i4_wide & ~ts_last;
    end
  end

  always @(posedge clk) begin
    if (tile_end && i4_wide) begin
      up_rows_reg   <= zero_rows ? {RCNT_W{1'b0}} : ts_rows;
      up_cols_reg   <= hi_cols;
      up_c_addr_reg <= hi_c_addr;
      up_p_addr_reg <= hi_p_addr;
      up_col0_reg   <= hi_col0;
      up_cmask_reg  <= hi_cmask;
    end
  end

  // Every word of a tile is loaded, and its poison seen, before the tile's
  // last k-step is emitted.
  assign ti_in_poison = poison_reg | poison_any;

  nh_fifo_rf #(
      .W    (TI_W),
      .DEPTH(TI_DEPTH)
  ) u_ti_fifo (
      .clk    (clk),
      .rst    (rst | flush),
      .s_valid(ti_push),
      .s_ready(fifo_ready),
      .s_data ({
        acc_en_reg,
        ti_in_acc_addr,
        acc_stride_reg,
        fp_path_reg,
        imp_head_reg,
        imp_one_reg,
        imp_hidx_reg,
        ti_in_col0,
        c_trans_reg,
        ti_in_cmask,
        in_fmt_reg,
        ti_in_c_addr,
        c_stride,
        ti_in_p_addr,
        ti_in_rows,
        ti_in_cols,
        out_fmt_reg,
        out_f8_reg,
        out_e5_reg,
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
      .m_data (fifo_out),
      .count  (fifo_count)
  );

  assign {ti_acc_en, ti_acc_addr, ti_acc_stride, ti_fp_path, ti_imp_head, ti_imp_one,
          ti_imp_hidx, ti_col0,
          ti_c_trans, ti_col_mask, ti_in_fmt, ti_c_addr, ti_c_stride, ti_p_addr, ti_rows,
          ti_cols, ti_out_fmt, ti_out_f8, ti_out_e5, ti_out_signed, ti_bias_en, ti_clip_en,
          ti_out_zp, ti_clip_lo, ti_clip_hi, ti_last, ti_poison, ti_job, ti_desc_err} = fifo_out;

  // Hold register for the command's last tile information entry.
  always @(posedge clk) begin
    if (rst || flush) begin
      hold_valid_reg <= 1'b0;
    end else if (tile_end && ts_last) begin
      hold_valid_reg <= 1'b1;
    end else if (hold_push && fifo_ready) begin
      hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tile_end && ts_last) begin
      hold_rows_reg   <= zero_rows ? {RCNT_W{1'b0}} : ts_rows;
      hold_cols_reg   <= i4_wide ? hi_cols : lo_cols;
      hold_c_addr_reg <= i4_wide ? hi_c_addr : ts_c_addr;
      hold_p_addr_reg <= i4_wide ? hi_p_addr : ts_p_addr;
      hold_cmask_reg  <= i4_wide ? hi_cmask : lo_cmask;
      hold_acc_addr_reg <= ts_acc_addr;
      hold_col0_reg   <= i4_wide ? hi_col0 : ts_col0;
    end
  end

  assign run_done   = hold_push & fifo_ready;
  assign derr_taken = in_derr & fifo_ready;

  // -------------------------------------------------------------------------
  // Poison and fault events
  // -------------------------------------------------------------------------
  reg                       flt_valid_reg;
  reg  [     `NH_FLT_W-1:0] flt_src_reg;
  reg  [               7:0] flt_job_reg;
  reg  [`NH_FLT_INFO_W-1:0] flt_info_reg;

  // The keep-list header is read in setup, before any operand read. From
  // the cycle a command is ended early (run_derr) its responses are not
  // consumed: they set no poison and raise no event. A response from the
  // abort's first cycle on counts as after the abort; one before it raises
  // the event in the next cycle, whatever the abort, and quiesce waits at
  // least until then (the read is outstanding until its response).
  assign poison_any      = ((in_run & ~run_derr & (a_poison_valid | b_poison_valid)) |
      kl_poison_valid) & ~flush;
  assign poison_addr_any = kl_poison_valid ? kl_poison_addr :
      (a_poison_valid ? a_poison_addr : b_poison_addr);

  always @(posedge clk) begin
    if (rst || flush) begin
      poison_reg <= 1'b0;
    end else if (accept) begin
      poison_reg <= 1'b0;
    end else if (poison_any) begin
      poison_reg <= 1'b1;
    end
  end

  // The descriptor event is raised at acceptance, when no read of the
  // command can be outstanding, so those two sources never meet in one
  // cycle. A checksum mismatch can come in any cycle (the drain of a tile
  // overlaps the next command): it goes out when neither of the others
  // does, from a pending register. Mismatches are at least one tile drain
  // apart, so one pending register suffices (the checker asserts it).
  reg                       cs_pend_reg;
  reg  [`NH_FLT_INFO_W-1:0] cs_info_reg;
  reg  [               7:0] cs_job_reg;
  wire                      ev_desc;
  wire                      ev_poison;
  wire                      ev_cs;
  wire [`NH_FLT_INFO_W-1:0] cs_info_now;
  wire [               7:0] cs_job_now;

  // A keep-list COUNT error is found in setup, after the header read
  // (late_derr): no operand read of the command exists yet either. A BF16
  // record check fails while the command runs (run_derr), in a cycle whose
  // responses raise no poison.
  assign ev_desc     = (accept & cmd_err) | late_derr | run_derr;
  assign ev_poison   = poison_any & ~poison_reg;
  assign ev_cs       = (cs_err_valid | cs_pend_reg) & ~ev_desc & ~ev_poison;
  assign cs_info_now = cs_pend_reg ? cs_info_reg : cs_err_info;
  assign cs_job_now  = cs_pend_reg ? cs_job_reg : cs_err_job;

  always @(posedge clk) begin
    if (rst) begin
      cs_pend_reg <= 1'b0;
    end else begin
      cs_pend_reg <= (cs_err_valid | cs_pend_reg) & ~ev_cs;
    end
  end

  always @(posedge clk) begin
    if (cs_err_valid && !cs_pend_reg) begin
      cs_info_reg <= cs_err_info;
      cs_job_reg  <= cs_err_job;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flt_valid_reg <= 1'b0;
    end else begin
      flt_valid_reg <= ev_desc | ev_poison | ev_cs;
    end
  end

  always @(posedge clk) begin
    if (ev_desc) begin
      flt_src_reg  <= `NH_FLT_DESC;
      flt_job_reg  <= (late_derr || run_derr) ? job_reg : w0[`NH_HDR_JOB];
      flt_info_reg <= {{(`NH_FLT_INFO_W - CHK_W) {1'b0}}, chk};
    end else if (ev_poison) begin
      flt_src_reg  <= `NH_FLT_POISON;
      flt_job_reg  <= job_reg;
      flt_info_reg <= {{(`NH_FLT_INFO_W - BA_W) {1'b0}}, poison_addr_any};
    end else if (ev_cs) begin
      flt_src_reg  <= `NH_FLT_CHECKSUM;
      flt_job_reg  <= cs_job_now;
      flt_info_reg <= cs_info_now;
    end
  end

  assign cmd_job   = job_reg;

  assign flt_valid = flt_valid_reg;
  assign flt_src   = flt_src_reg;
  assign flt_job   = flt_job_reg;
  assign flt_info  = flt_info_reg;

  // Other descriptor words are decoded by the command intake.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = (^cmd_desc) ^ (^fifo_count) ^ (^w0) ^ (^w1) ^ (^w2) ^ (^w3) ^ (^w13) ^
      (^w14) ^ (^acc_stride_wide);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
