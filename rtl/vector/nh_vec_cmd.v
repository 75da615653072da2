// nh_vec_cmd: VECTOR engine issue port and fault event port of the vector unit.
// Function: decodes an accepted VECTOR command. A legal FTAB_LOAD is held
// while nh_vec_ftab loads its regions; a legal VEC of an operation that the
// stream engine runs is held while nh_vec_eng runs it (veng_start); each
// completes with OK or POISON (with a POISON event). Every other command
// asks the owner for a pipeline cycle (vcmd_pend); in the granted cycle it
// enters as a token, moves through a delay line and completes with DESC_ERR,
// FTAB (a region never loaded) or NO_ENGINE (an operation not built), each
// with its fault event. The fault event port carries the parameter poison
// events of nh_vec_param first; a VECTOR event that meets one is held for
// one cycle; an ACC_C partial poison event waits in its own register for a
// cycle with neither, the POISON event of a VEC or a table load dropped by
// an abort for all three.
// Handshakes: cmd_valid/cmd_ready (cmd_ready from a flop, low while a command
// is held, loading or running); vtok_inject is the owner's grant of vcmd_pend.
// Latency: a token completes STAGES + 1 cycles after vtok_inject; a load one
// cycle after ld_done; a VEC one cycle after veng_done.
// Abort: the held command, the load, the VEC and the tokens are dropped in
// the first cycle (no completion); held events and those of work dropped
// with poisoned data leave the port before vcmd_active falls.
`include "nh_defs.vh"

module nh_vec_cmd #(
    parameter integer TAG_W   = 4,
    // Stage registers of the vector pipeline (stage 6 is the output slot)
    parameter integer STAGES  = 5,
    parameter integer WADDR_W = 16,
    // Rows of the attention VEC operations: 1 to MAX_HEADS, with MANY 1 to
    // MANY_ROWS (ARRAY_ROWS; ATT_FLAG with MANY at most MAX_HEADS, the
    // att_flag bits of this release)
    parameter integer MAX_HEADS = 16,
    parameter integer MANY_ROWS = MAX_HEADS
) (
    input wire clk,
    input wire rst,
    // VECTOR engine issue port
    input wire cmd_valid,
    output reg cmd_ready,
    // The header, w1 bits 6:5 and the VEC and FTAB_LOAD body words are
    // decoded; the rest of w1 is the command processor's.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`NH_DESC_W-1:0] cmd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [TAG_W-1:0] cmd_tag,
    output reg cpl_valid,
    output reg [`NH_ST_W-1:0] cpl_status,
    output reg busy,
    output reg progress,
    input wire abort_req,
    // Pipeline cycle request and grant
    output wire vcmd_pend,
    input wire vtok_inject,
    // A command is held, loading or a token is in the pipeline (quiesce)
    output wire vcmd_active,
    // Function table: loaded regions and the load engine
    input wire [`NH_FTAB_REGIONS-1:0] ftab_loaded,
    output reg ld_start,
    output reg [`NH_FTAB_REGIONS-1:0] ld_regions,
    output reg [WADDR_W-1:0] ld_word,
    input wire ld_done,
    input wire ld_poison,
    input wire [`NH_FLT_INFO_W-1:0] ld_pois_info,
    input wire ld_ab_poison,
    // VEC stream engine: load the descriptor (acceptance), start, progress
    // (items entering the pipeline), completion with status and the poison
    // address
    output wire veng_load,
    output reg veng_start,
    input wire veng_progress,
    input wire veng_done,
    input wire [`NH_ST_W-1:0] veng_status,
    input wire [`NH_FLT_INFO_W-1:0] veng_pois_info,
    // A poisoned operand response of the running VEC, its byte address
    input wire vrsp_pois,
    input wire [`NH_FLT_INFO_W-1:0] vrsp_pois_info,
    // Parameter poison events of nh_vec_param
    input wire pflt_valid,
    input wire [7:0] pflt_job,
    input wire [`NH_FLT_INFO_W-1:0] pflt_info,
    // ACC_C partial poison events of nh_vec_issue (one per tile)
    input wire aflt_valid,
    input wire [7:0] aflt_job,
    input wire [`NH_FLT_INFO_W-1:0] aflt_info,
    // Fault event port of the vector unit
    output reg flt_valid,
    output reg [`NH_FLT_W-1:0] flt_src,
    output reg [7:0] flt_job,
    output reg [`NH_FLT_INFO_W-1:0] flt_info
);

  localparam integer FLT_W = `NH_FLT_W;
  localparam integer ST_W = `NH_ST_W;
  localparam integer INFO_W = `NH_FLT_INFO_W;
  localparam integer NREG = `NH_FTAB_REGIONS;
  // Fault detail of a token: queue slot in bits 19:16 (FTAB) or 11:8
  // (DESC), below it the OP or the opcode; 16 + TAG_W bits
  localparam integer VDET_W = 16 + TAG_W;
  // Token payload: status, fault source and detail
  localparam integer TOK_W = ST_W + FLT_W + VDET_W;
  // Accepted and uncompleted commands: at most one held and the tokens in the
  // stages, one per two cycles at most
  localparam integer VCNT_W = $clog2(STAGES + 2);
  localparam [VCNT_W-1:0] VCNT_ONE = 1;

  generate
    if (TAG_W < 1 || TAG_W > 4 || STAGES < 1 || VDET_W > INFO_W || WADDR_W < 4 ||
        NREG != 4) begin : g_param_check
      $fatal(1, "nh_vec_cmd: illegal TAG_W, STAGES or WADDR_W");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Decode of the offered descriptor
  // -------------------------------------------------------------------------
  wire [`NH_OP_W-1:0] opcode = cmd_desc[`NH_HDR_OPCODE];
  wire [31:0] w2 = cmd_desc[2*32+:32];
  wire [31:0] w3 = cmd_desc[3*32+:32];
  wire [2:0] w_a = cmd_desc[`NH_VEC_A_ADDR_WORD*32+:3];
  wire [2:0] w_as = cmd_desc[`NH_VEC_A_STRIDE_WORD*32+:3];
  wire [2:0] w_b = cmd_desc[`NH_VEC_B_ADDR_WORD*32+:3];
  wire [2:0] w_bs = cmd_desc[`NH_VEC_B_STRIDE_WORD*32+:3];
  wire [2:0] w_c = cmd_desc[`NH_VEC_C_ADDR_WORD*32+:3];
  wire [2:0] w_cs = cmd_desc[`NH_VEC_C_STRIDE_WORD*32+:3];
  wire [2:0] w_p = cmd_desc[`NH_VEC_P_ADDR_WORD*32+:3];
  wire [31:`NH_VEC_Q_RSVD_LSB] q_rsvd = cmd_desc[`NH_VEC_Q_WORD*32+`NH_VEC_Q_RSVD_LSB+:8];
  wire is_ftl = opcode == `NH_OP_FTAB_LOAD;
  // VEC reads no keep-list slot, nor does FTAB_LOAD.
  wire kl_bad = cmd_desc[32+`NH_HDR_KL_TOKENS] || cmd_desc[32+`NH_HDR_KL_HEADS];
  // FP8 output (header OUT_F8): OUT_FMT E4M3 or E5M2 (2 and 3 reserved),
  // not on REQUANT (INT8 C), the attention operations or FTAB_LOAD
  wire out_f8 = cmd_desc[32+`NH_HDR_OUT_F8];

  wire [7:0] vop = w2[`NH_VEC_OP];
  wire [1:0] a_fmt = w2[`NH_VEC_A_FMT];
  wire [1:0] out_fmt = w2[`NH_VEC_OUT_FMT];
  wire [1:0] b_mode = w2[`NH_VEC_B_MODE];
  // ATT_IMP with MANY: DELTA and STREAM (w14 bits 2 and 3)
  wire att_delta = cmd_desc[14*32+2];
  wire att_stream = cmd_desc[14*32+3];
  reg vop_known;
  reg [NREG-1:0] vop_need;

  // Operations of the specification and the regions each one reads
  always @* begin
    vop_known = 1'b1;
    vop_need = 4'b0000;
    case (vop)
      `NH_VOP_CVT, `NH_VOP_ADD, `NH_VOP_MUL, `NH_VOP_AFFINE, `NH_VOP_REQUANT: ;
      `NH_VOP_RMAX, `NH_VOP_RSUM: ;
      `NH_VOP_EXP: vop_need = 4'b0001;
      `NH_VOP_GELU, `NH_VOP_SILU, `NH_VOP_SOFTMAX: vop_need = 4'b0011;
      `NH_VOP_RECIP: vop_need = 4'b0010;
      `NH_VOP_RSQRT, `NH_VOP_LAYERNORM: vop_need = 4'b1100;
      `NH_VOP_ATT_P1: vop_need = 4'b0001;
      `NH_VOP_ATT_FLAG: ;
      `NH_VOP_ATT_P2: vop_need = 4'b0011;
      // ATT_IMP with STREAM (MANY, w14 bit 3) evaluates no function
      `NH_VOP_ATT_IMP: vop_need = att_stream ? 4'b0000 : 4'b0011;
      default: vop_known = 1'b0;
    endcase
  end

  // Operations the stream engine runs (every other legal VEC: NO_ENGINE)
  reg vop_built;

  always @* begin
    case (vop)
      `NH_VOP_CVT, `NH_VOP_ADD, `NH_VOP_MUL, `NH_VOP_AFFINE, `NH_VOP_REQUANT:
      vop_built = 1'b1;
      `NH_VOP_EXP, `NH_VOP_RECIP, `NH_VOP_RSQRT: vop_built = 1'b1;
      `NH_VOP_SILU, `NH_VOP_GELU: vop_built = 1'b1;
      `NH_VOP_RMAX, `NH_VOP_RSUM: vop_built = 1'b1;
      `NH_VOP_SOFTMAX, `NH_VOP_LAYERNORM: vop_built = 1'b1;
      `NH_VOP_ATT_P1, `NH_VOP_ATT_FLAG, `NH_VOP_ATT_P2, `NH_VOP_ATT_IMP: vop_built = 1'b1;
      default: vop_built = 1'b0;
    endcase
  end

  wire vop_two = (vop == `NH_VOP_ADD) || (vop == `NH_VOP_MUL);
  wire vec_b_bad = (b_mode == 2'd3) || (vop_two != (b_mode != `NH_VB_NONE));
  wire vec_pcol_bad = w2[`NH_VEC_PCOL] && (vop != `NH_VOP_AFFINE);
  wire vec_rq_bad = (vop == `NH_VOP_REQUANT) &&
      ((a_fmt != `NH_VF_INT32) || (out_fmt != `NH_VF_INT8));
  wire f8_fmt_ok = (out_fmt == `NH_OUT_F8_E4M3) || (out_fmt == `NH_OUT_F8_E5M2);
  wire vec_f8_bad = out_f8 && (!f8_fmt_ok || (vop == `NH_VOP_REQUANT));
  // Every address is checked; the B stride only when B is a tensor.
  wire vec_align_bad = (|w_a) || (|w_b) || (|w_c) || (|w_p) ||
      (|w_as) || (|w_cs) || ((b_mode == `NH_VB_TENSOR) && (|w_bs));
  wire vec_rsvd_bad = (|w2[31:`NH_VEC_CTRL_RSVD_LSB]) || (|q_rsvd);
  wire vec_size_bad = (w3[`NH_VEC_ROWS] == 16'd0) || (w3[`NH_VEC_COLS] == 16'd0);
  // Attention VEC operations (attention sequencer page, "VEC
  // sub-operations"): w2 holds only OP, the formats, B_MODE and ATT_INIT
  // (ATT_P1) or ATT_KLIST (ATT_IMP); ROWS 1 to MAX_HEADS; w13 bits 31:16,
  // w12, w14 and w15 zero; every address a multiple of 8. MANY (w14 bit 0):
  // ROWS 1 to MANY_ROWS, w13 bits 31:16 rows 16..31 of ROW_MASK, CAUSAL
  // (w14 bit 1) with QPOS in w12 bits 16:0 (w12 zero without it); on ATT_IMP
  // DELTA (w14 bit 2; no ATT_KLIST; w15 the delta buffer) or STREAM (bit 3;
  // ROWS 1, no CAUSAL, w10 and w11 zero), not both, with INIT_FROM or VALID
  // in w14 bits 31:16 (zero otherwise); w14 bits 15:4 and, without DELTA,
  // w15 zero.
  localparam [31:0] ATT_W2_FIXED = 32'hFFF9_C000;
  localparam [15:0] MAXH16 = MAX_HEADS[15:0];
  wire is_att = (vop == `NH_VOP_ATT_P1) || (vop == `NH_VOP_ATT_FLAG) ||
      (vop == `NH_VOP_ATT_P2) || (vop == `NH_VOP_ATT_IMP);
  wire [1:0] b_fmt = w2[`NH_VEC_B_FMT];
  wire [31:0] att_w2_ok = ((vop == `NH_VOP_ATT_P1) ? 32'h0040_0000 : 32'd0) |
      ((vop == `NH_VOP_ATT_IMP) ? 32'h0080_0000 : 32'd0);
  wire att_w2_bad = |(w2 & ATT_W2_FIXED & ~att_w2_ok);
  localparam [15:0] MANY16 = MANY_ROWS[15:0];
  wire att_many = cmd_desc[14*32];
  wire att_causal = cmd_desc[14*32+1];
  // DELTA and STREAM: ATT_IMP with MANY, one of the two
  wire att_dlt_bad = (att_delta || att_stream) && (!att_many || (vop != `NH_VOP_ATT_IMP) ||
      (att_delta && att_stream));
  wire att_dlt_fields_bad = (att_delta && (w2[23] || (|cmd_desc[15*32+:3]))) ||
      (att_stream && ((w3[`NH_VEC_ROWS] != 16'd1) || att_causal ||
                      (|cmd_desc[`NH_VEC_P_ADDR_WORD*32+:32]) ||
                      (|cmd_desc[`NH_VEC_SCALE_WORD*32+:32])));
  wire [15:0] att_rmax = (att_many && (vop != `NH_VOP_ATT_FLAG)) ? MANY16 : MAXH16;
  wire att_size_bad = (w3[`NH_VEC_ROWS] == 16'd0) || (w3[`NH_VEC_ROWS] > att_rmax) ||
      (w3[`NH_VEC_COLS] == 16'd0);
  wire att_words_bad = (!att_many && (|cmd_desc[13*32+16+:16])) ||
      (att_causal ? (|cmd_desc[12*32+17+:15]) : (|cmd_desc[12*32+:32])) ||
      (att_causal && !att_many) || (|cmd_desc[14*32+4+:12]) ||
      (!att_delta && !att_stream && (|cmd_desc[14*32+16+:16])) ||
      (!att_delta && (|cmd_desc[15*32+:32])) || att_dlt_bad || att_dlt_fields_bad;
  wire att_p1b = (vop == `NH_VOP_ATT_P1) && (b_mode == `NH_VB_TENSOR);
  reg att_fmt_bad;

  always @* begin
    att_fmt_bad = 1'b0;
    if (vop == `NH_VOP_ATT_FLAG) begin
      att_fmt_bad = (w3[`NH_VEC_COLS] != 16'd1) || (a_fmt != 2'd0) || (b_fmt != 2'd0) ||
          (out_fmt != 2'd0) || (b_mode != 2'd0);
    end else begin
      att_fmt_bad = (a_fmt != `NH_VF_INT32) || (|w_as);
      if (att_p1b) begin
        att_fmt_bad = att_fmt_bad || (b_fmt != `NH_VF_INT32) || (out_fmt != `NH_VF_INT32) ||
            (|w_bs) || (|w_cs);
      end else if ((b_mode != 2'd0) || (b_fmt != 2'd0)) begin
        att_fmt_bad = 1'b1;
      end else if (vop == `NH_VOP_ATT_P2) begin
        att_fmt_bad = att_fmt_bad || (out_fmt != `NH_VF_INT8) || (|w_cs);
      end else begin
        att_fmt_bad = att_fmt_bad || (out_fmt != 2'd0);
      end
    end
  end

  wire att_err = att_w2_bad || att_size_bad || att_words_bad || att_fmt_bad || (|w_a) ||
      (|w_b) || (|w_c) || (|w_p) || kl_bad || out_f8;
  wire gen_err = !vop_known || vec_rsvd_bad || vec_size_bad || vec_b_bad || vec_pcol_bad ||
      vec_rq_bad || vec_f8_bad || vec_align_bad || kl_bad;
  wire vec_err = is_att ? att_err : gen_err;
  wire [NREG-1:0] vec_missing = vop_need & ~ftab_loaded;

  wire [NREG-1:0] ftl_regions = w2[`NH_FTL_REGIONS];
  wire ftl_err = (ftl_regions == {NREG{1'b0}}) || (|w2[31:`NH_FTL_CTRL_RSVD_LSB]) ||
      (|w3[2:0]) || kl_bad || out_f8;
  wire ftl_go = is_ftl && !ftl_err;
  wire vec_go = !is_ftl && !vec_err && (vec_missing == {NREG{1'b0}}) && vop_built;

  // Outcome of a command that completes as a token
  reg [ST_W-1:0] dec_status;
  reg [FLT_W-1:0] dec_src;
  reg [VDET_W-1:0] dec_vdet;
  wire [VDET_W-1:0] desc_vdet = {{(VDET_W - TAG_W - 8) {1'b0}}, cmd_tag, opcode};

  always @* begin
    dec_status = `NH_ST_NO_ENGINE;
    dec_src = `NH_FLT_DESC;
    dec_vdet = desc_vdet;
    if (is_ftl || vec_err) begin
      dec_status = `NH_ST_DESC_ERR;
    end else if (vec_missing != {NREG{1'b0}}) begin
      dec_status = `NH_ST_FTAB;
      dec_src = `NH_FLT_FTAB;
      dec_vdet = {cmd_tag, vop, 4'b0000, vec_missing};
    end
  end

  // -------------------------------------------------------------------------
  // Held command: a token waiting for its cycle, or a table load
  // -------------------------------------------------------------------------
  reg vcmd_pend_reg;
  reg vcmd_pend_next;
  reg vld_busy_reg;
  reg vld_busy_next;
  reg vrun_reg;
  reg vrun_next;
  reg [7:0] vcmd_job_reg;
  reg [TOK_W-1:0] vcmd_tok_reg;
  wire cmd_accept = cmd_valid && cmd_ready && !abort_req;
  wire vtok_grant = vtok_inject && vcmd_pend_reg && !abort_req;
  wire ld_fin = vld_busy_reg && ld_done && !abort_req;
  wire run_fin = vrun_reg && veng_done && !abort_req;
  assign veng_load = cmd_accept && vec_go;

  always @* begin
    vcmd_pend_next = (cmd_accept && !ftl_go && !vec_go) || (vcmd_pend_reg && !vtok_grant);
    vld_busy_next = (cmd_accept && ftl_go) || (vld_busy_reg && !ld_fin);
    vrun_next = (cmd_accept && vec_go) || (vrun_reg && !run_fin);
    if (abort_req) begin
      vcmd_pend_next = 1'b0;
      vld_busy_next = 1'b0;
      vrun_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vcmd_pend_reg <= 1'b0;
      vld_busy_reg <= 1'b0;
      vrun_reg <= 1'b0;
      cmd_ready <= 1'b0;
      ld_start <= 1'b0;
      veng_start <= 1'b0;
    end else begin
      vcmd_pend_reg <= vcmd_pend_next;
      vld_busy_reg <= vld_busy_next;
      vrun_reg <= vrun_next;
      cmd_ready <= !abort_req && !vcmd_pend_next && !vld_busy_next && !vrun_next;
      ld_start <= cmd_accept && ftl_go;
      veng_start <= veng_load;
    end
  end

  always @(posedge clk) begin
    if (cmd_accept) begin
      vcmd_job_reg <= cmd_desc[`NH_HDR_JOB];
      vcmd_tok_reg <= {dec_status, dec_src, dec_vdet};
      ld_regions <= ftl_regions;
      ld_word <= w3[WADDR_W+2:3];
    end
  end

  assign vcmd_pend = vcmd_pend_reg;

  // -------------------------------------------------------------------------
  // Token delay line, aligned with the pipeline's stage registers
  // -------------------------------------------------------------------------
  reg [STAGES:1] tok_valid_reg;
  reg [7:0] tok_job_reg[1:STAGES];
  reg [TOK_W-1:0] tok_pay_reg[1:STAGES];
  integer st;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      tok_valid_reg <= {STAGES{1'b0}};
    end else begin
      tok_valid_reg <= {tok_valid_reg[STAGES-1:1], vtok_grant};
    end
  end

  always @(posedge clk) begin
    if (vtok_grant) begin
      tok_job_reg[1] <= vcmd_job_reg;
      tok_pay_reg[1] <= vcmd_tok_reg;
    end
    for (st = 2; st <= STAGES; st = st + 1) begin
      if (tok_valid_reg[st-1]) begin
        tok_job_reg[st] <= tok_job_reg[st-1];
        tok_pay_reg[st] <= tok_pay_reg[st-1];
      end
    end
  end

  // Stage 6: the token completes
  wire vtok_done = tok_valid_reg[STAGES] && !abort_req;
  wire [7:0] done_job = tok_job_reg[STAGES];
  wire [TOK_W-1:0] done_pay = tok_pay_reg[STAGES];
  wire [ST_W-1:0] done_status = done_pay[TOK_W-1-:ST_W];
  wire [FLT_W-1:0] done_src = done_pay[VDET_W+:FLT_W];
  wire [INFO_W-1:0] done_info = {{(INFO_W - VDET_W) {1'b0}}, done_pay[VDET_W-1:0]};

  // Events still to leave the fault port count too (quiesce waits for them).
  wire flt_pend;

  assign vcmd_active = vcmd_pend_reg || vld_busy_reg || vrun_reg || (|tok_valid_reg) || flt_pend;

  // -------------------------------------------------------------------------
  // Completion, busy and progress. A load completes at least 64 cycles after
  // its acceptance and the token before it six cycles after entry, so the
  // two never complete in one cycle and completions stay in command order;
  // a VEC is held alone until it completes, as a load is.
  // -------------------------------------------------------------------------
  reg [VCNT_W-1:0] vcnt_reg;
  reg [VCNT_W-1:0] vcnt_next;
  wire cmd_done = vtok_done || ld_fin || run_fin;

  always @* begin
    vcnt_next = vcnt_reg;
    if (cmd_accept && !cmd_done) begin
      vcnt_next = vcnt_reg + VCNT_ONE;
    end else if (cmd_done && !cmd_accept) begin
      vcnt_next = vcnt_reg - VCNT_ONE;
    end
    if (abort_req) begin
      vcnt_next = {VCNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vcnt_reg <= {VCNT_W{1'b0}};
      busy <= 1'b0;
      cpl_valid <= 1'b0;
      progress <= 1'b0;
    end else begin
      vcnt_reg <= vcnt_next;
      busy <= vcnt_next != {VCNT_W{1'b0}};
      cpl_valid <= cmd_done;
      progress <= cmd_done || (vrun_reg && veng_progress && !abort_req);
    end
  end

  always @(posedge clk) begin
    if (vtok_done) begin
      cpl_status <= done_status;
    end else if (ld_fin) begin
      cpl_status <= ld_poison ? `NH_ST_POISON : `NH_ST_OK;
    end else if (run_fin) begin
      cpl_status <= veng_status;
    end
  end

  // -------------------------------------------------------------------------
  // Fault events: parameter poison first; a VECTOR event (every token, a
  // poisoned load) that meets one is held for one cycle. VECTOR events are
  // at least two cycles apart and poison events at least NH_SPAD_RD_LAT
  // cycles apart, so the holding register never needs a second entry.
  // A partial poison event goes last: it waits in its own register for a
  // cycle without a parameter or VECTOR event. Those two sources leave a free
  // cycle in every eight (at most one in two plus one in five, and the one
  // held VECTOR event), and partial poison events are further apart than
  // that (one per ACC_C tile, whose reads start only after every earlier
  // tile has left the pipeline), so its register never needs a second entry
  // either. No event is dropped or merged: each leaves as its own event.
  // An abort stops the VECTOR events and new poison events; the events of
  // the abort's first cycles (at most one parameter, one partial and one
  // VEC event) leave in the same order, the VEC one last from its own
  // register, and quiesce waits for every register to be empty.
  // -------------------------------------------------------------------------
  wire run_pois = run_fin && (veng_status == `NH_ST_POISON);
  wire vev_valid = vtok_done || (ld_fin && ld_poison) || run_pois;
  wire [FLT_W-1:0] vev_src = vtok_done ? done_src : `NH_FLT_POISON;
  wire [7:0] vev_job = vtok_done ? done_job : vcmd_job_reg;
  wire [INFO_W-1:0] vev_pois_info = vrun_reg ? veng_pois_info : ld_pois_info;
  wire [INFO_W-1:0] vev_info = vtok_done ? done_info : vev_pois_info;
  reg vflt_pend_reg;
  reg vflt_pend_next;
  reg [FLT_W-1:0] vflt_src_reg;
  reg [7:0] vflt_job_reg;
  reg [INFO_W-1:0] vflt_info_reg;
  reg aflt_pend_reg;
  reg aflt_pend_next;
  reg [7:0] aflt_job_reg;
  reg [INFO_W-1:0] aflt_info_reg;
  // Poisoned operand response of the running VEC, kept until it completes:
  // the first one's byte address; an abort that drops the VEC raises it.
  reg vps_reg;
  reg [INFO_W-1:0] vps_info_reg;
  wire vps_hit = vrun_reg && vrsp_pois && !abort_req;
  // vrun_reg is cleared by the abort, so this holds in its first cycle only;
  // so does ld_ab_poison, for a table load (never held beside a VEC), whose
  // first poisoned image word is then taken into vps_info_reg.
  wire vab_first = abort_req && ((vrun_reg && vps_reg) || ld_ab_poison);
  reg vab_pend_reg;
  reg vab_pend_next;
  reg flt_valid_next;
  reg [FLT_W-1:0] flt_src_next;
  reg [7:0] flt_job_next;
  reg [INFO_W-1:0] flt_info_next;

  always @* begin
    flt_valid_next = 1'b0;
    flt_src_next = vev_src;
    flt_job_next = vev_job;
    flt_info_next = vev_info;
    vflt_pend_next = vflt_pend_reg;
    aflt_pend_next = aflt_pend_reg || aflt_valid;
    vab_pend_next = vab_pend_reg || vab_first;
    if (pflt_valid) begin
      flt_valid_next = 1'b1;
      flt_src_next = `NH_FLT_POISON;
      flt_job_next = pflt_job;
      flt_info_next = pflt_info;
      vflt_pend_next = vflt_pend_reg || vev_valid;
    end else if (vflt_pend_reg) begin
      flt_valid_next = 1'b1;
      flt_src_next = vflt_src_reg;
      flt_job_next = vflt_job_reg;
      flt_info_next = vflt_info_reg;
      vflt_pend_next = vev_valid;
    end else if (vev_valid) begin
      flt_valid_next = 1'b1;
    end else if (aflt_pend_reg) begin
      flt_valid_next = 1'b1;
      flt_src_next = `NH_FLT_POISON;
      flt_job_next = aflt_job_reg;
      flt_info_next = aflt_info_reg;
      aflt_pend_next = aflt_valid;
    end else if (aflt_valid) begin
      flt_valid_next = 1'b1;
      flt_src_next = `NH_FLT_POISON;
      flt_job_next = aflt_job;
      flt_info_next = aflt_info;
      aflt_pend_next = 1'b0;
    end else if (vab_pend_reg) begin
      flt_valid_next = 1'b1;
      flt_src_next = `NH_FLT_POISON;
      flt_job_next = vcmd_job_reg;
      flt_info_next = vps_info_reg;
      vab_pend_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flt_valid <= 1'b0;
      vflt_pend_reg <= 1'b0;
      aflt_pend_reg <= 1'b0;
      vab_pend_reg <= 1'b0;
      vps_reg <= 1'b0;
    end else begin
      flt_valid <= flt_valid_next;
      vflt_pend_reg <= vflt_pend_next;
      aflt_pend_reg <= aflt_pend_next;
      vab_pend_reg <= vab_pend_next;
      vps_reg <= vrun_reg && (vps_reg || vps_hit);
    end
  end

  // The first poisoned response's address, held through the abort's event
  // (no command is accepted while abort_req is high, and quiesce waits for
  // the event).
  always @(posedge clk) begin
    if (vps_hit && !vps_reg) begin
      vps_info_reg <= vrsp_pois_info;
    end else if (ld_ab_poison) begin
      vps_info_reg <= ld_pois_info;
    end
  end

  assign flt_pend = vflt_pend_reg || aflt_pend_reg || vab_pend_reg || pflt_valid || aflt_valid;

  always @(posedge clk) begin
    if (flt_valid_next) begin
      flt_src <= flt_src_next;
      flt_job <= flt_job_next;
      flt_info <= flt_info_next;
    end
  end

  always @(posedge clk) begin
    if (vev_valid) begin
      vflt_src_reg <= vev_src;
      vflt_job_reg <= vev_job;
      vflt_info_reg <= vev_info;
    end
  end

  always @(posedge clk) begin
    if (aflt_valid) begin
      aflt_job_reg <= aflt_job;
      aflt_info_reg <= aflt_info;
    end
  end

endmodule
