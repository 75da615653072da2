// nh_opseq_operands: operand path of the operand sequencer.
// Function: the A side (ARRAY_ROWS lines on the OPA lanes) and the B side
// (ARRAY_COLS lines on all OPB lanes but the last), each an nh_opseq_fetch
// with its double-buffered corner-turn register, paced against each other
// when both have the same slots per group; the B zero points of each column
// block on the last OPB lane (nh_opseq_zp); the emitter (nh_opseq_emit)
// that takes the current halves of both sides, subtracts the zero points and
// skews the k-steps into the array; and the operand side of the checksum
// (nh_opseq_csum) on the emitter's E2 registers. Both sides release their
// current half with the same group's last k-step.
// Latency: a ROW group's half is current NH_SPAD_RD_LAT + 2 cycles after
// its last read is granted; a k-step emitted in cycle t reaches row r of
// the array edge in cycle t + 2 + r.
// Handshakes: ga/gb/ge valid/ready (group queues of the k-step loop);
// scratchpad lanes as in the specification; one credit per accumulator
// bank (credit_ret); ti_ok admits the last k-step of a tile.
// Early end of a command (drop, a level until no read is outstanding): the
// sides, the pacing and the zero-point lane clear as on an abort; the
// emitter clears its group queue only (see nh_opseq_emit).
`include "nh_defs.vh"

module nh_opseq_operands #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer OPA_LANES  = 4,
    parameter integer OPB_LANES  = 3,
    parameter integer SPAD_BANKS = 16,
    parameter integer BA_W       = 19
) (
    // Clock, reset and abort flush
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                flush,
    input  wire                                drop,
    // Command constants
    input  wire                                a_signed,
    input  wire                                b_signed,
    input  wire [                         7:0] a_zp,
    input  wire                                dw,
    input  wire                                bf16,
    // FP8 A and B (E5M2 with f8_e5, else E4M3), widened in the emitter
    input  wire                                f8,
    input  wire                                f8_e5,
    input  wire                                i4,
    input  wire                                grouped,
    input  wire                                a_nib,
    input  wire                                a_nib_signed,
    // Checksum fault injection (register file)
    input  wire                                csum_inj_arm,
    input  wire                                csum_inj_tgt,
    input  wire [                         4:0] csum_inj_row,
    input  wire [                         4:0] csum_inj_col,
    input  wire [                        31:0] csum_inj_mask,
    output wire                                csum_inj_taken,
    input  wire                                pace,
    input  wire                                pace_lead,
    input  wire [                    BA_W-1:0] a_stride,
    input  wire [                    BA_W-1:0] b_stride,
    // Line base tables of the tile walker and their releases
    input  wire                                ta_wr_valid,
    input  wire                                ta_wr_sel,
    input  wire [      $clog2(ARRAY_ROWS)-1:0] ta_wr_idx,
    input  wire [                    BA_W-1:0] ta_wr_addr,
    input  wire                                tb_wr_valid,
    input  wire                                tb_wr_sel,
    input  wire [      $clog2(ARRAY_COLS)-1:0] tb_wr_idx,
    input  wire [                    BA_W-1:0] tb_wr_addr,
    output wire                                rel_a_valid,
    output wire                                rel_a_sel,
    output wire                                rel_b_valid,
    output wire                                rel_b_sel,
    // A side group queue
    input  wire                                ga_valid,
    output wire                                ga_ready,
    input  wire [                         1:0] ga_kind,
    input  wire [                    BA_W-1:0] ga_goff,
    input  wire [                         3:0] ga_len,
    input  wire [                         2:0] ga_sb,
    input  wire                                ga_cont,
    input  wire [    $clog2(ARRAY_ROWS+1)-1:0] ga_lines,
    input  wire                                ga_tsel,
    input  wire                                ga_last,
    // B side group queue
    input  wire                                gb_valid,
    output wire                                gb_ready,
    input  wire [                         1:0] gb_kind,
    input  wire [                    BA_W-1:0] gb_goff,
    input  wire [                         3:0] gb_len,
    input  wire [                         2:0] gb_sb,
    input  wire [    $clog2(ARRAY_COLS+1)-1:0] gb_lines,
    input  wire                                gb_tsel,
    input  wire                                gb_last,
    // Emitter group queue
    input  wire                                ge_valid,
    output wire                                ge_ready,
    input  wire [                         2:0] ge_sb,
    input  wire [                         3:0] ge_len,
    input  wire [      $clog2(ARRAY_COLS)-1:0] ge_cb,
    input  wire                                ge_tfirst,
    input  wire                                ge_tlast,
    input  wire [    $clog2(ARRAY_ROWS+1)-1:0] ge_rows,
    input  wire [    $clog2(ARRAY_COLS+1)-1:0] ge_cols,
    input  wire                                ge_odd,
    input  wire [                    BA_W-1:0] ge_c_addr,
    input  wire [                    BA_W-1:0] ge_p_addr,
    input  wire                                ge_cmd_last,
    input  wire                                ge_block_first,
    input  wire                                ge_zero,
    input  wire                                ge_ahi,
    input  wire [                  ARRAY_COLS-1:0] ge_cmask,
    // Command start and fields of the zero-point walk
    input  wire                                zp_start,
    input  wire [                    BA_W-1:0] p_base,
    input  wire [                        15:0] dim_n,
    // No output row (nothing read); MATMUL head mask on the columns (kept
    // heads with columns): pruned heads' blocks are skipped
    input  wire                                zero_rows,
    input  wire                                hm_n,
    input  wire [                        15:0] hmask,
    input  wire [                        15:0] head_n,
    // Scratchpad client OPA (A operand)
    output wire [               OPA_LANES-1:0] opa_req_valid,
    input  wire [               OPA_LANES-1:0] opa_req_ready,
    output wire [        OPA_LANES*(BA_W-3)-1:0] opa_req_addr,
    input  wire [               OPA_LANES-1:0] opa_rsp_valid,
    input  wire [            OPA_LANES*64-1:0] opa_rsp_rdata,
    input  wire [               OPA_LANES-1:0] opa_rsp_poison,
    // Scratchpad client OPB (B operand lanes, then the parameter lane)
    output wire [               OPB_LANES-1:0] opb_req_valid,
    input  wire [               OPB_LANES-1:0] opb_req_ready,
    output wire [        OPB_LANES*(BA_W-3)-1:0] opb_req_addr,
    input  wire [               OPB_LANES-1:0] opb_rsp_valid,
    input  wire [            OPB_LANES*64-1:0] opb_rsp_rdata,
    input  wire [               OPB_LANES-1:0] opb_rsp_poison,
    // Bank credits, tile start and tile end
    input  wire                                credit_ret,
    input  wire                                ti_ok,
    output wire                                tile_start,
    output wire                                tile_end,
    output wire                                tile_end_sel,
    output wire [    $clog2(ARRAY_ROWS+1)-1:0] ts_rows,
    output wire [    $clog2(ARRAY_COLS+1)-1:0] ts_cols,
    output wire [                    BA_W-1:0] ts_c_addr,
    output wire [                    BA_W-1:0] ts_p_addr,
    output wire                                ts_last,
    output wire [                  ARRAY_COLS-1:0] ts_cmask,
    // Array edge (skewed operands and k-step flags)
    output wire [            ARRAY_ROWS*9-1:0] arr_a,
    output wire [              ARRAY_ROWS-1:0] arr_a_valid,
    output wire [              ARRAY_ROWS-1:0] arr_k_valid,
    output wire [              ARRAY_ROWS-1:0] arr_k_first,
    output wire [              ARRAY_ROWS-1:0] arr_k_last,
    output wire [              ARRAY_ROWS-1:0] arr_k_bank,
    output wire [              ARRAY_ROWS-1:0] arr_k_fp,
    output wire [              ARRAY_ROWS-1:0] arr_k_hi,
    output wire [              ARRAY_ROWS-1:0] arr_k_inj,
    output wire [              ARRAY_ROWS-1:0] arr_k_i4,
    output wire [                         4:0] arr_inj_col,
    output wire                                arr_inj_tgt,
    output wire [                        31:0] arr_inj_mask,
    output wire [           ARRAY_COLS*10-1:0] arr_b,
    output wire [              ARRAY_COLS-1:0] arr_b_valid,
    // Checksum: job of the running command, drained sums, mismatch event
    input  wire [                         7:0] cs_job,
    input  wire                                dr_sum_valid,
    input  wire [                        31:0] dr_sum,
    output wire                                cs_err_valid,
    output wire [          `NH_FLT_INFO_W-1:0] cs_err_info,
    output wire [                         7:0] cs_err_job,
    // Status
    output wire                                a_poison_valid,
    output wire [                    BA_W-1:0] a_poison_addr,
    output wire                                b_poison_valid,
    output wire [                    BA_W-1:0] b_poison_addr,
    output wire                                idle,
    output wire                                outstanding,
    output wire                                progress,
    // The emitter holds the first tile of a column block whose BF16 records
    // failed the B zero-point check
    output wire                                zb_fail
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer OPD_W = 9;
  localparam integer WA_W = BA_W - 3;
  // B operand lanes; the last OPB lane reads the zero points.
  localparam integer OPB_B = OPB_LANES - 1;
  localparam integer ZL = OPB_LANES - 1;

  generate
    if (ROWS < 4 || COLS < 4 || BA_W < 8 || OPB_LANES < 2) begin : g_check_params
      $fatal(1, "nh_opseq_operands: array of at least 4 x 4, a B lane and the parameter lane");
    end
  endgenerate

  wire [        2:0] a_emit_e;
  wire [        2:0] b_emit_e;
  wire               release_cur;
  wire               a_cur_valid;
  wire [ROWS*8-1:0]  a_bytes;
  wire               b_cur_valid;
  wire [COLS*8-1:0]  b_bytes;
  wire [COLS*8-1:0]  zb_next;
  wire               zb_full;
  wire               zb_take;
  wire               zb_err;
  wire               a_idle;
  wire               b_idle;
  wire               a_outstanding;
  wire               b_outstanding;
  wire               a_progress;
  wire               b_progress;
  wire               a_self_ok;
  wire               b_self_ok;
  wire               a_go_ok;
  wire               b_go_ok;
  wire               a_has_grp;
  wire               b_has_grp;
  wire               a_slot_last;
  wire               b_slot_last;
  wire               emit_idle;
  wire               emit_progress;
  wire               zp_idle;
  wire               zp_outstanding;
  wire               zp_progress;
  wire               fb_poison_valid;
  wire [  BA_W-1:0]  fb_poison_addr;
  wire               zp_poison_valid;
  wire [  BA_W-1:0]  zp_poison_addr;
  wire               cs_kv;
  wire               cs_first;
  wire               cs_last;
  wire               cs_bank;
  wire               cs_fp;
  wire [ROWS-1:0]    cs_av;
  wire [ROWS*OPD_W-1:0] cs_a;
  wire [COLS-1:0]    cs_bv;
  wire [COLS*OPD_W-1:0] cs_b;
  wire [  BA_W-1:0]  cs_c_addr;
  // The sides, the pacing and the zero-point lane clear on an abort and on
  // an early end of the command.
  wire               dflush;

  assign dflush = flush | drop;

  nh_opseq_fetch #(
      .LINES(ROWS),
      .LANES(OPA_LANES),
      .BA_W (BA_W)
  ) u_fetch_a (
      .clk          (clk),
      .rst          (rst),
      .flush        (dflush),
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
      .g_cont       (ga_cont),
      .g_lines      (ga_lines),
      .g_tsel       (ga_tsel),
      .g_last       (ga_last),
      .slot_step    (a_stride),
      .go_ok        (a_go_ok),
      .self_ok      (a_self_ok),
      .has_grp      (a_has_grp),
      .slot_last_now(a_slot_last),
      .req_valid    (opa_req_valid),
      .req_ready    (opa_req_ready),
      .req_addr     (opa_req_addr),
      .rsp_valid    (opa_rsp_valid),
      .rsp_rdata    (opa_rsp_rdata),
      .rsp_poison   (opa_rsp_poison),
      .emit_e       (a_emit_e),
      .emit_bytes   (a_bytes),
      .cur_valid    (a_cur_valid),
      .release_cur  (release_cur),
      .poison_valid (a_poison_valid),
      .poison_addr  (a_poison_addr),
      .idle         (a_idle),
      .outstanding  (a_outstanding),
      .progress     (a_progress)
  );

  nh_opseq_fetch #(
      .LINES    (COLS),
      .LANES    (OPB_B),
      .BA_W     (BA_W),
      .ROW_ORDER(1)
  ) u_fetch_b (
      .clk          (clk),
      .rst          (rst),
      .flush        (dflush),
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
      .g_cont       (1'b0),
      .g_lines      (gb_lines),
      .g_tsel       (gb_tsel),
      .g_last       (gb_last),
      .slot_step    (b_stride),
      .go_ok        (b_go_ok),
      .self_ok      (b_self_ok),
      .has_grp      (b_has_grp),
      .slot_last_now(b_slot_last),
      .req_valid    (opb_req_valid[OPB_B-1:0]),
      .req_ready    (opb_req_ready[OPB_B-1:0]),
      .req_addr     (opb_req_addr[OPB_B*WA_W-1:0]),
      .rsp_valid    (opb_rsp_valid[OPB_B-1:0]),
      .rsp_rdata    (opb_rsp_rdata[OPB_B*64-1:0]),
      .rsp_poison   (opb_rsp_poison[OPB_B-1:0]),
      .emit_e       (b_emit_e),
      .emit_bytes   (b_bytes),
      .cur_valid    (b_cur_valid),
      .release_cur  (release_cur),
      .poison_valid (fb_poison_valid),
      .poison_addr  (fb_poison_addr),
      .idle         (b_idle),
      .outstanding  (b_outstanding),
      .progress     (b_progress)
  );

  nh_opseq_emit #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .BA_W      (BA_W),
      .OPD_W     (OPD_W)
  ) u_emit (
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
      .a_cur_valid   (a_cur_valid),
      .a_bytes       (a_bytes),
      .b_cur_valid   (b_cur_valid),
      .b_bytes       (b_bytes),
      .a_emit_e      (a_emit_e),
      .b_emit_e      (b_emit_e),
      .release_cur   (release_cur),
      .zb_next       (zb_next),
      .zb_full       (zb_full),
      .zb_err        (zb_err),
      .zb_take       (zb_take),
      .zb_fail       (zb_fail),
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
      .a_edge        (arr_a),
      .a_valid_edge  (arr_a_valid),
      .k_valid_edge  (arr_k_valid),
      .k_first_edge  (arr_k_first),
      .k_last_edge   (arr_k_last),
      .k_bank_edge   (arr_k_bank),
      .k_fp_edge     (arr_k_fp),
      .k_hi_edge     (arr_k_hi),
      .k_inj_edge    (arr_k_inj),
      .k_i4_edge     (arr_k_i4),
      .inj_col       (arr_inj_col),
      .inj_tgt       (arr_inj_tgt),
      .inj_mask      (arr_inj_mask),
      .b_edge        (arr_b),
      .b_valid_edge  (arr_b_valid),
      .cs_kv         (cs_kv),
      .cs_first      (cs_first),
      .cs_last       (cs_last),
      .cs_bank       (cs_bank),
      .cs_fp         (cs_fp),
      .cs_av         (cs_av),
      .cs_a          (cs_a),
      .cs_bv         (cs_bv),
      .cs_b          (cs_b),
      .cs_c_addr     (cs_c_addr),
      .idle          (emit_idle),
      .progress      (emit_progress)
  );

  // Slot pacing of the two sides (with the B lead of long row strides).
  nh_opseq_pace u_pace (
      .clk        (clk),
      .rst        (rst),
      .flush      (dflush),
      .pace       (pace),
      .lead       (pace_lead),
      .a_self_ok  (a_self_ok),
      .a_slot_last(a_slot_last),
      .a_go_ok    (a_go_ok),
      .b_self_ok  (b_self_ok),
      .b_has_grp  (b_has_grp),
      .b_slot_last(b_slot_last),
      .b_go_ok    (b_go_ok)
  );

  // BF16 and FP8 commands: the records' B zero points are checked, not applied.
  wire fp_in = bf16 | f8;

  // B zero points on the parameter lane. It reads only in cycles in which
  // no A or B operand lane requests the same bank, so it never takes a
  // grant from an operand slot.
  nh_opseq_zp #(
      .COLS      (COLS),
      .BA_W      (BA_W),
      .SPAD_BANKS(SPAD_BANKS),
      .OPD_LANES (OPA_LANES + OPB_B)
  ) u_zp (
      .clk          (clk),
      .rst          (rst),
      .flush        (dflush),
      .start        (zp_start),
      .p_base       (p_base),
      .dim_n        (dim_n),
      .i4           (i4),
      .fp_in        (fp_in),
      .zero_rows    (zero_rows),
      .hm_n         (hm_n),
      .hmask        (hmask),
      .head_n       (head_n),
      .opd_req_valid({opb_req_valid[OPB_B-1:0], opa_req_valid}),
      .opd_req_addr ({opb_req_addr[OPB_B*WA_W-1:0], opa_req_addr}),
      .req_valid    (opb_req_valid[ZL]),
      .req_ready    (opb_req_ready[ZL]),
      .req_addr     (opb_req_addr[ZL*WA_W+:WA_W]),
      .rsp_valid    (opb_rsp_valid[ZL]),
      .rsp_rdata    (opb_rsp_rdata[ZL*64+:64]),
      .rsp_poison   (opb_rsp_poison[ZL]),
      .zb_next      (zb_next),
      .zb_full      (zb_full),
      .zb_err       (zb_err),
      .zb_take      (zb_take),
      .poison_valid (zp_poison_valid),
      .poison_addr  (zp_poison_addr),
      .idle         (zp_idle),
      .outstanding  (zp_outstanding),
      .progress     (zp_progress)
  );

  // Operand side of the checksum unit.
  nh_opseq_csum #(
      .ARRAY_ROWS(ROWS),
      .ARRAY_COLS(COLS),
      .BA_W      (BA_W),
      .OPD_W     (OPD_W)
  ) u_csum (
      .clk         (clk),
      .rst         (rst),
      .flush       (flush),
      .cs_kv       (cs_kv),
      .cs_first    (cs_first),
      .cs_last     (cs_last),
      .cs_bank     (cs_bank),
      .cs_fp       (cs_fp),
      .cs_av       (cs_av),
      .cs_a        (cs_a),
      .cs_bv       (cs_bv),
      .cs_b        (cs_b),
      .cs_c_addr   (cs_c_addr),
      .cs_job      (cs_job),
      .dr_sum_valid(dr_sum_valid),
      .dr_sum      (dr_sum),
      .err_valid   (cs_err_valid),
      .err_info    (cs_err_info),
      .err_job     (cs_err_job)
  );

  // A B word and a zero-point word poisoned in one cycle: the B word is
  // reported (one event per command names one poisoned word).
  assign b_poison_valid = fb_poison_valid | zp_poison_valid;
  assign b_poison_addr  = fb_poison_valid ? fb_poison_addr : zp_poison_addr;

  assign idle        = a_idle & b_idle & zp_idle & emit_idle;

  // The A queue is never empty while the pacing waits for it (it holds the
  // group that the B side completed ahead), so its status is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_pace = a_has_grp;
  /* verilator lint_on UNUSEDSIGNAL */
  assign outstanding = a_outstanding | b_outstanding | zp_outstanding;
  assign progress    = a_progress | b_progress | zp_progress | emit_progress;

endmodule
