// nh_imptab: importance tables of the SELECT engine. One table RAM of
// SEL_CMPS x 32-bit words (token scores from word 0, head scores from word
// MAX_TOKENS/SEL_CMPS) with the update pipeline for the attention streams
// and IMP_ADD (nh_imp_ram, nh_imp_upd); not-pruned bits, counts T, H, W, L,
// candidate counts and the cleared flag in flops (nh_imp_fields); here the
// table commands IMP_CLEAR, IMP_STORE, IMP_LOAD and IMP_ADD (one at a time,
// started by the engine top) with their scratchpad requests, and the
// selector's port (RAM reads and not-pruned bit writes while it owns it).
// Latency: IMP_CLEAR WORDS + 2 cycles; IMP_STORE about 2 + MAX_TOKENS/64 +
// (MAX_TOKENS + MAX_HEADS)/2 granted words; IMP_LOAD the header round trip
// plus one word per cycle; IMP_ADD one value per cycle. RAM ownership moves
// to the engine only when the update pipeline is empty.
// Handshakes: cmd_start pulse, cmd_done pulse with cmd_status; scratchpad
// client lane (requests from flops, c_req_ready captured in flops);
// selector: sel_own_req level, sel_own level when granted.
`include "nh_defs.vh"

module nh_imptab #(
    parameter integer SEL_CMPS   = 8,
    parameter integer MAX_TOKENS = 4096,
    parameter integer MAX_HEADS  = 16,
    parameter integer SPAD_KB    = 512,
    // Derived
    parameter integer WORDS      = (MAX_TOKENS + MAX_HEADS) / SEL_CMPS,
    parameter integer WA_W       = $clog2(WORDS),
    parameter integer TI_W       = $clog2(MAX_TOKENS / 2),
    parameter integer HI_W       = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1,
    parameter integer WADDR_W    = $clog2(SPAD_KB * 128),
    parameter integer BADDR_W    = WADDR_W + 3
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // Attention sequencer streams
    input  wire                       imp_tok_valid,
    output wire                       imp_tok_ready,
    input  wire [           TI_W-1:0] imp_tok_pair,
    input  wire [                1:0] imp_tok_mask,
    input  wire [               63:0] imp_tok_data,
    input  wire                       imp_head_valid,
    output wire                       imp_head_ready,
    input  wire [           HI_W-1:0] imp_head_index,
    input  wire [               31:0] imp_head_data,
    input  wire                       imp_layer_done,
    output wire                       imp_cleared,
    // Job start (clears the cleared flag) and abort
    input  wire                       job_begin,
    input  wire                       abort_req,
    // Table command from the engine top (fields checked there)
    input  wire                       cmd_start,
    input  wire [                1:0] cmd_op,
    input  wire [               15:0] cmd_tokens,
    input  wire [                7:0] cmd_heads,
    input  wire [                7:0] cmd_warmup,
    input  wire [        BADDR_W-1:0] cmd_addr,
    input  wire                       cmd_src,
    input  wire [               15:0] cmd_first,
    input  wire [               15:0] cmd_count,
    output reg                        cmd_done,
    output reg  [       `NH_ST_W-1:0] cmd_status,
    output reg  [        BADDR_W-1:0] cmd_poison_addr,
    // A read response of the command was poisoned (before any abort)
    output reg                        cmd_pois_seen,
    // Scratchpad client lane (granted to this unit by the engine top)
    output reg                        sp_req_valid,
    input  wire                       sp_req_ready,
    output reg                        sp_req_write,
    output reg  [        WADDR_W-1:0] sp_req_addr,
    output reg  [               63:0] sp_req_wdata,
    input  wire                       sp_rsp_valid,
    input  wire [               63:0] sp_rsp_rdata,
    input  wire                       sp_rsp_poison,
    // Selector port
    input  wire                       sel_own_req,
    output wire                       sel_own,
    input  wire                       sel_rd_en,
    input  wire [           WA_W-1:0] sel_rd_addr,
    output wire [SEL_CMPS*32-1:0]     ram_rd_data,
    input  wire                       sel_np_wr,
    input  wire                       sel_np_head,
    input  wire [           WA_W-1:0] sel_np_word,
    input  wire [       SEL_CMPS-1:0] sel_np_bits,
    input  wire                       sel_cnt_wr,
    input  wire                       sel_cnt_head,
    input  wire [               16:0] sel_cnt,
    // Table state
    output wire [     MAX_TOKENS-1:0] tok_np,
    output wire [      MAX_HEADS-1:0] head_np,
    output wire [               15:0] tab_tokens,
    output wire [                7:0] tab_heads,
    output wire [                7:0] tab_warmup,
    output wire [                7:0] tab_layers,
    output wire [               16:0] tok_cand,
    output wire [                4:0] head_cand,
    // Engine state: idle (quiesce), progress
    output wire                       idle,
    output wire                       progress
);

  localparam integer DW = SEL_CMPS * 32;
  localparam integer SPW = SEL_CMPS / 2;  // scratchpad words per RAM word
  localparam integer SUB_W = (SPW > 1) ? $clog2(SPW) : 1;
  localparam integer TW = MAX_TOKENS / SEL_CMPS;  // token words
  localparam integer HW = MAX_HEADS / SEL_CMPS;  // head words
  localparam integer TBW = MAX_TOKENS / 64;  // image words of token bits
  localparam integer IMG_W = 2 + TBW + MAX_HEADS / 2 + MAX_TOKENS / 2;
  localparam integer IX_W = $clog2(IMG_W + 1);
  localparam integer EI_W = $clog2(MAX_TOKENS + MAX_HEADS);
  localparam integer ADD_DEPTH = 8;
  localparam integer OUT_W = $clog2(ADD_DEPTH + 1);
  // Table command codes (cmd_op)
  localparam [1:0] OP_CLEAR = 2'd0;
  localparam [1:0] OP_STORE = 2'd1;
  localparam [1:0] OP_LOAD = 2'd2;
  localparam [1:0] OP_ADD = 2'd3;
  // States
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CLEAR = 3'd1;
  localparam [2:0] ST_STORE = 3'd2;
  localparam [2:0] ST_LHDR = 3'd3;
  localparam [2:0] ST_LBODY = 3'd4;
  localparam [2:0] ST_ADD = 3'd5;
  localparam [2:0] ST_DRAIN = 3'd6;
  // Sized constants of the walks
  localparam integer IX_0_I = 0;
  localparam [IX_W-1:0] IX_0 = IX_0_I[IX_W-1:0];
  localparam integer IX_1_I = 1;
  localparam [IX_W-1:0] IX_1 = IX_1_I[IX_W-1:0];
  localparam integer IX_2_I = 2;
  localparam [IX_W-1:0] IX_2 = IX_2_I[IX_W-1:0];
  localparam integer IX_SCORE0_I = 2 + TBW;
  localparam [IX_W-1:0] IX_SCORE0 = IX_SCORE0_I[IX_W-1:0];
  localparam integer IX_IMG_I = IMG_W;
  localparam [IX_W-1:0] IX_IMG = IX_IMG_I[IX_W-1:0];
  localparam integer IX_IMG_LAST_I = IMG_W - 1;
  localparam [IX_W-1:0] IX_IMG_LAST = IX_IMG_LAST_I[IX_W-1:0];
  localparam integer CNT_WORDS_I = WORDS;
  localparam [WA_W:0] CNT_WORDS = CNT_WORDS_I[WA_W:0];
  localparam integer CNT_LAST_I = WORDS - 1;
  localparam [WA_W:0] CNT_LAST = CNT_LAST_I[WA_W:0];
  localparam integer CNT_HW_I = HW;
  localparam [WA_W:0] CNT_HW = CNT_HW_I[WA_W:0];
  localparam integer CNT_TW_I = TW;
  localparam [WA_W:0] CNT_TW = CNT_TW_I[WA_W:0];
  localparam integer SUB_LAST_I = SPW - 1;
  localparam [SUB_W-1:0] SUB_LAST = SUB_LAST_I[SUB_W-1:0];
  localparam integer OUT_0_I = 0;
  localparam [OUT_W-1:0] OUT_0 = OUT_0_I[OUT_W-1:0];
  localparam integer OUT_1_I = 1;
  localparam [OUT_W-1:0] OUT_1 = OUT_1_I[OUT_W-1:0];
  localparam integer OUT_MAX_I = ADD_DEPTH;
  localparam [OUT_W-1:0] OUT_MAX = OUT_MAX_I[OUT_W-1:0];
  localparam integer OUT_ROOM_I = ADD_DEPTH;
  localparam [OUT_W:0] OUT_ROOM = OUT_ROOM_I[OUT_W:0];
  localparam integer T_MAX_I = MAX_TOKENS;
  localparam [15:0] T_MAX = T_MAX_I[15:0];
  localparam integer H_MAX_I = MAX_HEADS;
  localparam [7:0] H_MAX = H_MAX_I[7:0];
  localparam integer TBI_W = $clog2(TBW + 1);
  localparam integer E_HEAD0_I = MAX_TOKENS;
  localparam [16:0] E_HEAD0 = E_HEAD0_I[16:0];

  generate
    if (MAX_TOKENS % 64 != 0 || MAX_HEADS > 16 || MAX_TOKENS > 65536 || WADDR_W != $clog2(
            SPAD_KB * 128
        ) || BADDR_W != WADDR_W + 3) begin : g_bad_params
      $fatal(1, "nh_imptab: MAX_TOKENS a multiple of 64 up to 65536, MAX_HEADS up to 16");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // State registers
  // -------------------------------------------------------------------------
  reg [2:0] st_reg;
  reg [2:0] st_next;
  reg [`NH_ST_W-1:0] status_reg;
  reg [WA_W:0] cnt_reg;  // clear walk, store RAM read counter
  reg [IX_W-1:0] idx_reg;  // image word issued (store, load), add words issued
  reg [IX_W-1:0] ridx_reg;  // image word (load) or value word (add) answered
  reg [OUT_W-1:0] out_reg;  // scratchpad reads without a response
  reg [BADDR_W-1:0] base_reg;  // command scratchpad byte address
  reg [16:0] left_reg;  // IMP_ADD values left
  reg [EI_W-1:0] entry_reg;  // IMP_ADD next entry
  reg half_reg;  // IMP_ADD half of the head word
  reg [16:0] nwords_reg;  // IMP_ADD words to read
  reg fail_reg;
  reg [1:0] cmd_op_reg;

  wire upd_idle;
  wire upd_wrote;
  wire eng_own;
  wire eng_access;

  // -------------------------------------------------------------------------
  // Table RAM, its ownership and the update pipeline
  // -------------------------------------------------------------------------
  // The engine needs the RAM for a clear, store or load walk and for the
  // selector; it gets it once the update pipeline is empty.
  wire eng_need = sel_own_req || (st_reg == ST_CLEAR) || (st_reg == ST_STORE) ||
      (st_reg == ST_LHDR) || (st_reg == ST_LBODY);
  wire add_valid;
  wire add_ready;
  wire [31:0] add_data;
  wire st_rd;
  wire [WA_W:0] st_rd_word;
  wire ld_wr;
  wire [WA_W:0] ld_wr_word;
  reg [DW-1:0] abuf_next;

  nh_imp_ram #(
      .SEL_CMPS  (SEL_CMPS),
      .MAX_TOKENS(MAX_TOKENS),
      .MAX_HEADS (MAX_HEADS),
      .WORDS     (WORDS),
      .WA_W      (WA_W),
      .TI_W      (TI_W),
      .HI_W      (HI_W),
      .EI_W      (EI_W)
  ) u_tab_ram (
      .clk           (clk),
      .rst           (rst),
      .imp_tok_valid (imp_tok_valid),
      .imp_tok_ready (imp_tok_ready),
      .imp_tok_pair  (imp_tok_pair),
      .imp_tok_mask  (imp_tok_mask),
      .imp_tok_data  (imp_tok_data),
      .imp_head_valid(imp_head_valid),
      .imp_head_ready(imp_head_ready),
      .imp_head_index(imp_head_index),
      .imp_head_data (imp_head_data),
      .add_valid     (add_valid),
      .add_ready     (add_ready),
      .add_entry     (entry_reg),
      .add_data      (add_data),
      .upd_idle      (upd_idle),
      .upd_wrote     (upd_wrote),
      .eng_need      (eng_need),
      .sel_own_req   (sel_own_req),
      .sel_own       (sel_own),
      .own           (eng_own),
      .sel_rd_en     (sel_rd_en),
      .sel_rd_addr   (sel_rd_addr),
      .st_rd         (st_rd),
      .st_rd_addr    (st_rd_word[WA_W-1:0]),
      .clr_wr        (st_reg == ST_CLEAR),
      .clr_addr      (cnt_reg[WA_W-1:0]),
      .ld_wr         (ld_wr),
      .ld_wr_addr    (ld_wr_word[WA_W-1:0]),
      .ld_wr_data    (abuf_next),
      .ram_rd_data   (ram_rd_data),
      .eng_access    (eng_access)
  );

  // IMP_ADD response buffer: {poison, word}; reads are issued only with room
  // for their responses (outstanding + buffered below its depth).
  wire af_valid;
  wire af_ready;
  wire [64:0] af_data;
  wire [OUT_W-1:0] af_count;
  wire unused_af_s_ready;

  nh_fifo_flop #(
      .W    (65),
      .DEPTH(ADD_DEPTH)
  ) u_add_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(sp_rsp_valid && (st_reg == ST_ADD)),
      .s_ready(unused_af_s_ready),
      .s_data ({sp_rsp_poison, sp_rsp_rdata}),
      .m_valid(af_valid),
      .m_ready(af_ready),
      .m_data (af_data),
      .count  (af_count)
  );

  wire af_poison = af_data[64];
  assign add_data = half_reg ? af_data[63:32] : af_data[31:0];
  assign add_valid = (st_reg == ST_ADD) && !fail_reg && af_valid && !af_poison &&
      (left_reg != 17'd0) && !abort_req;
  wire add_take = add_valid && add_ready;
  // The buffered word leaves after its upper value, after the last value,
  // or when the command has failed.
  assign af_ready = (add_take && (half_reg || (left_reg == 17'd1))) ||
      (af_valid && (fail_reg || af_poison || abort_req || (st_reg != ST_ADD)));

  // -------------------------------------------------------------------------
  // Scratchpad request issue
  // -------------------------------------------------------------------------
  wire req_free = !sp_req_valid || sp_req_ready;
  wire req_granted = sp_req_valid && sp_req_ready;
  wire [WADDR_W-1:0] base_word = base_reg[BADDR_W-1:3];

  // Store: next image word, from the flops or from the score buffer
  reg [DW-1:0] sbuf_reg;
  reg sbuf_valid_reg;
  reg rd_pend_reg;
  reg [SUB_W-1:0] sub_reg;
  wire st_scores = (idx_reg >= IX_SCORE0);
  wire [IX_W-1:0] tb_idx = idx_reg - IX_2;
  reg [63:0] st_word;
  always @* begin
    st_word = sbuf_reg[sub_reg*64+:64];
    if (idx_reg == IX_0) begin
      st_word = {24'd0, tab_layers, tab_warmup, tab_heads, tab_tokens};
    end else if (idx_reg == IX_1) begin
      st_word = {{64 - MAX_HEADS{1'b0}}, head_np};
    end else if (!st_scores) begin
      st_word = tok_np[tb_idx[TBI_W-1:0]*64+:64];
    end
  end
  wire st_word_ok = !st_scores || sbuf_valid_reg;
  wire st_issue = (st_reg == ST_STORE) && eng_own && req_free &&
      (idx_reg != IX_IMG) && st_word_ok && !abort_req;

  // Load: header alone, then the body back to back
  wire ld_issue = req_free && !fail_reg && !abort_req && (out_reg != OUT_MAX) &&
      (((st_reg == ST_LHDR) && eng_own && (idx_reg == IX_0)) ||
       ((st_reg == ST_LBODY) && (idx_reg != IX_IMG)));
  // Add: words while responses have room
  wire add_room = ({1'b0, out_reg} + {1'b0, af_count}) < OUT_ROOM;
  wire ad_issue = (st_reg == ST_ADD) && req_free && !fail_reg && !abort_req && add_room &&
      ({{17 - IX_W{1'b0}}, idx_reg} != nwords_reg);

  always @(posedge clk) begin
    if (rst) begin
      sp_req_valid <= 1'b0;
    end else if (abort_req) begin
      sp_req_valid <= 1'b0;
    end else if (req_free) begin
      sp_req_valid <= st_issue || ld_issue || ad_issue;
    end
  end

  always @(posedge clk) begin
    if (req_free && (st_issue || ld_issue || ad_issue)) begin
      sp_req_write <= st_issue;
      sp_req_addr <= base_word + {{WADDR_W - IX_W{1'b0}}, idx_reg};
      sp_req_wdata <= st_word;
    end
  end

  // Outstanding reads
  wire rd_granted = req_granted && !sp_req_write;
  always @(posedge clk) begin
    if (rst) begin
      out_reg <= {OUT_W{1'b0}};
    end else begin
      out_reg <= out_reg + (rd_granted ? OUT_1 : OUT_0) - (sp_rsp_valid ? OUT_1 : OUT_0);
    end
  end

  // -------------------------------------------------------------------------
  // Store: score words read from the RAM, head words first
  // -------------------------------------------------------------------------
  assign st_rd = (st_reg == ST_STORE) && eng_own && !sbuf_valid_reg && !rd_pend_reg &&
      (cnt_reg != CNT_WORDS);
  assign st_rd_word = (cnt_reg < CNT_HW) ? (cnt_reg + CNT_TW) :
      (cnt_reg - CNT_HW);
  wire st_take = st_issue && st_scores;

  always @(posedge clk) begin
    if (rst) begin
      sbuf_valid_reg <= 1'b0;
      rd_pend_reg <= 1'b0;
    end else begin
      rd_pend_reg <= st_rd;
      if (rd_pend_reg) begin
        sbuf_valid_reg <= 1'b1;
      end else if (st_take && (sub_reg == SUB_LAST)) begin
        sbuf_valid_reg <= 1'b0;
      end
      if (st_reg != ST_STORE) begin
        sbuf_valid_reg <= 1'b0;
        rd_pend_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_pend_reg) begin
      sbuf_reg <= ram_rd_data;
    end
  end

  // -------------------------------------------------------------------------
  // Load: responses in order
  // -------------------------------------------------------------------------
  wire ld_rsp = sp_rsp_valid && ((st_reg == ST_LHDR) || (st_reg == ST_LBODY)) && !fail_reg;
  wire [15:0] hdr_t = sp_rsp_rdata[15:0];
  wire [7:0] hdr_h = sp_rsp_rdata[23:16];
  wire hdr_bad = (hdr_t == 16'd0) || (hdr_t > T_MAX) || (hdr_h == 8'd0) ||
      (hdr_h > H_MAX);
  wire [IX_W-1:0] rtb_idx = ridx_reg - IX_2;
  wire ld_bits = (ridx_reg >= IX_2) && (ridx_reg < IX_SCORE0);
  wire ld_score = (ridx_reg >= IX_SCORE0);
  // Score assembly: SPW scratchpad words into one RAM word
  reg [DW-1:0] abuf_reg;
  wire [IX_W-1:0] score_idx = ridx_reg - IX_SCORE0;
  wire [SUB_W-1:0] score_sub = (SPW > 1) ? score_idx[SUB_W-1:0] : {SUB_W{1'b0}};
  localparam integer SUB_SH = (SPW > 1) ? SUB_W : 0;
  wire [IX_W-1:0] score_rwi = score_idx >> SUB_SH;
  wire [IX_W+WA_W:0] score_ext = {{WA_W + 1{1'b0}}, score_rwi};
  wire [WA_W:0] score_rw = score_ext[WA_W:0];
  always @* begin
    abuf_next = abuf_reg;
    abuf_next[score_sub*64+:64] = sp_rsp_rdata;
  end
  assign ld_wr = ld_rsp && !sp_rsp_poison && (st_reg == ST_LBODY) && ld_score &&
      (score_sub == SUB_LAST);

  always @(posedge clk) begin
    if (ld_rsp && ld_score) begin
      abuf_reg <= abuf_next;
    end
  end

  assign ld_wr_word = (score_rw < CNT_HW) ? (score_rw + CNT_TW) : (score_rw - CNT_HW);

  // -------------------------------------------------------------------------
  // Command state machine
  // -------------------------------------------------------------------------
  wire clear_last = (cnt_reg == CNT_LAST);
  wire store_last = (idx_reg == IX_IMG_LAST) && st_issue;
  wire ld_last = ld_rsp && (st_reg == ST_LBODY) && (ridx_reg == IX_IMG_LAST);
  wire add_poison = (st_reg == ST_ADD) && af_valid && af_poison && !fail_reg;
  wire ld_poison = ld_rsp && sp_rsp_poison;
  wire add_all_fed = (left_reg == 17'd0);

  always @* begin
    st_next = st_reg;
    case (st_reg)
      ST_IDLE: begin
        if (cmd_start) begin
          case (cmd_op)
            OP_CLEAR: st_next = ST_CLEAR;
            OP_STORE: st_next = ST_STORE;
            OP_LOAD: st_next = ST_LHDR;
            default: st_next = ST_ADD;
          endcase
        end
      end
      ST_CLEAR: begin
        if (eng_own && clear_last) begin
          st_next = ST_DRAIN;
        end
      end
      ST_STORE: begin
        if (store_last) begin
          st_next = ST_DRAIN;
        end
      end
      ST_LHDR: begin
        if (ld_rsp) begin
          st_next = (ld_poison || hdr_bad) ? ST_DRAIN : ST_LBODY;
        end
      end
      ST_LBODY: begin
        if (ld_last || ld_poison) begin
          st_next = ST_DRAIN;
        end
      end
      ST_ADD: begin
        if (add_poison || (add_all_fed && upd_idle && (out_reg == OUT_0))) begin
          st_next = ST_DRAIN;
        end
      end
      default: begin
        // Drain: the last request granted and every read answered
        if (req_free && !sp_req_valid && (out_reg == OUT_0) && !af_valid) begin
          st_next = ST_IDLE;
        end
      end
    endcase
    if (abort_req) begin
      st_next = ST_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      st_reg <= ST_IDLE;
      fail_reg <= 1'b0;
      status_reg <= `NH_ST_OK;
      cmd_done <= 1'b0;
      cmd_status <= `NH_ST_OK;
    end else begin
      st_reg <= st_next;
      cmd_done <= (st_reg == ST_DRAIN) && (st_next == ST_IDLE) && !abort_req;
      cmd_status <= status_reg;
      if (st_reg == ST_IDLE) begin
        fail_reg <= 1'b0;
        status_reg <= `NH_ST_OK;
      end
      if (ld_poison || add_poison) begin
        fail_reg <= 1'b1;
        status_reg <= `NH_ST_POISON;
      end else if (ld_rsp && (st_reg == ST_LHDR) && hdr_bad) begin
        fail_reg <= 1'b1;
        status_reg <= `NH_ST_DESC_ERR;
      end
    end
  end

  // Poisoned word: the first poisoned response of the command, taken when it
  // arrives (responses come in read order, so ridx_reg is its word index),
  // before the buffered IMP_ADD word reaches the update: an abort that drops
  // the command then still names it (the engine top raises the event).
  wire add_rsp = sp_rsp_valid && (st_reg == ST_ADD);
  wire pois_first = (ld_rsp || add_rsp) && sp_rsp_poison && !cmd_pois_seen && !abort_req;

  always @(posedge clk) begin
    if (rst || cmd_start) begin
      cmd_pois_seen <= 1'b0;
    end else if (pois_first) begin
      cmd_pois_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pois_first) begin
      cmd_poison_addr <= {base_word + {{WADDR_W - IX_W{1'b0}}, ridx_reg}, 3'b000};
    end
  end

  // Counters
  wire [16:0] add_entry0 = {1'b0, cmd_first} + (cmd_src ? E_HEAD0 : 17'd0);
  always @(posedge clk) begin
    if (cmd_start) begin
      cnt_reg <= {(WA_W + 1) {1'b0}};
      idx_reg <= {IX_W{1'b0}};
      ridx_reg <= {IX_W{1'b0}};
      sub_reg <= {SUB_W{1'b0}};
      base_reg <= (cmd_op == OP_ADD) ? {cmd_addr[BADDR_W-1:3], 3'b000} : cmd_addr;
      half_reg <= cmd_addr[2];
      left_reg <= {1'b0, cmd_count};
      entry_reg <= add_entry0[EI_W-1:0];
      nwords_reg <= (({16'd0, cmd_addr[2]} + {1'b0, cmd_count} - 17'd1) >> 1) + 17'd1;
      cmd_op_reg <= cmd_op;
    end else begin
      if (((st_reg == ST_CLEAR) && eng_own) || st_rd) begin
        cnt_reg <= cnt_reg + 1'b1;
      end
      if (req_free && (st_issue || ld_issue || ad_issue)) begin
        idx_reg <= idx_reg + 1'b1;
      end
      if (st_take) begin
        sub_reg <= (sub_reg == SUB_LAST) ? {SUB_W{1'b0}} : (sub_reg + 1'b1);
      end
      if (ld_rsp || add_rsp) begin
        ridx_reg <= ridx_reg + 1'b1;
      end
      if (add_take) begin
        left_reg <= left_reg - 17'd1;
        entry_reg <= entry_reg + 1'b1;
        half_reg <= ~half_reg;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Table fields, not-pruned bits, candidate counts, cleared flag
  // -------------------------------------------------------------------------
  // Set by IMP_CLEAR and by an IMP_LOAD that completes; the table
  // completes without failure in the cycle the drain ends.
  wire tab_done_ok = (st_reg == ST_DRAIN) && (st_next == ST_IDLE) && !fail_reg &&
      ((cmd_op_reg == OP_CLEAR) || (cmd_op_reg == OP_LOAD));

  nh_imp_fields #(
      .SEL_CMPS  (SEL_CMPS),
      .MAX_TOKENS(MAX_TOKENS),
      .MAX_HEADS (MAX_HEADS),
      .WA_W      (WA_W),
      .IX_W      (IX_W)
  ) u_fields (
      .clk           (clk),
      .rst           (rst),
      .job_begin     (job_begin),
      .imp_layer_done(imp_layer_done),
      .clr_go        (cmd_start && (cmd_op == OP_CLEAR)),
      .cmd_tokens    (cmd_tokens),
      .cmd_heads     (cmd_heads),
      .cmd_warmup    (cmd_warmup),
      .tab_done_ok   (tab_done_ok),
      .ld_valid      (ld_rsp && !sp_rsp_poison),
      .ld_hdr        (st_reg == ST_LHDR),
      .ld_hdr_ok     (!hdr_bad),
      .ld_head_word  (ridx_reg == IX_1),
      .ld_bits       (ld_bits),
      .ld_tbw        (rtb_idx),
      .ld_data       (sp_rsp_rdata),
      .sel_np_wr     (sel_np_wr),
      .sel_np_head   (sel_np_head),
      .sel_np_word   (sel_np_word),
      .sel_np_bits   (sel_np_bits),
      .sel_cnt_wr    (sel_cnt_wr),
      .sel_cnt_head  (sel_cnt_head),
      .sel_cnt       (sel_cnt),
      .cleared       (imp_cleared),
      .tok_np        (tok_np),
      .head_np       (head_np),
      .tab_tokens    (tab_tokens),
      .tab_heads     (tab_heads),
      .tab_warmup    (tab_warmup),
      .tab_layers    (tab_layers),
      .tok_cand      (tok_cand),
      .head_cand     (head_cand)
  );

  // Address bits below the word and counter bits above the used range
  wire unused_bits = (^base_reg[2:0]) ^ (^tb_idx) ^ (^st_rd_word) ^ (^score_ext) ^
      (^ld_wr_word) ^ (^add_entry0);

  assign idle = (st_reg == ST_IDLE) && upd_idle && (out_reg == OUT_0) && !sp_req_valid &&
      !af_valid;
  assign progress = upd_wrote || eng_access || req_granted ||
      sp_rsp_valid;

endmodule
