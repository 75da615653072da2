// nh_opseq_tile: output tile loop and line base walker of the operand sequencer.
// Function: walks the output tiles of a command, column blocks of
// ARRAY_COLS channels outer and row tiles of ARRAY_ROWS output rows inner.
// For each tile it writes the byte address of every A line (MATMUL: row m of
// A; CONV/DWCONV: input pixel of output pixel m, walked over ox, oy and
// image with the stride constants) and of every B line (row n of B) into
// the half of the line tables named by t_sel, then hands the tile to the
// k-step loop. Counters walk the strides: no multiply or divide. With a
// keep list (kl_rows_en) the output rows end after row kl_rows - 1 (MATMUL
// row or conv pixel in row-major order); zero_rows makes the command one
// tile of no row and no column that starts no block. With a MATMUL head
// mask on the columns (hm_n; hmask: kept heads that hold columns) the blocks
// of pruned heads are skipped, one per cycle in ST_SKIP, and the last kept
// block ends the command. C_TRANS and the GROUPED bases: below the ports.
// Latency: max(ARRAY_ROWS, ARRAY_COLS) cycles per tile walk; the next walk
// starts when the other table half is released by both operand sides (or,
// for a zero group, by the k loop).
// Handshakes: t_valid/t_ready (tile handoff); tables released by pulses.
`include "nh_defs.vh"

module nh_opseq_tile #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer BA_W       = 19
) (
    // Clock, reset and abort flush
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            flush,
    // Command (constants held by the caller while the command runs)
    input  wire                            start,
    input  wire                            conv,
    input  wire                            bf16,
    input  wire [                     1:0] out_shift,
    input  wire                            c_trans,
    // INT4 weights: blocks of 2*ARRAY_COLS channels on ARRAY_COLS packed
    // B lines (two channels per weight byte)
    input  wire                            i4,
    input  wire [                BA_W-1:0] a_base,
    input  wire [                BA_W-1:0] b_base,
    input  wire [                BA_W-1:0] c_base,
    input  wire [                BA_W-1:0] p_base,
    input  wire [                BA_W-1:0] a_stride,
    input  wire [                BA_W-1:0] b_stride,
    input  wire [                BA_W-1:0] c_stride,
    input  wire [                BA_W-1:0] img_stride,
    input  wire [                BA_W-1:0] sh_as,
    input  wire [                BA_W-1:0] sw_cp,
    // GROUPED: byte step between the groups of A (A_GKMAJOR, else zero),
    // groups of B a B stride apart; ACC_C partial base and stride
    input  wire [                BA_W-1:0] a_gstride,
    input  wire                            b_gstride,
    input  wire [                BA_W-1:0] acc_base,
    input  wire [                BA_W-1:0] acc_stride,
    input  wire [                    15:0] dim_m,
    input  wire [                    15:0] dim_n,
    input  wire [                    15:0] dim_batch,
    input  wire [                    15:0] dim_oh,
    input  wire [                    15:0] dim_ow,
    input  wire                            kl_rows_en,
    input  wire [                    15:0] kl_rows,
    input  wire                            zero_rows,
    input  wire                            hm_n,
    input  wire [                    15:0] hmask,
    input  wire [                    15:0] head_n,
    output wire                            done,
    // Line table writes
    output wire                            ta_wr_valid,
    output wire                            ta_wr_sel,
    output wire [  $clog2(ARRAY_ROWS)-1:0] ta_wr_idx,
    output wire [                BA_W-1:0] ta_wr_addr,
    output wire                            tb_wr_valid,
    output wire                            tb_wr_sel,
    output wire [  $clog2(ARRAY_COLS)-1:0] tb_wr_idx,
    output wire [                BA_W-1:0] tb_wr_addr,
    // Table releases from the operand sides
    input  wire                            rel_a_valid,
    input  wire                            rel_a_sel,
    input  wire                            rel_b_valid,
    input  wire                            rel_b_sel,
    // A tile pushed as a zero group (head mask on K) reaches neither side:
    // the k loop releases both of its table halves
    input  wire                            rel_z_valid,
    input  wire                            rel_z_sel,
    // Tile handoff to the k-step loop
    output wire                            t_valid,
    input  wire                            t_ready,
    output wire                            t_sel,
    output wire [$clog2(ARRAY_ROWS+1)-1:0] t_rows,
    output wire [$clog2(ARRAY_COLS+1)-1:0] t_cols,
    output wire                            t_odd,
    output wire [                    15:0] t_n0,
    output wire [                BA_W-1:0] t_a_mbase,
    output wire [                BA_W-1:0] t_b_nbase,
    output wire [                BA_W-1:0] t_p_nbase,
    output wire [                BA_W-1:0] t_c_addr,
    output wire [                BA_W-1:0] t_acc_addr,
    output wire                            t_last,
    output wire                            t_block_first
);

  // C_TRANS: element (m, n) at C + n*C_stride + m*size (row step size, block
  // step ARRAY_COLS*C_stride); the ACC_C partial is walked the same way (size
  // 4, ACC_STRIDE) into t_acc_addr. A GROUPED A_GKMAJOR tile's A base adds
  // n0*A_GSTRIDE, a B_GSTRIDE tile's B base is B + n0*B_stride.

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer WALK_N = (ROWS > COLS) ? ROWS : COLS;
  localparam integer WIDX_W = $clog2(WALK_N);
  localparam integer RW = $clog2(ROWS);
  localparam integer CW = $clog2(COLS);
  localparam integer RCNT_W = $clog2(ROWS + 1);
  localparam integer CCNT_W = $clog2(COLS + 1);
  localparam integer WIDX_LAST_I = WALK_N - 1;
  localparam [WIDX_W-1:0] WIDX_LAST = WIDX_LAST_I[WIDX_W-1:0];
  localparam [WIDX_W:0] ROWS_W = ROWS[WIDX_W:0];
  localparam [WIDX_W:0] COLS_W = COLS[WIDX_W:0];
  localparam [15:0] COLS16 = COLS[15:0];
  localparam [BA_W-1:0] ROWS_B = ROWS[BA_W-1:0];
  localparam [BA_W-1:0] COLS_B = COLS[BA_W-1:0];
  localparam [CCNT_W-1:0] COLS_C = COLS[CCNT_W-1:0];
  // States
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_WALK = 3'd2;
  localparam [2:0] ST_DONE = 3'd3;
  localparam [2:0] ST_SKIP = 3'd4;
  // Heads 0..15 have mask bits; head counts saturate at 16 (kept).
  localparam [4:0] HEAD_SAT = 5'd16;
  localparam integer CB_LOG = $clog2(COLS);

  generate
    if (ROWS < 4 || COLS < 4 || BA_W < 8) begin : g_check_params
      $fatal(1, "nh_opseq_tile: array of at least 4 x 4");
    end
  endgenerate

  reg  [       2:0] state_reg;
  reg  [       2:0] state_next;
  // Head of the current column block and its first column within the head
  reg  [       4:0] head_reg;
  reg  [      15:0] cih_reg;
  wire [      15:0] cih_step;
  wire              head_end;
  wire [       4:0] nx_head;
  wire              nx_kept;
  wire              tail_pruned;
  wire              blk_step;
  wire              first_skip;
  wire              skip_next;
  reg               wsel_reg;
  reg  [       1:0] busy_a_reg;
  reg  [       1:0] busy_b_reg;
  reg  [WIDX_W-1:0] widx_reg;
  // Block (column) state
  reg  [      15:0] n0_reg;
  reg               blk_first_reg;
  reg  [  BA_W-1:0] b_nb_reg;
  reg  [  BA_W-1:0] p_nb_reg;
  reg  [  BA_W-1:0] c_noff_reg;
  reg  [  BA_W-1:0] b_kn_reg;
  reg  [  BA_W-1:0] a_gblk_reg;
  reg  [  BA_W-1:0] acc_noff_reg;
  // Row walker
  reg  [      15:0] m_reg;
  reg  [      15:0] ox_reg;
  reg  [      15:0] oy_reg;
  reg  [      15:0] img_reg;
  reg  [  BA_W-1:0] pix_reg;
  reg  [  BA_W-1:0] line_reg;
  reg  [  BA_W-1:0] imga_reg;
  reg  [  BA_W-1:0] crow_reg;
  reg  [  BA_W-1:0] accrow_reg;
  reg  [  BA_W-1:0] acctile_reg;
  reg  [  BA_W-1:0] a_mb_reg;
  reg               pix_end_reg;
  reg  [RCNT_W-1:0] rows_reg;
  reg  [  BA_W-1:0] bcol_reg;
  reg  [  BA_W-1:0] ctile_reg;
  // Handoff register
  reg               hv_reg;
  reg               hsel_reg;
  reg  [RCNT_W-1:0] hrows_reg;
  reg  [CCNT_W-1:0] hcols_reg;
  reg               hodd_reg;
  reg  [      15:0] hn0_reg;
  reg  [  BA_W-1:0] hamb_reg;
  reg  [  BA_W-1:0] hbnb_reg;
  reg  [  BA_W-1:0] hpnb_reg;
  reg  [  BA_W-1:0] hc_reg;
  reg  [  BA_W-1:0] hacc_reg;
  reg               hlast_reg;
  reg               hbf_reg;
  wire              walk;
  wire              walk_end;
  wire              row_wr;
  wire              last_pix;
  wire              blk_last;
  wire              walk_start;
  wire [      15:0] n_left;
  wire [  BA_W-1:0] bcol_step;
  wire [  BA_W-1:0] c_row_step;
  wire [  BA_W-1:0] c_blk_step;
  wire [  BA_W-1:0] acc_row_step;
  wire [  BA_W-1:0] acc_blk_step;
  wire [      15:0] blk_n;
  wire [  BA_W-1:0] p_blk_step;
  wire [      15:0] n_pk;
  reg               reset_walker;

  assign walk       = (state_reg == ST_WALK);
  assign walk_end   = walk & (widx_reg == WIDX_LAST);
  assign row_wr     = walk & ({1'b0, widx_reg} < ROWS_W) & ~pix_end_reg;
  // m_reg counts the output rows of a column block in every mode.
  assign last_pix   = zero_rows || (kl_rows_en ? (m_reg == kl_rows - 16'd1) :
      (conv ? ((ox_reg == dim_ow - 16'd1) && (oy_reg == dim_oh - 16'd1) &&
               (img_reg == dim_batch - 16'd1)) : (m_reg == dim_m - 16'd1)));
  assign n_left     = dim_n - n0_reg;
  // Channels per block, and the packed B lines left (INT4: ceil(n_left/2))
  assign blk_n      = i4 ? {COLS16[14:0], 1'b0} : COLS16;
  assign n_pk       = i4 ? ({1'b0, n_left[15:1]} + {15'd0, n_left[0]}) : n_left;
  assign p_blk_step = i4 ? (COLS_B << 5) : (COLS_B << 4);
  // The walk ends with line ARRAY_COLS of the block: the next block's base.
  assign bcol_step  = bcol_reg + b_stride;
  // Output address steps per row and per column block.
  assign c_row_step = c_trans ? ({{(BA_W - 1) {1'b0}}, 1'b1} << out_shift) : c_stride;
  assign c_blk_step = (c_trans ? (c_stride << CB_LOG) : (COLS_B << out_shift)) << i4;
  // The ACC_C partial is INT32: four bytes per element.
  assign acc_row_step = c_trans ? {{(BA_W - 3) {1'b0}}, 3'd4} : acc_stride;
  assign acc_blk_step = c_trans ? (acc_stride << CB_LOG) : (COLS_B << 2);
  // Head mask: the block after this one belongs to head nx_head; a block is
  // the last when no kept head with columns follows it.
  assign cih_step    = cih_reg + blk_n;
  assign head_end    = (cih_step == head_n);
  assign nx_head     = (head_end && (head_reg != HEAD_SAT)) ? head_reg + 5'd1 : head_reg;
  assign nx_kept     = nx_head[4] | hmask[nx_head[3:0]];
  assign tail_pruned = !head_reg[4] && ((hmask >> head_reg[3:0]) >> 1) == 16'd0 &&
      ({4'd0, dim_n} <= {head_n, 4'd0});
  assign blk_last    = (n_left <= blk_n) | zero_rows | (hm_n & head_end & tail_pruned);
  // A skipped block steps the block state as the walk of a block would.
  assign blk_step    = (state_reg == ST_SKIP);
  assign first_skip  = hm_n & ~zero_rows & ~(hmask[0]);
  assign skip_next   = hm_n & ~zero_rows & ~nx_kept;
  assign walk_start = (state_reg == ST_WAIT) & ~busy_a_reg[wsel_reg] & ~busy_b_reg[wsel_reg] &
      ~hv_reg;

  // Tile loop states
  always @* begin
    state_next   = state_reg;
    reset_walker = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next   = first_skip ? ST_SKIP : ST_WAIT;
          reset_walker = 1'b1;
        end
      end
      ST_SKIP: begin
        if (nx_kept) begin
          state_next = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (walk_start) begin
          state_next = ST_WALK;
        end
      end
      ST_WALK: begin
        if (walk_end) begin
          if ((pix_end_reg || (row_wr && last_pix)) && blk_last) begin
            state_next = ST_DONE;
          end else begin
            reset_walker = pix_end_reg | (row_wr & last_pix);
            state_next   = (reset_walker && skip_next) ? ST_SKIP : ST_WAIT;
          end
        end
      end
      default: begin
        if (start) begin
          state_next   = first_skip ? ST_SKIP : ST_WAIT;
          reset_walker = 1'b1;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg  <= ST_IDLE;
      wsel_reg   <= 1'b0;
      busy_a_reg <= 2'b00;
      busy_b_reg <= 2'b00;
      widx_reg   <= {WIDX_W{1'b0}};
      hv_reg     <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (walk_end) begin
        wsel_reg <= ~wsel_reg;
      end
      busy_a_reg <= (busy_a_reg | ({2{walk_end}} & (2'b01 << wsel_reg))) &
          ~({2{rel_a_valid}} & (2'b01 << rel_a_sel)) & ~({2{rel_z_valid}} & (2'b01 << rel_z_sel));
      busy_b_reg <= (busy_b_reg | ({2{walk_end}} & (2'b01 << wsel_reg))) &
          ~({2{rel_b_valid}} & (2'b01 << rel_b_sel)) & ~({2{rel_z_valid}} & (2'b01 << rel_z_sel));
      widx_reg <= walk ? widx_reg + 1'b1 : {WIDX_W{1'b0}};
      if (walk_end) begin
        hv_reg <= 1'b1;
      end else if (t_ready) begin
        hv_reg <= 1'b0;
      end
    end
  end

  // Block state: a new column block after the last row tile of a block.
  always @(posedge clk) begin
    if (start && (state_reg == ST_IDLE || state_reg == ST_DONE)) begin
      head_reg <= 5'd0;
      cih_reg  <= 16'd0;
    end else if (blk_step || (walk_end && reset_walker)) begin
      head_reg <= nx_head;
      cih_reg  <= head_end ? 16'd0 : cih_step;
    end
  end

  always @(posedge clk) begin
    if (start && (state_reg == ST_IDLE || state_reg == ST_DONE)) begin
      n0_reg        <= 16'd0;
      blk_first_reg <= 1'b1;
      b_nb_reg      <= b_base;
      p_nb_reg      <= p_base;
      c_noff_reg    <= {BA_W{1'b0}};
      b_kn_reg      <= b_base;
      a_gblk_reg    <= {BA_W{1'b0}};
      acc_noff_reg  <= {BA_W{1'b0}};
    end else if (walk_end) begin
      blk_first_reg <= 1'b0;
      if (reset_walker) begin
        n0_reg        <= n0_reg + blk_n;
        blk_first_reg <= 1'b1;
        b_nb_reg      <= ({1'b0, widx_reg} < COLS_W) ? bcol_step : bcol_reg;
        p_nb_reg      <= p_nb_reg + p_blk_step;
        c_noff_reg    <= c_noff_reg + c_blk_step;
        b_kn_reg      <= b_kn_reg + (bf16 ? {COLS_B[BA_W-2:0], 1'b0} : COLS_B);
        a_gblk_reg    <= a_gblk_reg + (a_gstride << CB_LOG);
        acc_noff_reg  <= acc_noff_reg + acc_blk_step;
      end
    end else if (blk_step) begin
      // A pruned head's block: every base steps by one block of columns.
      n0_reg        <= n0_reg + blk_n;
      blk_first_reg <= 1'b1;
      b_nb_reg      <= b_nb_reg + (b_stride << CB_LOG);
      p_nb_reg      <= p_nb_reg + p_blk_step;
      c_noff_reg    <= c_noff_reg + c_blk_step;
      b_kn_reg      <= b_kn_reg + (bf16 ? {COLS_B[BA_W-2:0], 1'b0} : COLS_B);
      a_gblk_reg    <= a_gblk_reg + (a_gstride << CB_LOG);
      acc_noff_reg  <= acc_noff_reg + acc_blk_step;
    end
  end

  // Row walker: one output row per cycle; pixels step ox, then oy, then the
  // image, each with one add.
  always @(posedge clk) begin
    if (reset_walker) begin
      m_reg       <= 16'd0;
      ox_reg      <= 16'd0;
      oy_reg      <= 16'd0;
      img_reg     <= 16'd0;
      pix_reg     <= a_base;
      line_reg    <= a_base;
      imga_reg    <= a_base;
      crow_reg    <= c_base;
      accrow_reg  <= acc_base;
      pix_end_reg <= 1'b0;
    end else if (row_wr) begin
      crow_reg   <= crow_reg + c_row_step;
      accrow_reg <= accrow_reg + acc_row_step;
      if (!last_pix) begin
        m_reg <= m_reg + 16'd1;
      end
      if (last_pix) begin
        pix_end_reg <= 1'b1;
      end else if (!conv) begin
        pix_reg <= pix_reg + a_stride;
      end else if (ox_reg != dim_ow - 16'd1) begin
        ox_reg  <= ox_reg + 16'd1;
        pix_reg <= pix_reg + sw_cp;
      end else if (oy_reg != dim_oh - 16'd1) begin
        ox_reg   <= 16'd0;
        oy_reg   <= oy_reg + 16'd1;
        line_reg <= line_reg + sh_as;
        pix_reg  <= line_reg + sh_as;
      end else begin
        ox_reg   <= 16'd0;
        oy_reg   <= 16'd0;
        img_reg  <= img_reg + 16'd1;
        imga_reg <= imga_reg + img_stride;
        line_reg <= imga_reg + img_stride;
        pix_reg  <= imga_reg + img_stride;
      end
    end
  end

  // Row tile base for K-major A: A + m0.
  always @(posedge clk) begin
    if (reset_walker) begin
      a_mb_reg <= a_base;
    end else if (walk_end) begin
      a_mb_reg <= a_mb_reg + (bf16 ? {ROWS_B[BA_W-2:0], 1'b0} : ROWS_B);
    end
  end

  // Per-tile counters
  always @(posedge clk) begin
    if (walk_start) begin
      rows_reg  <= {RCNT_W{1'b0}};
      bcol_reg  <= b_nb_reg;
      ctile_reg <= crow_reg;
      acctile_reg <= accrow_reg;
    end else if (walk) begin
      if (row_wr) begin
        rows_reg <= rows_reg + 1'b1;
      end
      if ({1'b0, widx_reg} < COLS_W) begin
        bcol_reg <= bcol_step;
      end
    end
  end

  // Handoff register, loaded at the end of the walk.
  always @(posedge clk) begin
    if (walk_end) begin
      hsel_reg  <= wsel_reg;
      hrows_reg <= rows_reg + {{(RCNT_W - 1) {1'b0}}, row_wr};
      hcols_reg <= zero_rows ? {CCNT_W{1'b0}} : ((n_pk <= COLS16) ? n_pk[CCNT_W-1:0] : COLS_C);
      hodd_reg  <= i4 & (n_left < blk_n) & n_left[0];
      hn0_reg   <= n0_reg;
      hamb_reg  <= a_mb_reg + a_gblk_reg;
      hbnb_reg  <= b_gstride ? b_nb_reg : b_kn_reg;
      hpnb_reg  <= p_nb_reg;
      hc_reg    <= ctile_reg + c_noff_reg;
      hacc_reg  <= acctile_reg + acc_noff_reg;
      hlast_reg <= (pix_end_reg | (row_wr & last_pix)) & blk_last;
      hbf_reg   <= blk_first_reg & ~zero_rows;
    end
  end

  assign done          = (state_reg == ST_DONE);
  assign ta_wr_valid   = row_wr;
  assign ta_wr_sel     = wsel_reg;
  assign ta_wr_idx     = widx_reg[RW-1:0];
  assign ta_wr_addr    = pix_reg;
  assign tb_wr_valid   = walk & ({1'b0, widx_reg} < COLS_W);
  assign tb_wr_sel     = wsel_reg;
  assign tb_wr_idx     = widx_reg[CW-1:0];
  assign tb_wr_addr    = bcol_reg;
  assign t_valid       = hv_reg;
  assign t_sel         = hsel_reg;
  assign t_rows        = hrows_reg;
  assign t_cols        = hcols_reg;
  assign t_odd         = hodd_reg;
  assign t_n0          = hn0_reg;
  assign t_a_mbase     = hamb_reg;
  assign t_b_nbase     = hbnb_reg;
  assign t_p_nbase     = hpnb_reg;
  assign t_c_addr      = hc_reg;
  assign t_acc_addr    = hacc_reg;
  assign t_last        = hlast_reg;
  assign t_block_first = hbf_reg;

endmodule
