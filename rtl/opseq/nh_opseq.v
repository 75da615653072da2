// nh_opseq: operand sequencer, the ARRAY engine's issue port.
// Function: takes MATMUL, CONV and DWCONV descriptors and their keep-list
// header (nh_opseq_intake: checks, command fields and stride products in
// nh_opseq_cmd, the header read on OPA lane 0 in nh_opseq_klhdr);
// its datapath (nh_opseq_datapath) walks output tiles (nh_opseq_tile) and
// k-step groups (nh_opseq_kloop), fetches A and B through the OPA and OPB
// lanes into double-buffered corner-turn registers (nh_opseq_fetch) and the
// B zero points through the last OPB lane (nh_opseq_zp), emits skewed,
// zero-point corrected operands into the array (nh_opseq_emit), checks each
// drained tile against the sum of its operands (nh_opseq_csum) and sends
// one tile information entry per tile to the vector unit, with the unit's
// fault events (nh_opseq_ti).
// Latency: setup (at most 16 cycles), the first tile walk and the first
// group's load: 56 cycles from acceptance to the first k-step at row 0 of
// the array edge in the macrocell matmul target.
// Handshakes: cmd_valid/cmd_ready; ti_valid/ti_ready; scratchpad lanes as in
// the specification; one bank credit per accumulator bank (credit_ret); one
// drained sum per tile (dr_sum_valid), in tile order.
// Abort: drops all work, issues no read, pushes no tile information and
// raises quiesced (a register) when no read is outstanding.
`include "nh_defs.vh"

module nh_opseq #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32,
    parameter integer SPAD_KB    = 512,
    parameter integer SPAD_BANKS = 16,
    parameter integer OPA_LANES  = 4,
    parameter integer OPB_LANES  = 3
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
    // Keep-list slots: slot s is at scratchpad byte address kl_base + (s << kl_shift)
    input  wire [           $clog2(SPAD_KB*128)+2:0]  kl_base,
    input  wire [                             4:0]  kl_shift,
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
    // Scratchpad client OPB (B operand lanes, then the B zero-point lane)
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
    output wire                                     ti_out_f8,
    output wire                                     ti_out_e5,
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
    output wire [                             3:0]  ti_in_fmt,
    output wire                                     ti_c_trans,
    output wire [                  ARRAY_COLS-1:0]  ti_col_mask,
    output wire                                     ti_acc_en,
    output wire [     $clog2(SPAD_KB*128)+3-1:0]    ti_acc_addr,
    output wire [     $clog2(SPAD_KB*128)+3-1:0]    ti_acc_stride,
    output wire                                     ti_fp_path,
    output wire                                     ti_imp_head,
    output wire                                     ti_imp_one,
    output wire [                             7:0]  ti_imp_hidx,
    output wire [                            15:0]  ti_col0,
    // Checksum fault injection (register file)
    input  wire                                     csum_inj_arm,
    input  wire                                     csum_inj_tgt,
    input  wire [                             4:0]  csum_inj_row,
    input  wire [                             4:0]  csum_inj_col,
    input  wire [                            31:0]  csum_inj_mask,
    output wire                                     csum_inj_taken,
    // Array edge (skewed operands and k-step flags)
    output wire [                ARRAY_ROWS*9-1:0]  arr_a,
    output wire [                  ARRAY_ROWS-1:0]  arr_a_valid,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_valid,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_first,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_last,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_bank,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_fp,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_hi,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_inj,
    output wire [                  ARRAY_ROWS-1:0]  arr_k_i4,
    output wire [                             4:0]  arr_inj_col,
    output wire                                     arr_inj_tgt,
    output wire [                            31:0]  arr_inj_mask,
    output wire [               ARRAY_COLS*10-1:0]  arr_b,
    output wire [                  ARRAY_COLS-1:0]  arr_b_valid,
    // Bank credit and drained tile sums from the accumulator drain
    input  wire                                     credit_ret,
    input  wire                                     dr_sum_valid,
    input  wire [                            31:0]  dr_sum
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer WA_W = $clog2(SPAD_KB * 128);
  localparam integer BA_W = WA_W + 3;
  localparam integer RCNT_W = $clog2(ROWS + 1);
  localparam integer CCNT_W = $clog2(COLS + 1);
  // Tile information entry width: the bound checker compares whole entries
  /* verilator lint_off UNUSEDPARAM */
  localparam integer TI_W = 4 + 3 * BA_W + RCNT_W + CCNT_W + 2 + 3 + 24 + 2 + 8 + 1 + 1 + COLS +
      3 + 2 * BA_W + 16 + 9;
  /* verilator lint_on UNUSEDPARAM */
  localparam integer CHK_W = 12;
  localparam integer OPA_EXP = (ROWS >= 8) ? ROWS / 8 : 1;
  // B operand lanes plus the parameter lane of the B zero points.
  localparam integer OPB_EXP = ((COLS >= 8) ? COLS / 8 : 1) + 1;

  generate
    if (ROWS < 4 || COLS < 4 || (ROWS & (ROWS - 1)) != 0 || (COLS & (COLS - 1)) != 0 ||
        VEC_LANES < COLS || (VEC_LANES % COLS) != 0 || (ROWS % (VEC_LANES / COLS)) != 0 ||
        OPA_LANES != OPA_EXP || OPB_LANES != OPB_EXP || SPAD_KB < 1 ||
        (SPAD_KB & (SPAD_KB - 1)) != 0 || SPAD_BANKS < 2 ||
        (SPAD_BANKS & (SPAD_BANKS - 1)) != 0) begin : g_check_params
      $fatal(1, "nh_opseq: illegal ARRAY_ROWS, ARRAY_COLS, VEC_LANES, SPAD_KB, banks or lanes");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Command intake
  // -------------------------------------------------------------------------
  wire              flush;
  wire              accept;
  wire              cmd_err;
  wire [CHK_W-1:0]  chk;
  wire              run_done;
  wire              derr_taken;
  wire              tile_go;
  wire              in_run;
  wire              in_derr;
  wire              conv;
  wire              dw;
  wire              bf16;
  wire              f8;
  wire              f8_e5;
  wire              i4;
  wire              a_signed;
  wire              b_signed;
  wire              a_kmajor;
  wire              b_kmajor;
  wire              pace;
  wire              pace_lead;
  wire              grouped;
  wire [       1:0] a_plane;
  wire              c_trans;
  wire [      15:0] group_k;
  wire              a_gkmajor;
  wire [  BA_W-1:0] a_gstride;
  wire              b_gstride;
  wire [      15:0] group_skip;
  wire              acc_en;
  wire [  BA_W-1:0] acc_base;
  wire [  BA_W-1:0] acc_stride;
  wire [       1:0] out_shift;
  wire [       7:0] a_zp;
  wire [  BA_W-1:0] a_base;
  wire [  BA_W-1:0] b_base;
  wire [  BA_W-1:0] c_base;
  wire [  BA_W-1:0] p_base;
  wire [  BA_W-1:0] a_stride;
  wire [  BA_W-1:0] b_stride;
  wire [  BA_W-1:0] c_stride;
  wire [  BA_W-1:0] img_stride;
  wire [  BA_W-1:0] c_pitch;
  wire [      15:0] dim_m;
  wire [      15:0] dim_n;
  wire [      15:0] dim_k;
  wire [      15:0] dim_batch;
  wire [      15:0] dim_oh;
  wire [      15:0] dim_ow;
  wire [       3:0] dim_kh;
  wire [       3:0] dim_kw;
  wire [  BA_W-1:0] sh_as;
  wire [  BA_W-1:0] sw_cp;
  wire [  BA_W-1:0] dh_as;
  wire [  BA_W-1:0] dw_cp;
  wire [  BA_W-1:0] cp_bs;

  assign flush = abort_req;

  // Keep-list header read (KL_TOKENS) during setup, on OPA lane 0, in the
  // command intake.
  wire              kl_tokens;
  wire [      15:0] kl_count;
  wire              kl_hm_n;
  wire [      15:0] kl_hmask;
  wire [      15:0] kl_nmask;
  wire [      15:0] kl_head_n;
  wire              kl_hm_k;
  wire [      16:0] kl_head_kw;
  wire [      15:0] kl_kmask;
  wire              kl_k_tail;
  wire              kl_hm_g;
  wire              kl_zero;
  wire              kl_poison_valid;
  wire [  BA_W-1:0] kl_poison_addr;
  wire              kl_inflight;
  wire              late_derr;
  wire              zb_fail;
  wire              run_derr;
  wire              drop;
  wire              opnd_outstanding;

  // OPA lanes of the A side; lane 0 is shared with the keep-list header
  // read in nh_opseq_intake.
  wire [OPA_LANES-1:0]      op_a_req_valid;
  wire [OPA_LANES-1:0]      op_a_req_ready;
  wire [OPA_LANES*WA_W-1:0] op_a_req_addr;
  wire [OPA_LANES-1:0]      op_a_rsp_valid;

  nh_opseq_intake #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .OPA_LANES (OPA_LANES),
      .OPB_LANES (OPB_LANES),
      .WA_W      (WA_W),
      .BA_W      (BA_W),
      .CHK_W     (CHK_W)
  ) u_intake (
      .clk            (clk),
      .rst            (rst),
      .flush          (flush),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_desc       (cmd_desc),
      .busy           (busy),
      .kl_base        (kl_base),
      .kl_shift       (kl_shift),
      .opa_req_valid  (opa_req_valid),
      .opa_req_ready  (opa_req_ready),
      .opa_req_addr   (opa_req_addr),
      .opa_rsp_valid  (opa_rsp_valid),
      .opa_rsp_rdata0 (opa_rsp_rdata[31:0]),
      .opa_rsp_poison0(opa_rsp_poison[0]),
      .op_a_req_valid (op_a_req_valid),
      .op_a_req_ready (op_a_req_ready),
      .op_a_req_addr  (op_a_req_addr),
      .op_a_rsp_valid (op_a_rsp_valid),
      .accept         (accept),
      .cmd_err        (cmd_err),
      .chk            (chk),
      .late_derr      (late_derr),
      .zb_fail        (zb_fail),
      .rd_outstanding (opnd_outstanding),
      .run_derr       (run_derr),
      .drop           (drop),
      .run_done       (run_done),
      .derr_taken     (derr_taken),
      .tile_go        (tile_go),
      .in_run         (in_run),
      .in_derr        (in_derr),
      .conv           (conv),
      .dw             (dw),
      .bf16           (bf16),
      .f8             (f8),
      .f8_e5          (f8_e5),
      .i4             (i4),
      .a_signed       (a_signed),
      .b_signed       (b_signed),
      .a_kmajor       (a_kmajor),
      .b_kmajor       (b_kmajor),
      .pace           (pace),
      .pace_lead      (pace_lead),
      .grouped        (grouped),
      .a_plane        (a_plane),
      .c_trans        (c_trans),
      .group_k        (group_k),
      .a_gkmajor      (a_gkmajor),
      .a_gstride      (a_gstride),
      .b_gstride      (b_gstride),
      .group_skip     (group_skip),
      .acc_en         (acc_en),
      .acc_base       (acc_base),
      .acc_stride     (acc_stride),
      .out_shift      (out_shift),
      .a_zp           (a_zp),
      .a_base         (a_base),
      .b_base         (b_base),
      .c_base         (c_base),
      .p_base         (p_base),
      .a_stride       (a_stride),
      .b_stride       (b_stride),
      .c_stride       (c_stride),
      .img_stride     (img_stride),
      .c_pitch        (c_pitch),
      .dim_m          (dim_m),
      .dim_n          (dim_n),
      .dim_k          (dim_k),
      .dim_batch      (dim_batch),
      .dim_oh         (dim_oh),
      .dim_ow         (dim_ow),
      .dim_kh         (dim_kh),
      .dim_kw         (dim_kw),
      .sh_as          (sh_as),
      .sw_cp          (sw_cp),
      .dh_as          (dh_as),
      .dw_cp          (dw_cp),
      .cp_bs          (cp_bs),
      .kl_tokens      (kl_tokens),
      .kl_count       (kl_count),
      .kl_hm_n        (kl_hm_n),
      .kl_hmask       (kl_hmask),
      .kl_nmask       (kl_nmask),
      .kl_head_n      (kl_head_n),
      .kl_hm_k        (kl_hm_k),
      .kl_head_kw     (kl_head_kw),
      .kl_kmask       (kl_kmask),
      .kl_k_tail      (kl_k_tail),
      .kl_hm_g        (kl_hm_g),
      .kl_zero        (kl_zero),
      .kl_poison_valid(kl_poison_valid),
      .kl_poison_addr (kl_poison_addr),
      .kl_inflight    (kl_inflight)
  );


  // -------------------------------------------------------------------------
  // Tile walk and operand path
  // -------------------------------------------------------------------------
  wire                      tile_done;
  wire                      kloop_idle;
  wire                      ti_ok;
  wire                      tile_start;
  wire                      tile_end;
  wire                      tile_end_sel;
  wire [      RCNT_W-1:0]   ts_rows;
  wire [      CCNT_W-1:0]   ts_cols;
  wire [        BA_W-1:0]   ts_c_addr;
  wire [        BA_W-1:0]   ts_p_addr;
  wire                      ts_last;
  wire [        COLS-1:0]   ts_cmask;
  wire [        BA_W-1:0]   ts_acc_addr;
  wire [            15:0]   ts_col0;
  wire                      ts_past;
  wire                      a_poison_valid;
  wire [        BA_W-1:0]   a_poison_addr;
  wire                      b_poison_valid;
  wire [        BA_W-1:0]   b_poison_addr;
  wire                      opnd_idle;
  wire                      opnd_progress;
  wire [             7:0]   cmd_job;
  wire                      cs_err_valid;
  wire [`NH_FLT_INFO_W-1:0] cs_err_info;
  wire [             7:0]   cs_err_job;

  nh_opseq_datapath #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .OPA_LANES (OPA_LANES),
      .OPB_LANES (OPB_LANES),
      .SPAD_BANKS(SPAD_BANKS),
      .BA_W      (BA_W)
  ) u_datapath (
      .clk             (clk),
      .rst             (rst),
      .flush           (flush),
      .drop            (drop),
      .tile_go         (tile_go),
      .conv            (conv),
      .dw              (dw),
      .bf16            (bf16),
      .f8              (f8),
      .f8_e5           (f8_e5),
      .i4              (i4),
      .a_signed        (a_signed),
      .b_signed        (b_signed),
      .a_kmajor        (a_kmajor),
      .b_kmajor        (b_kmajor),
      .pace            (pace),
      .pace_lead       (pace_lead),
      .grouped         (grouped),
      .a_plane         (a_plane),
      .c_trans         (c_trans),
      .group_k         (group_k),
      .a_gkmajor       (a_gkmajor),
      .a_gstride       (a_gstride),
      .b_gstride       (b_gstride),
      .group_skip      (group_skip),
      .acc_base        (acc_base),
      .acc_stride      (acc_stride),
      .out_shift       (out_shift),
      .a_zp            (a_zp),
      .a_base          (a_base),
      .b_base          (b_base),
      .c_base          (c_base),
      .p_base          (p_base),
      .a_stride        (a_stride),
      .b_stride        (b_stride),
      .c_stride        (c_stride),
      .img_stride      (img_stride),
      .c_pitch         (c_pitch),
      .dim_m           (dim_m),
      .dim_n           (dim_n),
      .dim_k           (dim_k),
      .dim_batch       (dim_batch),
      .dim_oh          (dim_oh),
      .dim_ow          (dim_ow),
      .dim_kh          (dim_kh),
      .dim_kw          (dim_kw),
      .sh_as           (sh_as),
      .sw_cp           (sw_cp),
      .dh_as           (dh_as),
      .dw_cp           (dw_cp),
      .cp_bs           (cp_bs),
      .cmd_job         (cmd_job),
      .kl_tokens       (kl_tokens),
      .kl_count        (kl_count),
      .kl_hm_n         (kl_hm_n),
      .kl_hmask        (kl_hmask),
      .kl_nmask        (kl_nmask),
      .kl_head_n       (kl_head_n),
      .kl_hm_k         (kl_hm_k),
      .kl_head_kw      (kl_head_kw),
      .kl_kmask        (kl_kmask),
      .kl_k_tail       (kl_k_tail),
      .kl_hm_g         (kl_hm_g),
      .kl_zero         (kl_zero),
      .tile_done       (tile_done),
      .kloop_idle      (kloop_idle),
      .csum_inj_arm    (csum_inj_arm),
      .csum_inj_tgt    (csum_inj_tgt),
      .csum_inj_row    (csum_inj_row),
      .csum_inj_col    (csum_inj_col),
      .csum_inj_mask   (csum_inj_mask),
      .csum_inj_taken  (csum_inj_taken),
      .opa_req_valid   (op_a_req_valid),
      .opa_req_ready   (op_a_req_ready),
      .opa_req_addr    (op_a_req_addr),
      .opa_rsp_valid   (op_a_rsp_valid),
      .opa_rsp_rdata   (opa_rsp_rdata),
      .opa_rsp_poison  (opa_rsp_poison),
      .opb_req_valid   (opb_req_valid),
      .opb_req_ready   (opb_req_ready),
      .opb_req_addr    (opb_req_addr),
      .opb_rsp_valid   (opb_rsp_valid),
      .opb_rsp_rdata   (opb_rsp_rdata),
      .opb_rsp_poison  (opb_rsp_poison),
      .ti_ok           (ti_ok),
      .tile_start      (tile_start),
      .tile_end        (tile_end),
      .tile_end_sel    (tile_end_sel),
      .ts_rows         (ts_rows),
      .ts_cols         (ts_cols),
      .ts_c_addr       (ts_c_addr),
      .ts_p_addr       (ts_p_addr),
      .ts_last         (ts_last),
      .ts_cmask        (ts_cmask),
      .ts_acc_addr     (ts_acc_addr),
      .ts_col0         (ts_col0),
      .ts_past         (ts_past),
      .a_poison_valid  (a_poison_valid),
      .a_poison_addr   (a_poison_addr),
      .b_poison_valid  (b_poison_valid),
      .b_poison_addr   (b_poison_addr),
      .cs_err_valid    (cs_err_valid),
      .cs_err_info     (cs_err_info),
      .cs_err_job      (cs_err_job),
      .opnd_idle       (opnd_idle),
      .opnd_outstanding(opnd_outstanding),
      .opnd_progress   (opnd_progress),
      .zb_fail         (zb_fail),
      .arr_a           (arr_a),
      .arr_a_valid     (arr_a_valid),
      .arr_k_valid     (arr_k_valid),
      .arr_k_first     (arr_k_first),
      .arr_k_last      (arr_k_last),
      .arr_k_bank      (arr_k_bank),
      .arr_k_fp        (arr_k_fp),
      .arr_k_hi        (arr_k_hi),
      .arr_k_inj       (arr_k_inj),
      .arr_k_i4        (arr_k_i4),
      .arr_inj_col     (arr_inj_col),
      .arr_inj_tgt     (arr_inj_tgt),
      .arr_inj_mask    (arr_inj_mask),
      .arr_b           (arr_b),
      .arr_b_valid     (arr_b_valid),
      .credit_ret      (credit_ret),
      .dr_sum_valid    (dr_sum_valid),
      .dr_sum          (dr_sum)
  );

  // -------------------------------------------------------------------------
  // Tile information and fault events
  // -------------------------------------------------------------------------
  wire fetch_quiet;

  // Every read of the command has returned, every group has been emitted.
  assign fetch_quiet = tile_done & kloop_idle & opnd_idle;

  nh_opseq_ti #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .BA_W      (BA_W),
      .CHK_W     (CHK_W)
  ) u_ti (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .cmd_desc      (cmd_desc),
      .accept        (accept),
      .cmd_err       (cmd_err),
      .chk           (chk),
      .late_derr     (late_derr),
      .run_derr      (run_derr),
      .zero_rows     (kl_zero),
      .in_run        (in_run),
      .in_derr       (in_derr),
      .c_base        (c_base),
      .p_base        (p_base),
      .c_stride      (c_stride),
      .i4            (i4),
      .dim_n         (dim_n),
      .out_shift     (out_shift),
      .run_done      (run_done),
      .derr_taken    (derr_taken),
      .fetch_quiet   (fetch_quiet),
      .tile_end      (tile_end),
      .tile_end_sel  (tile_end_sel),
      .ts_rows       (ts_rows),
      .ts_cols       (ts_cols),
      .ts_c_addr     (ts_c_addr),
      .ts_p_addr     (ts_p_addr),
      .ts_last       (ts_last),
      .ts_cmask      (ts_cmask),
      .ts_acc_addr   (ts_acc_addr),
      .ts_col0       (ts_col0),
      .ts_past       (ts_past),
      .ti_ok         (ti_ok),
      .a_poison_valid(a_poison_valid),
      .a_poison_addr (a_poison_addr),
      .b_poison_valid(b_poison_valid),
      .b_poison_addr (b_poison_addr),
      .kl_poison_valid(kl_poison_valid),
      .kl_poison_addr(kl_poison_addr),
      .cs_err_valid  (cs_err_valid),
      .cs_err_info   (cs_err_info),
      .cs_err_job    (cs_err_job),
      .cmd_job       (cmd_job),
      .ti_valid      (ti_valid),
      .ti_ready      (ti_ready),
      .ti_c_addr     (ti_c_addr),
      .ti_c_stride   (ti_c_stride),
      .ti_p_addr     (ti_p_addr),
      .ti_rows       (ti_rows),
      .ti_cols       (ti_cols),
      .ti_out_fmt    (ti_out_fmt),
      .ti_out_f8     (ti_out_f8),
      .ti_out_e5     (ti_out_e5),
      .ti_out_signed (ti_out_signed),
      .ti_bias_en    (ti_bias_en),
      .ti_clip_en    (ti_clip_en),
      .ti_out_zp     (ti_out_zp),
      .ti_clip_lo    (ti_clip_lo),
      .ti_clip_hi    (ti_clip_hi),
      .ti_last       (ti_last),
      .ti_poison     (ti_poison),
      .ti_job        (ti_job),
      .ti_desc_err   (ti_desc_err),
      .ti_in_fmt     (ti_in_fmt),
      .ti_c_trans    (ti_c_trans),
      .ti_col_mask   (ti_col_mask),
      .ti_acc_en     (ti_acc_en),
      .ti_acc_addr   (ti_acc_addr),
      .ti_acc_stride (ti_acc_stride),
      .ti_fp_path    (ti_fp_path),
      .ti_imp_head   (ti_imp_head),
      .ti_imp_one    (ti_imp_one),
      .ti_imp_hidx   (ti_imp_hidx),
      .ti_col0       (ti_col0),
      .flt_valid     (flt_valid),
      .flt_src       (flt_src),
      .flt_job       (flt_job),
      .flt_info      (flt_info)
  );

  // -------------------------------------------------------------------------
  // Issue port status
  // -------------------------------------------------------------------------
  reg quiesced_reg;
  reg progress_reg;

  // quiesced follows abort_req by one cycle: high when no read of the
  // sequencer is outstanding (responses in flight are dropped on arrival).
  always @(posedge clk) begin
    if (rst) begin
      quiesced_reg <= 1'b0;
      progress_reg <= 1'b0;
    end else begin
      quiesced_reg <= abort_req & ~opnd_outstanding & ~kl_inflight;
      progress_reg <= opnd_progress;
    end
  end

  assign progress      = progress_reg;
  assign quiesced      = quiesced_reg;
  assign opa_req_write = {OPA_LANES{1'b0}};
  assign opa_req_wdata = {OPA_LANES * 64{1'b0}};
  assign opa_req_wmask = {OPA_LANES * 8{1'b0}};
  assign opb_req_write = {OPB_LANES{1'b0}};
  assign opb_req_wdata = {OPB_LANES * 64{1'b0}};
  assign opb_req_wmask = {OPB_LANES * 8{1'b0}};

  // The queue slot is not needed: the vector unit completes ARRAY commands
  // in order. tile_start (a bank credit taken) feeds the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  // The command's ACC_C enable travels in the tile information entries
  // (nh_opseq_ti).
  wire unused_ok = (^cmd_tag) ^ tile_start ^ acc_en;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
