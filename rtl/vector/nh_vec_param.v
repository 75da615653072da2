// nh_vec_param: tile information intake and per-channel parameter prefetch.
// Function: accepts tile information entries into two buffers (double
// buffering: the next tile's parameters load while the current tile drains),
// reads the ti_cols parameter records of each tile (two words per record, at
// ti_p_addr + 16n) through the VEC scratchpad lanes, and presents the oldest
// loaded tile with its bias, multiplier and shift per column and the output
// constants of stage 6 (zero point and bounds, formed at accept). Lane j reads
// the record words with index j, j + L, j + 2L, ... so each column's words
// always return on fixed lanes. Entries with ti_desc_err are not loaded.
// Handshakes: ti_valid/ti_ready (ti_ready from a flop); per lane, prd_valid
// is taken by the store's request register (prd_take) and issued when that
// register is granted (prd_grant); read data returns NH_SPAD_RD_LAT cycles
// after the grant, tracked by a tag delay line per lane. tile_release pulses
// when the owner has taken the presented tile.
// Latency: a tile is ready 2 cycles after its last record word returns.
// A poisoned record word raises one NH_FLT_POISON event per tile (the first
// poisoned word's byte address) when the tile's load completes, or in the
// cycle after the abort's first cycle when the abort drops the load.
`include "nh_defs.vh"

module nh_vec_param #(
    parameter integer ARRAY_ROWS   = 32,
    parameter integer ARRAY_COLS   = 16,
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128),
    parameter integer BADDR_W      = WADDR_W + 3,
    parameter integer ROWS_W       = $clog2(ARRAY_ROWS + 1),
    parameter integer COLS_W       = $clog2(ARRAY_COLS + 1),
    parameter integer L            = VEC_SP_LANES
) (
    input wire clk,
    input wire rst,
    // Abort (engine issue port)
    input wire abort_req,
    // Tile information from the operand sequencer
    input wire ti_valid,
    output reg ti_ready,
    // Bits 2:0 of the stride and the parameter address, and bits 1:0 of the
    // output address, are zero (8-byte alignment of the ARRAY descriptor's
    // addresses and strides; an INT8 tile starts at C + n0 with n0 a multiple
    // of ARRAY_COLS, itself a multiple of 4).
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [BADDR_W-1:0] ti_c_addr,
    input wire [BADDR_W-1:0] ti_c_stride,
    input wire [BADDR_W-1:0] ti_p_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ROWS_W-1:0] ti_rows,
    input wire [COLS_W-1:0] ti_cols,
    input wire [1:0] ti_out_fmt,
    // FP8 output (ti_out_fmt INT8, the element size) and its format E5M2
    input wire ti_out_f8,
    input wire ti_out_e5,
    // Input format of the command (NH_FMT_*): BF16 layers drain FP32 sums
    input wire [3:0] ti_in_fmt,
    input wire ti_out_signed,
    input wire ti_bias_en,
    input wire ti_clip_en,
    input wire [7:0] ti_out_zp,
    input wire [7:0] ti_clip_lo,
    input wire [7:0] ti_clip_hi,
    input wire ti_last,
    input wire ti_poison,
    input wire [7:0] ti_job,
    input wire ti_desc_err,
    // MATMUL mode fields: transposed output, written columns, ACC_C partial
    // (address and stride, 8-byte aligned), floating-point path of INT8 and
    // INT32 outputs, head sums and the tile's first column
    input wire ti_c_trans,
    input wire [ARRAY_COLS-1:0] ti_col_mask,
    input wire ti_acc_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [BADDR_W-1:0] ti_acc_addr,
    input wire [BADDR_W-1:0] ti_acc_stride,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire ti_fp_path,
    input wire ti_imp_head,
    // IMP_HEAD without GROUPED: every column's sum goes to head ti_imp_hidx
    input wire ti_imp_one,
    input wire [7:0] ti_imp_hidx,
    input wire [15:0] ti_col0,
    // Presented tile (oldest ready buffer)
    output wire tile_ready,
    output wire [WADDR_W-1:0] tile_c_word,
    output wire tile_c_half,
    output wire [WADDR_W-1:0] tile_stride_word,
    output wire [ROWS_W-1:0] tile_rows,
    output wire [COLS_W-1:0] tile_cols,
    output wire tile_int32,
    // Output format (NH_OUT_*), floating-point path, FP32 sums (BF16 layer)
    output wire [1:0] tile_fmt,
    output wire [1:0] tile_f8,
    output wire tile_fp,
    output wire tile_in_fp32,
    output wire tile_bias_en,
    // Output constants of stage 6 (see nh_vec_lane): zero point, thresholds
    // of u and the effective output bounds
    output wire [7:0] tile_out_zp,
    output wire [10:0] tile_thr_hi,
    output wire [10:0] tile_thr_lo,
    output wire [7:0] tile_out_hi,
    output wire [7:0] tile_out_lo,
    output wire tile_last,
    output wire tile_poison,
    // Job of the presented tile (its ACC_C partial poison event)
    output wire [7:0] tile_job,
    output wire tile_desc_err,
    output wire tile_ct,
    output wire [ARRAY_COLS-1:0] tile_cmask,
    output wire tile_acc_en,
    output wire [WADDR_W-1:0] tile_acc_word,
    output wire [WADDR_W-1:0] tile_acc_stride_word,
    output wire tile_imp_head,
    // Head index base of the sums: the tile's first column (head of column
    // c: tile_col0 + c) or, with tile_imp_one, the one head of every column
    output wire tile_imp_one,
    output wire [15:0] tile_col0,
    // The tile starts a column block (first tile of a command or a new n0),
    // and a block of the same command ends before it
    output wire tile_blk_first,
    output wire tile_blk_flush,
    output wire [ARRAY_COLS*32-1:0] tile_bias,
    output wire [ARRAY_COLS*32-1:0] tile_mult,
    output wire [ARRAY_COLS*6-1:0] tile_shift,
    input wire tile_release,
    // Next-cycle view of the presented tile (for the registered drain ready)
    output wire nxt_tile_ready,
    output wire [1:0] nxt_tile_fmt,
    // The tile presented next cycle takes the floating-point path
    output wire nxt_tile_fp,
    output wire nxt_tile_desc_err,
    output wire nxt_tile_acc_en,
    output wire nxt_tile_imp_head,
    // Parameter read requests, one per scratchpad lane
    output wire [L-1:0] prd_valid,
    output wire [L*WADDR_W-1:0] prd_addr,
    input wire [L-1:0] prd_take,
    input wire [L-1:0] prd_grant,
    // Scratchpad read responses of the VEC lanes
    input wire [L-1:0] vec_rsp_valid,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_poison,
    // Fault event (parameter poison)
    output reg pflt_valid,
    output reg [7:0] pflt_job,
    output reg [`NH_FLT_INFO_W-1:0] pflt_info,
    // Status
    output wire prm_busy,
    output wire prm_rd_pending,
    // A parameter read response is due on the lane in this cycle (checker)
    output wire [L-1:0] prm_dl_last
);

  localparam integer WORD_W = `NH_SPAD_WORD_W;
  // Two 64-bit words per parameter record
  localparam integer REC_WORDS = `NH_PREC_BYTES / 8;
  localparam integer NWORDS = REC_WORDS * ARRAY_COLS;
  localparam integer WIDX_W = $clog2(NWORDS);
  localparam integer CNT_W = $clog2(NWORDS + L + 1);
  // Tag delay line: a tag enters at the end of the grant cycle t and its last
  // stage is valid in cycle t + NH_SPAD_RD_LAT, the cycle of the response.
  localparam integer DL = `NH_SPAD_RD_LAT;
  localparam [CNT_W-1:0] L_CNT = L[CNT_W-1:0];
  localparam [WADDR_W-1:0] L_ADDR = L[WADDR_W-1:0];
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam integer ROWS_EXP = $clog2(ARRAY_ROWS + 1);
  localparam integer COLS_EXP = $clog2(ARRAY_COLS + 1);
  // Buffer states
  localparam [1:0] ST_EMPTY = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_LOAD = 2'd2;
  localparam [1:0] ST_READY = 2'd3;

  generate
    if (NWORDS < 2 || L < 1 || DL < 2 || L > NWORDS || L != VEC_SP_LANES ||
        WADDR_W != WADDR_EXP || BADDR_W != WADDR_W + 3 || ROWS_W != ROWS_EXP ||
        COLS_W != COLS_EXP) begin : g_param_check
      $fatal(1, "nh_vec_param: illegal ARRAY_COLS, VEC_SP_LANES or read latency");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Buffer state
  // -------------------------------------------------------------------------
  reg [1:0] state_reg[0:1];
  reg [1:0] state_next[0:1];
  reg fill_reg;
  reg fill_next;
  reg use_reg;
  reg use_next;
  reg ld_ptr_reg;
  reg ld_ptr_next;
  reg ti_ready_next;

  wire ti_accept = ti_valid && ti_ready && !abort_req;
  wire ld_wait = state_reg[ld_ptr_reg] == ST_WAIT;
  wire ld_active = state_reg[ld_ptr_reg] == ST_LOAD;
  wire [L-1:0] lane_done;
  wire ld_done = ld_active && (&lane_done);

  // Tile information fields, per buffer (datapath, written on accept)
  reg [WADDR_W-1:0] pb_c_word_reg[0:1];
  // Output row starts at byte 4 of its word (INT8 tiles of 4 columns)
  reg pb_c_half_reg[0:1];
  reg [WADDR_W-1:0] pb_stride_word_reg[0:1];
  reg [WADDR_W-1:0] pb_p_word_reg[0:1];
  reg [ROWS_W-1:0] pb_rows_reg[0:1];
  reg [COLS_W-1:0] pb_cols_reg[0:1];
  reg [1:0] pb_fmt_reg[0:1];
  // FP8 output: {E5M2, FP8}
  reg [1:0] pb_f8_reg[0:1];
  reg pb_in_fp32_reg[0:1];
  reg pb_bias_en_reg[0:1];
  reg [7:0] pb_out_zp_reg[0:1];
  reg [10:0] pb_thr_hi_reg[0:1];
  reg [10:0] pb_thr_lo_reg[0:1];
  reg [7:0] pb_out_hi_reg[0:1];
  reg [7:0] pb_out_lo_reg[0:1];
  reg pb_last_reg[0:1];
  reg pb_poison_reg[0:1];
  reg [7:0] pb_job_reg[0:1];
  reg pb_desc_err_reg[0:1];
  reg pb_ct_reg[0:1];
  reg [ARRAY_COLS-1:0] pb_cmask_reg[0:1];
  reg pb_acc_en_reg[0:1];
  reg [WADDR_W-1:0] pb_acc_word_reg[0:1];
  reg [WADDR_W-1:0] pb_acc_stride_reg[0:1];
  // Floating-point path of INT8 and INT32 elements: FP_PATH, or an FP8
  // output (stored as INT8 elements)
  reg pb_fp_path_reg[0:1];
  reg pb_imp_head_reg[0:1];
  reg pb_imp_one_reg[0:1];
  reg [15:0] pb_col0_reg[0:1];
  reg pb_blk_first_reg[0:1];
  reg pb_blk_flush_reg[0:1];
  // The previous accepted entry left its command open (not its last tile),
  // and its first column
  reg prev_open_reg;
  reg [15:0] prev_col0_reg;
  wire in_new_col = ti_col0 != prev_col0_reg;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      prev_open_reg <= 1'b0;
    end else if (ti_accept) begin
      prev_open_reg <= !ti_last && !ti_desc_err;
    end
  end

  always @(posedge clk) begin
    if (ti_accept) begin
      prev_col0_reg <= ti_col0;
    end
  end
  // Poison seen on this buffer's parameter words
  reg pb_ppois_reg[0:1];

  // State transitions: accept fills, the load engine loads in order, the
  // owner releases. Only EMPTY buffers accept, so the fields of a buffer that
  // becomes READY were written at least one cycle before.
  always @* begin
    state_next[0] = state_reg[0];
    state_next[1] = state_reg[1];
    if (ti_accept) begin
      state_next[fill_reg] = ST_WAIT;
    end
    if (ld_wait) begin
      state_next[ld_ptr_reg] = pb_desc_err_reg[ld_ptr_reg] ? ST_READY : ST_LOAD;
    end
    if (ld_done) begin
      state_next[ld_ptr_reg] = ST_READY;
    end
    if (tile_release) begin
      state_next[use_reg] = ST_EMPTY;
    end
    if (abort_req) begin
      state_next[0] = ST_EMPTY;
      state_next[1] = ST_EMPTY;
    end
  end

  always @* begin
    fill_next = fill_reg ^ ti_accept;
    use_next = use_reg ^ tile_release;
    ld_ptr_next = ld_ptr_reg ^ ((ld_wait && pb_desc_err_reg[ld_ptr_reg]) || ld_done);
    if (abort_req) begin
      fill_next = 1'b0;
      use_next = 1'b0;
      ld_ptr_next = 1'b0;
    end
  end

  always @* begin
    ti_ready_next = !abort_req && (state_next[fill_next] == ST_EMPTY);
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg[0] <= ST_EMPTY;
      state_reg[1] <= ST_EMPTY;
      fill_reg <= 1'b0;
      use_reg <= 1'b0;
      ld_ptr_reg <= 1'b0;
      ti_ready <= 1'b0;
    end else begin
      state_reg[0] <= state_next[0];
      state_reg[1] <= state_next[1];
      fill_reg <= fill_next;
      use_reg <= use_next;
      ld_ptr_reg <= ld_ptr_next;
      ti_ready <= ti_ready_next;
    end
  end

  // Output constants of the entry, formed at accept. Values in the output's
  // signedness, 10 bits: zero point ZP, saturation range, effective bounds LO
  // and HI (the clip bounds when CLIP_EN). Stage 6 computes r = ((u + 1) >> 1)
  // + ZP and compares u with 2 * (HI - ZP) + 1 (r above HI) and
  // 2 * (LO - ZP) - 1 = 2 * (LO + ~ZP) + 1 (r below LO): each threshold is a
  // difference in [-383, 383] with a 1 appended. LO above HI yields HI for
  // every r: the upper threshold becomes the least 11-bit value.
  localparam integer THR_W = 11;
  localparam integer OV_W = THR_W - 1;
  localparam [THR_W-1:0] THR_MIN = {1'b1, {(THR_W - 1) {1'b0}}};
  localparam [OV_W-1:0] SAT_LO_S = -128;
  localparam [OV_W-1:0] SAT_HI_S = 127;
  localparam [OV_W-1:0] SAT_LO_U = 0;
  localparam [OV_W-1:0] SAT_HI_U = 255;
  wire [OV_W-1:0] in_zp = {{(OV_W - 8) {ti_out_signed && ti_out_zp[7]}}, ti_out_zp};
  wire [OV_W-1:0] in_clip_lo = {{(OV_W - 8) {ti_out_signed && ti_clip_lo[7]}}, ti_clip_lo};
  wire [OV_W-1:0] in_clip_hi = {{(OV_W - 8) {ti_out_signed && ti_clip_hi[7]}}, ti_clip_hi};
  wire [OV_W-1:0] in_sat_lo = ti_out_signed ? SAT_LO_S : SAT_LO_U;
  wire [OV_W-1:0] in_sat_hi = ti_out_signed ? SAT_HI_S : SAT_HI_U;
  wire [OV_W-1:0] in_out_lo = ti_clip_en ? in_clip_lo : in_sat_lo;
  wire [OV_W-1:0] in_out_hi = ti_clip_en ? in_clip_hi : in_sat_hi;
  wire in_bounds_inv = $signed(in_out_lo) > $signed(in_out_hi);
  wire [OV_W-1:0] in_hi_diff = in_out_hi - in_zp;
  wire [OV_W-1:0] in_lo_diff = in_out_lo + ~in_zp;
  wire [THR_W-1:0] in_thr_hi = in_bounds_inv ? THR_MIN : {in_hi_diff, 1'b1};
  wire [THR_W-1:0] in_thr_lo = {in_lo_diff, 1'b1};

  always @(posedge clk) begin
    if (ti_accept) begin
      pb_c_word_reg[fill_reg] <= ti_c_addr[BADDR_W-1:3];
      pb_c_half_reg[fill_reg] <= ti_c_addr[2];
      pb_stride_word_reg[fill_reg] <= ti_c_stride[BADDR_W-1:3];
      pb_p_word_reg[fill_reg] <= ti_p_addr[BADDR_W-1:3];
      pb_rows_reg[fill_reg] <= ti_rows;
      pb_cols_reg[fill_reg] <= ti_cols;
      pb_fmt_reg[fill_reg] <= ti_out_fmt;
      pb_f8_reg[fill_reg] <= {ti_out_e5, ti_out_f8};
      pb_in_fp32_reg[fill_reg] <= ti_in_fmt == `NH_FMT_BF16;
      pb_bias_en_reg[fill_reg] <= ti_bias_en;
      pb_out_zp_reg[fill_reg] <= ti_out_zp;
      pb_thr_hi_reg[fill_reg] <= in_thr_hi;
      pb_thr_lo_reg[fill_reg] <= in_thr_lo;
      pb_out_hi_reg[fill_reg] <= in_out_hi[7:0];
      pb_out_lo_reg[fill_reg] <= in_out_lo[7:0];
      pb_last_reg[fill_reg] <= ti_last;
      pb_poison_reg[fill_reg] <= ti_poison;
      pb_job_reg[fill_reg] <= ti_job;
      pb_desc_err_reg[fill_reg] <= ti_desc_err;
      pb_ct_reg[fill_reg] <= ti_c_trans;
      pb_cmask_reg[fill_reg] <= ti_col_mask;
      pb_acc_en_reg[fill_reg] <= ti_acc_en;
      pb_acc_word_reg[fill_reg] <= ti_acc_addr[BADDR_W-1:3];
      pb_acc_stride_reg[fill_reg] <= ti_acc_stride[BADDR_W-1:3];
      pb_fp_path_reg[fill_reg] <= ti_fp_path || ti_out_f8;
      pb_imp_head_reg[fill_reg] <= ti_imp_head;
      pb_imp_one_reg[fill_reg] <= ti_imp_one;
      pb_col0_reg[fill_reg] <= ti_imp_one ? {8'd0, ti_imp_hidx} : ti_col0;
      pb_blk_first_reg[fill_reg] <= !prev_open_reg || in_new_col;
      pb_blk_flush_reg[fill_reg] <= prev_open_reg && in_new_col;
    end
  end

  // -------------------------------------------------------------------------
  // Load engine: per-lane word counters, request addresses, tag delay lines
  // -------------------------------------------------------------------------
  reg [CNT_W-1:0] ld_nw_reg;
  wire [CNT_W-1:0] ld_nw_start = {{(CNT_W - COLS_W) {1'b0}}, pb_cols_reg[ld_ptr_reg]} <<
      $clog2(REC_WORDS);

  always @(posedge clk) begin
    if (ld_wait) begin
      ld_nw_reg <= ld_nw_start;
    end
  end

  wire [L-1:0] rsp_hit;
  wire [L*WIDX_W-1:0] rsp_widx;
  wire [L-1:0] dl_busy;
  // Per lane: last delay-line stage valid (a response is due), and a taken
  // read waiting in the store's request register.
  wire [L-1:0] dl_last_valid;
  wire [L-1:0] infl;

  genvar j;
  generate
    for (j = 0; j < L; j = j + 1) begin : g_lane
      localparam [CNT_W-1:0] J_CNT = j;
      localparam [WADDR_W-1:0] J_ADDR = j;
      reg [CNT_W-1:0] widx_reg;
      reg [CNT_W-1:0] widx_next;
      reg [WADDR_W-1:0] addr_reg;
      reg [WADDR_W-1:0] addr_next;
      // Taken read in flight and the tag delay line (tag: the word index)
      wire [WIDX_W-1:0] due_widx;

      assign prd_valid[j] = ld_active && (widx_reg < ld_nw_reg);
      assign prd_addr[j*WADDR_W+:WADDR_W] = addr_reg;
      assign lane_done[j] = (widx_reg >= ld_nw_reg) && !infl[j] && !dl_busy[j];
      assign rsp_hit[j] = dl_last_valid[j] && vec_rsp_valid[j] && ld_active && !abort_req;
      assign rsp_widx[j*WIDX_W+:WIDX_W] = due_widx;

      // Word index and address walk by L per taken request.
      always @* begin
        widx_next = widx_reg;
        addr_next = addr_reg;
        if (ld_wait) begin
          widx_next = J_CNT;
          addr_next = pb_p_word_reg[ld_ptr_reg] + J_ADDR;
        end else if (prd_take[j]) begin
          widx_next = widx_reg + L_CNT;
          addr_next = addr_reg + L_ADDR;
        end
      end

      // The word index decides prd_valid and lane_done (control, reset);
      // the address and the taken index are datapath.
      always @(posedge clk) begin
        if (rst) begin
          widx_reg <= {CNT_W{1'b0}};
        end else if (ld_wait || prd_take[j]) begin
          widx_reg <= widx_next;
        end
      end

      always @(posedge clk) begin
        if (ld_wait || prd_take[j]) begin
          addr_reg <= addr_next;
        end
      end

      // One taken request waits in the store's request register until
      // granted; its word index is then due with the response. The delay line
      // is not cleared by abort: it tracks reads still in flight in the
      // scratchpad, which quiesce waits for.
      nh_rd_tag_dl #(
          .TAG_W(WIDX_W),
          .DL   (DL)
      ) u_tag_dl (
          .clk      (clk),
          .rst      (rst),
          .abort_req(abort_req),
          .take     (prd_take[j]),
          .take_tag (widx_reg[WIDX_W-1:0]),
          .grant    (prd_grant[j]),
          .infl     (infl[j]),
          .due      (dl_last_valid[j]),
          .due_tag  (due_widx),
          .busy     (dl_busy[j])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Parameter storage: column c's first word (bias, multiplier) returns on
  // lane (2c) mod L, its second word (shift) on lane (2c + 1) mod L.
  // -------------------------------------------------------------------------
  reg [31:0] pbias_reg[0:1][0:ARRAY_COLS-1];
  reg [31:0] pmult_reg[0:1][0:ARRAY_COLS-1];
  reg [5:0] pshift_reg[0:1][0:ARRAY_COLS-1];

  genvar c;
  generate
    for (c = 0; c < ARRAY_COLS; c = c + 1) begin : g_col
      localparam integer LANE_W0 = (REC_WORDS * c) % L;
      localparam integer LANE_W1 = (REC_WORDS * c + 1) % L;
      localparam integer IDX_W0 = REC_WORDS * c;
      localparam integer IDX_W1 = REC_WORDS * c + 1;
      wire we0 = rsp_hit[LANE_W0] && (rsp_widx[LANE_W0*WIDX_W+:WIDX_W] == IDX_W0[WIDX_W-1:0]);
      wire we1 = rsp_hit[LANE_W1] && (rsp_widx[LANE_W1*WIDX_W+:WIDX_W] == IDX_W1[WIDX_W-1:0]);
      wire [WORD_W-1:0] data0 = vec_rsp_rdata[LANE_W0*WORD_W+:WORD_W];
      // The second record word carries the shift in byte 8; the B zero
      // point (byte 9) belongs to the operand sequencer, bytes 10..15 are reserved.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W-1:0] data1 = vec_rsp_rdata[LANE_W1*WORD_W+:WORD_W];
      /* verilator lint_on UNUSEDSIGNAL */
      // The whole shift byte is used: a shift of 34 or more leaves only the
      // product's sign, so values from 64 up are stored as 63.
      wire [5:0] shift_clamped = (|data1[7:6]) ? 6'd63 : data1[5:0];

      always @(posedge clk) begin
        if (we0) begin
          pbias_reg[ld_ptr_reg][c] <= data0[31:0];
          pmult_reg[ld_ptr_reg][c] <= data0[63:32];
        end
      end

      always @(posedge clk) begin
        if (we1) begin
          pshift_reg[ld_ptr_reg][c] <= shift_clamped;
        end
      end

      assign tile_bias[c*32+:32] = pbias_reg[use_reg][c];
      assign tile_mult[c*32+:32] = pmult_reg[use_reg][c];
      assign tile_shift[c*6+:6] = pshift_reg[use_reg][c];
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Parameter poison: first poisoned word of the tile (lowest lane first)
  // -------------------------------------------------------------------------
  reg ppois_reg;
  reg ppois_next;
  reg [WIDX_W-1:0] ppois_widx_reg;
  reg [WIDX_W-1:0] ppois_widx_first;
  wire [L-1:0] rsp_poison = rsp_hit & vec_rsp_poison;
  wire ppois_capture = !ppois_reg && (|rsp_poison) && !ld_wait && !abort_req;
  integer k;

  // Word index of the lowest poisoned lane of this cycle
  always @* begin
    ppois_widx_first = rsp_widx[0+:WIDX_W];
    for (k = L - 1; k >= 0; k = k - 1) begin
      if (rsp_poison[k]) begin
        ppois_widx_first = rsp_widx[k*WIDX_W+:WIDX_W];
      end
    end
  end

  always @* begin
    ppois_next = ppois_reg || ppois_capture;
    if (ld_wait || abort_req) begin
      ppois_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ppois_reg <= 1'b0;
    end else begin
      ppois_reg <= ppois_next;
    end
  end

  always @(posedge clk) begin
    if (ppois_capture) begin
      ppois_widx_reg <= ppois_widx_first;
    end
  end

  always @(posedge clk) begin
    if (ld_done) begin
      pb_ppois_reg[ld_ptr_reg] <= ppois_reg;
    end else if (ld_wait) begin
      pb_ppois_reg[ld_ptr_reg] <= 1'b0;
    end
  end

  wire [WADDR_W-1:0] ppois_word = pb_p_word_reg[ld_ptr_reg] +
      {{(WADDR_W - WIDX_W) {1'b0}}, ppois_widx_reg};

  // A load that the abort drops raises its event if a response before the
  // abort was poisoned: responses from the abort's first cycle on are not
  // taken (rsp_hit), and the buffers are empty after that cycle, so
  // ld_active with abort_req holds in the first cycle only.
  wire pflt_abort = abort_req && ld_active && ppois_reg;
  wire pflt_take = ld_done || (abort_req && ld_active);

  always @(posedge clk) begin
    if (rst) begin
      pflt_valid <= 1'b0;
    end else begin
      pflt_valid <= (ld_done && ppois_reg && !abort_req) || pflt_abort;
    end
  end

  always @(posedge clk) begin
    if (pflt_take) begin
      pflt_job <= pb_job_reg[ld_ptr_reg];
      pflt_info <= {{(`NH_FLT_INFO_W - BADDR_W) {1'b0}}, ppois_word, 3'b000};
    end
  end

  // -------------------------------------------------------------------------
  // Presented tile
  // -------------------------------------------------------------------------
  assign tile_ready = state_reg[use_reg] == ST_READY;
  assign tile_c_word = pb_c_word_reg[use_reg];
  assign tile_c_half = pb_c_half_reg[use_reg];
  assign tile_stride_word = pb_stride_word_reg[use_reg];
  assign tile_rows = pb_rows_reg[use_reg];
  assign tile_cols = pb_cols_reg[use_reg];
  assign tile_int32 = pb_fmt_reg[use_reg] == `NH_OUT_INT32;
  assign tile_fmt = pb_fmt_reg[use_reg];
  assign tile_f8 = pb_f8_reg[use_reg];
  assign tile_in_fp32 = pb_in_fp32_reg[use_reg];
  // The floating-point path serves BF16 layers, BF16 or FP32 outputs and,
  // with FP_PATH, INT8 and INT32 outputs, and FP8 outputs.
  assign tile_fp = pb_in_fp32_reg[use_reg] || pb_fmt_reg[use_reg][1] || pb_fp_path_reg[use_reg];
  assign tile_bias_en = pb_bias_en_reg[use_reg];
  assign tile_out_zp = pb_out_zp_reg[use_reg];
  assign tile_thr_hi = pb_thr_hi_reg[use_reg];
  assign tile_thr_lo = pb_thr_lo_reg[use_reg];
  assign tile_out_hi = pb_out_hi_reg[use_reg];
  assign tile_out_lo = pb_out_lo_reg[use_reg];
  assign tile_last = pb_last_reg[use_reg];
  assign tile_poison = pb_poison_reg[use_reg] || pb_ppois_reg[use_reg];
  assign tile_job = pb_job_reg[use_reg];
  assign tile_desc_err = pb_desc_err_reg[use_reg];
  assign tile_ct = pb_ct_reg[use_reg];
  assign tile_cmask = pb_cmask_reg[use_reg];
  assign tile_acc_en = pb_acc_en_reg[use_reg];
  assign tile_acc_word = pb_acc_word_reg[use_reg];
  assign tile_acc_stride_word = pb_acc_stride_reg[use_reg];
  assign tile_imp_head = pb_imp_head_reg[use_reg];
  assign tile_imp_one = pb_imp_one_reg[use_reg];
  assign tile_col0 = pb_col0_reg[use_reg];
  assign tile_blk_first = pb_blk_first_reg[use_reg];
  assign tile_blk_flush = pb_blk_flush_reg[use_reg];

  assign nxt_tile_ready = state_next[use_next] == ST_READY;
  assign nxt_tile_fmt = pb_fmt_reg[use_next];
  assign nxt_tile_fp = pb_in_fp32_reg[use_next] || pb_fmt_reg[use_next][1] ||
      pb_fp_path_reg[use_next];
  assign nxt_tile_desc_err = pb_desc_err_reg[use_next];
  assign nxt_tile_acc_en = pb_acc_en_reg[use_next];
  assign nxt_tile_imp_head = pb_imp_head_reg[use_next];

  assign prm_busy = (state_reg[0] != ST_EMPTY) || (state_reg[1] != ST_EMPTY);
  assign prm_rd_pending = |dl_busy;
  assign prm_dl_last = dl_last_valid;

endmodule
