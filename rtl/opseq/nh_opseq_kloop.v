// nh_opseq_kloop: k-step loop of the operand sequencer.
// Function: for each tile from nh_opseq_tile, emits the tile's groups of up
// to eight k-steps in k order: MATMUL k0 = 0, 8, ..; CONV (ky, kx, c0) with
// c0 = 0, 8, .. < C; DWCONV (ky, kx, c0) with c0 walking the tile's
// channels. Each group goes at once to the A side, the B side and the
// emitter, which also learns the first tile of each column block (it waits
// for that block's zero points). Group byte offsets are walked with
// one add per field: A ky*DH*A_stride + kx*DW*C_PITCH + c0 (K-major A:
// A + m0 + c0*A_stride), B kpos*C_PITCH + c0 (K-major B: B + n0 +
// kpos*C_PITCH*B_stride + c0*B_stride; DWCONV: B + kpos*B_stride + c0).
// MATMUL head mask on K (hm_k): the groups of a pruned head are walked
// (addresses advance) but pushed nowhere; the first and last flags go to
// the first and last kept group, and a tile with no kept group pushes one
// zero group (one k-step, two byte steps for BF16) to the emitter only.
// GROUPED MATMUL, nibble-plane A, A_GKMAJOR, B_GSTRIDE: below the ports.
// Latency: one group per cycle while all three queues have room; a pruned
// group takes one cycle and needs no queue room.
// Handshakes: t_valid/t_ready (tile), ga/gb/ge valid/ready (group queues);
// a group is pushed to the three queues in the same cycle (a zero group to
// the emitter queue alone).
`include "nh_defs.vh"

module nh_opseq_kloop #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer BA_W       = 19
) (
    // Clock, reset and abort flush
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            flush,
    // Command constants
    input  wire                            conv,
    input  wire                            dw,
    // INT4 weights: DWCONV reads channel c's weight from byte c/2
    input  wire                            i4,
    input  wire                            a_kmajor,
    input  wire                            b_kmajor,
    input  wire                            bf16,
    input  wire [                    15:0] dim_k,
    input  wire [                     3:0] dim_kh,
    input  wire [                     3:0] dim_kw,
    input  wire [                BA_W-1:0] b_base,
    input  wire [                BA_W-1:0] b_stride,
    input  wire [                BA_W-1:0] c_pitch,
    input  wire [                BA_W-1:0] dh_as,
    input  wire [                BA_W-1:0] dw_cp,
    input  wire [                BA_W-1:0] cp_bs,
    input  wire [                BA_W-1:0] as8,
    input  wire [                BA_W-1:0] bs8,
    // MATMUL head mask on K: kept heads with K terms (bits 0..15), K terms
    // past head 15 (kept), head length in k-loop units
    input  wire                            hm_k,
    input  wire [                    15:0] kmask,
    input  wire                            k_tail,
    input  wire [                    16:0] head_kw,
    // GROUPED MATMUL: k-steps per column, head mask of the columns (heads
    // at or above 16 kept); A nibble plane (two elements per byte)
    input  wire                            grouped,
    input  wire [                    15:0] group_k,
    input  wire                            hm_g,
    input  wire [                    15:0] hmask,
    input  wire                            a_nib,
    // GROUPED: A K-major per group with its group step, B groups a B stride
    // apart, groups skipped as pruned heads (bit n for column n < 16)
    input  wire                            a_gk,
    input  wire [                BA_W-1:0] a_gstride,
    input  wire                            b_gs,
    input  wire [                    15:0] gskip,
    output wire                            idle,
    // Tile from the tile loop
    input  wire                            t_valid,
    output wire                            t_ready,
    input  wire                            t_sel,
    input  wire [$clog2(ARRAY_ROWS+1)-1:0] t_rows,
    input  wire [$clog2(ARRAY_COLS+1)-1:0] t_cols,
    input  wire                            t_odd,
    input  wire [                    15:0] t_n0,
    input  wire [                BA_W-1:0] t_a_mbase,
    input  wire [                BA_W-1:0] t_b_nbase,
    input  wire [                BA_W-1:0] t_p_nbase,
    input  wire [                BA_W-1:0] t_c_addr,
    input  wire                            t_last,
    input  wire                            t_block_first,
    // A side group queue
    output wire                            ga_valid,
    input  wire                            ga_ready,
    output wire [                     1:0] ga_kind,
    output wire [                BA_W-1:0] ga_goff,
    output wire [                     3:0] ga_len,
    output wire [                     2:0] ga_sb,
    output wire                            ga_cont,
    output wire [$clog2(ARRAY_ROWS+1)-1:0] ga_lines,
    output wire                            ga_tsel,
    output wire                            ga_last,
    // B side group queue
    output wire                            gb_valid,
    input  wire                            gb_ready,
    output wire [                     1:0] gb_kind,
    output wire [                BA_W-1:0] gb_goff,
    output wire [                     3:0] gb_len,
    output wire [                     2:0] gb_sb,
    output wire [$clog2(ARRAY_COLS+1)-1:0] gb_lines,
    output wire                            gb_tsel,
    output wire                            gb_last,
    // Emitter group queue
    output wire                            ge_valid,
    input  wire                            ge_ready,
    output wire [                     2:0] ge_sb,
    output wire [                     3:0] ge_len,
    output wire [  $clog2(ARRAY_COLS)-1:0] ge_cb,
    output wire                            ge_tfirst,
    output wire                            ge_tlast,
    output wire [$clog2(ARRAY_ROWS+1)-1:0] ge_rows,
    output wire [$clog2(ARRAY_COLS+1)-1:0] ge_cols,
    output wire                            ge_odd,
    output wire [                BA_W-1:0] ge_c_addr,
    output wire [                BA_W-1:0] ge_p_addr,
    output wire                            ge_cmd_last,
    output wire                            ge_block_first,
    output wire                            ge_zero,
    output wire                            ge_ahi,
    output wire [          ARRAY_COLS-1:0] ge_cmask
);

  // GROUPED MATMUL: output column n sums k in [n*GROUP_K, (n+1)*GROUP_K); the
  // tile's columns are walked in order, each column's k range in groups that
  // end at a word boundary or at the column's end (ROW A, BCAST B at B + k, one
  // column per group); columns of pruned heads (hm_g) are skipped in one cycle
  // each, and so are the columns below 16 named by group_skip. A nibble-plane A
  // (a_nib) reads the word that holds element k at byte k/2 and tells the
  // emitter which half of it the group uses. A_GKMAJOR: A is K-major per group
  // (COL groups from A + m0 + n*A_GSTRIDE; a group that continues its column
  // continues the A side's running k-step address). B_GSTRIDE: the B element j
  // of column n is at B + n*B_stride + j (BCAST of that word, which the B side
  // rotates to the group's byte column). A group ends where a word of any side
  // it reads ends: at a k word boundary (row-major A or B at B + k) and at a j
  // word boundary (B_GSTRIDE).

  // Group kinds (same encoding as nh_opseq_fetch)
  localparam [1:0] KIND_ROW = 2'd0;
  localparam [1:0] KIND_COL = 2'd1;
  localparam [1:0] KIND_BCAST = 2'd2;
  localparam [1:0] KIND_COL2 = 2'd3;

  localparam integer COLS = ARRAY_COLS;
  localparam integer RCNT_W = $clog2(ARRAY_ROWS + 1);
  localparam integer CCNT_W = $clog2(ARRAY_COLS + 1);
  localparam integer CB_W = $clog2(ARRAY_COLS);
  localparam integer C_W = 17;  // the width of head_kw too
  localparam integer WIDE_W = (BA_W > C_W) ? BA_W : C_W;
  // Depthwise group width: channels of one A word that fall in the tile
  localparam integer DGW = (COLS < 8) ? COLS : 8;
  localparam integer CB_LOG = $clog2(COLS);
  localparam [C_W-1:0] DGW_C = DGW[C_W-1:0];
  localparam [C_W-1:0] EIGHT_C = 8;
  // States
  localparam K_IDLE = 1'b0;
  localparam K_GRP = 1'b1;

  generate
    if (ARRAY_ROWS < 4 || ARRAY_COLS < 4 || BA_W < 8) begin : g_check_params
      $fatal(1, "nh_opseq_kloop: array of at least 4 x 4");
    end
  endgenerate

  reg               state_reg;
  reg               state_next;
  // Tile fields
  reg               sel_reg;
  reg  [RCNT_W-1:0] rows_reg;
  reg  [CCNT_W-1:0] cols_reg;
  // INT4: the tile's last packed column holds one channel only
  reg               odd_reg;
  reg  [  CB_W-1:0] n0_lo_reg;
  reg  [  BA_W-1:0] pnb_reg;
  reg  [  BA_W-1:0] caddr_reg;
  reg               last_reg;
  reg               bf_reg;
  reg  [   C_W-1:0] c_start_reg;
  reg  [   C_W-1:0] c_end_reg;
  // Group walk
  reg               first_reg;
  reg  [   C_W-1:0] c0_reg;
  reg  [       3:0] kx_reg;
  reg  [       3:0] ky_reg;
  reg  [  BA_W-1:0] a_kb_reg;
  reg  [  BA_W-1:0] a_kyb_reg;
  reg  [  BA_W-1:0] b_kb_reg;
  reg  [  BA_W-1:0] a_cacc_reg;
  reg  [  BA_W-1:0] b_cacc_reg;
  wire              take_tile;
  wire              push_grp;
  wire [   C_W-1:0] c_step;
  wire [   C_W-1:0] c_left;
  wire              c_last;
  wire              kx_last;
  wire              ky_last;
  wire              g_last;
  wire [       3:0] len;
  wire [WIDE_W-1:0] c0_wide;
  wire [WIDE_W-1:0] c0_word_wide;
  wire [  BA_W-1:0] c0_b;
  wire [  BA_W-1:0] c0_half_b;
  wire [   C_W-1:0] dw_chans;
  wire [  BA_W-1:0] c0_word_b;
  wire [  BA_W-1:0] b_kstep;
  wire [  CB_W-1:0] cb_rel;
  wire [   C_W-1:0] dw_c_start;
  wire [   C_W-1:0] dw_c_end;
  // Head mask on K: head of the current group and the group's offset in it
  reg  [       4:0] head_reg;
  reg  [   C_W-1:0] cih_reg;
  reg               zero_reg;
  wire [   C_W-1:0] cih_step;
  wire              head_end;
  wire              cur_kept;
  wire              tail_pruned;
  wire              kept_last;
  wire              none_kept;
  wire              walk_step;
  wire              skip_grp;
  wire              tile_done;
  // GROUPED walk: the block's first k, the current k, the current column's
  // end, the column within the tile and the tile's kept columns
  reg  [   C_W-1:0] gbase_reg;
  reg  [   C_W-1:0] gk_cur_reg;
  reg  [   C_W-1:0] gend_reg;
  reg  [    CB_W:0] gcol_reg;
  reg  [  COLS-1:0] cmask_reg;
  reg  [  COLS-1:0] cmask_d;
  wire [   C_W-1:0] gk_w;
  wire [   C_W-1:0] gbase_d;
  wire [   C_W-1:0] g_rem;
  wire [       3:0] g_wlen;
  wire [       3:0] g_len;
  wire              g_col_end;
  wire              g_col_kept;
  wire              g_none_after;
  wire              g_col_last;
  wire [WIDE_W-1:0] gk_wide;
  wire [WIDE_W-1:0] gk_word;
  wire [WIDE_W-1:0] gk_nib_word;
  wire [WIDE_W-1:0] a_off_nib;
  // GROUPED column walk of A_GKMAJOR and B_GSTRIDE: the column's A and B
  // bases and the k-step j within the column
  reg  [  BA_W-1:0] acol_reg;
  reg  [  BA_W-1:0] bcol_reg;
  reg  [   C_W-1:0] gj_reg;
  wire [       3:0] g_klim;
  wire [       3:0] g_jlim;
  wire [  BA_W-1:0] gj_b;
  wire [WIDE_W-1:0] gj_wide;
  wire [WIDE_W-1:0] gk_byte;
  integer c;

  // Depthwise channel range of the tile, in elements (INT8) or bytes (BF16).
  assign dw_c_start = bf16 ? {t_n0, 1'b0} : {1'b0, t_n0};
  // INT4: 2*t_cols - t_odd channels (t_cols packed columns).
  assign dw_chans   = i4 ? ({{(C_W - CCNT_W - 1) {1'b0}}, t_cols, 1'b0} -
                            {{(C_W - 1) {1'b0}}, t_odd}) :
      {{(C_W - CCNT_W) {1'b0}}, t_cols};
  assign dw_c_end   = bf16 ? ({t_n0, 1'b0} + {{(C_W - CCNT_W - 1) {1'b0}}, t_cols, 1'b0}) :
      ({1'b0, t_n0} + dw_chans);

  assign take_tile = (state_reg == K_IDLE) & t_valid;
  assign push_grp  = (state_reg == K_GRP) & cur_kept & ge_ready &
      (zero_reg | (ga_ready & gb_ready));
  assign skip_grp  = (state_reg == K_GRP) & ~cur_kept;
  assign walk_step = push_grp | skip_grp;
  assign c_step    = (dw && !bf16) ? DGW_C : EIGHT_C;
  assign c_left    = c_end_reg - c0_reg;
  assign c_last    = (c_left <= c_step);
  assign kx_last   = ~conv | (kx_reg == dim_kw - 4'd1);
  assign ky_last   = ~conv | (ky_reg == dim_kh - 4'd1);
  assign g_last    = c_last & kx_last & ky_last;
  assign len       = zero_reg ? (bf16 ? 4'd2 : 4'd1) :
      (grouped ? g_len : (c_last ? c_left[3:0] : c_step[3:0]));
  // Head mask on K (MATMUL: eight k-loop units per group, and a head is a
  // multiple of eight long, so a group never straddles two heads). A group
  // is the last kept one when no kept head with K terms follows its head.
  assign cih_step    = cih_reg + EIGHT_C;
  assign head_end    = (head_kw == cih_step);
  assign cur_kept    = zero_reg | (grouped ? g_col_kept : (~hm_k | head_reg[4] |
      kmask[head_reg[3:0]]));
  assign tail_pruned = ~head_reg[4] & (((kmask >> head_reg[3:0]) >> 1) == 16'd0) & ~k_tail;
  assign kept_last   = zero_reg | (grouped ? (g_col_end & g_none_after) :
      (g_last | (hm_k & head_end & tail_pruned)));
  assign none_kept   = hm_k & (kmask == 16'd0) & ~k_tail;
  assign tile_done   = (push_grp & kept_last) | (skip_grp & (grouped ? g_col_last : g_last));
  assign c0_wide   = {{(WIDE_W - C_W) {1'b0}}, c0_reg};
  // A depthwise group reads the aligned word that holds channel c0.
  assign c0_word_wide = {c0_wide[WIDE_W-1:3], 3'b000};
  assign c0_b      = c0_wide[BA_W-1:0];
  assign c0_half_b = {1'b0, c0_wide[BA_W-1:1]};
  assign c0_word_b = c0_word_wide[BA_W-1:0];
  // A K-major BF16 CONV weight row is (ky*KW + kx)*(C_PITCH/2) + c, so a
  // kernel position steps by half of C_PITCH*B_stride (C_PITCH is even).
  assign b_kstep   = dw ? b_stride : (b_kmajor ? (bf16 ? {1'b0, cp_bs[BA_W-1:1]} : cp_bs) :
      c_pitch);
  // Channel c0 relative to the tile's first column (c0 - n0 < ARRAY_COLS).
  // A BF16 DWCONV walks byte offsets 2*n0 .. 2*(n0+cols), eight bytes (four
  // channels) per group; its column is half the byte offset.
  // INT4 DWCONV: the PE column of channel c0 is (c0 - n0)/2 (n0 is a
  // multiple of 2*ARRAY_COLS there, so n0_lo_reg is zero).
  assign cb_rel    = ((bf16 | i4) ? c0_reg[CB_W:1] : c0_reg[CB_W-1:0]) - n0_lo_reg;

  // -------------------------------------------------------------------------
  // GROUPED walk
  // -------------------------------------------------------------------------
  // The columns of a block are consecutive groups of k, so the block's first
  // k steps by GROUP_K*ARRAY_COLS from block to block (no multiply).
  assign gk_w        = {1'b0, group_k};
  assign gbase_d     = !t_block_first ? gbase_reg : ((t_n0 == 16'd0) ? {C_W{1'b0}} :
      gbase_reg + (gk_w << CB_LOG));
  // A group ends at the next word boundary of every side that reads words
  // in k (row-major A, B at B + k) or in j (B_GSTRIDE), or at the column's
  // end. A_GKMAJOR with B_GSTRIDE splits at j boundaries only.
  assign g_rem       = gend_reg - gk_cur_reg;
  assign g_klim      = (a_gk && b_gs) ? 4'd8 : (4'd8 - {1'b0, gk_cur_reg[2:0]});
  assign g_jlim      = b_gs ? (4'd8 - {1'b0, gj_reg[2:0]}) : 4'd8;
  assign g_wlen      = (g_klim < g_jlim) ? g_klim : g_jlim;
  assign g_col_end   = (g_rem <= {{(C_W - 4) {1'b0}}, g_wlen});
  assign g_len       = g_col_end ? g_rem[3:0] : g_wlen;
  assign g_col_kept  = cmask_reg[gcol_reg[CB_W-1:0]];
  assign g_none_after = ((cmask_reg >> gcol_reg[CB_W-1:0]) >> 1) == {COLS{1'b0}};
  assign g_col_last  = (gcol_reg == cols_reg - 1'b1);
  assign gk_wide     = {{(WIDE_W - C_W) {1'b0}}, gk_cur_reg};
  assign gk_word     = {gk_wide[WIDE_W-1:3], 3'b000};
  assign gk_nib_word = {1'b0, gk_wide[WIDE_W-1:4], 3'b000};

  // Kept columns of the tile: c < t_cols, and with the head mask the head
  // n0 + c kept (heads at or above 16 are kept).
  always @* begin
    for (c = 0; c < COLS; c = c + 1) begin
      cmask_d[c] = (c < t_cols) & (~hm_g | ((t_n0 + c[15:0]) >= 16'd16) | hmask[t_n0[3:0]+c[3:0]]) &
          (((t_n0 + c[15:0]) >= 16'd16) | ~gskip[t_n0[3:0]+c[3:0]]);
    end
  end

  always @(posedge clk) begin
    if (take_tile) begin
      gbase_reg  <= gbase_d;
      gk_cur_reg <= gbase_d;
      gend_reg   <= gbase_d + gk_w;
      gcol_reg   <= {(CB_W + 1) {1'b0}};
      cmask_reg  <= cmask_d;
    end else if (walk_step && grouped) begin
      if (!g_col_kept || g_col_end) begin
        gcol_reg   <= gcol_reg + 1'b1;
        gk_cur_reg <= gend_reg;
        gend_reg   <= gend_reg + gk_w;
      end else begin
        gk_cur_reg <= gk_cur_reg + {{(C_W - 4) {1'b0}}, g_len};
      end
    end
  end

  // Column bases of A_GKMAJOR (A + m0 + n*A_GSTRIDE) and B_GSTRIDE (B +
  // n*B_stride), one add per column; j restarts at each column.
  always @(posedge clk) begin
    if (take_tile) begin
      acol_reg <= t_a_mbase;
      bcol_reg <= t_b_nbase;
      gj_reg   <= {C_W{1'b0}};
    end else if (walk_step && grouped) begin
      if (!g_col_kept || g_col_end) begin
        acol_reg <= acol_reg + a_gstride;
        bcol_reg <= bcol_reg + b_stride;
        gj_reg   <= {C_W{1'b0}};
      end else begin
        gj_reg <= gj_reg + {{(C_W - 4) {1'b0}}, g_len};
      end
    end
  end

  always @* begin
    state_next = state_reg;
    case (state_reg)
      K_IDLE: begin
        if (t_valid) begin
          state_next = K_GRP;
        end
      end
      default: begin
        if (tile_done) begin
          state_next = K_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg <= K_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (take_tile) begin
      sel_reg     <= t_sel;
      rows_reg    <= t_rows;
      cols_reg    <= t_cols;
      odd_reg     <= t_odd;
      n0_lo_reg   <= t_n0[CB_W-1:0];
      pnb_reg     <= t_p_nbase;
      caddr_reg   <= t_c_addr;
      last_reg    <= t_last;
      bf_reg      <= t_block_first;
      c_start_reg <= dw ? dw_c_start : {C_W{1'b0}};
      c_end_reg   <= dw ? dw_c_end : {1'b0, dim_k};
    end
  end

  // The zero group of a tile whose every K group is pruned, or of a tile
  // without columns (a command without output rows: no operand is read).
  // Control state: it selects which queues a push uses.
  always @(posedge clk) begin
    if (rst || flush) begin
      zero_reg <= 1'b0;
    end else if (take_tile) begin
      zero_reg <= grouped ? (cmask_d == {COLS{1'b0}}) : (none_kept | (t_cols == {CCNT_W{1'b0}}));
    end
  end

  always @(posedge clk) begin
    if (take_tile) begin
      head_reg <= 5'd0;
      cih_reg  <= {C_W{1'b0}};
    end else if (walk_step) begin
      head_reg <= (head_end && !head_reg[4]) ? head_reg + 5'd1 : head_reg;
      cih_reg  <= head_end ? {C_W{1'b0}} : cih_step;
    end
  end

  // Group walk: c0 inner, then kx, then ky.
  always @(posedge clk) begin
    if (take_tile) begin
      first_reg  <= 1'b1;
      c0_reg     <= dw ? dw_c_start : {C_W{1'b0}};
      kx_reg     <= 4'd0;
      ky_reg     <= 4'd0;
      a_kb_reg   <= a_kmajor ? t_a_mbase : {BA_W{1'b0}};
      a_kyb_reg  <= a_kmajor ? t_a_mbase : {BA_W{1'b0}};
      b_kb_reg   <= dw ? b_base : (b_kmajor ? t_b_nbase : {BA_W{1'b0}});
      a_cacc_reg <= {BA_W{1'b0}};
      b_cacc_reg <= {BA_W{1'b0}};
    end else if (walk_step) begin
      if (push_grp) begin
        first_reg <= 1'b0;
      end
      if (!c_last) begin
        c0_reg     <= c0_reg + c_step;
        a_cacc_reg <= a_cacc_reg + as8;
        b_cacc_reg <= b_cacc_reg + bs8;
      end else begin
        c0_reg     <= c_start_reg;
        a_cacc_reg <= {BA_W{1'b0}};
        b_cacc_reg <= {BA_W{1'b0}};
        b_kb_reg   <= b_kb_reg + b_kstep;
        if (!kx_last) begin
          kx_reg   <= kx_reg + 4'd1;
          a_kb_reg <= a_kb_reg + dw_cp;
        end else begin
          kx_reg    <= 4'd0;
          ky_reg    <= ky_reg + 4'd1;
          a_kyb_reg <= a_kyb_reg + dh_as;
          a_kb_reg  <= a_kyb_reg + dh_as;
        end
      end
    end
  end

  assign t_ready = (state_reg == K_IDLE);
  assign idle = (state_reg == K_IDLE);

  // A side
  assign ga_valid = (state_reg == K_GRP) & cur_kept & ~zero_reg & gb_ready & ge_ready;
  assign ga_kind  = (a_kmajor || (grouped && a_gk)) ? (bf16 ? KIND_COL2 : KIND_COL) : KIND_ROW;
  // A nibble plane: element k is in byte k/2, so a group reads the word at
  // byte (k0/2) rounded down to a word (two groups of eight per word).
  assign a_off_nib = {1'b0, c0_wide[WIDE_W-1:4], 3'b000};
  assign ga_goff  = grouped ? (a_gk ? acol_reg : (a_nib ? gk_nib_word[BA_W-1:0] :
                                                  gk_word[BA_W-1:0])) :
      (a_kb_reg + (a_kmajor ? a_cacc_reg : (dw ? c0_word_b :
                                            (a_nib ? a_off_nib[BA_W-1:0] : c0_b))));
  assign ga_len   = len;
  // The group's first byte column: k mod 8, or j mod 8 where only j
  // boundaries split (A_GKMAJOR with B_GSTRIDE).
  assign ga_sb    = grouped ? ((a_gk && b_gs) ? gj_reg[2:0] : gk_cur_reg[2:0]) :
      (dw ? c0_reg[2:0] : 3'd0);
  // A_GKMAJOR: a group after the first of its column continues at the A
  // side's running k-step address.
  assign ga_cont  = grouped & a_gk & (gj_reg != {C_W{1'b0}});
  assign ga_lines = rows_reg;
  assign ga_tsel  = sel_reg;
  assign ga_last  = kept_last;

  // B side
  assign gb_valid = (state_reg == K_GRP) & cur_kept & ~zero_reg & ga_ready & ge_ready;
  assign gb_kind  = (dw || grouped) ? KIND_BCAST : (b_kmajor ? (bf16 ? KIND_COL2 : KIND_COL) :
      KIND_ROW);
  // GROUPED: B is one vector of N*GROUP_K elements, element k at B + k, or
  // with B_GSTRIDE element j of column n at B + n*B_stride + j. A BCAST
  // offset is the byte address of the group's first element: the B side
  // rotates the word so that this byte lands in byte column sb.
  assign gj_wide  = {{(WIDE_W - C_W) {1'b0}}, gj_reg};
  assign gj_b     = gj_wide[BA_W-1:0];
  assign gk_byte  = gk_wide;
  assign gb_goff  = grouped ? (b_gs ? (bcol_reg + gj_b) : (b_base + gk_byte[BA_W-1:0])) :
      (b_kb_reg + (b_kmajor ? b_cacc_reg : ((dw & i4) ? c0_half_b : c0_b)));
  assign gb_len   = len;
  assign gb_sb    = ga_sb;
  assign gb_lines = cols_reg;
  assign gb_tsel  = sel_reg;
  assign gb_last  = kept_last;

  // Emitter
  assign ge_valid       = (state_reg == K_GRP) & cur_kept & (zero_reg | (ga_ready & gb_ready));
  assign ge_sb          = ga_sb;
  assign ge_len         = len;
  assign ge_cb          = grouped ? gcol_reg[CB_W-1:0] : (dw ? cb_rel : {CB_W{1'b0}});
  assign ge_tfirst      = first_reg;
  assign ge_tlast       = kept_last;
  assign ge_rows        = rows_reg;
  assign ge_cols        = cols_reg;
  assign ge_odd         = odd_reg;
  assign ge_c_addr      = caddr_reg;
  assign ge_p_addr      = pnb_reg;
  assign ge_cmd_last    = last_reg;
  assign ge_block_first = bf_reg;
  assign ge_zero        = zero_reg;
  // Half of the A word that a nibble group uses (element k0 at byte k0/2).
  assign ge_ahi         = grouped ? gk_cur_reg[3] : c0_reg[3];
  assign ge_cmask       = grouped ? cmask_reg : {COLS{1'b1}};

  // Offsets wrap modulo the scratchpad size: channel bits above it are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = (^c0_wide) ^ (^c0_word_wide) ^ (^a_off_nib) ^ (^gk_word) ^ (^gk_nib_word) ^
      (^gk_wide) ^ (^gj_wide) ^ (^gk_byte) ^ (^c0_word_b);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
