// nh_select: SELECT engine. Holds one SELECT-class command at a time (in
// issue order), checks its descriptor in the cycle after acceptance, runs it
// on the importance tables (nh_imptab: IMP_CLEAR, IMP_STORE, IMP_LOAD,
// IMP_ADD) or on the top-k selector (nh_topk: SELECT), completes it and
// raises its fault event (DESC with the opcode and cmd_tag, POISON with the
// scratchpad byte address; POISON also in the cycle after the abort's first
// when the abort drops a table command that had a poisoned response). The
// scratchpad lane is shared by the two units; only one of them has a
// command. The attention sequencer's importance streams go to the tables.
// Latency: acceptance to dispatch 2 cycles; a failed check completes 3
// cycles after acceptance; unit completion to cpl_valid 1 cycle.
// Handshakes: engine issue port (cmd_ready from registers, cpl_valid pulse),
// abort_req/quiesced; scratchpad lane with the request valid gated by
// abort_req; fault event pulses.
`include "nh_defs.vh"

module nh_select #(
    parameter integer SEL_CMPS   = 8,
    parameter integer MAX_TOKENS = 4096,
    parameter integer MAX_HEADS  = 16,
    parameter integer SPAD_KB    = 512,
    // Derived
    parameter integer WADDR_W    = $clog2(SPAD_KB * 128),
    parameter integer TI_W       = $clog2(MAX_TOKENS / 2),
    parameter integer HI_W       = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Engine issue port
    input  wire                      cmd_valid,
    output wire                      cmd_ready,
    input  wire [    `NH_DESC_W-1:0] cmd_desc,
    input  wire [               3:0] cmd_tag,
    output reg                       cpl_valid,
    output reg  [      `NH_ST_W-1:0] cpl_status,
    output wire                      busy,
    output reg                       progress,
    input  wire                      abort_req,
    output reg                       quiesced,
    // Job start and keep-list slot registers
    input  wire                      job_begin,
    input  wire [WADDR_W+2:0]        kl_base,
    input  wire [               4:0] kl_shift,
    // Scratchpad client lane
    output wire                      sel_req_valid,
    input  wire                      sel_req_ready,
    output wire                      sel_req_write,
    output wire [       WADDR_W-1:0] sel_req_addr,
    output wire [              63:0] sel_req_wdata,
    output wire [               7:0] sel_req_wmask,
    input  wire                      sel_rsp_valid,
    input  wire [              63:0] sel_rsp_rdata,
    input  wire                      sel_rsp_poison,
    // Importance update streams (attention sequencer)
    input  wire                      imp_tok_valid,
    output wire                      imp_tok_ready,
    input  wire [          TI_W-1:0] imp_tok_pair,
    input  wire [               1:0] imp_tok_mask,
    input  wire [              63:0] imp_tok_data,
    input  wire                      imp_head_valid,
    output wire                      imp_head_ready,
    input  wire [          HI_W-1:0] imp_head_index,
    input  wire [              31:0] imp_head_data,
    input  wire                      imp_layer_done,
    output wire                      imp_cleared,
    // Fault event port
    output reg                       flt_valid,
    output reg  [     `NH_FLT_W-1:0] flt_src,
    output reg  [               7:0] flt_job,
    output reg  [`NH_FLT_INFO_W-1:0] flt_info
);

  localparam integer BADDR_W = WADDR_W + 3;
  localparam integer WORDS = (MAX_TOKENS + MAX_HEADS) / SEL_CMPS;
  localparam integer WA_W = $clog2(WORDS);
  localparam integer SAMPLES = (2 * SEL_CMPS > 8) ? 2 * SEL_CMPS : 8;
  localparam integer TOKENS_I = MAX_TOKENS;
  localparam [16:0] TOK_MAX = TOKENS_I[16:0];
  localparam integer HEADS_I = MAX_HEADS;
  localparam [16:0] HEAD_MAX = HEADS_I[16:0];
  // Table command codes of nh_imptab
  localparam [1:0] OP_CLEAR = 2'd0;
  localparam [1:0] OP_STORE = 2'd1;
  localparam [1:0] OP_LOAD = 2'd2;
  localparam [1:0] OP_ADD = 2'd3;
  // States
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_CHECK = 3'd1;
  localparam [2:0] S_GO = 3'd2;
  localparam [2:0] S_RUN = 3'd3;
  localparam [2:0] S_FAIL = 3'd4;
  localparam [3:0] FAIL_HOLD = 4'd8;

  generate
    if (WADDR_W != $clog2(
            SPAD_KB * 128
        ) || TI_W != $clog2(
            MAX_TOKENS / 2
        ) || MAX_TOKENS > 65536) begin : g_bad_params
      $fatal(1, "nh_select: derived widths do not match their formulas");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Held command
  // -------------------------------------------------------------------------
  reg [2:0] st_reg;
  reg [2:0] st_next;
  reg [`NH_DESC_W-1:0] desc_reg;
  reg [3:0] tag_reg;

  // After a failed command the engine accepts nothing for FAIL_HOLD cycles:
  // an abort answering the failure's fault event (flt_abort within 6 cycles
  // of the event, abort_req one cycle later) then drops the next command
  // before it runs, as it drops every command of an aborted job.
  reg [3:0] hold_reg;
  assign cmd_ready = (st_reg == S_IDLE) && !abort_req && (hold_reg == 4'd0);
  assign busy = (st_reg != S_IDLE);
  wire accept = cmd_valid && cmd_ready;

  always @(posedge clk) begin
    if (accept) begin
      desc_reg <= cmd_desc;
      tag_reg <= cmd_tag;
    end
  end

  wire [31:0] w0 = desc_reg[`NH_DW(0)];
  wire [31:0] w1 = desc_reg[`NH_DW(1)];
  wire [31:0] w2 = desc_reg[`NH_DW(2)];
  wire [31:0] w3 = desc_reg[`NH_DW(3)];
  wire [31:0] w4 = desc_reg[`NH_DW(4)];
  wire [7:0] opcode = w0[`NH_HDR_OPCODE];
  wire op_sel = (opcode == `NH_OP_SELECT);
  wire op_clr = (opcode == `NH_OP_IMP_CLEAR);
  wire op_st = (opcode == `NH_OP_IMP_STORE);
  wire op_ld = (opcode == `NH_OP_IMP_LOAD);
  wire op_add = (opcode == `NH_OP_IMP_ADD);
  wire kl_en = w1[`NH_HDR_KL_EN];
  wire rsvd_w3up = |desc_reg[`NH_DESC_W-1:3*32];
  wire rsvd_w4up = |desc_reg[`NH_DESC_W-1:4*32];
  wire rsvd_w5up = |desc_reg[`NH_DESC_W-1:5*32];

  // Table state from the units
  wire [15:0] tab_tokens;
  wire [7:0] tab_heads;
  wire [7:0] tab_warmup;
  wire [7:0] tab_layers;
  wire [16:0] tok_cand;
  wire [4:0] head_cand;
  wire cleared = imp_cleared;

  // Field checks (the unit page lists them)
  wire [15:0] sel_k = w2[`NH_SEL_K];
  wire sel_src = w2[`NH_SEL_SRC];
  wire sel_mass = w2[`NH_SEL_MASS];
  wire [16:0] sel_p = w3[`NH_SEL_P];
  // MASS: P in 1..65536, w3 bits 31:17 zero; otherwise w3 zero
  wire bad_p = (sel_p == 17'd0) || (sel_p > `NH_SEL_P_ONE) || (|w3[31:17]);
  wire bad_w3 = sel_mass ? bad_p : (|w3);
  wire [15:0] clr_t = w2[`NH_IMPC_TOKENS];
  wire [7:0] clr_h = w2[`NH_IMPC_HEADS];
  wire [15:0] add_first = w4[`NH_IMPA_FIRST];
  wire [15:0] add_count = w4[`NH_IMPA_COUNT];
  wire [16:0] add_end = {1'b0, add_first} + {1'b0, add_count};
  wire add_src = w2[`NH_SEL_SRC];
  wire slot_bits = w1[`NH_HDR_KL_TOKENS] | w1[`NH_HDR_KL_HEADS];
  wire bad_sel = !kl_en || (sel_k == 16'd0) || (|w2[31:18]) || bad_w3 || rsvd_w4up ||
      !cleared;
  wire bad_clr = kl_en || (clr_t == 16'd0) || ({1'b0, clr_t} > TOK_MAX) ||
      (clr_h == 8'd0) || ({9'd0, clr_h} > HEAD_MAX) || rsvd_w3up;
  wire bad_stld = kl_en || (|w2) || (|w3[2:0]) || rsvd_w4up || (op_st && !cleared);
  wire bad_add = kl_en || (|w2[31:17]) || (|w2[15:0]) || (|w3[1:0]) ||
      (add_count == 16'd0) || (add_end > (add_src ? HEAD_MAX : TOK_MAX)) || rsvd_w5up ||
      !cleared;
  wire chk_err = slot_bits || (op_sel && bad_sel) || (op_clr && bad_clr) ||
      ((op_st || op_ld) && bad_stld) || (op_add && bad_add);

  // -------------------------------------------------------------------------
  // State machine
  // -------------------------------------------------------------------------
  wire imp_done;
  wire [`NH_ST_W-1:0] imp_status;
  wire [BADDR_W-1:0] imp_poison_addr;
  wire imp_pois_seen;
  wire topk_done;

  always @* begin
    st_next = st_reg;
    case (st_reg)
      S_IDLE: if (accept) st_next = S_CHECK;
      S_CHECK: st_next = chk_err ? S_FAIL : S_GO;
      S_GO: st_next = S_RUN;
      S_RUN: if (imp_done || topk_done) st_next = S_IDLE;
      default: st_next = S_IDLE;
    endcase
    if (abort_req) begin
      st_next = S_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      st_reg <= S_IDLE;
    end else begin
      st_reg <= st_next;
    end
  end

  // Dispatch in S_GO
  wire go = (st_reg == S_GO) && !abort_req;
  wire imp_start = go && !op_sel;
  wire topk_start = go && op_sel;
  reg [1:0] imp_op;
  always @* begin
    imp_op = OP_ADD;
    if (op_clr) begin
      imp_op = OP_CLEAR;
    end else if (op_st) begin
      imp_op = OP_STORE;
    end else if (op_ld) begin
      imp_op = OP_LOAD;
    end
  end

  // Keep-all for a select: warm-up not done, or (top-k) k at least the
  // candidates; a mass select with k at least the candidates keeps n*
  wire [16:0] c_sel = sel_src ? {12'd0, head_cand} : tok_cand;
  wire keep_all = (tab_layers < tab_warmup) || (!sel_mass && ({1'b0, sel_k} >= c_sel));
  // Slot word address: KL_BASE + (KL_SLOT << KL_SHIFT), wrapping
  wire [BADDR_W+15:0] slot_off = {{BADDR_W + 12{1'b0}}, w1[`NH_HDR_KL_SLOT]} << kl_shift;
  wire [BADDR_W-1:0] slot_byte = kl_base + slot_off[BADDR_W-1:0];
  wire [WADDR_W-1:0] slot_word = slot_byte[BADDR_W-1:3];

  // -------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------
  wire imp_req_valid;
  wire imp_req_write;
  wire [WADDR_W-1:0] imp_req_addr;
  wire [63:0] imp_req_wdata;
  wire topk_req_valid;
  wire [WADDR_W-1:0] topk_req_addr;
  wire [63:0] topk_req_wdata;
  wire [7:0] topk_req_wmask;
  wire own_req;
  wire own;
  wire sel_rd_en;
  wire [WA_W-1:0] sel_rd_addr;
  wire [SEL_CMPS*32-1:0] ram_rd_data;
  wire np_wr;
  wire np_head;
  wire [WA_W-1:0] np_word;
  wire [SEL_CMPS-1:0] np_bits;
  wire cnt_wr;
  wire cnt_head;
  wire [16:0] cnt;
  wire [MAX_TOKENS-1:0] tok_np;
  wire [MAX_HEADS-1:0] head_np;
  wire imp_idle;
  wire imp_progress;
  wire topk_idle;
  wire topk_progress;

  nh_imptab #(
      .SEL_CMPS  (SEL_CMPS),
      .MAX_TOKENS(MAX_TOKENS),
      .MAX_HEADS (MAX_HEADS),
      .SPAD_KB   (SPAD_KB)
  ) u_imptab (
      .clk            (clk),
      .rst            (rst),
      .imp_tok_valid  (imp_tok_valid),
      .imp_tok_ready  (imp_tok_ready),
      .imp_tok_pair   (imp_tok_pair),
      .imp_tok_mask   (imp_tok_mask),
      .imp_tok_data   (imp_tok_data),
      .imp_head_valid (imp_head_valid),
      .imp_head_ready (imp_head_ready),
      .imp_head_index (imp_head_index),
      .imp_head_data  (imp_head_data),
      .imp_layer_done (imp_layer_done),
      .imp_cleared    (imp_cleared),
      .job_begin      (job_begin),
      .abort_req      (abort_req),
      .cmd_start      (imp_start),
      .cmd_op         (imp_op),
      .cmd_tokens     (clr_t),
      .cmd_heads      (clr_h),
      .cmd_warmup     (w2[`NH_IMPC_WARMUP]),
      .cmd_addr       (w3[BADDR_W-1:0]),
      .cmd_src        (add_src),
      .cmd_first      (add_first),
      .cmd_count      (add_count),
      .cmd_done       (imp_done),
      .cmd_status     (imp_status),
      .cmd_poison_addr(imp_poison_addr),
      .cmd_pois_seen  (imp_pois_seen),
      .sp_req_valid   (imp_req_valid),
      .sp_req_ready   (sel_req_ready && imp_req_valid),
      .sp_req_write   (imp_req_write),
      .sp_req_addr    (imp_req_addr),
      .sp_req_wdata   (imp_req_wdata),
      .sp_rsp_valid   (sel_rsp_valid),
      .sp_rsp_rdata   (sel_rsp_rdata),
      .sp_rsp_poison  (sel_rsp_poison),
      .sel_own_req    (own_req),
      .sel_own        (own),
      .sel_rd_en      (sel_rd_en),
      .sel_rd_addr    (sel_rd_addr),
      .ram_rd_data    (ram_rd_data),
      .sel_np_wr      (np_wr),
      .sel_np_head    (np_head),
      .sel_np_word    (np_word),
      .sel_np_bits    (np_bits),
      .sel_cnt_wr     (cnt_wr),
      .sel_cnt_head   (cnt_head),
      .sel_cnt        (cnt),
      .tok_np         (tok_np),
      .head_np        (head_np),
      .tab_tokens     (tab_tokens),
      .tab_heads      (tab_heads),
      .tab_warmup     (tab_warmup),
      .tab_layers     (tab_layers),
      .tok_cand       (tok_cand),
      .head_cand      (head_cand),
      .idle           (imp_idle),
      .progress       (imp_progress)
  );

  nh_topk #(
      .SEL_CMPS  (SEL_CMPS),
      .MAX_TOKENS(MAX_TOKENS),
      .MAX_HEADS (MAX_HEADS),
      .SAMPLES   (SAMPLES),
      .WADDR_W   (WADDR_W)
  ) u_topk (
      .clk      (clk),
      .rst      (rst),
      .abort_req(abort_req),
      .start    (topk_start),
      .src_heads(sel_src),
      .k        (sel_k),
      .keep_all (keep_all),
      .mass     (sel_mass),
      .p        (sel_p),
      .tokens   (tab_tokens),
      .heads    (tab_heads),
      .cand     (c_sel),
      .slot_word(slot_word),
      .done     (topk_done),
      .own_req  (own_req),
      .own      (own),
      .rd_en    (sel_rd_en),
      .rd_addr  (sel_rd_addr),
      .rd_data  (ram_rd_data),
      .tok_np   (tok_np),
      .head_np  (head_np),
      .np_wr    (np_wr),
      .np_head  (np_head),
      .np_word  (np_word),
      .np_bits  (np_bits),
      .cnt_wr   (cnt_wr),
      .cnt_head (cnt_head),
      .cnt      (cnt),
      .req_valid(topk_req_valid),
      .req_ready(sel_req_ready && topk_req_valid),
      .req_addr (topk_req_addr),
      .req_wdata(topk_req_wdata),
      .req_wmask(topk_req_wmask),
      .idle     (topk_idle),
      .progress (topk_progress)
  );

  // Scratchpad lane: the unit with a request (never both)
  assign sel_req_valid = (imp_req_valid || topk_req_valid) && !abort_req;
  assign sel_req_write = topk_req_valid || imp_req_write;
  assign sel_req_addr = topk_req_valid ? topk_req_addr : imp_req_addr;
  assign sel_req_wdata = topk_req_valid ? topk_req_wdata : imp_req_wdata;
  assign sel_req_wmask = topk_req_valid ? topk_req_wmask : 8'hFF;

  // -------------------------------------------------------------------------
  // Completion, fault event, status outputs
  // -------------------------------------------------------------------------
  wire fail_cpl = (st_reg == S_FAIL) && !abort_req;
  wire unit_cpl = (st_reg == S_RUN) && (imp_done || topk_done) && !abort_req;
  wire [`NH_ST_W-1:0] unit_status = topk_done ? `NH_ST_OK : imp_status;
  // A table command dropped by the abort raises the POISON event of a
  // poisoned response taken before it (its completion, which would have
  // raised it, is dropped). S_RUN with abort_req holds in the abort's first
  // cycle only; imp_pois_seen was cleared when this command started.
  wire ab_pois = abort_req && (st_reg == S_RUN) && !op_sel && imp_pois_seen;

  always @(posedge clk) begin
    if (rst) begin
      cpl_valid <= 1'b0;
      flt_valid <= 1'b0;
      progress <= 1'b0;
      quiesced <= 1'b0;
    end else begin
      cpl_valid <= fail_cpl || unit_cpl;
      flt_valid <= fail_cpl || (unit_cpl && (unit_status != `NH_ST_OK)) || ab_pois;
      progress <= imp_progress || topk_progress || accept;
      // Not before the abort's POISON event has left the port
      quiesced <= abort_req && imp_idle && topk_idle && !ab_pois;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      hold_reg <= 4'd0;
    end else if (fail_cpl || (unit_cpl && (unit_status != `NH_ST_OK))) begin
      hold_reg <= FAIL_HOLD;
    end else if (hold_reg != 4'd0) begin
      hold_reg <= hold_reg - 4'd1;
    end
  end

  always @(posedge clk) begin
    if (fail_cpl || unit_cpl) begin
      cpl_status <= fail_cpl ? `NH_ST_DESC_ERR : unit_status;
    end
  end

  always @(posedge clk) begin
    if (fail_cpl || unit_cpl || ab_pois) begin
      flt_job <= w0[`NH_HDR_JOB];
      if (ab_pois || (!fail_cpl && (unit_status == `NH_ST_POISON))) begin
        flt_src <= `NH_FLT_POISON;
        flt_info <= {{`NH_FLT_INFO_W - BADDR_W{1'b0}}, imp_poison_addr};
      end else begin
        flt_src <= `NH_FLT_DESC;
        flt_info <= {{`NH_FLT_INFO_W - 12{1'b0}}, tag_reg, opcode};
      end
    end
  end

  wire unused_bits = (^w0) ^ (^w1) ^ (^w3) ^ (^tab_heads) ^ (^slot_byte[2:0]) ^ (^slot_off[BADDR_W+15:BADDR_W]);

endmodule
