// nh_vector: vector unit, drain post-processing path and VECTOR engine port.
// Function: pairs drained tiles with tile information in order, processes
// each drain vector in VEC_LANES lanes of a ten-register pipeline (integer
// or floating-point path, FP32, BF16, INT32 or INT8 output) and stores the
// results through the VEC scratchpad lanes; C_TRANS, kept-column mask,
// ACC_C, FP_PATH, IMP_HEAD. Sources in priority order: function re-entries,
// the drain, ARRAY descriptor-error entries, VECTOR tokens and VEC items (a
// reserved cycle after 15 waiting). Sub-units: nh_vec_seq (VECTOR commands,
// stream engine, attention operations, function table) and nh_vec_core
// (tile information, sources and credits, lanes, function unit, stores).
// Handshakes: ti_valid/ti_ready, dr_valid/dr_ready, cmd_valid/cmd_ready,
// imp_head_valid/imp_head_ready, each ready or valid from a flop; dr_ready is
// high only with slot credit for the vector, so nothing stalls inside.
// Latency: a drain vector accepted in cycle t is in an output slot at t + 11;
// array_cpl_valid pulses two cycles after the grant of a command's last
// write; a VECTOR token enters at most 16 cycles after acceptance.
// Abort: registered here (abort_q). No request is presented or granted from
// the cycle abort_req rises; from the next, the sub-units drop all work and
// the readies and completions are low; quiesced rises once no read is
// outstanding and the dropped work's poison events have left the port.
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
    output wire quiesced,
    // ARRAY engine completion and status (drain post-processing part)
    output wire array_cpl_valid,
    output wire [`NH_ST_W-1:0] array_cpl_status,
    output wire array_busy,
    output wire array_progress,
    // Tile information from the operand sequencer
    input wire ti_valid,
    output wire ti_ready,
    input wire [BADDR_W-1:0] ti_c_addr,
    input wire [BADDR_W-1:0] ti_c_stride,
    input wire [BADDR_W-1:0] ti_p_addr,
    input wire [ROWS_W-1:0] ti_rows,
    input wire [COLS_W-1:0] ti_cols,
    input wire [1:0] ti_out_fmt,
    // FP8 output (ti_out_fmt INT8) and its format E5M2 (else E4M3)
    input wire ti_out_f8,
    input wire ti_out_e5,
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
    input wire ti_imp_one,
    input wire [7:0] ti_imp_hidx,
    input wire [15:0] ti_col0,
    // Accumulator drain
    input wire dr_valid,
    output wire dr_ready,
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
  localparam integer SP_LANES_EXP = (VEC_LANES / 8 > 1) ? VEC_LANES / 8 : 1;
  // Pipeline registers; the output stage after them is combinational.
  // VECTOR tokens carry no data and do not pass the lanes: their delay line
  // completes them six cycles after entry.
  // Longest wait of a held VECTOR command for a pipeline cycle
  localparam integer TC_W = $clog2(VEC_LANES + 1);
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam integer ROWS_EXP = $clog2(ARRAY_ROWS + 1);
  localparam integer COLS_EXP = $clog2(ARRAY_COLS + 1);
  // Rows of a transposed INT8 row group (log2), and RPV in 8 bits
  // Spacing of IMP_HEAD vectors: 4 * RPV cycles (the head adder's latency
  // per row)
  localparam integer META_W = `NH_VEC_META_W(RPV, COLS_W, WADDR_W, TC_W, ARRAY_COLS, HI_W);
  `include "nh_vec_meta.vh"

  generate
    if (META_W != M_P1 + 1) begin : g_meta_check
      $fatal(1, "nh_vector: META_W does not match the metadata fields");
    end
  endgenerate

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

  // cross-module wires
  wire  pflt_valid;
  wire [7:0] pflt_job;
  wire [`NH_FLT_INFO_W-1:0] pflt_info;
  wire  aflt_valid;
  wire [7:0] aflt_job;
  wire [`NH_FLT_INFO_W-1:0] aflt_info;
  wire  vcmd_pend;
  wire  it_valid;
  wire [1:0] k_fmt;
  wire  k_trans;
  wire  it_nowr;
  wire  first_due;
  wire  veng_load;
  wire  vtok_inject;
  wire  vinj;
  wire  vcmd_active;
  wire  ld_start;
  wire [`NH_FTAB_REGIONS-1:0] ld_regions;
  wire  tbl_valid;
  wire [WADDR_W-1:0] tbl_addr;
  wire  tbl_take;
  wire  tbl_grant;
  wire  ftab_rd_pending;
  wire  veng_start;
  wire  veng_done;
  wire [`NH_ST_W-1:0] veng_status;
  wire  ft_rd_valid;
  wire  ft_rd_ready;
  wire [`NH_FTAB_ADDR_W-1:0] ft_rd_addr;
  wire  ft_rd_rvalid;
  wire [`NH_SPAD_WORD_W-1:0] ft_rd_data;
  wire  eng_active;
  wire [L-1:0] ord_valid;
  wire [L*WADDR_W-1:0] ord_addr;
  wire [L-1:0] ord_take;
  wire [L-1:0] ord_grant;
  wire [VEC_LANES*32-1:0] it_x;
  wire [VEC_LANES*32-1:0] it_m;
  wire [VEC_LANES*32-1:0] it_a;
  wire [VEC_LANES*6-1:0] it_shift;
  wire [VEC_LANES*WADDR_W-1:0] t_koff;
  wire  it_p1;
  wire [`NH_FTAB_REGIONS-1:0] ws_regions;
  wire  ws_req;
  wire  ws_ready;
  wire  fn_busy;
  wire [`NH_FNU_FN_W-1:0] k_fnc;
  wire  k_silu;
  wire  k_gelu;
  wire  k_smax;
  wire  k_lnorm;
  wire [2:0] it_pass;
  wire [31:0] it_s;
  wire [VEC_LANES*32-1:0] it_g;
  wire [VEC_LANES*32-1:0] it_b;
  wire  pr_valid;
  wire  pr_sel;
  wire [VEC_LANES*32-1:0] pr_data;
  wire [TC_W-1:0] pr_tcnt;
  wire  pr_last;
  wire  pr_max;
  wire  fnu_row_valid;
  wire  fnu_row_ready;
  wire [`NH_FNU_FN_W-1:0] fnu_row_fn;
  wire [31:0] fnu_row_x;
  wire  fnu_row_out_valid;
  wire [31:0] fnu_row_out_y;
  wire  k_vf;
  wire  k_pass;
  wire [31:0] k_clip_lo;
  wire [31:0] k_clip_hi;
  wire  k_clip_inv;
  wire  k_att_p1;
  wire  k_att_p2;
  wire  it_blk;
  wire  k_att_imp;
  wire [VEC_LANES*32-1:0] att_acc;
  wire  acc_rd;
  wire [META_W-1:0] meta_vec;

  // -------------------------------------------------------------------------
  // Abort boundary. Every sub-unit takes abort_q, so the abort's fan-out
  // starts at a flop. abort_req itself reaches only the request valids (no
  // request presented in the cycle it rises), the store's grants to the
  // readers (masked then, so the delay lines see exactly the reads the
  // scratchpad saw) and the quiesced flop. The readies and completions are
  // masked while abort_q is high, as the sub-units clear them only from
  // that cycle.
  // -------------------------------------------------------------------------
  reg abort_q;

  always @(posedge clk) begin
    if (rst) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_req;
    end
  end

  wire [L-1:0] req_valid_int;
  wire ti_ready_int;
  wire dr_ready_int;
  wire cmd_ready_int;
  wire cpl_valid_int;
  wire array_cpl_valid_int;
  wire qs_idle;
  reg quiesced_reg;

  assign vec_req_valid = req_valid_int & ~{L{abort_req}};
  assign ti_ready = ti_ready_int && !abort_q;
  assign dr_ready = dr_ready_int && !abort_q;
  assign cmd_ready = cmd_ready_int && !abort_q;
  assign cpl_valid = cpl_valid_int && !abort_q;
  assign array_cpl_valid = array_cpl_valid_int && !abort_q;

  // Work that enters in the cycle abort_req rises is dropped one cycle later:
  // quiesced does not rise on the idle terms of that cycle then.
  wire hs_in = (ti_valid && ti_ready_int) || (dr_valid && dr_ready_int) ||
      (cmd_valid && cmd_ready_int);

  always @(posedge clk) begin
    if (rst) begin
      quiesced_reg <= 1'b0;
    end else begin
      quiesced_reg <= abort_req && qs_idle && (abort_q || !hs_in);
    end
  end

  assign quiesced = quiesced_reg;

  nh_vec_core #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES(VEC_LANES),
      .SPAD_KB(SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .MAX_HEADS(MAX_HEADS),
      .WADDR_W(WADDR_W),
      .BADDR_W(BADDR_W),
      .ROWS_W(ROWS_W),
      .COLS_W(COLS_W),
      .L(L),
      .HI_W(HI_W)
  ) u_core (
      .clk(clk),
      .abort_req(abort_q),
      .abort_now(abort_req),
      .cmd_desc(cmd_desc),
      .dr_data(dr_data),
      .dr_valid(dr_valid),
      .imp_head_ready(imp_head_ready),
      .rst(rst),
      .ti_acc_addr(ti_acc_addr),
      .ti_acc_en(ti_acc_en),
      .ti_acc_stride(ti_acc_stride),
      .ti_bias_en(ti_bias_en),
      .ti_c_addr(ti_c_addr),
      .ti_c_stride(ti_c_stride),
      .ti_c_trans(ti_c_trans),
      .ti_clip_en(ti_clip_en),
      .ti_clip_hi(ti_clip_hi),
      .ti_clip_lo(ti_clip_lo),
      .ti_col0(ti_col0),
      .ti_col_mask(ti_col_mask),
      .ti_cols(ti_cols),
      .ti_desc_err(ti_desc_err),
      .ti_fp_path(ti_fp_path),
      .ti_imp_head(ti_imp_head),
      .ti_imp_hidx(ti_imp_hidx),
      .ti_imp_one(ti_imp_one),
      .ti_in_fmt(ti_in_fmt),
      .ti_job(ti_job),
      .ti_last(ti_last),
      .ti_out_fmt(ti_out_fmt),
      .ti_out_f8(ti_out_f8),
      .ti_out_e5(ti_out_e5),
      .ti_out_signed(ti_out_signed),
      .ti_out_zp(ti_out_zp),
      .ti_p_addr(ti_p_addr),
      .ti_poison(ti_poison),
      .ti_rows(ti_rows),
      .ti_valid(ti_valid),
      .vec_req_ready(vec_req_ready),
      .vec_rsp_poison(vec_rsp_poison),
      .vec_rsp_rdata(vec_rsp_rdata),
      .vec_rsp_valid(vec_rsp_valid),
      .eng_active(eng_active),
      .first_due(first_due),
      .fnu_row_fn(fnu_row_fn),
      .fnu_row_valid(fnu_row_valid),
      .fnu_row_x(fnu_row_x),
      .ft_rd_data(ft_rd_data),
      .ft_rd_ready(ft_rd_ready),
      .ft_rd_rvalid(ft_rd_rvalid),
      .ftab_rd_pending(ftab_rd_pending),
      .it_a(it_a),
      .it_b(it_b),
      .it_g(it_g),
      .it_m(it_m),
      .it_nowr(it_nowr),
      .it_p1(it_p1),
      .it_pass(it_pass),
      .it_s(it_s),
      .it_shift(it_shift),
      .it_valid(it_valid),
      .it_x(it_x),
      .k_att_p1(k_att_p1),
      .k_att_p2(k_att_p2),
      .k_att_imp(k_att_imp),
      .att_acc(att_acc),
      .acc_rd(acc_rd),
      .it_blk(it_blk),
      .k_clip_hi(k_clip_hi),
      .k_clip_inv(k_clip_inv),
      .k_clip_lo(k_clip_lo),
      .k_fmt(k_fmt),
      .k_fnc(k_fnc),
      .k_gelu(k_gelu),
      .k_lnorm(k_lnorm),
      .k_pass(k_pass),
      .k_silu(k_silu),
      .k_smax(k_smax),
      .k_trans(k_trans),
      .k_vf(k_vf),
      .ld_regions(ld_regions),
      .ld_start(ld_start),
      .meta_vec(meta_vec),
      .ord_addr(ord_addr),
      .ord_valid(ord_valid),
      .t_koff(t_koff),
      .tbl_addr(tbl_addr),
      .tbl_valid(tbl_valid),
      .vcmd_active(vcmd_active),
      .vcmd_pend(vcmd_pend),
      .veng_load(veng_load),
      .veng_start(veng_start),
      .ws_regions(ws_regions),
      .ws_req(ws_req),
      .pflt_valid(pflt_valid),
      .pflt_job(pflt_job),
      .pflt_info(pflt_info),
      .aflt_valid(aflt_valid),
      .aflt_job(aflt_job),
      .aflt_info(aflt_info),
      .vtok_inject(vtok_inject),
      .vinj(vinj),
      .tbl_take(tbl_take),
      .tbl_grant(tbl_grant),
      .veng_done(veng_done),
      .veng_status(veng_status),
      .ft_rd_valid(ft_rd_valid),
      .ft_rd_addr(ft_rd_addr),
      .ord_take(ord_take),
      .ord_grant(ord_grant),
      .ws_ready(ws_ready),
      .fn_busy(fn_busy),
      .pr_valid(pr_valid),
      .pr_sel(pr_sel),
      .pr_data(pr_data),
      .pr_tcnt(pr_tcnt),
      .pr_last(pr_last),
      .pr_max(pr_max),
      .fnu_row_ready(fnu_row_ready),
      .fnu_row_out_valid(fnu_row_out_valid),
      .fnu_row_out_y(fnu_row_out_y),
      .qs_idle(qs_idle),
      .array_cpl_valid(array_cpl_valid_int),
      .array_cpl_status(array_cpl_status),
      .array_busy(array_busy),
      .array_progress(array_progress),
      .ti_ready(ti_ready_int),
      .dr_ready(dr_ready_int),
      .vec_req_valid(req_valid_int),
      .vec_req_write(vec_req_write),
      .vec_req_addr(vec_req_addr),
      .vec_req_wdata(vec_req_wdata),
      .vec_req_wmask(vec_req_wmask),
      .imp_head_valid(imp_head_valid),
      .imp_head_index(imp_head_index),
      .imp_head_data(imp_head_data)
  );


  nh_vec_seq #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES(VEC_LANES),
      .SPAD_KB(SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .MAX_HEADS(MAX_HEADS),
      .MAX_TOKENS(MAX_TOKENS),
      .WADDR_W(WADDR_W),
      .BADDR_W(BADDR_W),
      .COLS_W(COLS_W),
      .L(L),
      .TAG_W(TAG_W),
      .HI_W(HI_W),
      .TI_W(TI_W)
  ) u_seq (
      .clk(clk),
      .abort_req(abort_q),
      .cmd_desc(cmd_desc),
      .cmd_tag(cmd_tag),
      .cmd_valid(cmd_valid),
      .imp_tok_ready(imp_tok_ready),
      .rst(rst),
      .vec_rsp_poison(vec_rsp_poison),
      .vec_rsp_rdata(vec_rsp_rdata),
      .vec_rsp_valid(vec_rsp_valid),
      .fn_busy(fn_busy),
      .fnu_row_out_valid(fnu_row_out_valid),
      .fnu_row_out_y(fnu_row_out_y),
      .fnu_row_ready(fnu_row_ready),
      .ft_rd_addr(ft_rd_addr),
      .ft_rd_valid(ft_rd_valid),
      .ord_grant(ord_grant),
      .ord_take(ord_take),
      .pflt_info(pflt_info),
      .pflt_job(pflt_job),
      .pflt_valid(pflt_valid),
      .aflt_info(aflt_info),
      .aflt_job(aflt_job),
      .aflt_valid(aflt_valid),
      .pr_data(pr_data),
      .pr_last(pr_last),
      .pr_max(pr_max),
      .pr_tcnt(pr_tcnt),
      .pr_valid(pr_valid),
      .pr_sel(pr_sel),
      .tbl_grant(tbl_grant),
      .tbl_take(tbl_take),
      .veng_done(veng_done),
      .veng_status(veng_status),
      .vinj(vinj),
      .vtok_inject(vtok_inject),
      .ws_ready(ws_ready),
      .vcmd_pend(vcmd_pend),
      .it_valid(it_valid),
      .k_fmt(k_fmt),
      .k_trans(k_trans),
      .it_nowr(it_nowr),
      .first_due(first_due),
      .veng_load(veng_load),
      .vcmd_active(vcmd_active),
      .ld_start(ld_start),
      .ld_regions(ld_regions),
      .tbl_valid(tbl_valid),
      .tbl_addr(tbl_addr),
      .ftab_rd_pending(ftab_rd_pending),
      .veng_start(veng_start),
      .ft_rd_ready(ft_rd_ready),
      .ft_rd_rvalid(ft_rd_rvalid),
      .ft_rd_data(ft_rd_data),
      .eng_active(eng_active),
      .ord_valid(ord_valid),
      .ord_addr(ord_addr),
      .it_x(it_x),
      .it_m(it_m),
      .it_a(it_a),
      .it_shift(it_shift),
      .t_koff(t_koff),
      .it_p1(it_p1),
      .ws_regions(ws_regions),
      .ws_req(ws_req),
      .k_fnc(k_fnc),
      .k_silu(k_silu),
      .k_gelu(k_gelu),
      .k_smax(k_smax),
      .k_lnorm(k_lnorm),
      .it_pass(it_pass),
      .it_s(it_s),
      .it_g(it_g),
      .it_b(it_b),
      .fnu_row_valid(fnu_row_valid),
      .fnu_row_fn(fnu_row_fn),
      .fnu_row_x(fnu_row_x),
      .k_vf(k_vf),
      .k_pass(k_pass),
      .k_clip_lo(k_clip_lo),
      .k_clip_hi(k_clip_hi),
      .k_clip_inv(k_clip_inv),
      .k_att_p1(k_att_p1),
      .k_att_p2(k_att_p2),
      .k_att_imp(k_att_imp),
      .att_acc(att_acc),
      .acc_rd(acc_rd),
      .it_blk(it_blk),
      .meta_vec(meta_vec),
      .cmd_ready(cmd_ready_int),
      .cpl_valid(cpl_valid_int),
      .cpl_status(cpl_status),
      .busy(busy),
      .progress(progress),
      .imp_tok_valid(imp_tok_valid),
      .imp_tok_pair(imp_tok_pair),
      .imp_tok_mask(imp_tok_mask),
      .imp_tok_data(imp_tok_data),
      .att_flag_valid(att_flag_valid),
      .att_flag(att_flag),
      .ftab_loaded(ftab_loaded),
      .flt_valid(flt_valid),
      .flt_src(flt_src),
      .flt_job(flt_job),
      .flt_info(flt_info)
  );

endmodule

