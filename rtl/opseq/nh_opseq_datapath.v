// nh_opseq_datapath: tile walk and operand path of the operand sequencer.
// Function: from the registered command fields and the keep-list results,
// walks the output tiles (nh_opseq_tile) and the k-step groups of each tile
// (nh_opseq_kloop), fetches and emits the operands into the array
// (nh_opseq_operands: operand sides, zero points, emitter, checksum), and
// carries each tile's ACC_C partial address and first column from the k
// loop's take to the tile's end (tile order FIFO).
// Latency: as nh_opseq (first walk, first group's load, emitter and skew).
// Handshakes: scratchpad lanes as in the specification (OPA lane 0 is
// shared with the keep-list header read in nh_opseq); one bank credit per
// accumulator bank (credit_ret); ti_ok admits a tile's last k-step; one
// drained sum per tile (dr_sum_valid), in tile order.
// Abort (flush): clears every loop, queue and FIFO of the path. A command
// ended early (drop: a BF16 record with a nonzero B zero point, zb_fail)
// clears the same loops, queues and FIFOs but leaves the emitter's bank
// credits, its pipeline and the checksum unit to the tiles already emitted.
`include "nh_defs.vh"

module nh_opseq_datapath #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer OPA_LANES  = 4,
    parameter integer OPB_LANES  = 3,
    parameter integer SPAD_BANKS = 16,
    parameter integer BA_W       = 22
) (
    // Clock, reset and abort
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              flush,
    // Early end of the running command: held until no read is outstanding
    input  wire                              drop,
    // Registered command fields (nh_opseq_cmd)
    input  wire                              tile_go,
    input  wire                              conv,
    input  wire                              dw,
    input  wire                              bf16,
    // FP8 A and B (E5M2 with f8_e5): the INT8 walk, widened in the emitter
    input  wire                              f8,
    input  wire                              f8_e5,
    input  wire                              i4,
    input  wire                              a_signed,
    input  wire                              b_signed,
    input  wire                              a_kmajor,
    input  wire                              b_kmajor,
    input  wire                              pace,
    input  wire                              pace_lead,
    input  wire                              grouped,
    input  wire [                       1:0] a_plane,
    input  wire                              c_trans,
    input  wire [                      15:0] group_k,
    input  wire                              a_gkmajor,
    input  wire [                  BA_W-1:0] a_gstride,
    input  wire                              b_gstride,
    input  wire [                      15:0] group_skip,
    input  wire [                  BA_W-1:0] acc_base,
    input  wire [                  BA_W-1:0] acc_stride,
    input  wire [                       1:0] out_shift,
    input  wire [                       7:0] a_zp,
    input  wire [                  BA_W-1:0] a_base,
    input  wire [                  BA_W-1:0] b_base,
    input  wire [                  BA_W-1:0] c_base,
    input  wire [                  BA_W-1:0] p_base,
    input  wire [                  BA_W-1:0] a_stride,
    input  wire [                  BA_W-1:0] b_stride,
    input  wire [                  BA_W-1:0] c_stride,
    input  wire [                  BA_W-1:0] img_stride,
    input  wire [                  BA_W-1:0] c_pitch,
    input  wire [                      15:0] dim_m,
    input  wire [                      15:0] dim_n,
    input  wire [                      15:0] dim_k,
    input  wire [                      15:0] dim_batch,
    input  wire [                      15:0] dim_oh,
    input  wire [                      15:0] dim_ow,
    input  wire [                       3:0] dim_kh,
    input  wire [                       3:0] dim_kw,
    input  wire [                  BA_W-1:0] sh_as,
    input  wire [                  BA_W-1:0] sw_cp,
    input  wire [                  BA_W-1:0] dh_as,
    input  wire [                  BA_W-1:0] dw_cp,
    input  wire [                  BA_W-1:0] cp_bs,
    input  wire [                       7:0] cmd_job,
    // Keep-list header results (nh_opseq_klhdr)
    input  wire                              kl_tokens,
    input  wire [                      15:0] kl_count,
    input  wire                              kl_hm_n,
    input  wire [                      15:0] kl_hmask,
    input  wire [                      15:0] kl_nmask,
    input  wire [                      15:0] kl_head_n,
    input  wire                              kl_hm_k,
    input  wire [                      16:0] kl_head_kw,
    input  wire [                      15:0] kl_kmask,
    input  wire                              kl_k_tail,
    input  wire                              kl_hm_g,
    input  wire                              kl_zero,
    // Walk status
    output wire                              tile_done,
    output wire                              kloop_idle,
    // Checksum fault injection (register file)
    input  wire                              csum_inj_arm,
    input  wire                              csum_inj_tgt,
    input  wire [                       4:0] csum_inj_row,
    input  wire [                       4:0] csum_inj_col,
    input  wire [                      31:0] csum_inj_mask,
    output wire                              csum_inj_taken,
    // OPA operand lanes (lane 0 shared with the header read in nh_opseq)
    output wire [             OPA_LANES-1:0] opa_req_valid,
    input  wire [             OPA_LANES-1:0] opa_req_ready,
    output wire [OPA_LANES*(BA_W-3)-1:0]     opa_req_addr,
    input  wire [             OPA_LANES-1:0] opa_rsp_valid,
    input  wire [          OPA_LANES*64-1:0] opa_rsp_rdata,
    input  wire [             OPA_LANES-1:0] opa_rsp_poison,
    // OPB operand lanes and the parameter lane
    output wire [             OPB_LANES-1:0] opb_req_valid,
    input  wire [             OPB_LANES-1:0] opb_req_ready,
    output wire [OPB_LANES*(BA_W-3)-1:0]     opb_req_addr,
    input  wire [             OPB_LANES-1:0] opb_rsp_valid,
    input  wire [          OPB_LANES*64-1:0] opb_rsp_rdata,
    input  wire [             OPB_LANES-1:0] opb_rsp_poison,
    // Tile ends toward the tile information (nh_opseq_ti)
    input  wire                              ti_ok,
    output wire                              tile_start,
    output wire                              tile_end,
    output wire                              tile_end_sel,
    output wire [ $clog2(ARRAY_ROWS+1)-1:0]  ts_rows,
    output wire [ $clog2(ARRAY_COLS+1)-1:0]  ts_cols,
    output wire [                  BA_W-1:0] ts_c_addr,
    output wire [                  BA_W-1:0] ts_p_addr,
    output wire                              ts_last,
    output wire [            ARRAY_COLS-1:0] ts_cmask,
    output wire [                  BA_W-1:0] ts_acc_addr,
    output wire [                      15:0] ts_col0,
    // The tile's channels reach past n0 + ARRAY_COLS (N - n0 > ARRAY_COLS:
    // an INT4 tile with an upper half), formed when the k loop takes it
    output wire                              ts_past,
    // Poisoned operand responses and checksum mismatches
    output wire                              a_poison_valid,
    output wire [                  BA_W-1:0] a_poison_addr,
    output wire                              b_poison_valid,
    output wire [                  BA_W-1:0] b_poison_addr,
    output wire                              cs_err_valid,
    output wire [        `NH_FLT_INFO_W-1:0] cs_err_info,
    output wire [                       7:0] cs_err_job,
    // Operand path status
    output wire                              opnd_idle,
    output wire                              opnd_outstanding,
    output wire                              opnd_progress,
    // The emitter holds a column block whose BF16 records failed the check
    output wire                              zb_fail,
    // MAC array edge
    output wire [          ARRAY_ROWS*9-1:0] arr_a,
    output wire [            ARRAY_ROWS-1:0] arr_a_valid,
    output wire [            ARRAY_ROWS-1:0] arr_k_valid,
    output wire [            ARRAY_ROWS-1:0] arr_k_first,
    output wire [            ARRAY_ROWS-1:0] arr_k_last,
    output wire [            ARRAY_ROWS-1:0] arr_k_bank,
    output wire [            ARRAY_ROWS-1:0] arr_k_fp,
    output wire [            ARRAY_ROWS-1:0] arr_k_hi,
    output wire [            ARRAY_ROWS-1:0] arr_k_inj,
    output wire [            ARRAY_ROWS-1:0] arr_k_i4,
    output wire [                       4:0] arr_inj_col,
    output wire                              arr_inj_tgt,
    output wire [                      31:0] arr_inj_mask,
    output wire [         ARRAY_COLS*10-1:0] arr_b,
    output wire [            ARRAY_COLS-1:0] arr_b_valid,
    // Accumulator drain
    input  wire                              credit_ret,
    input  wire                              dr_sum_valid,
    input  wire [                      31:0] dr_sum
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer RCNT_W = $clog2(ROWS + 1);
  localparam integer CCNT_W = $clog2(COLS + 1);
  // Tiles between the k loop's take and the tile's end at the emitter: the
  // k loop's tile and at most one per group of the emitter queue
  localparam integer TT_DEPTH = 8;
  localparam integer TT_W = BA_W + 16 + 1;
  localparam [15:0] COLS16 = ARRAY_COLS[15:0];
  // The loops and queues of the path clear on an abort and on an early end
  // of the command.
  wire dflush;

  assign dflush = flush | drop;

  generate
    if (ROWS < 4 || COLS < 4 || BA_W < 4) begin : g_check_params
      $fatal(1, "nh_opseq_datapath: ARRAY_ROWS and ARRAY_COLS at least 4, BA_W at least 4");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Tile loop and k-step loop
  // -------------------------------------------------------------------------
  // K-major sides advance by the k-steps of one group per group: eight INT8
  // or four BF16 rows of the operand.
  wire [BA_W-1:0] a_group_step;

  // A nibble plane: 1 high (signed), 2 low (unsigned)
  wire            a_nib;
  wire            a_nib_signed;

  assign a_nib        = (a_plane != 2'd0);
  assign a_nib_signed = (a_plane == 2'd1);
  wire [BA_W-1:0] b_group_step;

  assign a_group_step = bf16 ? {a_stride[BA_W-3:0], 2'b00} : {a_stride[BA_W-4:0], 3'b000};
  assign b_group_step = bf16 ? {b_stride[BA_W-3:0], 2'b00} : {b_stride[BA_W-4:0], 3'b000};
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
  wire                     zero_rel;
  wire                     zero_rel_sel;
  wire                     t_valid;
  wire                     t_ready;
  wire                     t_sel;
  wire [      RCNT_W-1:0]  t_rows;
  wire [      CCNT_W-1:0]  t_cols;
  wire                     t_odd;
  wire [              15:0] t_n0;
  wire [        BA_W-1:0]  t_a_mbase;
  wire [        BA_W-1:0]  t_b_nbase;
  wire [        BA_W-1:0]  t_p_nbase;
  wire [        BA_W-1:0]  t_c_addr;
  wire [        BA_W-1:0]  t_acc_addr;
  wire                     t_last;
  wire                     t_block_first;

  nh_opseq_tile #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .BA_W      (BA_W)
  ) u_tile (
      .clk          (clk),
      .rst          (rst),
      .flush        (dflush),
      .start        (tile_go),
      .conv         (conv),
      .bf16         (bf16),
      .out_shift    (out_shift),
      .c_trans      (c_trans),
      .i4           (i4),
      .a_base       (a_base),
      .b_base       (b_base),
      .c_base       (c_base),
      .p_base       (p_base),
      .a_stride     (a_stride),
      .b_stride     (b_stride),
      .c_stride     (c_stride),
      .img_stride   (img_stride),
      .sh_as        (sh_as),
      .sw_cp        (sw_cp),
      .a_gstride    (a_gstride),
      .b_gstride    (b_gstride),
      .acc_base     (acc_base),
      .acc_stride   (acc_stride),
      .dim_m        (dim_m),
      .dim_n        (dim_n),
      .dim_batch    (dim_batch),
      .dim_oh       (dim_oh),
      .dim_ow       (dim_ow),
      .kl_rows_en   (kl_tokens),
      .kl_rows      (kl_count),
      .zero_rows    (kl_zero),
      .hm_n         (kl_hm_n),
      .hmask        (kl_nmask),
      .head_n       (kl_head_n),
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
      .rel_z_valid  (zero_rel),
      .rel_z_sel    (zero_rel_sel),
      .t_valid      (t_valid),
      .t_ready      (t_ready),
      .t_sel        (t_sel),
      .t_rows       (t_rows),
      .t_cols       (t_cols),
      .t_odd        (t_odd),
      .t_n0         (t_n0),
      .t_a_mbase    (t_a_mbase),
      .t_b_nbase    (t_b_nbase),
      .t_p_nbase    (t_p_nbase),
      .t_c_addr     (t_c_addr),
      .t_acc_addr   (t_acc_addr),
      .t_last       (t_last),
      .t_block_first(t_block_first)
  );

  wire                    ga_valid;
  wire                    ga_ready;
  wire [             1:0] ga_kind;
  wire [        BA_W-1:0] ga_goff;
  wire [             3:0] ga_len;
  wire [             2:0] ga_sb;
  wire                    ga_cont;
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
  wire                    ge_odd;
  wire [        BA_W-1:0] ge_c_addr;
  wire [        BA_W-1:0] ge_p_addr;
  wire                    ge_cmd_last;
  wire                    ge_block_first;
  wire                    ge_zero;
  wire                    ge_ahi;
  wire [        COLS-1:0] ge_cmask;

  // A zero group releases its tile's table halves when it is pushed: no
  // side reads them.
  assign zero_rel     = ge_valid & ge_ready & ge_zero;
  assign zero_rel_sel = ga_tsel;

  nh_opseq_kloop #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .BA_W      (BA_W)
  ) u_kloop (
      .clk           (clk),
      .rst           (rst),
      .flush         (dflush),
      .conv          (conv),
      .dw            (dw),
      .i4            (i4),
      .a_kmajor      (a_kmajor),
      .b_kmajor      (b_kmajor),
      .bf16          (bf16),
      .dim_k         (dim_k),
      .dim_kh        (dim_kh),
      .dim_kw        (dim_kw),
      .b_base        (b_base),
      .b_stride      (b_stride),
      .c_pitch       (c_pitch),
      .dh_as         (dh_as),
      .dw_cp         (dw_cp),
      .cp_bs         (cp_bs),
      .as8           (a_group_step),
      .bs8           (b_group_step),
      .hm_k          (kl_hm_k),
      .kmask         (kl_kmask),
      .k_tail        (kl_k_tail),
      .head_kw       (kl_head_kw),
      .grouped       (grouped),
      .group_k       (group_k),
      .hm_g          (kl_hm_g),
      .hmask         (kl_hmask),
      .a_nib         (a_nib),
      .a_gk          (a_gkmajor),
      .a_gstride     (a_gstride),
      .b_gs          (b_gstride),
      .gskip         (group_skip),
      .idle          (kloop_idle),
      .t_valid       (t_valid),
      .t_ready       (t_ready),
      .t_sel         (t_sel),
      .t_rows        (t_rows),
      .t_cols        (t_cols),
      .t_odd         (t_odd),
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
      .ga_cont       (ga_cont),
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
      .ge_odd        (ge_odd),
      .ge_c_addr     (ge_c_addr),
      .ge_p_addr     (ge_p_addr),
      .ge_cmd_last   (ge_cmd_last),
      .ge_block_first(ge_block_first),
      .ge_zero       (ge_zero),
      .ge_ahi        (ge_ahi),
      .ge_cmask      (ge_cmask)
  );


  // -------------------------------------------------------------------------
  // Operand sides and emitter
  // -------------------------------------------------------------------------
  nh_opseq_operands #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .OPA_LANES (OPA_LANES),
      .OPB_LANES (OPB_LANES),
      .SPAD_BANKS(SPAD_BANKS),
      .BA_W      (BA_W)
  ) u_operands (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .drop          (drop),
      .a_signed      (a_signed),
      .b_signed      (b_signed),
      .a_zp          (a_zp),
      .dw            (dw),
      .bf16          (bf16),
      .f8            (f8),
      .f8_e5         (f8_e5),
      .i4            (i4),
      .grouped       (grouped),
      .a_nib         (a_nib),
      .a_nib_signed  (a_nib_signed),
      .csum_inj_arm  (csum_inj_arm),
      .csum_inj_tgt  (csum_inj_tgt),
      .csum_inj_row  (csum_inj_row),
      .csum_inj_col  (csum_inj_col),
      .csum_inj_mask (csum_inj_mask),
      .csum_inj_taken(csum_inj_taken),
      .pace          (pace),
      .pace_lead     (pace_lead),
      .a_stride      (a_stride),
      .b_stride      (b_stride),
      .ta_wr_valid   (ta_wr_valid),
      .ta_wr_sel     (ta_wr_sel),
      .ta_wr_idx     (ta_wr_idx),
      .ta_wr_addr    (ta_wr_addr),
      .tb_wr_valid   (tb_wr_valid),
      .tb_wr_sel     (tb_wr_sel),
      .tb_wr_idx     (tb_wr_idx),
      .tb_wr_addr    (tb_wr_addr),
      .rel_a_valid   (rel_a_valid),
      .rel_a_sel     (rel_a_sel),
      .rel_b_valid   (rel_b_valid),
      .rel_b_sel     (rel_b_sel),
      .ga_valid      (ga_valid),
      .ga_ready      (ga_ready),
      .ga_kind       (ga_kind),
      .ga_goff       (ga_goff),
      .ga_len        (ga_len),
      .ga_sb         (ga_sb),
      .ga_cont       (ga_cont),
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
      .ge_odd        (ge_odd),
      .ge_c_addr     (ge_c_addr),
      .ge_p_addr     (ge_p_addr),
      .ge_cmd_last   (ge_cmd_last),
      .ge_block_first(ge_block_first),
      .ge_zero       (ge_zero),
      .ge_ahi        (ge_ahi),
      .ge_cmask      (ge_cmask),
      .zp_start      (tile_go),
      .p_base        (p_base),
      .dim_n         (dim_n),
      .zero_rows     (kl_zero),
      .hm_n          (kl_hm_n),
      .hmask         (kl_nmask),
      .head_n        (kl_head_n),
      .opa_req_valid (opa_req_valid),
      .opa_req_ready (opa_req_ready),
      .opa_req_addr  (opa_req_addr),
      .opa_rsp_valid (opa_rsp_valid),
      .opa_rsp_rdata (opa_rsp_rdata),
      .opa_rsp_poison(opa_rsp_poison),
      .opb_req_valid (opb_req_valid),
      .opb_req_ready (opb_req_ready),
      .opb_req_addr  (opb_req_addr),
      .opb_rsp_valid (opb_rsp_valid),
      .opb_rsp_rdata (opb_rsp_rdata),
      .opb_rsp_poison(opb_rsp_poison),
      .credit_ret    (credit_ret),
      .ti_ok         (ti_ok),
      .tile_start    (tile_start),
      .tile_end      (tile_end),
      .tile_end_sel  (tile_end_sel),
      .ts_rows       (ts_rows),
      .ts_cols       (ts_cols),
      .ts_c_addr     (ts_c_addr),
      .ts_p_addr     (ts_p_addr),
      .ts_last       (ts_last),
      .ts_cmask      (ts_cmask),
      .arr_a         (arr_a),
      .arr_a_valid   (arr_a_valid),
      .arr_k_valid   (arr_k_valid),
      .arr_k_first   (arr_k_first),
      .arr_k_last    (arr_k_last),
      .arr_k_bank    (arr_k_bank),
      .arr_k_fp      (arr_k_fp),
      .arr_k_hi      (arr_k_hi),
      .arr_k_inj     (arr_k_inj),
      .arr_k_i4      (arr_k_i4),
      .arr_inj_col   (arr_inj_col),
      .arr_inj_tgt   (arr_inj_tgt),
      .arr_inj_mask  (arr_inj_mask),
      .arr_b         (arr_b),
      .arr_b_valid   (arr_b_valid),
      .cs_job        (cmd_job),
      .dr_sum_valid  (dr_sum_valid),
      .dr_sum        (dr_sum),
      .cs_err_valid  (cs_err_valid),
      .cs_err_info   (cs_err_info),
      .cs_err_job    (cs_err_job),
      .a_poison_valid(a_poison_valid),
      .a_poison_addr (a_poison_addr),
      .b_poison_valid(b_poison_valid),
      .b_poison_addr (b_poison_addr),
      .idle          (opnd_idle),
      .outstanding   (opnd_outstanding),
      .progress      (opnd_progress),
      .zb_fail       (zb_fail)
  );

  // -------------------------------------------------------------------------
  // Tile order FIFO: the ACC_C partial address, the first column of each
  // tile and whether N reaches past its first ARRAY_COLS channels, from the
  // k loop's take to the tile's end at the emitter. The last bit is formed
  // here, at the push, so that the tile end's room check in the tile
  // information does not wait for the subtraction. Tiles
  // end in the order the k loop takes them, one end per tile; the k loop
  // holds one tile and the emitter queue (four groups) the ends of at most
  // four more, so TT_DEPTH entries never refuse a push (the checker
  // asserts it).
  // -------------------------------------------------------------------------
  wire            tt_push;
  wire            tt_ready;
  wire            tt_valid;
  wire [TT_W-1:0] tt_data;
  wire [$clog2(TT_DEPTH+1)-1:0] tt_count;
  wire            t_past;

  assign tt_push = t_valid & t_ready;
  assign t_past  = (dim_n - t_n0) > COLS16;

  nh_fifo_rf #(
      .W    (TT_W),
      .DEPTH(TT_DEPTH)
  ) u_tt_fifo (
      .clk    (clk),
      .rst    (rst | dflush),
      .s_valid(tt_push),
      .s_ready(tt_ready),
      .s_data ({t_acc_addr, t_n0, t_past}),
      .m_valid(tt_valid),
      .m_ready(tile_end),
      .m_data (tt_data),
      .count  (tt_count)
  );

  assign {ts_acc_addr, ts_col0, ts_past} = tt_data;


  // The tile order FIFO's status feeds the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = tt_ready ^ tt_valid ^ (^tt_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
