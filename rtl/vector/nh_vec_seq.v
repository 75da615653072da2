// nh_vec_seq: VECTOR command side of the vector unit.
// Function: the VECTOR engine port and fault event port (nh_vec_cmd), the
// VEC operations (nh_vec_vops: the stream engine nh_vec_eng and the
// attention VEC operations nh_vec_att, which replace the engine's items,
// reads and requests while one is loaded, k_att), the word address of each
// operand read response, and the function table with its load engine
// (nh_vec_ftab, image reads on scratchpad lane 0). Forms the metadata word
// of a VEC item (meta_vec, fields in nh_vec_meta.vh) for the pipeline.
// Handshakes: cmd_valid/cmd_ready; items it_valid, taken by vinj against the
// slot credits of nh_vec_issue; operand reads ord_valid/ord_take/ord_grant
// and table reads tbl_valid/tbl_take/tbl_grant per lane through the store.
// Latency: as its sub-units; a VECTOR token completes six cycles after it
// enters (nh_vec_cmd's delay line).
// Abort: every sub-unit clears its state in the cycle abort_req is high;
// vcmd_active, eng_active and ftab_rd_pending stay high until no read is
// outstanding, vcmd_active also until the abort's poison events have left.
`include "nh_defs.vh"

module nh_vec_seq #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES = 32,
    parameter integer SPAD_KB = 512,
    parameter integer VEC_SP_LANES = 4,
    parameter integer MAX_HEADS = 16,
    parameter integer MAX_TOKENS = 4096,
    parameter integer WADDR_W = $clog2(SPAD_KB * 128),
    parameter integer BADDR_W = WADDR_W + 3,
    parameter integer COLS_W = $clog2(ARRAY_COLS + 1),
    parameter integer L = VEC_SP_LANES,
    parameter integer TAG_W = 4,
    parameter integer HI_W = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1,
    parameter integer TI_W = $clog2(MAX_TOKENS / 2),
    // Metadata word width (checked at elaboration; not to be overridden)
    parameter integer META_W =
        `NH_VEC_META_W(VEC_LANES / ARRAY_COLS, COLS_W, WADDR_W, $clog2(VEC_LANES + 1),
                       ARRAY_COLS, HI_W),
    parameter integer TC_W = $clog2(VEC_LANES + 1)
) (
    // Clock, reset and abort
    input wire clk,
    input wire abort_req,
    input wire rst,
    // VECTOR engine issue port
    input wire [`NH_DESC_W-1:0] cmd_desc,
    input wire [TAG_W-1:0] cmd_tag,
    input wire cmd_valid,
    output wire cmd_ready,
    output wire cpl_valid,
    output wire [`NH_ST_W-1:0] cpl_status,
    output wire busy,
    output wire progress,
    // Token importance stream (ATT_IMP) to the importance tables
    input wire imp_tok_ready,
    output wire imp_tok_valid,
    output wire [TI_W-1:0] imp_tok_pair,
    output wire [1:0] imp_tok_mask,
    output wire [63:0] imp_tok_data,
    // Scratchpad VEC client
    input wire [L-1:0] vec_rsp_poison,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_valid,
    // Drain post-processing path and lane pipeline (nh_vec_core)
    input wire fn_busy,
    input wire fnu_row_out_valid,
    input wire [31:0] fnu_row_out_y,
    input wire fnu_row_ready,
    input wire [`NH_FTAB_ADDR_W-1:0] ft_rd_addr,
    input wire ft_rd_valid,
    input wire [L-1:0] ord_grant,
    input wire [L-1:0] ord_take,
    input wire [`NH_FLT_INFO_W-1:0] pflt_info,
    input wire [7:0] pflt_job,
    input wire pflt_valid,
    input wire [`NH_FLT_INFO_W-1:0] aflt_info,
    input wire [7:0] aflt_job,
    input wire aflt_valid,
    input wire [VEC_LANES*32-1:0] pr_data,
    input wire pr_last,
    input wire pr_max,
    input wire [TC_W-1:0] pr_tcnt,
    input wire pr_valid,
    input wire pr_sel,
    input wire tbl_grant,
    input wire tbl_take,
    input wire veng_done,
    input wire [`NH_ST_W-1:0] veng_status,
    input wire vinj,
    input wire vtok_inject,
    input wire ws_ready,
    output wire vcmd_pend,
    output wire it_valid,
    output wire [1:0] k_fmt,
    output wire k_trans,
    output wire it_nowr,
    output wire first_due,
    output wire veng_load,
    output wire vcmd_active,
    output wire ld_start,
    output wire [`NH_FTAB_REGIONS-1:0] ld_regions,
    output wire tbl_valid,
    output wire [WADDR_W-1:0] tbl_addr,
    output wire ftab_rd_pending,
    output wire veng_start,
    output wire ft_rd_ready,
    output wire ft_rd_rvalid,
    output wire [`NH_SPAD_WORD_W-1:0] ft_rd_data,
    output wire eng_active,
    output wire [L-1:0] ord_valid,
    output wire [L*WADDR_W-1:0] ord_addr,
    output wire [VEC_LANES*32-1:0] it_x,
    output wire [VEC_LANES*32-1:0] it_m,
    output wire [VEC_LANES*32-1:0] it_a,
    output wire [VEC_LANES*6-1:0] it_shift,
    output wire [VEC_LANES*WADDR_W-1:0] t_koff,
    output wire it_p1,
    output wire [`NH_FTAB_REGIONS-1:0] ws_regions,
    output wire ws_req,
    output wire [`NH_FNU_FN_W-1:0] k_fnc,
    output wire k_silu,
    output wire k_gelu,
    output wire k_smax,
    output wire k_lnorm,
    output wire [2:0] it_pass,
    output wire [31:0] it_s,
    output wire [VEC_LANES*32-1:0] it_g,
    output wire [VEC_LANES*32-1:0] it_b,
    output wire fnu_row_valid,
    output wire [`NH_FNU_FN_W-1:0] fnu_row_fn,
    output wire [31:0] fnu_row_x,
    output wire k_vf,
    output wire k_pass,
    output wire [31:0] k_clip_lo,
    output wire [31:0] k_clip_hi,
    output wire k_clip_inv,
    // The loaded attention operation runs on the lanes (ATT_P1, ATT_P2,
    // ATT_IMP); the operand (ATT_P1 -m', ATT_IMP the partials) of their
    // re-entries announced by acc_rd; the item may not enter (it_blk)
    output wire k_att_p1,
    output wire k_att_p2,
    output wire k_att_imp,
    output wire [VEC_LANES*32-1:0] att_acc,
    input wire acc_rd,
    output wire it_blk,
    output wire [META_W-1:0] meta_vec,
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

  generate
    if (WADDR_W != ($clog2(
            SPAD_KB * 128
        )) || BADDR_W != (WADDR_W + 3) || COLS_W != ($clog2(
            ARRAY_COLS + 1
        )) || L != (VEC_SP_LANES) || TAG_W != (4) || HI_W != ((MAX_HEADS > 1) ? $clog2(
            MAX_HEADS
        ) : 1) || TI_W != ($clog2(
            MAX_TOKENS / 2
        )) || TC_W != ($clog2(
            VEC_LANES + 1
        ))) begin : g_param_check
      $fatal(1, "nh_vec_seq: derived parameters overridden");
    end
  endgenerate

  localparam integer RPV = VEC_LANES / ARRAY_COLS;
  localparam integer TOK_STAGES = 5;
  `include "nh_vec_meta.vh"

  generate
    if (META_W != M_P1 + 1) begin : g_meta_check
      $fatal(1, "nh_vec_seq: META_W does not match the metadata fields");
    end
  endgenerate
  // -------------------------------------------------------------------------
  // VECTOR command port and fault event port
  // -------------------------------------------------------------------------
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
  wire ld_ab_poison;
  // VEC stream engine control
  wire [`NH_FLT_INFO_W-1:0] veng_pois_info;
  // A poisoned operand response of the running VEC (before an abort) and the
  // byte address of its lowest poisoned lane
  wire vrsp_pois;
  wire [`NH_FLT_INFO_W-1:0] vrsp_pois_info;
  // A vector of an attention VEC entered nh_vec_att's datapath (progress)
  wire a_progress;
  // Table read port of the function evaluation unit

  nh_vec_cmd #(
      .TAG_W(TAG_W),
      .STAGES(TOK_STAGES),
      .WADDR_W(WADDR_W),
      .MAX_HEADS(MAX_HEADS),
      .MANY_ROWS(ARRAY_ROWS)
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
      .ld_ab_poison(ld_ab_poison),
      .veng_load   (veng_load),
      .veng_start  (veng_start),
      .veng_progress(vinj || a_progress),
      .veng_done   (veng_done),
      .veng_status (veng_status),
      .veng_pois_info(veng_pois_info),
      .vrsp_pois   (vrsp_pois),
      .vrsp_pois_info(vrsp_pois_info),
      .pflt_valid  (pflt_valid),
      .pflt_job    (pflt_job),
      .pflt_info   (pflt_info),
      .aflt_valid  (aflt_valid),
      .aflt_job    (aflt_job),
      .aflt_info   (aflt_info),
      .flt_valid   (flt_valid),
      .flt_src     (flt_src),
      .flt_job     (flt_job),
      .flt_info    (flt_info)
  );

  // -------------------------------------------------------------------------
  // VEC operations (nh_vec_vops): the stream engine, the attention VEC
  // operations and the select between their items, reads and requests
  // -------------------------------------------------------------------------
  wire [RPV*WADDR_W-1:0] it_row_word;
  wire [RPV-1:0] it_row_en;
  wire [RPV*COLS_W-1:0] it_cols;
  wire it_c_half;
  wire [2:0] it_boff;
  wire [TC_W-1:0] it_tcnt;
  // Transposed store of whole words (the corner-turn buffer's fields)
  wire it_ct;
  wire [2:0] it_ctk;
  wire it_ctf;
  wire it_cte;
  wire [3:0] it_ctv;
  wire [WADDR_W-1:0] it_cst;
  wire it_cpl;
  wire [`NH_ST_W-1:0] it_status;
  wire it_rend;
  // Output stage constants and the FP32 clip of the command
  wire [7:0] k_zp;
  wire [1:0] k_f8;
  wire [10:0] k_thr_hi;
  wire [10:0] k_thr_lo;
  wire [7:0] k_out_hi;
  wire [7:0] k_out_lo;
  wire k_clip;
  // An attention VEC is loaded (nh_vec_att)
  wire k_att;

  nh_vec_vops #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .MAX_HEADS   (MAX_HEADS),
      .TI_W        (TI_W)
  ) u_vops (
      .clk              (clk),
      .rst              (rst),
      .abort_req        (abort_req),
      .cmd_desc         (cmd_desc),
      .veng_load        (veng_load),
      .veng_start       (veng_start),
      .eng_active       (eng_active),
      .a_progress       (a_progress),
      .veng_pois_info   (veng_pois_info),
      .ord_valid        (ord_valid),
      .ord_addr         (ord_addr),
      .ord_take         (ord_take),
      .ord_grant        (ord_grant),
      .vec_rsp_valid    (vec_rsp_valid),
      .vec_rsp_rdata    (vec_rsp_rdata),
      .vec_rsp_poison   (vec_rsp_poison),
      .vinj             (vinj),
      .it_valid         (it_valid),
      .first_due        (first_due),
      .it_blk           (it_blk),
      .it_x             (it_x),
      .it_m             (it_m),
      .it_a             (it_a),
      .it_shift         (it_shift),
      .t_koff           (t_koff),
      .it_p1            (it_p1),
      .it_pass          (it_pass),
      .it_nowr          (it_nowr),
      .it_s             (it_s),
      .it_g             (it_g),
      .it_b             (it_b),
      .it_rend          (it_rend),
      .it_tcnt          (it_tcnt),
      .it_row_word      (it_row_word),
      .it_row_en        (it_row_en),
      .it_cols          (it_cols),
      .it_c_half        (it_c_half),
      .it_boff          (it_boff),
      .it_ct            (it_ct),
      .it_ctk           (it_ctk),
      .it_ctf           (it_ctf),
      .it_cte           (it_cte),
      .it_ctv           (it_ctv),
      .it_cst           (it_cst),
      .it_cpl           (it_cpl),
      .it_status        (it_status),
      .k_vf             (k_vf),
      .k_pass           (k_pass),
      .k_fmt            (k_fmt),
      .k_f8             (k_f8),
      .k_zp             (k_zp),
      .k_thr_hi         (k_thr_hi),
      .k_thr_lo         (k_thr_lo),
      .k_out_hi         (k_out_hi),
      .k_out_lo         (k_out_lo),
      .k_clip           (k_clip),
      .k_clip_lo        (k_clip_lo),
      .k_clip_hi        (k_clip_hi),
      .k_clip_inv       (k_clip_inv),
      .k_trans          (k_trans),
      .k_fnc            (k_fnc),
      .k_silu           (k_silu),
      .k_gelu           (k_gelu),
      .k_smax           (k_smax),
      .k_lnorm          (k_lnorm),
      .k_att            (k_att),
      .k_att_p1         (k_att_p1),
      .k_att_p2         (k_att_p2),
      .k_att_imp        (k_att_imp),
      .ws_regions       (ws_regions),
      .ws_req           (ws_req),
      .ws_ready         (ws_ready),
      .fn_busy          (fn_busy),
      .fnu_row_valid    (fnu_row_valid),
      .fnu_row_ready    (fnu_row_ready),
      .fnu_row_fn       (fnu_row_fn),
      .fnu_row_x        (fnu_row_x),
      .fnu_row_out_valid(fnu_row_out_valid),
      .fnu_row_out_y    (fnu_row_out_y),
      .pr_valid         (pr_valid),
      .pr_sel           (pr_sel),
      .pr_data          (pr_data),
      .pr_tcnt          (pr_tcnt),
      .pr_last          (pr_last),
      .pr_max           (pr_max),
      .acc_rd           (acc_rd),
      .att_acc          (att_acc),
      .att_flag_valid   (att_flag_valid),
      .att_flag         (att_flag),
      .imp_tok_valid    (imp_tok_valid),
      .imp_tok_ready    (imp_tok_ready),
      .imp_tok_pair     (imp_tok_pair),
      .imp_tok_mask     (imp_tok_mask),
      .imp_tok_data     (imp_tok_data)
  );

  // -------------------------------------------------------------------------
  // Word address of each operand read response (ord_*: the reads of the
  // stream engine and of nh_vec_att), so that a poisoned response is named
  // even when an abort drops the VEC before its POISON item completes.
  // -------------------------------------------------------------------------
  wire [L-1:0] ord_due;
  wire [L*WADDR_W-1:0] ord_due_word;
  // In-flight and busy outputs of the lines: the engines' own lines track the
  // same reads for quiesce
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] ord_infl;
  wire [L-1:0] ord_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [L-1:0] ord_pois = ord_due & vec_rsp_valid & vec_rsp_poison;
  reg [WADDR_W-1:0] ord_pois_word;
  integer pl;

  genvar oj;
  generate
    for (oj = 0; oj < L; oj = oj + 1) begin : g_ord_dl
      nh_rd_tag_dl #(
          .TAG_W(WADDR_W),
          .DL   (`NH_SPAD_RD_LAT)
      ) u_ord_dl (
          .clk      (clk),
          .rst      (rst),
          .abort_req(abort_req),
          .take     (ord_take[oj]),
          .take_tag (ord_addr[oj*WADDR_W+:WADDR_W]),
          .grant    (ord_grant[oj]),
          .infl     (ord_infl[oj]),
          .due      (ord_due[oj]),
          .due_tag  (ord_due_word[oj*WADDR_W+:WADDR_W]),
          .busy     (ord_busy[oj])
      );
    end
  endgenerate

  // Lowest poisoned lane of the cycle
  always @* begin
    ord_pois_word = ord_due_word[0+:WADDR_W];
    for (pl = L - 1; pl >= 0; pl = pl - 1) begin
      if (ord_pois[pl]) begin
        ord_pois_word = ord_due_word[pl*WADDR_W+:WADDR_W];
      end
    end
  end

  assign vrsp_pois = |ord_pois;
  assign vrsp_pois_info = {{(`NH_FLT_INFO_W - WADDR_W - 3) {1'b0}}, ord_pois_word, 3'b000};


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
      .ld_ab_poison (ld_ab_poison),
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

  // A VEC item: REQUANT and the raw CVT word take the integer path (the raw
  // word as an INT32 pass), every other OP the VEC floating-point path.
  assign meta_vec = {
    it_p1,
    it_pass,
    1'b0,
    {HI_W{1'b0}},
    {ARRAY_COLS{1'b0}},
    {RPV{1'b0}},
    5'd0,
    {ARRAY_COLS{1'b1}},
    it_cst,
    it_ctv,
    it_cte,
    it_ctf,
    it_ctk,
    it_ct && !k_att,
    it_rend,
    it_tcnt,
    it_boff,
    k_trans,
    k_clip,
    k_vf,
    1'b1,
    1'b0,
    1'b0,
    k_f8,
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

endmodule
