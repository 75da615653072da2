// nh_opseq_emit: k-step emitter, zero-point subtraction and edge skew.
// Function: when both operand sides hold the current group, emits its
// k-steps one per cycle (byte column emit_e of both corner-turn halves),
// masks rows >= ti_rows and columns >= ti_cols (DWCONV: only the k-step's
// column), subtracts the A and per-column B zero points into 9-bit signed
// operands and skews row r and column c by r and c cycles (nh_opseq_skew).
// A tile's first k-step takes a bank credit and a new block's B zero points
// (a block that failed the BF16 check, zb_err, is held: zb_fail); its last pushes the
// tile information once every operand word of the tile is loaded. The E2
// registers are the checksum taps. BF16: byte steps (low byte first), k_fp,
// k_hi on the high byte, no zero points; FP8 (f8): each k-step twice, low
// then high byte of its BF16 widening (nh_opseq_widen per row and column in
// E2). CSUM_INJ is taken at an integer tile start (k_inj on its first and
// last k-step). GROUPED groups feed one column each. Nibble-plane A: byte
// {ahi, e[2:1]}, nibble e[0]. INT4 (k_i4): each B byte gives two 5-bit
// weights {w1, w0}. drop (early end of a command) empties the group queue.
// Latency: byte select (E1), subtraction (E2), then r (or c) skew registers:
// a k-step emitted in cycle t reaches row r in cycle t+2+r.
// Handshakes: ge valid/ready (group queue, inside); release_cur to both
// sides with the group's last k-step; one credit per accumulator bank.
`include "nh_defs.vh"

module nh_opseq_emit #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer BA_W       = 19,
    parameter integer OPD_W      = 9,
    // B edge: INT8 and BF16 operands in bits OPD_W-1:0, or INT4 {w1, w0}
    parameter integer W4         = 5,
    parameter integer BOPD_W     = 2 * W4
) (
    // Clock, reset and abort flush
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            flush,
    input  wire                            drop,
    // Command constants
    input  wire                            a_signed,
    input  wire                            b_signed,
    input  wire [                     7:0] a_zp,
    input  wire                            dw,
    input  wire                            bf16,
    // FP8 A and B (E5M2 with f8_e5, else E4M3): two beats per k-step
    input  wire                            f8,
    input  wire                            f8_e5,
    input  wire                            i4,
    input  wire                            grouped,
    input  wire                            a_nib,
    input  wire                            a_nib_signed,
    // Checksum injection request (register file) and its taking
    input  wire                            csum_inj_arm,
    input  wire                            csum_inj_tgt,
    input  wire [                     4:0] csum_inj_row,
    input  wire [                     4:0] csum_inj_col,
    input  wire [                    31:0] csum_inj_mask,
    output wire                            csum_inj_taken,
    // Group queue (k-step loop)
    input  wire                            ge_valid,
    output wire                            ge_ready,
    input  wire [                     2:0] ge_sb,
    input  wire [                     3:0] ge_len,
    input  wire [  $clog2(ARRAY_COLS)-1:0] ge_cb,
    input  wire                            ge_tfirst,
    input  wire                            ge_tlast,
    input  wire [$clog2(ARRAY_ROWS+1)-1:0] ge_rows,
    input  wire [$clog2(ARRAY_COLS+1)-1:0] ge_cols,
    input  wire                            ge_odd,
    input  wire [                BA_W-1:0] ge_c_addr,
    input  wire [                BA_W-1:0] ge_p_addr,
    input  wire                            ge_cmd_last,
    input  wire                            ge_block_first,
    input  wire                            ge_zero,
    input  wire                            ge_ahi,
    input  wire [          ARRAY_COLS-1:0] ge_cmask,
    // Operand sides
    input  wire                            a_cur_valid,
    input  wire [        ARRAY_ROWS*8-1:0] a_bytes,
    input  wire                            b_cur_valid,
    input  wire [        ARRAY_COLS*8-1:0] b_bytes,
    output wire [                     2:0] a_emit_e,
    output wire [                     2:0] b_emit_e,
    output wire                            release_cur,
    input  wire [        ARRAY_COLS*8-1:0] zb_next,
    input  wire                            zb_full,
    input  wire                            zb_err,
    output wire                            zb_take,
    output wire                            zb_fail,
    // Bank credits from the drain
    input  wire                            credit_ret,
    // Tile start (bank credit) and tile end (tile information)
    input  wire                            ti_ok,
    output wire                            tile_start,
    output wire                            tile_end,
    output wire                            tile_end_sel,
    output wire [$clog2(ARRAY_ROWS+1)-1:0] ts_rows,
    output wire [$clog2(ARRAY_COLS+1)-1:0] ts_cols,
    output wire [                BA_W-1:0] ts_c_addr,
    output wire [                BA_W-1:0] ts_p_addr,
    output wire                            ts_last,
    output wire [          ARRAY_COLS-1:0] ts_cmask,
    // Array edge (registered)
    output wire [    ARRAY_ROWS*OPD_W-1:0] a_edge,
    output wire [          ARRAY_ROWS-1:0] a_valid_edge,
    output wire [          ARRAY_ROWS-1:0] k_valid_edge,
    output wire [          ARRAY_ROWS-1:0] k_first_edge,
    output wire [          ARRAY_ROWS-1:0] k_last_edge,
    output wire [          ARRAY_ROWS-1:0] k_bank_edge,
    output wire [          ARRAY_ROWS-1:0] k_fp_edge,
    output wire [          ARRAY_ROWS-1:0] k_hi_edge,
    output wire [          ARRAY_ROWS-1:0] k_inj_edge,
    output wire [          ARRAY_ROWS-1:0] k_i4_edge,
    output wire [                     4:0] inj_col,
    output wire                            inj_tgt,
    output wire [                    31:0] inj_mask,
    output wire [   ARRAY_COLS*BOPD_W-1:0] b_edge,
    output wire [          ARRAY_COLS-1:0] b_valid_edge,
    // Checksum taps: the E2 registers, and the output address of the tile
    // whose last k-step is in E2
    output wire                            cs_kv,
    output wire                            cs_first,
    output wire                            cs_last,
    output wire                            cs_bank,
    output wire                            cs_fp,
    output wire [          ARRAY_ROWS-1:0] cs_av,
    output wire [    ARRAY_ROWS*OPD_W-1:0] cs_a,
    output wire [          ARRAY_COLS-1:0] cs_bv,
    output wire [    ARRAY_COLS*OPD_W-1:0] cs_b,
    output wire [                BA_W-1:0] cs_c_addr,
    // Status
    output wire                            idle,
    output wire                            progress
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer RCNT_W = $clog2(ROWS + 1);
  localparam integer CCNT_W = $clog2(COLS + 1);
  localparam integer CB_W = $clog2(COLS);
  localparam integer EQ_W = 3 + 4 + CB_W + 2 + RCNT_W + CCNT_W + 1 + 2 * BA_W + 3 + 1 + COLS;
  localparam integer HALF_C = COLS / 2;
  localparam integer EQ_DEPTH = 4;
  // After an injected tile's last k-step, the next injection waits until
  // that k-step has crossed E1, E2, the skew and the array.
  localparam integer INJ_HOLD = ROWS + COLS + 8;
  localparam integer IH_W = $clog2(INJ_HOLD + 1);

  generate
    if (ROWS < 4 || COLS < 4 || ROWS > 32 || COLS > 32 || OPD_W != 9 || BOPD_W != 2 * W4 ||
        W4 != 5) begin : g_check_params
      $fatal(1, "nh_opseq_emit: array of 4 x 4 up to 32 x 32, 9-bit and INT4 operands");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Group queue and k-step sequencing
  // -------------------------------------------------------------------------
  wire              eq_valid;
  wire [  EQ_W-1:0] eq_data;
  wire [$clog2(EQ_DEPTH+1)-1:0] eq_count;
  wire [       2:0] hd_sb;
  wire [       3:0] hd_len;
  wire [  CB_W-1:0] hd_cb;
  wire              hd_tfirst;
  wire              hd_tlast;
  wire [RCNT_W-1:0] hd_rows;
  wire [CCNT_W-1:0] hd_cols;
  wire              hd_odd;
  wire [  BA_W-1:0] hd_c_addr;
  wire [  BA_W-1:0] hd_p_addr;
  wire              hd_cmd_last;
  wire              hd_bf;
  wire              hd_ahi;
  wire [  COLS-1:0] hd_cmask;
  reg  [       2:0] j_reg;
  // FP8: the k-step's second (high byte) beat
  reg               beat_reg;
  reg  [       1:0] credit_reg;
  reg  [       1:0] credit_next;
  reg               bank_ptr_reg;
  reg  [RCNT_W-1:0] cur_rows_reg;
  reg  [CCNT_W-1:0] cur_cols_reg;
  reg               cur_odd_reg;
  wire              tstart;
  wire              tend;
  wire              tile_ok;
  wire              fire;
  wire              fire_sel;
  wire              glast;
  wire              grp_done;
  wire              hd_zero;
  wire [RCNT_W-1:0] rows_m;
  wire [CCNT_W-1:0] cols_m;
  wire              odd_m;
  wire              k_bank;
  wire [       2:0] emit_e;

  nh_fifo_rf #(
      .W    (EQ_W),
      .DEPTH(EQ_DEPTH)
  ) u_grp_fifo (
      .clk    (clk),
      .rst    (rst | flush | drop),
      .s_valid(ge_valid),
      .s_ready(ge_ready),
      .s_data ({
        ge_sb,
        ge_len,
        ge_cb,
        ge_tfirst,
        ge_tlast,
        ge_rows,
        ge_cols,
        ge_odd,
        ge_c_addr,
        ge_p_addr,
        ge_cmd_last,
        ge_block_first,
        ge_zero,
        ge_ahi,
        ge_cmask
      }),
      .m_valid(eq_valid),
      .m_ready(grp_done),
      .m_data (eq_data),
      .count  (eq_count)
  );

  assign {hd_sb, hd_len, hd_cb, hd_tfirst, hd_tlast, hd_rows, hd_cols, hd_odd, hd_c_addr,
          hd_p_addr, hd_cmd_last, hd_bf, hd_zero, hd_ahi, hd_cmask} = eq_data;

  assign tstart  = hd_tfirst & (j_reg == 3'd0) & ~beat_reg;
  assign glast   = (j_reg == hd_len[2:0] - 3'd1) & (~f8 | beat_reg);
  assign tend    = hd_tlast & glast;
  // A tile starts only with a free bank and, for a new column block, the
  // block's zero points loaded; it ends only when its tile information can
  // be pushed. A k-step held back is a bubble at the array edge.
  assign tile_ok = (~tstart | ((credit_reg != 2'd0) & (~hd_bf | zb_full))) & (~tend | ti_ok);
  // A zero group (every K group of its tile pruned by the head mask) has no
  // operand words: it waits for neither side and releases neither.
  assign fire_sel = eq_valid & (hd_zero | (a_cur_valid & b_cur_valid)) & tile_ok;
  assign fire     = fire_sel & ~flush & ~drop;
  assign rows_m  = tstart ? hd_rows : cur_rows_reg;
  assign cols_m  = tstart ? hd_cols : cur_cols_reg;
  assign odd_m   = tstart ? hd_odd : cur_odd_reg;
  assign k_bank  = tstart ? bank_ptr_reg : ~bank_ptr_reg;

  always @* begin
    credit_next = credit_reg;
    if ((fire && tstart) && !credit_ret) begin
      credit_next = credit_reg - 2'd1;
    end else if (!(fire && tstart) && credit_ret) begin
      credit_next = credit_reg + 2'd1;
    end
  end

  // An FP8 k-step fires twice: its low beat keeps j, its high beat steps it.
  always @(posedge clk) begin
    if (rst || flush) begin
      j_reg        <= 3'd0;
      beat_reg     <= 1'b0;
      credit_reg   <= 2'd2;
      bank_ptr_reg <= 1'b0;
    end else begin
      credit_reg <= credit_next;
      if (drop) begin
        j_reg    <= 3'd0;
        beat_reg <= 1'b0;
      end else if (fire) begin
        beat_reg <= f8 & ~beat_reg;
        if (glast) begin
          j_reg <= 3'd0;
        end else if (!f8 || beat_reg) begin
          j_reg <= j_reg + 3'd1;
        end
      end
      if (fire && tstart) begin
        bank_ptr_reg <= ~bank_ptr_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (fire && tstart) begin
      cur_rows_reg <= hd_rows;
      cur_cols_reg <= hd_cols;
      cur_odd_reg  <= hd_odd;
    end
  end

  assign emit_e      = hd_sb + j_reg;
  // emit_e: the byte column of the k-step in both halves (B: b_emit_e)
  // Nibble plane: element k0 + j is in byte (k0 mod 16)/2 + (sb + j)/2 of
  // the A word (a group never crosses a B word, so k0 mod 16 = 8*ahi + sb).
  assign a_emit_e    = a_nib ? {hd_ahi, emit_e[2:1]} : emit_e;
  // INT4 DWCONV: channel c0 + j is nibble j[0] of byte column sb + j/2 (the
  // B word is rotated so that channel c0's byte is in column sb; c0 is even).
  assign b_emit_e    = (i4 & dw) ? (hd_sb + {1'b0, j_reg[2:1]}) : emit_e;
  assign grp_done    = fire & glast;
  assign release_cur = grp_done & ~hd_zero;
  assign zb_take     = fire & tstart & hd_bf;
  assign tile_start  = fire & tstart;
  assign tile_end    = fire & tend;
  // The same without the abort term, for the push select of the tile
  // information FIFO (an abort empties it at the same edge).
  assign tile_end_sel = fire_sel & tend & ~drop;
  // The failing block's first tile waits at the head: every earlier tile has
  // been emitted and has pushed its tile information. The command's early
  // end (drop) then empties the group queue; the bank credits, the bank
  // pointer and E1/E2 stay with the tiles already emitted, whose k-steps
  // and drains complete as usual.
  assign zb_fail      = eq_valid & tstart & hd_bf & zb_err & ~flush & ~drop;
  assign ts_rows     = hd_rows;
  assign ts_cols     = hd_cols;
  assign ts_c_addr   = hd_c_addr;
  assign ts_p_addr   = hd_p_addr;
  assign ts_last     = hd_cmd_last;
  assign ts_cmask    = hd_cmask;

  // -------------------------------------------------------------------------
  // Checksum injection: one INT8 tile per arm
  // -------------------------------------------------------------------------
  reg             inj_tile_reg;
  reg [ IH_W-1:0] inj_hold_reg;
  reg [      4:0] inj_row_reg;
  reg [      4:0] inj_col_reg;
  reg             inj_tgt_reg;
  reg [     31:0] inj_mask_reg;
  wire            inj_take;
  wire            inj_step;

  assign inj_take = fire & tstart & ~bf16 & ~f8 & csum_inj_arm & ~inj_tile_reg &
      (inj_hold_reg == {IH_W{1'b0}});
  // The injected tile's first and last k-step (one k-step when both).
  assign inj_step = fire & ((tstart & inj_take) | (tend & (inj_tile_reg | inj_take)));

  always @(posedge clk) begin
    if (rst || flush) begin
      inj_tile_reg <= 1'b0;
      inj_hold_reg <= {IH_W{1'b0}};
    end else begin
      if (fire && tend && (inj_tile_reg || inj_take)) begin
        inj_tile_reg <= 1'b0;
        inj_hold_reg <= INJ_HOLD[IH_W-1:0];
      end else begin
        if (inj_take) begin
          inj_tile_reg <= 1'b1;
        end
        if (inj_hold_reg != {IH_W{1'b0}}) begin
          inj_hold_reg <= inj_hold_reg - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (inj_take) begin
      inj_row_reg  <= csum_inj_row;
      inj_col_reg  <= csum_inj_col;
      inj_tgt_reg  <= csum_inj_tgt;
      inj_mask_reg <= csum_inj_mask;
    end
  end

  assign csum_inj_taken = inj_take;
  assign inj_col        = inj_col_reg;
  assign inj_tgt        = inj_tgt_reg;
  assign inj_mask       = inj_mask_reg;

  // -------------------------------------------------------------------------
  // E1: selected bytes, masks and flags
  // -------------------------------------------------------------------------
  reg              e1_kv_reg;
  reg              e1_first_reg;
  reg              e1_last_reg;
  reg              e1_bank_reg;
  reg              e1_fp_reg;
  reg              e1_hi_reg;
  reg              e1_f8_reg;
  reg              e1_e5_reg;
  reg              e1_inj_reg;
  reg              e1_i4_reg;
  reg              e1_nsel_reg;
  reg              e1_dwi4_reg;
  reg  [COLS-1:0]  e1_w1v_reg;
  reg  [COLS-1:0]  w1v_next;
  reg  [ROWS-1:0]  e1_av_reg;
  reg  [COLS-1:0]  e1_bv_reg;
  reg  [ROWS*8-1:0] e1_a_reg;
  reg  [COLS*8-1:0] e1_b_reg;
  reg  [COLS*8-1:0] zb_cur_reg;
  reg  [  BA_W-1:0] e1_c_addr_reg;
  reg  [ROWS-1:0]  av_next;
  reg  [COLS-1:0]  bv_next;
  wire [CB_W+3:0]  dw_col;
  integer r;
  integer c;

  // DWCONV column of the k-step: one channel per byte (INT8) or per two
  // byte steps (BF16). GROUPED: the group's column.
  assign dw_col = {4'd0, hd_cb} + (grouped ? {(CB_W + 4) {1'b0}} :
      {{CB_W{1'b0}}, 1'b0, ((bf16 | i4) ? {1'b0, j_reg[2:1]} : j_reg)});

  always @* begin
    for (r = 0; r < ROWS; r = r + 1) begin
      av_next[r] = fire & ~hd_zero & (r < rows_m);
    end
    for (c = 0; c < COLS; c = c + 1) begin
      bv_next[c] = fire & ~hd_zero & (c < cols_m) & (~(dw | grouped) | (dw_col == c[CB_W+3:0]));
      // INT4: the second channel of the last packed column of an odd N
      w1v_next[c] = ~(odd_m & ({1'b0, c[CCNT_W-1:0]} == {1'b0, cols_m} - 1'b1));
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      e1_kv_reg <= 1'b0;
      e1_av_reg <= {ROWS{1'b0}};
      e1_bv_reg <= {COLS{1'b0}};
    end else begin
      e1_kv_reg <= fire;
      e1_av_reg <= av_next;
      e1_bv_reg <= bv_next;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      e1_first_reg <= tstart;
      e1_last_reg  <= tend;
      e1_bank_reg  <= k_bank;
      e1_fp_reg    <= bf16 | f8;
      // BF16: the high byte; FP8: the high beat; INT4: the tile has an upper
      // half (channels n0 + ARRAY_COLS and above), more than COLS/2 packed
      // columns
      e1_hi_reg    <= bf16 ? emit_e[0] : (f8 ? beat_reg : (i4 & (cols_m > HALF_C[CCNT_W-1:0])));
      e1_f8_reg    <= f8;
      e1_e5_reg    <= f8_e5;
      e1_inj_reg   <= inj_step;
      e1_i4_reg    <= i4;
      e1_w1v_reg   <= w1v_next;
      // A nibble plane: the element's nibble; INT4 DWCONV: the channel's
      // (w1 for an odd channel, w0 for an even one)
      e1_nsel_reg  <= (i4 & dw) ? j_reg[0] : emit_e[0];
      e1_dwi4_reg  <= i4 & dw;
      e1_a_reg     <= a_bytes;
      e1_b_reg     <= b_bytes;
    end
  end

  always @(posedge clk) begin
    if (fire && tend) begin
      e1_c_addr_reg <= hd_c_addr;
    end
  end

  // The zero points switch with the first k-step of a block: that k-step
  // reaches E2 in the next cycle, when the new values are in place, and
  // every older k-step has left E2.
  always @(posedge clk) begin
    if (zb_take) begin
      zb_cur_reg <= zb_next;
    end
  end

  // -------------------------------------------------------------------------
  // E2: zero-point subtraction into 9-bit signed operands
  // -------------------------------------------------------------------------
  reg                   e2_kv_reg;
  reg                   e2_first_reg;
  reg                   e2_last_reg;
  reg                   e2_bank_reg;
  reg                   e2_fp_reg;
  reg                   e2_hi_reg;
  reg                   e2_inj_reg;
  reg                   e2_i4_reg;
  reg  [      ROWS-1:0] e2_av_reg;
  reg  [      COLS-1:0] e2_bv_reg;
  reg  [ROWS*OPD_W-1:0] e2_a_reg;
  reg  [COLS*BOPD_W-1:0] e2_b_reg;
  reg  [COLS*BOPD_W-1:0] b_next;
  reg  [COLS*OPD_W-1:0] cs_b_sum;
  reg  [        W4-1:0] w0_d;
  reg  [        W4-1:0] w1_d;
  reg  [      BA_W-1:0] e2_c_addr_reg;
  reg  [ROWS*OPD_W-1:0] a9_next;
  reg  [COLS*OPD_W-1:0] b9_next;
  wire [     OPD_W-1:0] a_zp9;
  wire [    COLS*8-1:0] zb_eff;
  reg  [           3:0] a_nibble;
  reg  [           7:0] a_elem;
  wire                  a_sgn;
  // Bytes of E1 after the FP8 widening (the bytes themselves otherwise)
  wire [    ROWS*8-1:0] a_wide;
  wire [    COLS*8-1:0] b_wide;

  // BF16 bytes and widened FP8 bytes are unsigned with no zero point (A_ZP
  // and the signed flags are zero by the descriptor check; the records' B
  // zero points are not applied).
  assign a_zp9  = {a_signed & a_zp[7], a_zp};
  // A nibble plane has no zero point (A_ZP is zero by the descriptor check):
  // the high plane's nibble takes bits 7:4 of a signed byte (16 times its
  // value, its weight in an INT8 key), the low plane's bits 3:0 of an
  // unsigned byte; the byte is then extended to the 9-bit operand.
  assign a_sgn  = a_nib ? a_nib_signed : a_signed;
  assign zb_eff = e1_fp_reg ? {COLS * 8{1'b0}} : zb_cur_reg;

  // FP8: each row's and each column's element is widened once per beat here
  // and reaches every PE of its row or column through the skew.
  genvar wg;
  generate
    for (wg = 0; wg < ROWS; wg = wg + 1) begin : g_widen_a
      nh_opseq_widen u_widen (
          .x (e1_a_reg[wg*8+:8]),
          .en(e1_f8_reg),
          .e5(e1_e5_reg),
          .hi(e1_hi_reg),
          .q (a_wide[wg*8+:8])
      );
    end
    for (wg = 0; wg < COLS; wg = wg + 1) begin : g_widen_b
      nh_opseq_widen u_widen (
          .x (e1_b_reg[wg*8+:8]),
          .en(e1_f8_reg),
          .e5(e1_e5_reg),
          .hi(e1_hi_reg),
          .q (b_wide[wg*8+:8])
      );
    end
  endgenerate

  always @* begin
    for (r = 0; r < ROWS; r = r + 1) begin
      a_nibble = e1_nsel_reg ? e1_a_reg[r*8+4+:4] : e1_a_reg[r*8+:4];
      if (!a_nib) begin
        a_elem = a_wide[r*8+:8];
      end else if (a_nib_signed) begin
        a_elem = {a_nibble, 4'b0000};
      end else begin
        a_elem = {4'b0000, a_nibble};
      end
      a9_next[r*OPD_W+:OPD_W] = {a_sgn & a_elem[7], a_elem} - a_zp9;
    end
    for (c = 0; c < COLS; c = c + 1) begin
      b9_next[c*OPD_W+:OPD_W] = {b_signed & b_wide[c*8+7], b_wide[c*8+:8]} -
          {b_signed & zb_eff[c*8+7], zb_eff[c*8+:8]};
      // INT4: channel n0+2c in bits 3:0, n0+2c+1 in bits 7:4, each less its
      // 4-bit zero point (nibbles 2c and 2c+1 of the zero-point register)
      // (INT4 DWCONV: only the nibble of the k-step's channel)
      w0_d = ({b_signed & e1_b_reg[c*8+3], e1_b_reg[c*8+:4]} -
              {b_signed & zb_eff[c*8+3], zb_eff[c*8+:4]}) &
          {W4{~(e1_dwi4_reg & e1_nsel_reg)}};
      w1_d = ({b_signed & e1_b_reg[c*8+7], e1_b_reg[c*8+4+:4]} -
              {b_signed & zb_eff[c*8+7], zb_eff[c*8+4+:4]}) &
          {W4{e1_w1v_reg[c] & ~(e1_dwi4_reg & ~e1_nsel_reg)}};
      b_next[c*BOPD_W+:BOPD_W] = e1_i4_reg ? {w1_d, w0_d} : {1'b0, b9_next[c*OPD_W+:OPD_W]};
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      e2_kv_reg <= 1'b0;
      e2_av_reg <= {ROWS{1'b0}};
      e2_bv_reg <= {COLS{1'b0}};
    end else begin
      e2_kv_reg <= e1_kv_reg;
      e2_av_reg <= e1_av_reg;
      e2_bv_reg <= e1_bv_reg;
    end
  end

  always @(posedge clk) begin
    if (e1_kv_reg) begin
      e2_first_reg <= e1_first_reg;
      e2_last_reg  <= e1_last_reg;
      e2_bank_reg  <= e1_bank_reg;
      e2_fp_reg    <= e1_fp_reg;
      e2_hi_reg    <= e1_hi_reg;
      e2_inj_reg   <= e1_inj_reg;
      e2_i4_reg    <= e1_i4_reg;
      e2_a_reg     <= a9_next;
      e2_b_reg     <= b_next;
    end
  end

  always @(posedge clk) begin
    if (e1_kv_reg && e1_last_reg) begin
      e2_c_addr_reg <= e1_c_addr_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Skew (nh_opseq_skew): row r and column c delayed by r and c registers
  // -------------------------------------------------------------------------
  nh_opseq_skew #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .OPD_W     (OPD_W),
      .BOPD_W    (BOPD_W)
  ) u_skew (
      .clk         (clk),
      .rst         (rst),
      .e2_kv       (e2_kv_reg),
      .e2_first    (e2_first_reg),
      .e2_last     (e2_last_reg),
      .e2_bank     (e2_bank_reg),
      .e2_fp       (e2_fp_reg),
      .e2_hi       (e2_hi_reg),
      .e2_inj      (e2_inj_reg),
      .e2_i4       (e2_i4_reg),
      .e2_av       (e2_av_reg),
      .e2_a        (e2_a_reg),
      .e2_bv       (e2_bv_reg),
      .e2_b        (e2_b_reg),
      .inj_row     (inj_row_reg),
      .a_edge      (a_edge),
      .a_valid_edge(a_valid_edge),
      .k_valid_edge(k_valid_edge),
      .k_first_edge(k_first_edge),
      .k_last_edge (k_last_edge),
      .k_bank_edge (k_bank_edge),
      .k_fp_edge   (k_fp_edge),
      .k_hi_edge   (k_hi_edge),
      .k_inj_edge  (k_inj_edge),
      .k_i4_edge   (k_i4_edge),
      .b_edge      (b_edge),
      .b_valid_edge(b_valid_edge)
  );

  assign cs_kv     = e2_kv_reg;
  assign cs_first  = e2_first_reg;
  assign cs_last   = e2_last_reg;
  assign cs_bank   = e2_bank_reg;
  assign cs_fp     = e2_fp_reg;
  assign cs_av     = e2_av_reg;
  assign cs_a      = e2_a_reg;
  assign cs_bv     = e2_bv_reg;
  // Checksum B operand per column: the 9-bit operand, or (INT4) w0 + w1
  always @* begin
    for (c = 0; c < COLS; c = c + 1) begin
      cs_b_sum[c*OPD_W+:OPD_W] = e2_i4_reg ?
          ({{(OPD_W - W4) {e2_b_reg[c*BOPD_W+W4-1]}}, e2_b_reg[c*BOPD_W+:W4]} +
           {{(OPD_W - W4) {e2_b_reg[c*BOPD_W+BOPD_W-1]}}, e2_b_reg[c*BOPD_W+W4+:W4]}) :
          e2_b_reg[c*BOPD_W+:OPD_W];
    end
  end

  assign cs_b      = cs_b_sum;
  assign cs_c_addr = e2_c_addr_reg;

  assign idle     = ~eq_valid & ~e1_kv_reg & ~e2_kv_reg;
  assign progress = fire;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = (^eq_count) ^ hd_len[3];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
