// nh_vector: vector unit, drain post-processing path and VECTOR engine port.
// Function: pairs drained tiles with tile information in order, processes
// each drain vector in VEC_LANES lanes of a ten-register pipeline (integer
// path: bias, product, rounding shift, zero point, saturation, clip or INT32
// pass; floating-point path: FP32 bias add or INT32 conversion, scale, FP32,
// BF16, INT32 or INT8 output), and stores the results through the VEC
// scratchpad lanes; MATMUL mode fields: C_TRANS tiles through the corner
// turn (nh_vec_ctbuf), the kept-column mask, ACC_C partials (nh_vec_acc),
// FP_PATH, IMP_HEAD head sums on imp_head_* (nh_vec_imph). Pipeline sources
// in priority order: function re-entries, the drain, ARRAY descriptor-error
// entries, the VECTOR sources (tokens of nh_vec_cmd, VEC items of nh_vec_eng;
// a reserved cycle after 15 waiting). FTAB_LOAD fills nh_vec_ftab.
// Handshakes: ti_valid/ti_ready, dr_valid/dr_ready, cmd_valid/cmd_ready,
// imp_head_valid/imp_head_ready, each ready or valid from a flop; dr_ready is
// high only with slot credit for the vector, so nothing stalls inside.
// Latency: a drain vector accepted in cycle t is in an output slot at t + 11;
// array_cpl_valid pulses two cycles after the grant of a command's last
// write; a VECTOR token enters at most 16 cycles after acceptance.
// Abort: every queue and pipeline stage is dropped and no request is presented
// from the cycle abort_req rises; quiesced rises once no read is outstanding.
`include "nh_defs.vh"

module nh_vector #(
    parameter integer ARRAY_ROWS   = 32,
    parameter integer ARRAY_COLS   = 16,
    parameter integer VEC_LANES    = 32,
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    // Entries of the head importance table (head index width HI_W)
    parameter integer MAX_HEADS    = 16,
    // Entries of the token importance table (pair index width TI_W)
    parameter integer MAX_TOKENS   = 4096,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128),
    parameter integer BADDR_W      = WADDR_W + 3,
    parameter integer ROWS_W       = $clog2(ARRAY_ROWS + 1),
    parameter integer COLS_W       = $clog2(ARRAY_COLS + 1),
    parameter integer ROW0_W       = (ARRAY_ROWS > 1) ? $clog2(ARRAY_ROWS) : 1,
    parameter integer L            = VEC_SP_LANES,
    parameter integer TAG_W        = 4,
    parameter integer HI_W         = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1,
    parameter integer TI_W         = $clog2(MAX_TOKENS / 2)
) (
    input wire clk,
    input wire rst,
    // VECTOR engine issue port
    input wire cmd_valid,
    output wire cmd_ready,
    input wire [`NH_DESC_W-1:0] cmd_desc,
    input wire [TAG_W-1:0] cmd_tag,
    output wire cpl_valid,
    output wire [`NH_ST_W-1:0] cpl_status,
    output wire busy,
    output wire progress,
    input wire abort_req,
    output reg quiesced,
    // ARRAY engine completion and status (drain post-processing part)
    output wire array_cpl_valid,
    output wire [`NH_ST_W-1:0] array_cpl_status,
    output reg array_busy,
    output reg array_progress,
    // Tile information from the operand sequencer
    input wire ti_valid,
    output wire ti_ready,
    input wire [BADDR_W-1:0] ti_c_addr,
    input wire [BADDR_W-1:0] ti_c_stride,
    input wire [BADDR_W-1:0] ti_p_addr,
    input wire [ROWS_W-1:0] ti_rows,
    input wire [COLS_W-1:0] ti_cols,
    input wire [1:0] ti_out_fmt,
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
    // MATMUL mode fields of the tile (interfaces, "Compute path")
    input wire ti_c_trans,
    input wire [ARRAY_COLS-1:0] ti_col_mask,
    input wire ti_acc_en,
    input wire [BADDR_W-1:0] ti_acc_addr,
    input wire [BADDR_W-1:0] ti_acc_stride,
    input wire ti_fp_path,
    input wire ti_imp_head,
    input wire [15:0] ti_col0,
    // Accumulator drain
    input wire dr_valid,
    output reg dr_ready,
    input wire [VEC_LANES*32-1:0] dr_data,
    // Row order and tile end follow from the fixed vector count of a tile;
    // the bound checker compares them with these two signals.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ROW0_W-1:0] dr_row0,
    input wire dr_last,
    // FP32 flag of the vector (BF16 layer): the path follows the tile's
    // ti_in_fmt; the checker compares the two.
    input wire dr_fp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Scratchpad VEC client
    output wire [L-1:0] vec_req_valid,
    input wire [L-1:0] vec_req_ready,
    output wire [L-1:0] vec_req_write,
    output wire [L*WADDR_W-1:0] vec_req_addr,
    output wire [L*`NH_SPAD_WORD_W-1:0] vec_req_wdata,
    output wire [L*`NH_SPAD_MASK_W-1:0] vec_req_wmask,
    input wire [L-1:0] vec_rsp_valid,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_poison,
    // Head importance stream (IMP_HEAD tiles) to the importance tables
    output wire imp_head_valid,
    input wire imp_head_ready,
    output wire [HI_W-1:0] imp_head_index,
    output wire [31:0] imp_head_data,
    // Token importance stream (ATT_IMP) to the importance tables
    output wire imp_tok_valid,
    input wire imp_tok_ready,
    output wire [TI_W-1:0] imp_tok_pair,
    output wire [1:0] imp_tok_mask,
    output wire [63:0] imp_tok_data,
    // Attention sequencer: ATT_FLAG result and the loaded table regions
    output wire att_flag_valid,
    output wire [MAX_HEADS-1:0] att_flag,
    output wire [`NH_FTAB_REGIONS-1:0] ftab_loaded,
    // Fault event port
    output wire flt_valid,
    output wire [`NH_FLT_W-1:0] flt_src,
    output wire [7:0] flt_job,
    output wire [`NH_FLT_INFO_W-1:0] flt_info
);

  // Rows per drain vector
  localparam integer RPV = VEC_LANES / ARRAY_COLS;
  localparam integer RPV_LOG = $clog2(RPV);
  localparam integer SLOTS = 16;
  localparam integer CRED_W = $clog2(SLOTS + 1);
  localparam integer NB32 = VEC_LANES / (2 * L);
  localparam integer SP_LANES_EXP = (VEC_LANES / 8 > 1) ? VEC_LANES / 8 : 1;
  // Pipeline registers; the output stage after them is combinational.
  localparam integer STAGES = 10;
  // VECTOR tokens carry no data and do not pass the lanes: their delay line
  // completes them six cycles after entry.
  localparam integer TOK_STAGES = 5;
  localparam integer NB16 = (NB32 > 1) ? NB32 / 2 : 1;
  // Longest wait of a held VECTOR command for a pipeline cycle
  localparam integer VEC_WIN = 16;
  localparam integer VWAIT_W = $clog2(VEC_WIN);
  localparam integer VWAIT_LAST_I = VEC_WIN - 1;
  localparam [VWAIT_W-1:0] VWAIT_LAST = VWAIT_LAST_I[VWAIT_W-1:0];
  localparam [VWAIT_W-1:0] VWAIT_ONE = 1;
  localparam [CRED_W-1:0] SLOTS_CRED = SLOTS[CRED_W-1:0];
  localparam [CRED_W-1:0] NB32_CRED = NB32[CRED_W-1:0];
  localparam [CRED_W-1:0] NB16_CRED = NB16[CRED_W-1:0];
  localparam [CRED_W-1:0] ONE_CRED = 1;
  localparam integer NBT = 2 * NB32;
  localparam [CRED_W-1:0] NBT_CRED = NBT[CRED_W-1:0];
  localparam integer TC_W = $clog2(VEC_LANES + 1);
  localparam [ROWS_W-1:0] RPV_ROWS = RPV[ROWS_W-1:0];
  localparam integer LAST_R0_I = ARRAY_ROWS - RPV;
  localparam [ROWS_W-1:0] LAST_R0 = LAST_R0_I[ROWS_W-1:0];
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam integer ROWS_EXP = $clog2(ARRAY_ROWS + 1);
  localparam integer COLS_EXP = $clog2(ARRAY_COLS + 1);
  // Rows of a transposed INT8 row group (log2), and RPV in 8 bits
  localparam integer CT_GR8 = (ARRAY_ROWS < 8) ? ARRAY_ROWS : 8;
  localparam integer CT_GR8_LOG = $clog2(CT_GR8);
  localparam [7:0] RPV_8 = RPV[7:0];
  // Spacing of IMP_HEAD vectors: 4 * RPV cycles (the head adder's latency
  // per row)
  localparam integer IHG = 4 * RPV;
  localparam integer IHG_W = $clog2(IHG);
  localparam integer IHG_LOAD_I = IHG - 1;
  localparam [IHG_W-1:0] IHG_LOAD = IHG_LOAD_I[IHG_W-1:0];

  generate
    if (ARRAY_ROWS < 4 || ARRAY_COLS < 4 || (ARRAY_ROWS % 4) != 0 || (ARRAY_COLS % 4) != 0 ||
        VEC_LANES < ARRAY_COLS || (VEC_LANES % ARRAY_COLS) != 0 || (RPV & (RPV - 1)) != 0 ||
        (ARRAY_ROWS % RPV) != 0 || ((VEC_LANES % 8) != 0 && VEC_LANES != 4) ||
        VEC_SP_LANES != SP_LANES_EXP || SPAD_KB < 1 ||
        WADDR_W != WADDR_EXP || BADDR_W != WADDR_W + 3 || ROWS_W != ROWS_EXP ||
        COLS_W != COLS_EXP || L != VEC_SP_LANES || ARRAY_ROWS > 128 || WADDR_W < 8 ||
        RPV > 2 || MAX_HEADS < 1 || HI_W != ((MAX_HEADS > 1) ? $clog2(
            MAX_HEADS
        ) : 1)) begin : g_param_check
      $fatal(1, "nh_vector: illegal ARRAY_ROWS, ARRAY_COLS, VEC_LANES, SPAD_KB or VEC_SP_LANES");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Parameter prefetch and tile information
  // -------------------------------------------------------------------------
  wire tile_ready;
  wire [WADDR_W-1:0] tile_c_word;
  wire tile_c_half;
  wire [WADDR_W-1:0] tile_stride_word;
  wire [ROWS_W-1:0] tile_rows;
  wire [COLS_W-1:0] tile_cols;
  wire tile_int32;
  wire [1:0] tile_fmt;
  wire tile_fp;
  wire tile_in_fp32;
  wire tile_bias_en;
  wire [7:0] tile_out_zp;
  wire [10:0] tile_thr_hi;
  wire [10:0] tile_thr_lo;
  wire [7:0] tile_out_hi;
  wire [7:0] tile_out_lo;
  wire tile_last;
  wire tile_poison;
  wire tile_desc_err;
  wire tile_ct;
  wire [ARRAY_COLS-1:0] tile_cmask;
  wire tile_acc_en;
  wire [WADDR_W-1:0] tile_acc_word;
  wire [WADDR_W-1:0] tile_acc_stride_word;
  wire tile_imp_head;
  wire [15:0] tile_col0;
  wire tile_blk_first;
  wire tile_blk_flush;
  wire nxt_tile_acc_en;
  wire nxt_tile_imp_head;
  wire [ARRAY_COLS*32-1:0] tile_bias;
  wire [ARRAY_COLS*32-1:0] tile_mult;
  wire [ARRAY_COLS*6-1:0] tile_shift;
  wire tile_release;
  wire nxt_tile_ready;
  wire [1:0] nxt_tile_fmt;
  wire nxt_tile_desc_err;
  wire [L-1:0] prd_valid;
  wire [L*WADDR_W-1:0] prd_addr;
  wire [L-1:0] prd_take;
  wire [L-1:0] prd_grant;
  wire pflt_valid;
  wire [7:0] pflt_job;
  wire [`NH_FLT_INFO_W-1:0] pflt_info;
  wire prm_busy;
  wire prm_rd_pending;
  // Read responses due, per lane (checker)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] prm_dl_last;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_vec_param #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES)
  ) u_param (
      .clk              (clk),
      .rst              (rst),
      .abort_req        (abort_req),
      .ti_valid         (ti_valid),
      .ti_ready         (ti_ready),
      .ti_c_addr        (ti_c_addr),
      .ti_c_stride      (ti_c_stride),
      .ti_p_addr        (ti_p_addr),
      .ti_rows          (ti_rows),
      .ti_cols          (ti_cols),
      .ti_out_fmt       (ti_out_fmt),
      .ti_in_fmt        (ti_in_fmt),
      .ti_out_signed    (ti_out_signed),
      .ti_bias_en       (ti_bias_en),
      .ti_clip_en       (ti_clip_en),
      .ti_out_zp        (ti_out_zp),
      .ti_clip_lo       (ti_clip_lo),
      .ti_clip_hi       (ti_clip_hi),
      .ti_last          (ti_last),
      .ti_poison        (ti_poison),
      .ti_job           (ti_job),
      .ti_desc_err      (ti_desc_err),
      .ti_c_trans       (ti_c_trans),
      .ti_col_mask      (ti_col_mask),
      .ti_acc_en        (ti_acc_en),
      .ti_acc_addr      (ti_acc_addr),
      .ti_acc_stride    (ti_acc_stride),
      .ti_fp_path       (ti_fp_path),
      .ti_imp_head      (ti_imp_head),
      .ti_col0          (ti_col0),
      .tile_ready       (tile_ready),
      .tile_c_word      (tile_c_word),
      .tile_c_half      (tile_c_half),
      .tile_stride_word (tile_stride_word),
      .tile_rows        (tile_rows),
      .tile_cols        (tile_cols),
      .tile_int32       (tile_int32),
      .tile_fmt         (tile_fmt),
      .tile_fp          (tile_fp),
      .tile_in_fp32     (tile_in_fp32),
      .tile_bias_en     (tile_bias_en),
      .tile_out_zp      (tile_out_zp),
      .tile_thr_hi      (tile_thr_hi),
      .tile_thr_lo      (tile_thr_lo),
      .tile_out_hi      (tile_out_hi),
      .tile_out_lo      (tile_out_lo),
      .tile_last        (tile_last),
      .tile_poison      (tile_poison),
      .tile_desc_err    (tile_desc_err),
      .tile_ct          (tile_ct),
      .tile_cmask       (tile_cmask),
      .tile_acc_en      (tile_acc_en),
      .tile_acc_word    (tile_acc_word),
      .tile_acc_stride_word(tile_acc_stride_word),
      .tile_imp_head    (tile_imp_head),
      .tile_col0        (tile_col0),
      .tile_blk_first   (tile_blk_first),
      .tile_blk_flush   (tile_blk_flush),
      .tile_bias        (tile_bias),
      .tile_mult        (tile_mult),
      .tile_shift       (tile_shift),
      .tile_release     (tile_release),
      .nxt_tile_ready   (nxt_tile_ready),
      .nxt_tile_fmt     (nxt_tile_fmt),
      .nxt_tile_desc_err(nxt_tile_desc_err),
      .nxt_tile_acc_en  (nxt_tile_acc_en),
      .nxt_tile_imp_head(nxt_tile_imp_head),
      .prd_valid        (prd_valid),
      .prd_addr         (prd_addr),
      .prd_take         (prd_take),
      .prd_grant        (prd_grant),
      .vec_rsp_valid    (vec_rsp_valid),
      .vec_rsp_rdata    (vec_rsp_rdata),
      .vec_rsp_poison   (vec_rsp_poison),
      .pflt_valid       (pflt_valid),
      .pflt_job         (pflt_job),
      .pflt_info        (pflt_info),
      .prm_busy         (prm_busy),
      .prm_rd_pending   (prm_rd_pending),
      .prm_dl_last      (prm_dl_last)
  );

  // -------------------------------------------------------------------------
  // Pipeline sources: drain (priority), ARRAY descriptor-error token, VECTOR
  // command token. Credits count free output slots, including those reserved
  // by items in flight in the pipeline.
  // -------------------------------------------------------------------------
  reg [CRED_W-1:0] credit_reg;
  reg [CRED_W-1:0] credit_next;
  reg [CRED_W-1:0] credit_cost;
  reg dr_ready_next;
  wire slot_free;
  reg [CRED_W-1:0] tile_cost;
  reg [CRED_W-1:0] nxt_tile_cost;

  // Output slots per vector: one beat of INT8, NB16 of BF16, NB32 of INT32
  // or FP32.
  always @* begin
    case (tile_fmt)
      `NH_OUT_INT8: tile_cost = ONE_CRED;
      `NH_OUT_BF16: tile_cost = NB16_CRED;
      default: tile_cost = NB32_CRED;
    endcase
    case (nxt_tile_fmt)
      `NH_OUT_INT8: nxt_tile_cost = ONE_CRED;
      `NH_OUT_BF16: nxt_tile_cost = NB16_CRED;
      default: nxt_tile_cost = NB32_CRED;
    endcase
  end

  wire dr_accept = dr_valid && dr_ready && !abort_req;
  wire vcmd_pend;
  // VEC stream engine item and its slot cost (its output format)
  wire it_valid;
  wire [1:0] k_fmt;
  reg [CRED_W-1:0] it_cost;

  wire k_trans;
  wire it_nowr;
  // Re-entry of a function item's result (the function evaluation unit's
  // output) into register 1, in this cycle and in the next
  wire reent;
  wire reent_next;
  // A re-entry is due (register 1's data select; reent adds the abort)
  wire sel_fn;

  // Slots of an item that writes (its output format, or transposed)
  reg [CRED_W-1:0] it_wcost;

  always @* begin
    case (k_fmt)
      `NH_OUT_INT8: it_wcost = ONE_CRED;
      `NH_OUT_BF16: it_wcost = NB16_CRED;
      default: it_wcost = NB32_CRED;
    endcase
    // Transposed: one element per word, 2 NB32 slots
    if (k_trans) begin
      it_wcost = NBT_CRED;
    end
  end

  // Row passes 1 and 2 leave at register 8 or through the fnu: no slot
  always @* begin
    it_cost = it_nowr ? {CRED_W{1'b0}} : it_wcost;
  end

  // VECTOR window: a held VECTOR command that has waited VEC_WIN - 1 cycles
  // behind the other sources takes the next cycle (vec_slot): dr_ready is
  // low in it and no ARRAY token enters, so the wait is at most VEC_WIN
  // cycles however long the drain streams.
  reg [VWAIT_W-1:0] vwait_reg;
  reg [VWAIT_W-1:0] vwait_next;
  wire vec_slot = vwait_reg == VWAIT_LAST;
  // First item of a VEC whose first item is A's first vector (every OP but
  // RMAX, RSUM and LAYERNORM, whose first item follows a row reduction):
  // from the cycle after acceptance until it enters (vfirst), its operand
  // reads lead in the store's request registers, its slots are reserved
  // (rsv: the drain and the ARRAY tokens leave that many credits), and the
  // cycle in which it is valid is reserved for it (vfslot: predicted by
  // first_due, or the cycle after it was valid and did not enter).
  reg vfirst_reg;
  reg vfirst_next;
  reg vfslot_reg;
  reg vfslot_next;
  wire first_due;
  // The VEC is accepted and sampled by the stream engine (nh_vec_cmd)
  wire veng_load;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] vf_w2 = cmd_desc[2*32+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] vf_op = vf_w2[`NH_VEC_OP];
  wire vf_direct = (vf_op != `NH_VOP_RMAX) && (vf_op != `NH_VOP_RSUM) &&
      (vf_op != `NH_VOP_LAYERNORM);
  // The item's slots (none for SOFTMAX's first, a row pass)
  wire [CRED_W-1:0] rsv = vfirst_reg ? it_cost : {CRED_W{1'b0}};
  wire atok_inject = tile_ready && tile_desc_err && (credit_reg > rsv) && !vec_slot &&
      !vfslot_reg && !reent && !abort_req;
  wire vtok_inject = vcmd_pend && !dr_accept && !atok_inject && !reent && !abort_req;
  // A VEC item enters in a cycle the drain and the ARRAY token leave free,
  // against slot credits; the window reserves a cycle for it as for a token.
  // A SILU or GELU item also needs an entry in the multi-pass FIFOs.
  wire mp_room;
  wire vinj = it_valid && (credit_reg >= it_cost) && !dr_accept && !atok_inject && !reent &&
      !abort_req && mp_room;
  wire vwant = vcmd_pend || it_valid;

  always @* begin
    vwait_next = vwait_reg;
    if (!vwant || vtok_inject || vinj || abort_req) begin
      vwait_next = {VWAIT_W{1'b0}};
    end else if (!vec_slot) begin
      vwait_next = vwait_reg + VWAIT_ONE;
    end
  end

  always @* begin
    vfirst_next = vfirst_reg;
    if (veng_load) begin
      vfirst_next = vf_direct;
    end else if (vinj) begin
      vfirst_next = 1'b0;
    end
    if (abort_req) begin
      vfirst_next = 1'b0;
    end
  end

  // The reserved cycle of the first item: the drain is not ready in it and
  // no ARRAY token enters, so the item enters unless its slots are not yet
  // free (the slot is then reserved again in the next cycle).
  always @* begin
    vfslot_next = vfirst_reg && !vinj && (first_due || it_valid) && !abort_req;
  end

  // The reservation ends with the first item's entry (its own credits are
  // then taken by credit_cost).
  wire [CRED_W-1:0] rsv_dr = vinj ? {CRED_W{1'b0}} : rsv;
  wire [CRED_W-1:0] nxt_need = nxt_tile_cost + rsv_dr;

  always @(posedge clk) begin
    if (rst) begin
      vwait_reg <= {VWAIT_W{1'b0}};
      vfirst_reg <= 1'b0;
      vfslot_reg <= 1'b0;
    end else begin
      vwait_reg <= vwait_next;
      vfirst_reg <= vfirst_next;
      vfslot_reg <= vfslot_next;
    end
  end

  always @* begin
    credit_cost = {CRED_W{1'b0}};
    if (dr_accept) begin
      credit_cost = tile_cost;
    end else if (atok_inject) begin
      credit_cost = ONE_CRED;
    end else if (vinj) begin
      credit_cost = it_cost;
    end
  end

  always @* begin
    credit_next = credit_reg - credit_cost + {{(CRED_W - 1) {1'b0}}, slot_free};
    if (abort_req) begin
      credit_next = SLOTS_CRED;
    end
  end

  // Drain ready for the next cycle: the tile presented next cycle is loaded,
  // is not a descriptor-error entry, its vector's slots are free, and the
  // next cycle is neither the VECTOR slot nor a function result's re-entry.
  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= SLOTS_CRED;
      dr_ready <= 1'b0;
    end else begin
      credit_reg <= credit_next;
      dr_ready <= dr_ready_next;
    end
  end

  // -------------------------------------------------------------------------
  // Tile walk: row counter and row address of the vector's first row
  // -------------------------------------------------------------------------
  reg [ROWS_W-1:0] rcnt_reg;
  reg [ROWS_W-1:0] rcnt_next;
  reg [WADDR_W-1:0] walk_reg;
  reg cmd_poison_reg;
  reg cmd_poison_next;
  // ACC_C: the head vector's partials, or an earlier one of the tile, were
  // poisoned
  wire acc_pois_w;
  wire acc_pois = tile_acc_en && acc_pois_w;
  reg acc_tpois_reg;

  wire last_vec = rcnt_reg == LAST_R0;
  wire tile_first = rcnt_reg == {ROWS_W{1'b0}};
  wire [WADDR_W-1:0] r0_word = tile_first ? tile_c_word : walk_reg;
  wire [WADDR_W-1:0] walk_next = r0_word + (tile_stride_word << RPV_LOG);
  assign tile_release = (dr_accept && last_vec) || atok_inject;

  always @* begin
    rcnt_next = rcnt_reg;
    if (dr_accept) begin
      rcnt_next = last_vec ? {ROWS_W{1'b0}} : rcnt_reg + RPV_ROWS;
    end
    if (abort_req) begin
      rcnt_next = {ROWS_W{1'b0}};
    end
  end

  // Poison of any tile of the command so far (ti_poison or a poisoned record).
  always @* begin
    cmd_poison_next = cmd_poison_reg;
    if (tile_release) begin
      cmd_poison_next = tile_last ? 1'b0 : (cmd_poison_reg || tile_poison || acc_tpois_reg ||
          acc_pois);
    end
    if (abort_req) begin
      cmd_poison_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rcnt_reg <= {ROWS_W{1'b0}};
      cmd_poison_reg <= 1'b0;
    end else begin
      rcnt_reg <= rcnt_next;
      cmd_poison_reg <= cmd_poison_next;
    end
  end

  // ACC_C: the vector's partials are complete. IMP_HEAD: the vector comes
  // 4 * RPV cycles after the previous one (one dependent add per row and
  // column), and a tile's first or last vector (which may move the head
  // sums to the send buffer) only while the send buffer is free.
  wire acc_nxt_ok;
  wire ih_free;
  reg [IHG_W-1:0] ihgap_reg;
  reg [IHG_W-1:0] ihgap_next;
  wire ih_gated_next = (rcnt_next == {ROWS_W{1'b0}}) || (rcnt_next == LAST_R0);

  always @* begin
    ihgap_next = (ihgap_reg != {IHG_W{1'b0}}) ? ihgap_reg - 1'b1 : ihgap_reg;
    if (dr_accept && tile_imp_head) begin
      ihgap_next = IHG_LOAD;
    end
    if (abort_req) begin
      ihgap_next = {IHG_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ihgap_reg <= {IHG_W{1'b0}};
    end else begin
      ihgap_reg <= ihgap_next;
    end
  end

  wire ih_ok_next = !nxt_tile_imp_head || ((ihgap_next == {IHG_W{1'b0}}) &&
      (!ih_gated_next || ih_free));

  always @* begin
    dr_ready_next = !abort_req && nxt_tile_ready && !nxt_tile_desc_err &&
        (credit_next >= nxt_need) && (vwait_next != VWAIT_LAST) && !vfslot_next &&
        !reent_next && (!nxt_tile_acc_en || acc_nxt_ok) && ih_ok_next;
  end

  // -------------------------------------------------------------------------
  // ACC_C partials (nh_vec_acc): the head vector of partials plus bias is
  // the drain's register-1 addend. Its reads start only when no earlier
  // ARRAY item is in the pipeline or the slots (every earlier tile's stores
  // granted), so a chain of MATMULs rereads its partials in place.
  // -------------------------------------------------------------------------
  wire [VEC_LANES*32-1:0] acc_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire acc_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire acc_rd_pending;
  wire [L-1:0] ard_valid;
  wire [L*WADDR_W-1:0] ard_addr;
  wire [L-1:0] ard_take;
  wire [L-1:0] ard_grant;
  // Responses due (checker); the head is complete whenever a vector of an
  // ACC_C tile is accepted (checker)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] acc_rsp_due;
  /* verilator lint_on UNUSEDSIGNAL */
  wire acc_order_ok;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      acc_tpois_reg <= 1'b0;
    end else if (tile_release) begin
      acc_tpois_reg <= 1'b0;
    end else if (dr_accept && acc_pois) begin
      acc_tpois_reg <= 1'b1;
    end
  end

  nh_vec_acc #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .VEC_SP_LANES(VEC_SP_LANES),
      .WADDR_W     (WADDR_W)
  ) u_acc (
      .clk                 (clk),
      .rst                 (rst),
      .abort_req           (abort_req),
      .tile_ready          (tile_ready),
      .tile_acc_en         (tile_acc_en),
      .tile_desc_err       (tile_desc_err),
      .tile_ct             (tile_ct),
      .tile_acc_word       (tile_acc_word),
      .tile_acc_stride_word(tile_acc_stride_word),
      .tile_rows           (tile_rows),
      .tile_cols           (tile_cols),
      .tile_cmask          (tile_cmask),
      .tile_bias_en        (tile_bias_en),
      .tile_bias           (tile_bias),
      .tile_release        (tile_release),
      .order_ok            (acc_order_ok),
      .pop                 (dr_accept && tile_acc_en),
      .head_valid          (acc_head_valid),
      .head_data           (acc_head),
      .head_poison         (acc_pois_w),
      .nxt_head_valid      (acc_nxt_ok),
      .ard_valid           (ard_valid),
      .ard_addr            (ard_addr),
      .ard_take            (ard_take),
      .ard_grant           (ard_grant),
      .vec_rsp_valid       (vec_rsp_valid),
      .vec_rsp_rdata       (vec_rsp_rdata),
      .vec_rsp_poison      (vec_rsp_poison),
      .rsp_due             (acc_rsp_due),
      .acc_rd_pending      (acc_rd_pending)
  );

  always @(posedge clk) begin
    if (dr_accept) begin
      walk_reg <= walk_next;
    end
  end

  // Transposed tile (C_TRANS): row groups of GR = 8 / size rows (INT8: at
  // most ARRAY_ROWS) form one whole word per column; the vector's index in
  // its group, whether it opens or ends the group, the group's first word
  // (the tile's first word plus the group index: GR * size is 8 bytes, or
  // the only group of a 4-row INT8 tile) and its valid rows (none for a
  // poisoned tile).
  reg [2:0] ct_gr_log;
  always @* begin
    case (tile_fmt)
      `NH_OUT_INT8: ct_gr_log = CT_GR8_LOG[2:0];
      `NH_OUT_BF16: ct_gr_log = 3'd2;
      default: ct_gr_log = 3'd1;
    endcase
  end
  // Row arithmetic in 8 bits (ARRAY_ROWS is at most 128)
  wire [7:0] ct_r0 = {{(8 - ROWS_W) {1'b0}}, rcnt_reg};
  wire [7:0] ct_rows = {{(8 - ROWS_W) {1'b0}}, tile_rows};
  wire [7:0] ct_gmask = ~(8'hFF << ct_gr_log);
  wire [7:0] ct_rin = ct_r0 & ct_gmask;
  wire [7:0] ct_gstart = ct_r0 & ~ct_gmask;
  wire [7:0] ct_glast = ct_gmask & ~(RPV_8 - 8'd1);
  wire [2:0] ct_k = ct_rin[2:0] >> RPV_LOG;
  wire ct_first = ct_rin == 8'd0;
  wire ct_end = ct_rin == ct_glast;
  wire [7:0] ct_gidx = ct_gstart >> ct_gr_log;
  wire [WADDR_W-1:0] ct_gbase = tile_c_word + {{(WADDR_W - 8) {1'b0}}, ct_gidx};
  wire [7:0] ct_rem = ct_rows - ct_gstart;
  wire [7:0] ct_gr = ct_gmask + 8'd1;
  wire [3:0] ct_vrows = (tile_poison || (ct_rows <= ct_gstart)) ? 4'd0 :
      ((ct_rem > ct_gr) ? ct_gr[3:0] : ct_rem[3:0]);

  // Row addresses and row enables of the vector (a poisoned tile writes nothing)
  wire [RPV*WADDR_W-1:0] in_row_word;
  wire [RPV-1:0] in_row_en;
  // Valid rows (head sums)
  wire [RPV-1:0] in_row_ok;
  genvar r;
  generate
    for (r = 0; r < RPV; r = r + 1) begin : g_row
      localparam [ROWS_W-1:0] R_OFF = r;
      localparam [WADDR_W-1:0] R_MUL = r;
      if (r == 0) begin : g_r0
        assign in_row_word[0+:WADDR_W] = tile_ct ? ct_gbase : r0_word;
      end else begin : g_rk
        assign in_row_word[r*WADDR_W+:WADDR_W] = r0_word + tile_stride_word * R_MUL;
      end
      assign in_row_en[r] = dr_accept && !tile_poison && !acc_pois &&
          ((rcnt_reg + R_OFF) < tile_rows);
      assign in_row_ok[r] = (rcnt_reg + R_OFF) < tile_rows;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // VECTOR command port and fault event port
  // -------------------------------------------------------------------------
  wire vcmd_active;
  wire ld_start;
  wire [`NH_FTAB_REGIONS-1:0] ld_regions;
  wire [WADDR_W-1:0] ld_word;
  // Checker signals: the engine is idle whenever nh_vec_cmd starts a load
  // (one command held); a table read response is due
  /* verilator lint_off UNUSEDSIGNAL */
  wire ld_busy;
  wire ftab_dl_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ld_done;
  wire ld_poison;
  wire [BADDR_W-1:0] ld_pois_addr;
  wire tbl_valid;
  wire [WADDR_W-1:0] tbl_addr;
  wire tbl_take;
  wire tbl_grant;
  wire ftab_rd_pending;
  // VEC stream engine control
  wire veng_start;
  wire veng_done;
  wire [`NH_ST_W-1:0] veng_status;
  wire [`NH_FLT_INFO_W-1:0] veng_pois_info;
  // A vector of an attention VEC entered nh_vec_att's datapath (progress)
  wire a_progress;
  // Table read port of the function evaluation unit
  wire ft_rd_valid;
  wire ft_rd_ready;
  wire [`NH_FTAB_ADDR_W-1:0] ft_rd_addr;
  wire ft_rd_rvalid;
  wire [`NH_SPAD_WORD_W-1:0] ft_rd_data;

  nh_vec_cmd #(
      .TAG_W(TAG_W),
      .STAGES(TOK_STAGES),
      .WADDR_W(WADDR_W),
      .MAX_HEADS(MAX_HEADS)
  ) u_cmd (
      .clk         (clk),
      .rst         (rst),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd_desc    (cmd_desc),
      .cmd_tag     (cmd_tag),
      .cpl_valid   (cpl_valid),
      .cpl_status  (cpl_status),
      .busy        (busy),
      .progress    (progress),
      .abort_req   (abort_req),
      .vcmd_pend   (vcmd_pend),
      .vtok_inject (vtok_inject),
      .vcmd_active (vcmd_active),
      .ftab_loaded (ftab_loaded),
      .ld_start    (ld_start),
      .ld_regions  (ld_regions),
      .ld_word     (ld_word),
      .ld_done     (ld_done),
      .ld_poison   (ld_poison),
      .ld_pois_info({{(`NH_FLT_INFO_W - BADDR_W) {1'b0}}, ld_pois_addr}),
      .veng_load   (veng_load),
      .veng_start  (veng_start),
      .veng_progress(vinj || a_progress),
      .veng_done   (veng_done),
      .veng_status (veng_status),
      .veng_pois_info(veng_pois_info),
      .pflt_valid  (pflt_valid),
      .pflt_job    (pflt_job),
      .pflt_info   (pflt_info),
      .flt_valid   (flt_valid),
      .flt_src     (flt_src),
      .flt_job     (flt_job),
      .flt_info    (flt_info)
  );

  // -------------------------------------------------------------------------
  // VEC stream engine: operand walks and items
  // -------------------------------------------------------------------------
  wire eng_active;
  wire [L-1:0] ord_valid;
  wire [L*WADDR_W-1:0] ord_addr;
  wire [L-1:0] ord_take;
  wire [L-1:0] ord_grant;
  // Responses due to the walks (checker)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] eng_rsp_due;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VEC_LANES*32-1:0] it_x;
  wire [VEC_LANES*32-1:0] it_m;
  wire [VEC_LANES*32-1:0] it_a;
  wire [VEC_LANES*6-1:0] it_shift;
  wire [RPV*WADDR_W-1:0] it_row_word;
  wire [RPV-1:0] it_row_en;
  wire [RPV*COLS_W-1:0] it_cols;
  wire it_c_half;
  wire [2:0] it_boff;
  wire [TC_W-1:0] it_tcnt;
  wire [VEC_LANES*WADDR_W-1:0] t_koff;
  wire it_p1;
  wire [`NH_FTAB_REGIONS-1:0] ws_regions;
  wire ws_req;
  wire ws_ready;
  wire fn_busy;
  // The function code is the fnu's per vector; k_fn only selects it_p1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire k_fn;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`NH_FNU_FN_W-1:0] k_fnc;
  wire k_silu;
  wire k_gelu;
  wire it_cpl;
  wire [`NH_ST_W-1:0] it_status;
  // Row passes (SOFTMAX, LAYERNORM): item pass code, row end, the operands
  // kept for its re-entries, pipeline results to the reduction unit and
  // the fnu's row path
  wire k_smax;
  wire k_lnorm;
  wire [2:0] it_pass;
  wire it_rend;
  wire [31:0] it_s;
  wire [VEC_LANES*32-1:0] it_g;
  wire [VEC_LANES*32-1:0] it_b;
  wire pr_valid;
  wire [VEC_LANES*32-1:0] pr_data;
  wire [TC_W-1:0] pr_tcnt;
  wire pr_last;
  wire pr_max;
  wire fnu_row_valid;
  wire fnu_row_ready;
  wire [`NH_FNU_FN_W-1:0] fnu_row_fn;
  wire [31:0] fnu_row_x;
  wire fnu_row_out_valid;
  wire [31:0] fnu_row_out_y;
  wire k_vf;
  wire k_pass;
  wire [7:0] k_zp;
  wire [10:0] k_thr_hi;
  wire [10:0] k_thr_lo;
  wire [7:0] k_out_hi;
  wire [7:0] k_out_lo;
  wire k_clip;
  wire [31:0] k_clip_lo;
  wire [31:0] k_clip_hi;
  wire k_clip_inv;

  // An attention VEC is loaded (nh_vec_att); the function evaluation unit's
  // lane results (declared here for nh_vec_att, which comes before the lanes)
  wire k_att;
  wire [VEC_LANES*32-1:0] fnu_y;
  // The stream engine's outputs that nh_vec_att's replace while it runs
  wire e_eng_active;
  wire [L-1:0] e_ord_valid;
  wire [L*WADDR_W-1:0] e_ord_addr;
  wire [L-1:0] e_rsp_due;
  wire e_it_valid;
  wire [VEC_LANES*32-1:0] e_it_x;
  wire [VEC_LANES*32-1:0] e_it_m;
  wire [VEC_LANES*32-1:0] e_it_a;
  wire [RPV*WADDR_W-1:0] e_it_row_word;
  wire [RPV-1:0] e_it_row_en;
  wire [RPV*COLS_W-1:0] e_it_cols;
  wire e_it_c_half;
  wire e_it_cpl;
  wire [`NH_ST_W-1:0] e_it_status;
  wire [`NH_FTAB_REGIONS-1:0] e_ws_regions;
  wire e_ws_req;
  wire e_row_valid;
  wire [`NH_FNU_FN_W-1:0] e_row_fn;
  wire [31:0] e_row_x;
  wire [`NH_FLT_INFO_W-1:0] e_pois_info;

  nh_vec_eng #(
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES)
  ) u_eng (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .cmd_desc      (cmd_desc),
      .eng_load      (veng_load),
      .eng_start     (veng_start && !k_att),
      .eng_active    (e_eng_active),
      .ord_valid     (e_ord_valid),
      .ord_addr      (e_ord_addr),
      .ord_take      (ord_take & {L{!k_att}}),
      .ord_grant     (ord_grant & {L{!k_att}}),
      .vec_rsp_valid (vec_rsp_valid),
      .vec_rsp_rdata (vec_rsp_rdata),
      .vec_rsp_poison(vec_rsp_poison),
      .rsp_due       (e_rsp_due),
      .it_valid      (e_it_valid),
      .it_take       (vinj && !k_att),
      .first_due     (first_due),
      .it_x          (e_it_x),
      .it_m          (e_it_m),
      .it_a          (e_it_a),
      .it_shift      (it_shift),
      .it_row_word   (e_it_row_word),
      .it_row_en     (e_it_row_en),
      .it_cols       (e_it_cols),
      .it_c_half     (e_it_c_half),
      .it_boff       (it_boff),
      .it_tcnt       (it_tcnt),
      .t_koff        (t_koff),
      .it_cpl        (e_it_cpl),
      .it_status     (e_it_status),
      .it_p1         (it_p1),
      .ws_regions    (e_ws_regions),
      .ws_req        (e_ws_req),
      .ws_ready      (ws_ready),
      .fn_busy       (fn_busy),
      .k_vf          (k_vf),
      .k_pass        (k_pass),
      .k_fmt         (k_fmt),
      .k_zp          (k_zp),
      .k_thr_hi      (k_thr_hi),
      .k_thr_lo      (k_thr_lo),
      .k_out_hi      (k_out_hi),
      .k_out_lo      (k_out_lo),
      .k_clip        (k_clip),
      .k_clip_lo     (k_clip_lo),
      .k_clip_hi     (k_clip_hi),
      .k_clip_inv    (k_clip_inv),
      .k_trans       (k_trans),
      .k_fn          (k_fn),
      .k_fnc         (k_fnc),
      .k_silu        (k_silu),
      .k_gelu        (k_gelu),
      .k_smax        (k_smax),
      .k_lnorm       (k_lnorm),
      .it_pass       (it_pass),
      .it_nowr       (it_nowr),
      .it_rend       (it_rend),
      .it_s          (it_s),
      .it_g          (it_g),
      .it_b          (it_b),
      .pr_valid      (pr_valid),
      .pr_data       (pr_data),
      .pr_tcnt       (pr_tcnt),
      .pr_last       (pr_last),
      .pr_max        (pr_max),
      .row_valid     (e_row_valid),
      .row_ready     (fnu_row_ready && !k_att),
      .row_fn        (e_row_fn),
      .row_x         (e_row_x),
      .row_out_valid (fnu_row_out_valid && !k_att),
      .row_out_y     (fnu_row_out_y),
      .pois_info     (e_pois_info)
  );

  // -------------------------------------------------------------------------
  // Attention VEC operations (nh_vec_att): ATT_P1, ATT_FLAG, ATT_P2,
  // ATT_IMP. While one is loaded (k_att) its items, reads, working-set
  // request, row-path requests and poison address replace the stream
  // engine's, which is not started; the lane path of nh_vec_fnu takes its
  // vectors (no function item is in the pipeline then).
  // -------------------------------------------------------------------------
  wire a_eng_active;
  wire [L-1:0] a_ord_valid;
  wire [L*WADDR_W-1:0] a_ord_addr;
  wire [L-1:0] a_rsp_due;
  wire a_it_valid;
  wire [VEC_LANES*32-1:0] a_it_x;
  wire [31:0] a_it_m;
  wire [RPV*WADDR_W-1:0] a_it_row_word;
  wire [RPV-1:0] a_it_row_en;
  wire [RPV*COLS_W-1:0] a_it_cols;
  wire a_it_c_half;
  wire a_it_cpl;
  wire [`NH_ST_W-1:0] a_it_status;
  wire a_ws_req;
  wire [`NH_FTAB_REGIONS-1:0] a_ws_regions;
  wire a_fn_valid;
  wire [VEC_LANES*32-1:0] a_fn_x;
  wire a_row_valid;
  wire [`NH_FNU_FN_W-1:0] a_row_fn;
  wire [31:0] a_row_x;
  wire [`NH_FLT_INFO_W-1:0] a_pois_info;

  nh_vec_att #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .MAX_HEADS   (MAX_HEADS),
      .TI_W        (TI_W)
  ) u_att (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .cmd_desc      (cmd_desc),
      .eng_load      (veng_load),
      .eng_start     (veng_start),
      .k_att         (k_att),
      .eng_active    (a_eng_active),
      .vec_progress  (a_progress),
      .ord_valid     (a_ord_valid),
      .ord_addr      (a_ord_addr),
      .ord_take      (ord_take & {L{k_att}}),
      .ord_grant     (ord_grant & {L{k_att}}),
      .vec_rsp_valid (vec_rsp_valid),
      .vec_rsp_rdata (vec_rsp_rdata),
      .vec_rsp_poison(vec_rsp_poison),
      .rsp_due       (a_rsp_due),
      .it_valid      (a_it_valid),
      .it_take       (vinj && k_att),
      .it_x          (a_it_x),
      .it_m          (a_it_m),
      .it_row_word   (a_it_row_word),
      .it_row_en     (a_it_row_en),
      .it_cols       (a_it_cols),
      .it_c_half     (a_it_c_half),
      .it_cpl        (a_it_cpl),
      .it_status     (a_it_status),
      .ws_req        (a_ws_req),
      .ws_regions    (a_ws_regions),
      .ws_ready      (ws_ready),
      .fn_valid      (a_fn_valid),
      .fn_x          (a_fn_x),
      .fn_y          (fnu_y),
      .row_valid     (a_row_valid),
      .row_ready     (fnu_row_ready && k_att),
      .row_fn        (a_row_fn),
      .row_x         (a_row_x),
      .row_out_valid (fnu_row_out_valid && k_att),
      .row_out_y     (fnu_row_out_y),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag),
      .imp_tok_valid (imp_tok_valid),
      .imp_tok_ready (imp_tok_ready),
      .imp_tok_pair  (imp_tok_pair),
      .imp_tok_mask  (imp_tok_mask),
      .imp_tok_data  (imp_tok_data),
      .pois_info     (a_pois_info)
  );

  // Selects between the stream engine and nh_vec_att (k_att changes only
  // when a VEC is loaded, after the previous one completed)
  assign eng_active = e_eng_active || a_eng_active;
  assign ord_valid = k_att ? a_ord_valid : e_ord_valid;
  assign ord_addr = k_att ? a_ord_addr : e_ord_addr;
  assign eng_rsp_due = e_rsp_due | a_rsp_due;
  assign it_valid = k_att ? a_it_valid : e_it_valid;
  assign it_x = k_att ? a_it_x : e_it_x;
  assign it_m = k_att ? {VEC_LANES{a_it_m}} : e_it_m;
  assign it_a = k_att ? {VEC_LANES{32'h8000_0000}} : e_it_a;
  assign it_row_word = k_att ? a_it_row_word : e_it_row_word;
  assign it_row_en = k_att ? a_it_row_en : e_it_row_en;
  assign it_cols = k_att ? a_it_cols : e_it_cols;
  assign it_c_half = k_att ? a_it_c_half : e_it_c_half;
  assign it_cpl = k_att ? a_it_cpl : e_it_cpl;
  assign it_status = k_att ? a_it_status : e_it_status;
  assign ws_req = e_ws_req || a_ws_req;
  assign ws_regions = k_att ? a_ws_regions : e_ws_regions;
  assign fnu_row_valid = k_att ? a_row_valid : e_row_valid;
  assign fnu_row_fn = k_att ? a_row_fn : e_row_fn;
  assign fnu_row_x = k_att ? a_row_x : e_row_x;
  assign veng_pois_info = k_att ? a_pois_info : e_pois_info;


  // -------------------------------------------------------------------------
  // Function table and its load engine (image reads on scratchpad lane 0)
  // -------------------------------------------------------------------------

  nh_vec_ftab #(
      .SPAD_KB(SPAD_KB)
  ) u_ftab (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .ld_start     (ld_start),
      .ld_regions   (ld_regions),
      .ld_word      (ld_word),
      .ld_busy      (ld_busy),
      .ld_done      (ld_done),
      .ld_poison    (ld_poison),
      .ld_pois_addr (ld_pois_addr),
      .loaded       (ftab_loaded),
      .tbl_valid    (tbl_valid),
      .tbl_addr     (tbl_addr),
      .tbl_take     (tbl_take),
      .tbl_grant    (tbl_grant),
      .rsp_valid    (vec_rsp_valid[0]),
      .rsp_rdata    (vec_rsp_rdata[0+:`NH_SPAD_WORD_W]),
      .rsp_poison   (vec_rsp_poison[0]),
      .rd_pending   (ftab_rd_pending),
      .dl_last_valid(ftab_dl_last),
      .ft_rd_valid  (ft_rd_valid),
      .ft_rd_ready  (ft_rd_ready),
      .ft_rd_addr   (ft_rd_addr),
      .ft_rd_rvalid (ft_rd_rvalid),
      .ft_rd_data   (ft_rd_data)
  );

  // -------------------------------------------------------------------------
  // Metadata pipeline: the configuration and store information of each item,
  // aligned with the lane registers of stages 1 to 5.
  // -------------------------------------------------------------------------
  // Field offsets of a metadata word, from bit 0 up
  localparam integer M_STATUS = 0;
  localparam integer M_CPL = M_STATUS + `NH_ST_W;
  localparam integer M_COLS = M_CPL + 1;
  localparam integer M_ROW_EN = M_COLS + RPV * COLS_W;
  localparam integer M_ROW_WORD = M_ROW_EN + RPV;
  localparam integer M_OUT_LO = M_ROW_WORD + RPV * WADDR_W;
  localparam integer M_OUT_HI = M_OUT_LO + 8;
  localparam integer M_THR_LO = M_OUT_HI + 8;
  localparam integer M_THR_HI = M_THR_LO + 11;
  localparam integer M_ZP = M_THR_HI + 11;
  localparam integer M_INT32 = M_ZP + 8;
  localparam integer M_C_HALF = M_INT32 + 1;
  localparam integer M_FMT = M_C_HALF + 1;
  localparam integer M_FP = M_FMT + 2;
  localparam integer M_CVT = M_FP + 1;
  // VEC item, its VEC floating-point path, its FP32 clip
  localparam integer M_VEC = M_CVT + 1;
  localparam integer M_VF = M_VEC + 1;
  localparam integer M_CLIP = M_VF + 1;
  // Transposed VEC store: flag, byte offset, element count
  localparam integer M_TRANS = M_CLIP + 1;
  localparam integer M_BOFF = M_TRANS + 1;
  localparam integer M_TCNT = M_BOFF + 3;
  // Last vector of its row (row passes to the reduction unit)
  localparam integer M_REND = M_TCNT + TC_W;
  // Pass of a function item (0 the first) and whether it leaves after
  // register 8 for the fnu
  localparam integer PS_W = 3;
  // Transposed tile: flag, vector index in its row group, group first and
  // end, valid rows of the group, column stride (words); kept columns
  localparam integer M_CT = M_REND + 1;
  localparam integer M_CTK = M_CT + 1;
  localparam integer M_CTF = M_CTK + 3;
  localparam integer M_CTE = M_CTF + 1;
  localparam integer M_CTV = M_CTE + 1;
  localparam integer M_CST = M_CTV + 4;
  localparam integer M_CMASK = M_CST + WADDR_W;
  // IMP_HEAD: head-sum item, a tile's first or last vector (gated), first
  // vector of a column block, first vector of a later block of the command
  // (the previous block's sums move), the command's last vector, valid rows,
  // kept columns (sent), first head index
  localparam integer M_IH = M_CMASK + ARRAY_COLS;
  localparam integer M_IHG = M_IH + 1;
  localparam integer M_IHS = M_IHG + 1;
  localparam integer M_IHF = M_IHS + 1;
  localparam integer M_IHE = M_IHF + 1;
  localparam integer M_IHR = M_IHE + 1;
  localparam integer M_IHK = M_IHR + RPV;
  localparam integer M_IHC = M_IHK + ARRAY_COLS;
  localparam integer M_PS = M_IHC + HI_W;
  localparam integer M_P1 = M_PS + PS_W;
  localparam integer META_W = M_P1 + 1;

  reg [`NH_ST_W-1:0] in_status;
  always @* begin
    in_status = `NH_ST_OK;
    if (tile_desc_err) begin
      in_status = `NH_ST_DESC_ERR;
    end else if (cmd_poison_reg || tile_poison || acc_tpois_reg || acc_pois) begin
      in_status = `NH_ST_POISON;
    end
  end

  wire in_cpl = tile_release && tile_last;
  // Head sums are sent for the kept columns whose head is in the table
  wire [ARRAY_COLS-1:0] ih_kept;
  genvar hc;
  generate
    for (hc = 0; hc < ARRAY_COLS; hc = hc + 1) begin : g_ih_kept
      localparam [16:0] HC_W = hc;
      localparam [16:0] MAXH_W = MAX_HEADS[16:0];
      localparam [COLS_W-1:0] HC_C = hc;
      assign ih_kept[hc] = tile_cmask[hc] && (HC_C < tile_cols) &&
          (({1'b0, tile_col0} + HC_W) < MAXH_W);
    end
  endgenerate
  wire [META_W-1:0] meta_tile = {
    1'b0,
    {PS_W{1'b0}},
    tile_col0[HI_W-1:0],
    ih_kept,
    in_row_ok,
    last_vec && tile_last,
    tile_first && tile_blk_flush,
    tile_first && tile_blk_first,
    tile_first || last_vec,
    tile_imp_head,
    tile_cmask,
    tile_stride_word,
    ct_vrows,
    ct_end,
    ct_first,
    ct_k,
    tile_ct,
    1'b0,
    {TC_W{1'b0}},
    3'd0,
    1'b0,
    1'b0,
    1'b0,
    1'b0,
    !tile_in_fp32,
    tile_fp,
    tile_fmt,
    tile_c_half,
    tile_int32,
    tile_out_zp,
    tile_thr_hi,
    tile_thr_lo,
    tile_out_hi,
    tile_out_lo,
    in_row_word,
    in_row_en,
    {RPV{tile_cols}},
    in_cpl,
    in_status
  };
  // A VEC item: REQUANT and the raw CVT word take the integer path (the raw
  // word as an INT32 pass), every other OP the VEC floating-point path.
  wire [META_W-1:0] meta_vec = {
    it_p1,
    it_pass,
    {HI_W{1'b0}},
    {ARRAY_COLS{1'b0}},
    {RPV{1'b0}},
    5'd0,
    {ARRAY_COLS{1'b1}},
    {WADDR_W{1'b0}},
    4'd0,
    1'b0,
    1'b0,
    3'd0,
    1'b0,
    it_rend,
    it_tcnt,
    it_boff,
    k_trans,
    k_clip,
    k_vf,
    1'b1,
    1'b0,
    1'b0,
    k_fmt,
    it_c_half,
    k_pass,
    k_zp,
    k_thr_hi,
    k_thr_lo,
    k_out_hi,
    k_out_lo,
    it_row_word,
    it_row_en,
    it_cols,
    it_cpl,
    it_status
  };
  // A re-entering function result takes its first pass's metadata.
  wire [META_W-1:0] meta_fn;
  wire [META_W-1:0] meta_in = reent ? meta_fn : (vinj ? meta_vec : meta_tile);

  // Item kind per stage register (control, reset): data vector or ARRAY
  // token. VECTOR tokens move in nh_vec_cmd's delay line.
  wire data_inject = dr_accept || vinj || reent;
  // The item in register 8 leaves for the reduction unit (nh_vec_mpass)
  wire red8;
  reg [STAGES:1] kvec_reg;
  reg [STAGES:1] katok_reg;
  reg [META_W-1:0] meta_reg[1:STAGES];
  integer st;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      kvec_reg <= {STAGES{1'b0}};
      katok_reg <= {STAGES{1'b0}};
    end else begin
      // A first pass leaves after register 8 (the fnu takes its argument),
      // as does a row pass's result for the reduction unit.
      kvec_reg <= {
        kvec_reg[STAGES-1:9],
        kvec_reg[8] && !meta_reg[8][M_P1] && !red8,
        kvec_reg[7:1],
        data_inject
      };
      katok_reg <= {katok_reg[STAGES-1:1], atok_inject};
    end
  end

  wire [STAGES:1] stage_valid = kvec_reg | katok_reg;
  wire item_inject = data_inject || atok_inject;

  always @(posedge clk) begin
    if (item_inject) begin
      meta_reg[1] <= meta_in;
    end
    for (st = 2; st <= STAGES; st = st + 1) begin
      if (stage_valid[st-1]) begin
        meta_reg[st] <= meta_reg[st-1];
      end
    end
  end

  // Fields used by the lanes, per register, and of the last register
  wire m1_cvt = meta_reg[1][M_CVT];
  wire m4_int32 = meta_reg[4][M_INT32];
  wire [1:0] m8_fmt = meta_reg[8][M_FMT+:2];
  wire [1:0] m9_fmt = meta_reg[9][M_FMT+:2];
  wire m9_int = !meta_reg[9][M_FP] && !meta_reg[9][M_VF];
  wire m8_clip = meta_reg[8][M_CLIP];
  wire [META_W-1:0] m5 = meta_reg[STAGES];
  wire [`NH_ST_W-1:0] m5_status = m5[M_STATUS+:`NH_ST_W];
  wire m5_cpl = m5[M_CPL];
  wire [RPV*COLS_W-1:0] m5_cols = m5[M_COLS+:RPV*COLS_W];
  wire m5_vec = m5[M_VEC];
  wire m5_trans = m5[M_TRANS];
  wire [2:0] m5_boff = m5[M_BOFF+:3];
  wire [TC_W-1:0] m5_tcnt = m5[M_TCNT+:TC_W];
  wire [RPV-1:0] m5_row_en = m5[M_ROW_EN+:RPV];
  wire [RPV*WADDR_W-1:0] m5_row_word = m5[M_ROW_WORD+:RPV*WADDR_W];
  wire [7:0] m5_out_lo = m5[M_OUT_LO+:8];
  wire [7:0] m5_out_hi = m5[M_OUT_HI+:8];
  wire [10:0] m5_thr_lo = m5[M_THR_LO+:11];
  wire [10:0] m5_thr_hi = m5[M_THR_HI+:11];
  wire [7:0] m5_zp = m5[M_ZP+:8];
  wire [1:0] m5_fmt = m5[M_FMT+:2];
  wire m5_c_half = m5[M_C_HALF];
  wire m5_pass = m5_fmt != `NH_OUT_INT8;
  reg [1:0] m5_sz;

  always @* begin
    case (m5_fmt)
      `NH_OUT_INT8: m5_sz = 2'd0;
      `NH_OUT_BF16: m5_sz = 2'd1;
      default: m5_sz = 2'd2;
    endcase
  end

  // -------------------------------------------------------------------------
  // Lanes: lane l is row r0 + l / ARRAY_COLS, column l % ARRAY_COLS
  // -------------------------------------------------------------------------
  wire [VEC_LANES*32-1:0] lane_result;
  // VEC floating-point results of register 8 (function arguments)
  wire [VEC_LANES*32-1:0] lane_vf;
  // Floating-point output path's v of register 8 (head sums)
  wire [VEC_LANES*32-1:0] lane_fp;
  // Path of the vector entering each lane register: register 1 takes the
  // presented tile's, register k the one held in register k - 1.
  wire [STAGES-1:0] st_fp;
  wire [STAGES-1:0] st_vf;
  assign st_fp[0] = tile_fp && !vinj;
  assign st_vf[0] = (k_vf && vinj) || reent;
  genvar sr;
  generate
    for (sr = 1; sr < STAGES; sr = sr + 1) begin : g_st_fp
      assign st_fp[sr] = meta_reg[sr][M_FP];
      assign st_vf[sr] = meta_reg[sr][M_VF];
    end
  endgenerate
  // Register 1 configuration of a VEC item: REQUANT adds the record's bias
  // as an INT32 sum does; the VEC floating-point path takes x, m and a
  // unchanged (in_fp32 keeps x out of the INT32 bias add); the raw CVT word
  // passes as an INT32 output with the multiplier 1.
  // Data selects of register 1, from flops and dr_valid only (the enables
  // carry the source decision): the drain's vector when it is offered to a
  // ready input, else the re-entering result when one is due, else the VEC
  // item. Whenever a source enters, its select is the one that is high (a
  // VEC item or a re-entry enters only without a drain transfer, and they
  // exclude each other), so the selects stay off the bias adder's path.
  wire sel_drain = dr_valid && dr_ready;
  wire s1_bias_en = sel_drain ? (tile_bias_en || tile_acc_en) : (sel_fn || !k_pass);
  wire s1_int32 = sel_drain ? tile_int32 : (!sel_fn && k_pass);
  wire s1_fp = sel_drain && tile_fp;
  // Adds of register 1: the drain's INT32 sums with BIAS_EN; a VEC item's
  // REQUANT bias (the VEC floating-point path and re-entries pass x)
  wire d_add = tile_acc_en || (tile_bias_en && !tile_in_fp32);
  wire x_add = !sel_fn && !k_pass && !k_vf;
  // Operands of register 1: a function result re-enters as x with m = 1.0
  // and a = -0 (t = y exactly), then the clip and the output stage.
  wire [VEC_LANES*32-1:0] v1_x = sel_fn ? fnu_y : it_x;
  wire [VEC_LANES*32-1:0] re_m;
  wire [VEC_LANES*32-1:0] re_a;
  wire [VEC_LANES*32-1:0] v1_m = sel_fn ? re_m : it_m;
  wire [VEC_LANES*32-1:0] v1_a = sel_fn ? re_a : it_a;
  genvar ln;
  generate
    for (ln = 0; ln < VEC_LANES; ln = ln + 1) begin : g_lane
      localparam integer COL = ln % ARRAY_COLS;
      nh_vec_lane u_lane (
          .clk       (clk),
          .st_en     ({kvec_reg[STAGES-1:1], data_inject}),
          .st_fp     (st_fp),
          .st_vf     (st_vf),
          .s1_sel_d  (sel_drain),
          .d_acc     (dr_data[ln*32+:32]),
          .d_bias    (tile_acc_en ? acc_head[ln*32+:32] : tile_bias[COL*32+:32]),
          .d_add     (d_add),
          .x_acc     (v1_x[ln*32+:32]),
          .x_bias    (v1_a[ln*32+:32]),
          .x_add     (x_add),
          .s1_bias_en(s1_bias_en),
          .s1_mult   (sel_drain ? tile_mult[COL*32+:32] : v1_m[ln*32+:32]),
          .s1_shift  (sel_drain ? tile_shift[COL*6+:6] : it_shift[ln*6+:6]),
          .s1_int32  (s1_int32),
          .s1_fp     (s1_fp),
          .s2_cvt    (m1_cvt),
          .s5_int32  (m4_int32),
          .s9_fmt    (m8_fmt),
          .s10_fmt   (m9_fmt),
          .s10_int   (m9_int),
          .s9_clip   (m8_clip),
          .clip_lo   (k_clip_lo),
          .clip_hi   (k_clip_hi),
          .clip_inv  (k_clip_inv),
          .out_pass  (m5_pass),
          .out_zp    (m5_zp),
          .out_thr_hi(m5_thr_hi),
          .out_thr_lo(m5_thr_lo),
          .out_hi    (m5_out_hi),
          .out_lo    (m5_out_lo),
          .vf_result (lane_vf[ln*32+:32]),
          .fp_result (lane_fp[ln*32+:32]),
          .out_result(lane_result[ln*32+:32])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Function evaluation (EXP, RECIP, RSQRT): a function item's first pass
  // forms the argument (EXP: t = fl(x * LOG2E); RECIP, RSQRT: x) in the VEC
  // floating-point path; in register 8 it goes to nh_vec_fnu and leaves the
  // pipeline. FNU_LAT cycles later its result re-enters register 1 with the
  // first pass's metadata (its slots were reserved at the first pass); that
  // cycle is kept free of every other source (dr_ready is low in it).
  // -------------------------------------------------------------------------
  localparam integer FNU_LAT = `NH_FNU_LAT;
  wire fnu_in = kvec_reg[8] && meta_reg[8][M_P1] && !abort_req;
  reg [FNU_LAT:1] fdl_valid_reg;
  // Next pass of the re-entering item, whether it loops again, and the fnu
  // function of the item in register 8 (nh_vec_mpass)
  wire [PS_W-1:0] re_pass;
  wire re_p1;
  wire [`NH_FNU_FN_W-1:0] fn8;
  reg [META_W-1:0] fdl_meta_reg[1:FNU_LAT];
  // First passes in registers 1 to 8, and row pass results bound for the
  // reduction unit from register 8
  reg [8:1] p1_reg;
  reg [8:1] r8_reg;
  wire inj_red8;
  wire re_red8;
  wire redf;
  wire redf_next;
  integer fd;

  generate
    if (FNU_LAT < 2) begin : g_fnu_check
      $fatal(1, "nh_vector: the function evaluation latency must be at least 2");
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || abort_req) begin
      fdl_valid_reg <= {FNU_LAT{1'b0}};
      p1_reg <= 8'd0;
      r8_reg <= 8'd0;
    end else begin
      fdl_valid_reg <= {fdl_valid_reg[FNU_LAT-1:1], fnu_in};
      p1_reg <= {p1_reg[7:1], (vinj && it_p1) || (reent && re_p1)};
      r8_reg <= {r8_reg[7:1], (vinj && inj_red8) || (reent && re_red8)};
    end
  end

  always @(posedge clk) begin
    if (fnu_in) begin
      fdl_meta_reg[1] <= meta_reg[8];
    end
    for (fd = 2; fd <= FNU_LAT; fd = fd + 1) begin
      if (fdl_valid_reg[fd-1]) begin
        fdl_meta_reg[fd] <= fdl_meta_reg[fd-1];
      end
    end
  end

  // Metadata of the item at the fnu's output and of the one a cycle before it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [META_W-1:0] fdl_last = fdl_meta_reg[FNU_LAT];
  wire [META_W-1:0] fdl_prev = fdl_meta_reg[FNU_LAT-1];
  /* verilator lint_on UNUSEDSIGNAL */
  // A SOFTMAX pass 2 result goes to the reduction unit and does not re-enter.
  assign sel_fn = fdl_valid_reg[FNU_LAT] && !redf;
  assign reent = sel_fn && !abort_req;
  assign reent_next = fdl_valid_reg[FNU_LAT-1] && !redf_next;
  assign fn_busy = (|p1_reg) || (|fdl_valid_reg) || (|r8_reg);
  // Row pass results to the reduction unit: from register 8 (SOFTMAX pass
  // 1, LAYERNORM pass 2) or from the fnu (SOFTMAX pass 2); never both in a
  // cycle (a row's passes wait for each other's results)
  wire pr_r8 = kvec_reg[8] && red8 && !abort_req;
  wire pr_fo = fdl_valid_reg[FNU_LAT] && redf && !abort_req;
  assign pr_valid = pr_r8 || pr_fo;
  assign pr_data = pr_r8 ? lane_vf : fnu_y;
  assign pr_tcnt = pr_r8 ? meta_reg[8][M_TCNT+:TC_W] : fdl_last[M_TCNT+:TC_W];
  assign pr_last = pr_r8 ? meta_reg[8][M_REND] : fdl_last[M_REND];
  assign pr_max = pr_r8 && k_smax;
  // The re-entry takes the next pass and loops again unless it is the last.
  assign meta_fn = {re_p1, re_pass, fdl_last[M_PS-1:0]};

  nh_vec_mpass #(
      .LANES(VEC_LANES),
      .DEPTH(16),
      .PS_W (PS_W)
  ) u_mpass (
      .clk       (clk),
      .rst       (rst),
      .abort_req (abort_req),
      .cmd_start (veng_start),
      .k_silu    (k_silu),
      .k_gelu    (k_gelu),
      .k_fnc     (k_fnc),
      .k_smax    (k_smax),
      .k_lnorm   (k_lnorm),
      .inj_valid (vinj && it_p1),
      .inj_pass  (it_pass),
      .inj_x     (it_x),
      .inj_s     (it_s),
      .inj_g     (it_g),
      .inj_b     (it_b),
      .inj_room  (mp_room),
      .p8_pass   (meta_reg[8][M_PS+:PS_W]),
      .fn8       (fn8),
      .red8      (red8),
      .inj_red8  (inj_red8),
      .re_red8   (re_red8),
      .fo_pass   (fdl_last[M_PS+:PS_W]),
      .fp_pass   (fdl_prev[M_PS+:PS_W]),
      .redf      (redf),
      .redf_next (redf_next),
      .re_y      (fnu_y),
      .rn_valid  (reent_next),
      .rn_pass   (fdl_prev[M_PS+:PS_W]),
      .re_pass_in(fdl_last[M_PS+:PS_W]),
      .re_pass   (re_pass),
      .re_p1     (re_p1),
      .re_m      (re_m),
      .re_a      (re_a)
  );
  // Lane-path results come exactly FNU_LAT cycles after in_valid: the delay
  // line above says when. The row path serves the row scalars.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fnu_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_vec_fnu #(
      .LANES(VEC_LANES)
  ) u_fnu (
      .clk          (clk),
      .rst          (rst),
      .in_valid     (fnu_in || a_fn_valid),
      .in_fn        (k_att ? `NH_FNU_EXP : fn8),
      .in_x         (k_att ? a_fn_x : lane_vf),
      .out_valid    (fnu_out_valid),
      .out_y        (fnu_y),
      .row_valid    (fnu_row_valid),
      .row_ready    (fnu_row_ready),
      .row_fn       (fnu_row_fn),
      .row_x        (fnu_row_x),
      .row_out_valid(fnu_row_out_valid),
      .row_out_y    (fnu_row_out_y),
      .ws_regions   (ws_regions),
      .ws_req       (ws_req),
      .ws_ready     (ws_ready),
      .inv_valid    (ld_start),
      .inv_regions  (ld_regions),
      .ft_rd_valid  (ft_rd_valid),
      .ft_rd_ready  (ft_rd_ready),
      .ft_rd_addr   (ft_rd_addr),
      .ft_rd_rvalid (ft_rd_rvalid),
      .ft_rd_data   (ft_rd_data)
  );

  // -------------------------------------------------------------------------
  // Head sums of IMP_HEAD tiles (nh_vec_imph): |v| of register 8; a tile on
  // the integer path has no v and adds +0
  // -------------------------------------------------------------------------
  wire [META_W-1:0] m8 = meta_reg[8];
  wire ih_idle;
  wire ih_flush_free;
  wire ih_gate_take = dr_accept && tile_imp_head && (tile_first || last_vec);
  assign ih_free = ih_flush_free && !ih_gate_take;

  nh_vec_imph #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES),
      .HI_W      (HI_W)
  ) u_imph (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .in_valid      (kvec_reg[8] && m8[M_IH]),
      .in_v          (lane_fp),
      .in_rows       (m8[M_IHR+:RPV] & {RPV{m8[M_FP]}}),
      .in_start      (m8[M_IHS]),
      .in_flush      (m8[M_IHF]),
      .in_end        (m8[M_IHE]),
      .in_kept       (m8[M_IHK+:ARRAY_COLS]),
      .in_col0       (m8[M_IHC+:HI_W]),
      .gate_take     (ih_gate_take),
      .in_gated      (m8[M_IHG]),
      .flush_free    (ih_flush_free),
      .idle          (ih_idle),
      .imp_head_valid(imp_head_valid),
      .imp_head_ready(imp_head_ready),
      .imp_head_index(imp_head_index),
      .imp_head_data (imp_head_data)
  );

  // -------------------------------------------------------------------------
  // Stage 6: results into the output slots
  // -------------------------------------------------------------------------
  wire st_busy;
  wire st_progress;
  // A transposed tile vector goes into the corner-turn buffer; the store
  // takes its group's column words with the group's last vector.
  wire m5_ct = m5[M_CT] && kvec_reg[STAGES];
  wire m5_cte = m5[M_CTE];
  wire wr_valid = (kvec_reg[STAGES] && (!m5_ct || m5_cte)) || katok_reg[STAGES];
  wire [ARRAY_COLS*`NH_SPAD_WORD_W-1:0] ct_words;
  wire [ARRAY_COLS*WADDR_W-1:0] ct_addr;
  wire [META_W-1:0] m9 = meta_reg[9];

  nh_vec_ctbuf #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .VEC_SP_LANES(VEC_SP_LANES),
      .WADDR_W     (WADDR_W)
  ) u_ctbuf (
      .clk      (clk),
      .ld_valid (kvec_reg[9] && m9[M_CT] && m9[M_CTF]),
      .ld_gbase (m9[M_ROW_WORD+:WADDR_W]),
      .ld_stride(m9[M_CST+:WADDR_W]),
      .in_valid (m5_ct),
      .in_sz    (m5_sz),
      .in_k     (m5[M_CTK+:3]),
      .in_result(lane_result),
      .out_words(ct_words),
      .out_addr (ct_addr)
  );
  wire [1:0] wr_sz = kvec_reg[STAGES] ? m5_sz : 2'd0;

  nh_vec_store #(
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .SLOTS       (SLOTS)
  ) u_store (
      .clk             (clk),
      .rst             (rst),
      .abort_req       (abort_req),
      .wr_valid        (wr_valid && !abort_req),
      .wr_sz           (wr_sz),
      .wr_c_half       (m5_c_half),
      .wr_result       (lane_result),
      .wr_row_word     (m5_row_word),
      .wr_row_en       (m5_row_en),
      .wr_cols         (m5_cols),
      .wr_cpl          (m5_cpl),
      .wr_vec          (m5_vec),
      .wr_trans        (m5_trans && kvec_reg[STAGES]),
      .wr_boff         (m5_boff),
      .wr_tcnt         (m5_tcnt),
      .t_koff          (t_koff),
      .wr_status       (m5_status),
      .wr_ct           (m5_ct),
      .wr_ct_words     (ct_words),
      .wr_ct_addr      (ct_addr),
      .wr_ct_vrows     (m5[M_CTV+:4]),
      .wr_cmask        (m5[M_CMASK+:ARRAY_COLS]),
      .wr_cplw         (m5[M_IH]),
      .head_idle       (ih_idle),
      .slot_free       (slot_free),
      .array_cpl_valid (array_cpl_valid),
      .array_cpl_status(array_cpl_status),
      .vec_cpl_valid   (veng_done),
      .vec_cpl_status  (veng_status),
      .prd_valid       (prd_valid),
      .prd_addr        (prd_addr),
      .prd_take        (prd_take),
      .prd_grant       (prd_grant),
      .ard_valid       (ard_valid),
      .ard_addr        (ard_addr),
      .ard_take        (ard_take),
      .ard_grant       (ard_grant),
      .tbl_valid       (tbl_valid),
      .tbl_addr        (tbl_addr),
      .tbl_take        (tbl_take),
      .tbl_grant       (tbl_grant),
      .ord_valid       (ord_valid),
      .ord_addr        (ord_addr),
      .ord_take        (ord_take),
      .ord_grant       (ord_grant),
      .ord_lead        (vfirst_reg),
      .vec_req_valid   (vec_req_valid),
      .vec_req_ready   (vec_req_ready),
      .vec_req_write   (vec_req_write),
      .vec_req_addr    (vec_req_addr),
      .vec_req_wdata   (vec_req_wdata),
      .vec_req_wmask   (vec_req_wmask),
      .st_busy         (st_busy),
      .st_progress     (st_progress)
  );

  // -------------------------------------------------------------------------
  // Busy, progress and quiesce
  // -------------------------------------------------------------------------
  // Pipeline stages holding ARRAY work, and VEC items
  reg [STAGES:1] kvv_reg;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      kvv_reg <= {STAGES{1'b0}};
    end else begin
      kvv_reg <= {kvv_reg[STAGES-1:1], vinj || reent};
    end
  end

  wire pipe_array = |(stage_valid & ~kvv_reg);
  // ACC_C ordering: no ARRAY item in the pipeline and no slot in use (the
  // slots hold VEC items too; waiting for them is conservative)
  assign acc_order_ok = !pipe_array && !st_busy;
  wire pipe_vec = |kvv_reg || fn_busy;

  always @(posedge clk) begin
    if (rst) begin
      array_busy <= 1'b0;
      array_progress <= 1'b0;
      quiesced <= 1'b0;
    end else begin
      array_busy <= prm_busy || pipe_array || st_busy || !ih_idle;
      array_progress <= dr_accept || st_progress;
      quiesced <= abort_req && !prm_rd_pending && !acc_rd_pending && !ftab_rd_pending &&
          !prm_busy && !pipe_array && !pipe_vec && !st_busy && !vcmd_active && !eng_active;
    end
  end

endmodule
