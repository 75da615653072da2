// nh_attn: attention sequencer (ATTN engine). Takes an ATTN command, checks
// its fields, reads the slot header and the parameter record through its
// scratchpad lane, checks what depends on them (COUNT, K_ZP, the work-area
// size, the importance tables, the function table), writes the ARRAY column
// records into the work area and hands the command to nh_attn_seq, which
// issues the sub-commands on the owned engines (att_own from acceptance to
// completion). Completes in order, one command at a time (ATTN is one
// engine; the owned engines give the throughput). Latency from acceptance
// to the first sub-command offer: about 30 cycles plus 4 per head (reads,
// region sizes, record writes). Handshakes: engine issue port (cmd_ready
// while idle), scratchpad client rules (requests from flops, gated by
// abort_req), fault events one per cycle. Abort: requests and offers are
// withdrawn in the cycle abort_req rises, quiesced rises once the reads in
// flight are answered and a poisoned header or record word's POISON event
// (raised then if the abort dropped it) has left. MANY commands run in
// nh_attn_many (its own work area, records and bounds, four products in
// S_MUL).
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer SPAD_KB    = 512,
    parameter integer MAX_TOKENS = 4096,
    parameter integer MAX_HEADS  = 16,
    parameter integer WADDR_W    = 16,
    parameter integer BADDR_W    = 19
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // ATTN engine issue port
    input  wire                       cmd_valid,
    output wire                       cmd_ready,
    input  wire [     `NH_DESC_W-1:0] cmd_desc,
    input  wire [                3:0] cmd_tag,
    output reg                        cpl_valid,
    output reg  [       `NH_ST_W-1:0] cpl_status,
    output wire                       busy,
    output reg                        progress,
    input  wire                       abort_req,
    output reg                        quiesced,
    // Owned engine issue ports (DMA0..DMA3, ARRAY, VECTOR)
    output reg  [   `NH_AT_OWN_W-1:0] att_own,
    output wire [   `NH_AT_OWN_W-1:0] att_cmd_valid,
    input  wire [   `NH_AT_OWN_W-1:0] att_cmd_ready,
    output wire [     `NH_DESC_W-1:0] att_cmd_desc,
    output wire [                3:0] att_cmd_tag,
    input  wire [   `NH_AT_OWN_W-1:0] att_cpl_valid,
    input  wire [`NH_AT_OWN_W*8-1:0] att_cpl_status,
    // Scratchpad lane
    output wire                       att_req_valid,
    input  wire                       att_req_ready,
    output wire                       att_req_write,
    output wire [        WADDR_W-1:0] att_req_addr,
    output wire [               63:0] att_req_wdata,
    output wire [                7:0] att_req_wmask,
    input  wire                       att_rsp_valid,
    input  wire [               63:0] att_rsp_rdata,
    input  wire                       att_rsp_poison,
    // Fault event port
    output reg                        flt_valid,
    output reg  [      `NH_FLT_W-1:0] flt_src,
    output reg  [                7:0] flt_job,
    output reg  [ `NH_FLT_INFO_W-1:0] flt_info,
    // Vector unit: flags and the function table's loaded regions
    input  wire                       att_flag_valid,
    input  wire [      MAX_HEADS-1:0] att_flag,
    input  wire [`NH_FTAB_REGIONS-1:0] ftab_loaded,
    // Importance tables
    input  wire                       imp_cleared,
    output reg                        imp_layer_done,
    // Keep-list slot registers
    input  wire [        BADDR_W-1:0] kl_base,
    input  wire [                4:0] kl_shift
);

  localparam integer SPAD_BYTES = SPAD_KB * 1024;
  localparam integer RC = (ARRAY_ROWS > 8) ? ARRAY_ROWS : 8;
  localparam integer RCL = $clog2(RC);
  localparam [32:0] SPAD_END = {1'b0, SPAD_BYTES[31:0]};
  localparam integer RC_M1_I = RC - 1;
  localparam [16:0] RC_M1 = RC_M1_I[16:0];
  localparam [15:0] RC16 = RC[15:0];
  localparam integer LAT = `NH_SPAD_RD_LAT;
  localparam integer NREG = 9;  // work-area regions (decode: 8)
  // MANY: query block of ARRAY_ROWS rows
  localparam integer QB = ARRAY_ROWS;
  localparam integer QBL = $clog2(QB);
  localparam integer QB_REC_I = QB * 16;  // bytes of QB records, or of two state slots
  localparam integer QB_ST_I = QB * 8;  // bytes of one state slot
  localparam [31:0] QB_REC = QB_REC_I[31:0];
  localparam [31:0] QB_ST = QB_ST_I[31:0];

  generate
    if (WADDR_W != $clog2(
            SPAD_KB * 128
        ) || BADDR_W != WADDR_W + 3 || (1 << RCL) != RC || MAX_HEADS > 16 || MAX_HEADS < 1 ||
            MAX_TOKENS > 65535 || MAX_TOKENS < 1 || (1 << QBL) != QB || QB > 32 ||
            QB < 4) begin : g_check_params
      $fatal(1, "nh_attn: WADDR_W, BADDR_W, power-of-two chunk and block, heads, tokens");
    end
  endgenerate

  // States of the command (one command at a time; per-command steps)
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_CHECK = 4'd1;
  localparam [3:0] S_READ = 4'd2;
  localparam [3:0] S_WAIT = 4'd3;
  localparam [3:0] S_CHECK2 = 4'd4;
  localparam [3:0] S_SIZE = 4'd5;
  localparam [3:0] S_CHECK3 = 4'd6;
  localparam [3:0] S_WRITE = 4'd7;
  localparam [3:0] S_RUN = 4'd8;
  localparam [3:0] S_END = 4'd9;
  localparam [3:0] S_MUL = 4'd10;

  reg [3:0] state_reg;
  reg [3:0] state_next;

  // ---------------------------------------------------------------------
  // Command fields (loaded at acceptance)
  // ---------------------------------------------------------------------
  reg [`NH_DESC_W-1:0] d_reg;
  reg [3:0] tag_reg;
  wire accept = cmd_valid & cmd_ready;
  wire [31:0] cmd_w2 = cmd_desc[`NH_DW(2)];

  always @(posedge clk) begin
    if (accept) begin
      d_reg <= cmd_desc;
      tag_reg <= cmd_tag;
    end
  end

  wire [31:0] w0 = d_reg[`NH_DW(0)];
  wire [31:0] w1 = d_reg[`NH_DW(1)];
  wire [31:0] w2 = d_reg[`NH_DW(2)];
  wire [31:0] w3 = d_reg[`NH_DW(3)];
  wire [31:0] w4 = d_reg[`NH_DW(4)];
  wire [31:0] w11 = d_reg[`NH_DW(`NH_ATTN_ADDR_HI_WORD)];
  wire [31:0] w12 = d_reg[`NH_DW(`NH_ATTN_STRIDE_WORD)];
  wire [31:0] w15 = d_reg[`NH_DW(15)];
  wire [7:0] job = w0[`NH_HDR_JOB];
  wire [3:0] kl_slot = w1[`NH_HDR_KL_SLOT];
  wire kl_en = w1[`NH_HDR_KL_EN];
  wire kl_tok = w1[`NH_HDR_KL_TOKENS];
  wire kl_head = w1[`NH_HDR_KL_HEADS];
  wire many = w2[`NH_ATTN_MANY];
  wire causal = w2[`NH_ATTN_CAUSAL];
  wire nibble = w2[`NH_ATTN_NIBBLE];
  wire imp_en = w2[`NH_ATTN_IMP_EN];
  wire [1:0] out_fmt = w2[`NH_ATTN_OUT_FMT];
  wire out_signed = w2[`NH_ATTN_OUT_SIGNED];
  wire [1:0] k_chan = w2[`NH_ATTN_K_CHAN];
  wire [1:0] v_chan = w2[`NH_ATTN_V_CHAN];
  wire [7:0] heads = w3[`NH_ATTN_H];
  wire [7:0] dim = w3[`NH_ATTN_D];
  wire [15:0] tokens = w3[`NH_ATTN_T];
  wire [15:0] nq = w4[`NH_ATTN_NQ];
  wire [31:0] q_addr = d_reg[`NH_DW(`NH_ATTN_Q_WORD)];
  wire [31:0] o_addr = d_reg[`NH_DW(`NH_ATTN_O_WORD)];
  wire [31:0] o_stride = d_reg[`NH_DW(`NH_ATTN_O_STRIDE_WORD)];
  wire [`NH_AXI_ADDR_W-1:0] k_addr = {w11[`NH_ATTN_K_HI], d_reg[`NH_DW(`NH_ATTN_K_LO_WORD)]};
  wire [`NH_AXI_ADDR_W-1:0] v_addr = {w11[`NH_ATTN_V_HI], d_reg[`NH_DW(`NH_ATTN_V_LO_WORD)]};
  wire [`NH_AXI_ADDR_W-1:0] klo_addr = {w11[`NH_ATTN_KLO_HI],
      d_reg[`NH_DW(`NH_ATTN_KLO_LO_WORD)]};
  wire [15:0] k_tstride = w12[`NH_ATTN_K_TSTRIDE];
  wire [15:0] v_tstride = w12[`NH_ATTN_V_TSTRIDE];
  wire [31:0] work = d_reg[`NH_DW(`NH_ATTN_WORK_WORD)];
  wire [31:0] param = d_reg[`NH_DW(`NH_ATTN_PARAM_WORD)];
  wire [15:0] q_pos0 = w4[`NH_ATTN_Q_POS0];

  // Head dimension one-hot (16, 32, 64, 128) and its log2
  wire d_ok = (dim == 8'd16) | (dim == 8'd32) | (dim == 8'd64) | (dim == 8'd128);
  wire [2:0] dim_log = dim[7] ? 3'd7 : (dim[6] ? 3'd6 : (dim[5] ? 3'd5 : 3'd4));
  // Bytes per token: E = H*D, EK = E or E/2 (one nibble plane)
  wire [15:0] e_bytes = {8'd0, heads} << dim_log;
  wire [15:0] ek_bytes = nibble ? {1'b0, e_bytes[15:1]} : e_bytes;
  // K buffer row stride KS = EK + 8: one scratchpad word of padding per row,
  // so that the A lanes of a QK^T slot read rows in different banks.
  wire [15:0] ks_bytes = ek_bytes + `NH_AT_KS_PAD;
  wire [15:0] out_size = (out_fmt == `NH_OUT_BF16) ? 16'd2 : 16'd1;
  wire [31:0] o_bytes = {15'd0, e_bytes, 1'b0} >> (out_size == 16'd1);

  // ---------------------------------------------------------------------
  // Static checks (registered in S_CHECK)
  // ---------------------------------------------------------------------
  wire rsvd = w2[`NH_ATTN_FLAGS_RSVD7] | (|w2[`NH_ATTN_FLAGS_RSVD]) | (|w11[31:24]) | (|w15);
  wire range_bad = (heads == 8'd0) | ({24'd0, heads} > MAX_HEADS) | ~d_ok |
      (tokens == 16'd0) | ({16'd0, tokens} > MAX_TOKENS) | (nq == 16'd0) |
      (~many & (nq != 16'd1)) | (causal & ~many);
  wire field_bad = (nibble & (klo_addr == {`NH_AXI_ADDR_W{1'b0}})) | (k_chan == v_chan) |
      ((out_fmt != `NH_OUT_INT8) & (out_fmt != `NH_OUT_BF16)) |
      ((kl_tok | kl_head) & ~kl_en);
  wire align_bad = (|work[5:0]) | (|param[2:0]) | (|q_addr[2:0]) | (|o_addr[2:0]) |
      (|o_stride[2:0]);
  // Bounds of a single query (MANY ends with DESC_ERR before any access)
  wire bound_bad = (({1'b0, q_addr} + {17'd0, e_bytes}) > SPAD_END) |
      (({1'b0, o_addr} + {1'b0, o_bytes}) > SPAD_END) |
      (({1'b0, param} + `NH_ATTN_PARAM_BYTES) > SPAD_END);
  reg static_bad_reg;

  always @(posedge clk) begin
    if (state_reg == S_CHECK) begin
      static_bad_reg <= rsvd | range_bad | field_bad | align_bad | bound_bad;
    end
  end

  // ---------------------------------------------------------------------
  // Scratchpad reads (slot header, parameter record) and record writes
  // ---------------------------------------------------------------------
  wire need_slot = kl_en & (kl_tok | kl_head);
  wire [BADDR_W-1:0] slot_byte = kl_base + ({{(BADDR_W - 4) {1'b0}}, kl_slot} << kl_shift);
  wire [31:0] slot_addr = {{(32 - BADDR_W) {1'b0}}, slot_byte};

  reg req_valid_reg;
  reg req_write_reg;
  reg [WADDR_W-1:0] req_addr_reg;
  reg [63:0] req_wdata_reg;
  reg [1:0] rd_sent_reg;  // reads issued: 0 slot header, 1, 2 the record
  reg [1:0] rd_got_reg;
  reg [8:0] wr_idx_reg;  // record and zero words written
  reg [LAT:0] rd_pend_reg;  // reads in flight, one bit per cycle
  reg [63:0] hdr_reg;
  reg [63:0] par0_reg;
  reg [63:0] par1_reg;
  reg poison_reg;
  reg [31:0] poison_addr_reg;

  wire req_taken = req_valid_reg & att_req_ready;
  wire [1:0] rd_first = need_slot ? 2'd0 : 2'd1;
  wire [WADDR_W-1:0] par_word = param[WADDR_W+2:3];
  wire [WADDR_W-1:0] slot_word = slot_byte[BADDR_W-1:3];
  wire [WADDR_W-1:0] rd_addr_next = (rd_sent_reg == 2'd0) ? slot_word :
      ((rd_sent_reg == 2'd1) ? par_word : par_word + {{(WADDR_W - 1) {1'b0}}, 1'b1});

  // Region bases (byte addresses) and sizes
  reg [31:0] base_reg[0:NREG-1];
  reg [31:0] off_reg;
  reg [31:0] wend_reg;
  reg [3:0] reg_idx_reg;
  reg [31:0] htp_reg;  // H * TP
  reg [15:0] kept_reg;
  reg [15:0] nc_reg;
  reg [15:0] nlast_reg;
  reg [31:0] tp_reg;
  reg [15:0] km_reg;
  reg pruned_reg;
  reg check2_bad_reg;
  reg ftab_bad_reg;
  reg wend_bad_reg;

  // Record words: decode H QK^T and H PV records; MANY QB QK^T and D PV
  // records, with NIBBLE then H decode PV records (its records region, base
  // 5). Two words per record.
  localparam integer QB_WORDS_I = QB * 2;
  localparam [8:0] QB_WORDS = QB_WORDS_I[8:0];
  wire [8:0] many_pv_end = QB_WORDS + {dim, 1'b0};
  wire [8:0] n_rec_words = many ? (many_pv_end + (nibble ? {heads, 1'b0} : 9'd0)) :
      {1'b0, heads[5:0], 2'b00};
  wire [8:0] n_zero_words = (!many && nc_reg == 16'd0) ? {1'b0, heads} : 9'd0;
  wire [8:0] n_wr_words = n_rec_words + n_zero_words;
  wire in_rec = (wr_idx_reg < n_rec_words);
  wire [8:0] zero_head = wr_idx_reg - n_rec_words;
  wire rec_pv = many ? (wr_idx_reg >= QB_WORDS) : (wr_idx_reg >= {2'b00, heads[5:0], 1'b0});
  wire [31:0] rec_base = many ? base_reg[5] : base_reg[7];
  wire [31:0] rec_word_addr = rec_base + {20'd0, wr_idx_reg, 3'b000};
  // T' = 0: row h of the P buffer starts at PB + h*RC (TP = RC)
  wire [31:0] zero_word_addr = base_reg[5] + ({23'd0, zero_head} << RCL);
  wire [31:0] wr_addr_byte = in_rec ? rec_word_addr : zero_word_addr;
  wire [7:0] q_zp = par1_reg[39:32];
  wire [7:0] k_zp = par1_reg[47:40];
  wire [7:0] v_zp = par1_reg[55:48];
  wire [7:0] out_zp = par1_reg[63:56];
  wire [31:0] scale = par0_reg[31:0];
  wire [31:0] l_thr = par0_reg[63:32];
  wire [31:0] out_scale = par1_reg[31:0];
  // QK^T record: B zero point Q_ZP in byte 9; PV record: FP32 scale in
  // bytes 4..7, B zero point 0 (decode and the decode PV records of MANY
  // with NIBBLE) or V_ZP (MANY, V is the B side).
  wire [7:0] pv_zp = (many && wr_idx_reg < many_pv_end) ? v_zp : 8'd0;
  wire [63:0] rec_data = rec_pv ? (wr_idx_reg[0] ? {48'd0, pv_zp, 8'd0} : {out_scale, 32'd0}) :
      (wr_idx_reg[0] ? {48'd0, q_zp, 8'd0} : 64'd0);
  wire [63:0] wr_data_next = in_rec ? rec_data : 64'd0;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      req_valid_reg <= 1'b0;
      rd_sent_reg <= 2'd0;
      wr_idx_reg <= 9'd0;
    end else begin
      if (state_reg == S_CHECK) begin
        rd_sent_reg <= rd_first;
        wr_idx_reg <= 9'd0;
      end
      if (req_taken) begin
        req_valid_reg <= 1'b0;
        if (req_write_reg) begin
          wr_idx_reg <= wr_idx_reg + 9'd1;
        end else begin
          rd_sent_reg <= rd_sent_reg + 2'd1;
        end
      end else if (!req_valid_reg && state_reg == S_READ && !static_bad_reg &&
                   rd_sent_reg != 2'd3) begin
        req_valid_reg <= 1'b1;
      end else if (!req_valid_reg && state_reg == S_WRITE && !wend_bad_reg && !ftab_bad_reg &&
                   wr_idx_reg < n_wr_words) begin
        req_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!req_valid_reg) begin
      req_write_reg <= (state_reg == S_WRITE);
      req_addr_reg <= (state_reg == S_WRITE) ? wr_addr_byte[WADDR_W+2:3] : rd_addr_next;
      req_wdata_reg <= wr_data_next;
    end
  end

  assign att_req_valid = req_valid_reg & ~abort_req;
  assign att_req_write = req_write_reg;
  assign att_req_addr = req_addr_reg;
  assign att_req_wdata = req_wdata_reg;
  assign att_req_wmask = 8'hFF;

  // Responses come back in request order: header (if read), word 0 and
  // word 1 of the parameter record.
  wire [1:0] rsp_which = rd_got_reg;
  // Reads in flight are tracked through an abort too (quiesce).
  always @(posedge clk) begin
    if (rst) begin
      rd_pend_reg <= {(LAT + 1) {1'b0}};
    end else begin
      rd_pend_reg <= {rd_pend_reg[LAT-1:0], req_taken & ~req_write_reg};
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      rd_got_reg <= 2'd0;
      poison_reg <= 1'b0;
    end else begin
      if (state_reg == S_CHECK) begin
        rd_got_reg <= rd_first;
        poison_reg <= 1'b0;
      end else if (att_rsp_valid) begin
        rd_got_reg <= rd_got_reg + 2'd1;
        if (att_rsp_poison && !poison_reg) begin
          poison_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (att_rsp_valid) begin
      if (rsp_which == 2'd0) hdr_reg <= att_rsp_rdata;
      if (rsp_which == 2'd1) par0_reg <= att_rsp_rdata;
      if (rsp_which == 2'd2) par1_reg <= att_rsp_rdata;
      if (att_rsp_poison && !poison_reg) begin
        poison_addr_reg <= (rsp_which == 2'd0) ? {slot_addr[31:3], 3'b000} :
            ((rsp_which == 2'd1) ? param : param + 32'd8);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Checks on the slot and the record, chunk shape and work area
  // ---------------------------------------------------------------------
  wire [15:0] count = hdr_reg[15:0];
  wire [15:0] head_mask = hdr_reg[31:16];
  wire [15:0] kept_next = kl_tok ? count : tokens;
  wire [16:0] kept_rc = {1'b0, kept_next} + RC_M1;
  wire [16:0] nc_shift = kept_rc >> RCL;
  wire [15:0] nc_next = nc_shift[15:0];
  wire [15:0] nlast_next = {{(16 - RCL) {1'b0}}, kept_next[RCL-1:0]};
  wire [15:0] hmask_valid = (heads >= 8'd16) ? 16'hFFFF : ((16'd1 << heads[3:0]) - 16'd1);
  wire [15:0] km_next = (kl_head ? head_mask : 16'hFFFF) & hmask_valid;
  wire [16:0] q_end_all = {1'b0, q_pos0} + {1'b0, nq};

  always @(posedge clk) begin
    if (state_reg == S_CHECK2) begin
      // MANY with a keep list: the queries are kept tokens, Q_POS0 + NQ at
      // most COUNT.
      check2_bad_reg <= (nibble & (k_zp != 8'd0)) |
          (imp_en & ~imp_cleared) | (kl_tok & (count > tokens)) |
          (many & kl_tok & (q_end_all > {1'b0, count}));
      kept_reg <= kept_next;
      nc_reg <= nc_next;
      nlast_reg <= (nlast_next == 16'd0) ? RC16 : nlast_next;
      tp_reg <= ((nc_next == 16'd0) ? 32'd1 : {16'd0, nc_next}) << RCL;
      km_reg <= km_next;
      pruned_reg <= kl_head & (km_next != hmask_valid);
    end
  end

  // MANY: four products in S_MUL, one per cycle on one multiplier: the K
  // and V regions (TP*KS, TP*E), the Q bytes (NQ*E) and the O rows before
  // the last ((NQ-1)*O_STRIDE, O_STRIDE below 1 MiB or the bound fails).
  reg [1:0] mul_idx_reg;
  reg [31:0] prod_k_reg;
  reg [31:0] prod_v_reg;
  reg [31:0] q_bytes_reg;
  reg [36:0] o_rows_reg;
  reg [19:0] mul_a;
  reg [16:0] mul_b;
  always @* begin
    case (mul_idx_reg)
      2'd0: begin
        mul_a = {4'd0, ks_bytes};
        mul_b = tp_reg[16:0];
      end
      2'd1: begin
        mul_a = {4'd0, e_bytes};
        mul_b = tp_reg[16:0];
      end
      2'd2: begin
        mul_a = {4'd0, e_bytes};
        mul_b = {1'b0, nq};
      end
      default: begin
        mul_a = o_stride[19:0];
        mul_b = {1'b0, nq - 16'd1};
      end
    endcase
  end
  wire [36:0] mul_p = {17'd0, mul_a} * {20'd0, mul_b};

  always @(posedge clk) begin
    if (state_reg == S_CHECK2) begin
      mul_idx_reg <= 2'd0;
    end else if (state_reg == S_MUL) begin
      mul_idx_reg <= mul_idx_reg + 2'd1;
      case (mul_idx_reg)
        2'd0: prod_k_reg <= mul_p[31:0];
        2'd1: prod_v_reg <= mul_p[31:0];
        2'd2: q_bytes_reg <= mul_p[31:0];
        default: o_rows_reg <= mul_p;
      endcase
    end
  end

  // Region sizes in the page's order (decode; MANY: K and V regions, score,
  // state and P slots, records)
  reg [31:0] reg_size;
  reg [31:0] reg_size_one;
  always @* begin
    case (reg_idx_reg)
      4'd0: reg_size = prod_k_reg;
      4'd1: reg_size = prod_v_reg;
      4'd2: reg_size = tp_reg << (QBL + 3);
      4'd3: reg_size = QB_REC;
      4'd4: reg_size = tp_reg << (QBL + 1);
      4'd5: reg_size = QB_REC + {20'd0, dim, 4'd0} + (nibble ? {20'd0, heads, 4'd0} : 32'd0);
      4'd6: reg_size = imp_en ? {tp_reg[29:0], 2'b00} : 32'd0;
      4'd7: reg_size = nibble ? (tp_reg << (dim_log - 3'd1)) : 32'd0;
      4'd8: reg_size = nibble ? {tp_reg[29:0], 2'b00} : 32'd0;
      default: reg_size = 32'd0;
    endcase
    if (!many) begin
      reg_size = reg_size_one;
    end
  end
  always @* begin
    case (reg_idx_reg)
      4'd0: reg_size_one = {16'd0, ks_bytes} << (RCL + 1);
      4'd1: reg_size_one = {16'd0, e_bytes} << (RCL + 1);
      4'd2: reg_size_one = {htp_reg[29:0], 2'b00};
      4'd3: reg_size_one = nibble ? {tp_reg[29:0], 2'b00} : 32'd0;
      4'd4: reg_size_one = {21'd0, heads, 3'b000};
      4'd5: reg_size_one = htp_reg;
      4'd6: reg_size_one = {14'd0, e_bytes, 2'b00};
      4'd7: reg_size_one = {19'd0, heads, 5'b00000};
      default: reg_size_one = 32'd0;
    endcase
  end

  // H * TP (TP at most MAX_TOKENS rounded up to the chunk, 17 bits) in the
  // first cycle of S_SIZE, H * T' (MANY with NIBBLE: the PVR's K) in the
  // second, on one multiplier
  wire [16:0] htp_b = (reg_idx_reg == 4'd1) ? {1'b0, kept_reg} : tp_reg[16:0];
  wire [24:0] htp_w = {8'd0, htp_b} * {17'd0, heads};
  reg [24:0] ht_kept_reg;
  wire [31:0] size_r64 = (reg_size + 32'd63) & ~32'd63;

  // Regions walked: the ninth (the low-score buffer) only with MANY and
  // NIBBLE; every other command takes the eight cycles of decode.
  localparam [3:0] NREG_END = NREG[3:0];
  wire [3:0] reg_end = (many & nibble) ? NREG_END : (NREG_END - 4'd1);
  integer ri;
  always @(posedge clk) begin
    if (state_reg == S_CHECK2) begin
      reg_idx_reg <= 4'd0;
      off_reg <= 32'd0;
      wend_reg <= 32'd0;
    end else if (state_reg == S_SIZE) begin
      if (reg_idx_reg == 4'd0) begin
        htp_reg <= {7'd0, htp_w};
      end
      if (reg_idx_reg == 4'd1) begin
        ht_kept_reg <= htp_w;
      end
      reg_idx_reg <= reg_idx_reg + 4'd1;
      // One region per cycle: its base, then the offset of the next one.
      // The product H*TP, taken in the first cycle, is used from the third.
      for (ri = 0; ri < NREG; ri = ri + 1) begin
        if (reg_idx_reg == ri[3:0]) begin
          base_reg[ri] <= work + off_reg;
        end
      end
      if (reg_idx_reg < reg_end) begin
        off_reg <= off_reg + size_r64;
        if (reg_size != 32'd0) begin
          wend_reg <= off_reg + reg_size;
        end
      end
    end
  end

  // MANY bounds: Q ends at Q + NQ*E, O at O + (NQ-1)*O_STRIDE + E*size.
  wire [36:0] o_end_many = {5'd0, o_addr} + o_rows_reg + {5'd0, o_bytes};
  wire many_bound_bad = (({1'b0, q_addr} + {1'b0, q_bytes_reg}) > SPAD_END) |
      ((|o_stride[31:20]) & (nq != 16'd1)) | (o_end_many > {4'd0, SPAD_END});
  // Second slots of the MANY score, state and P regions; PV records
  reg [31:0] sb1_reg;
  reg [31:0] st1_reg;
  reg [31:0] pb1_reg;
  reg [31:0] recv_reg;
  reg [31:0] recd_reg;

  always @(posedge clk) begin
    if (state_reg == S_CHECK3) begin
      sb1_reg <= base_reg[2] + (tp_reg << (QBL + 2));
      st1_reg <= base_reg[3] + QB_ST;
      pb1_reg <= base_reg[4] + (tp_reg << QBL);
      recv_reg <= base_reg[5] + QB_REC;
      recd_reg <= base_reg[5] + QB_REC + {20'd0, dim, 4'd0};
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_CHECK3) begin
      wend_bad_reg <= (({1'b0, work} + {1'b0, wend_reg}) > SPAD_END) | (many & many_bound_bad) |
          (many & nibble & (ht_kept_reg > 25'd65535));
      ftab_bad_reg <= ~ftab_loaded[`NH_FTAB_R_EXP2] | ~ftab_loaded[`NH_FTAB_R_RECIP];
    end
  end

  // ---------------------------------------------------------------------
  // Command state
  // ---------------------------------------------------------------------
  // Decode (nh_attn_seq) and MANY (nh_attn_many) schedulers: one of the
  // two runs a command; the other's offer and results stay low.
  wire dec_done;
  wire [`NH_ST_W-1:0] dec_status;
  wire dec_refetch_err;
  wire [`NH_AXI_ADDR_W-1:0] dec_refetch_info;
  wire many_refetch_err;
  wire [`NH_AXI_ADDR_W-1:0] many_refetch_info;
  wire seq_refetch_err = dec_refetch_err | many_refetch_err;
  wire [`NH_AXI_ADDR_W-1:0] seq_refetch_info = many ? many_refetch_info : dec_refetch_info;
  wire dec_progress;
  wire seq_running;
  wire [`NH_AT_OWN_W-1:0] dec_cmd_valid;
  wire [`NH_DESC_W-1:0] dec_cmd_desc;
  wire many_done;
  wire [`NH_ST_W-1:0] many_status;
  wire many_progress;
  wire many_running;
  wire [`NH_AT_OWN_W-1:0] many_cmd_valid;
  wire [`NH_DESC_W-1:0] many_cmd_desc;
  wire seq_done = dec_done | many_done;
  wire [`NH_ST_W-1:0] seq_status = many ? many_status : dec_status;
  wire seq_progress = dec_progress | many_progress;
  assign att_cmd_valid = dec_cmd_valid | many_cmd_valid;
  assign att_cmd_desc = many_running ? many_cmd_desc : dec_cmd_desc;
  reg [`NH_ST_W-1:0] st_reg;
  reg [`NH_FLT_W-1:0] ev_src_reg;
  reg ev_en_reg;
  reg [`NH_FLT_INFO_W-1:0] ev_info_reg;
  wire rd_done = (rd_sent_reg == 2'd3) & (rd_got_reg == 2'd3) & ~req_valid_reg;
  wire wr_done = (wr_idx_reg == n_wr_words) & ~req_valid_reg;
  wire [`NH_FLT_INFO_W-1:0] desc_info = {28'd0, tag_reg, `NH_OP_ATTN};
  wire [3:0] ftab_need = (4'd1 << `NH_FTAB_R_EXP2) | (4'd1 << `NH_FTAB_R_RECIP);
  wire [3:0] ftab_missing = ~ftab_loaded & ftab_need;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: if (accept) state_next = S_CHECK;
      S_CHECK: state_next = S_READ;
      S_READ: if (static_bad_reg) state_next = S_END;
        else if (rd_sent_reg == 2'd3) state_next = S_WAIT;
      S_WAIT: if (rd_done && rd_pend_reg == {(LAT + 1) {1'b0}}) state_next = S_CHECK2;
      S_CHECK2: state_next = poison_reg ? S_END : (many ? S_MUL : S_SIZE);
      S_MUL: if (mul_idx_reg == 2'd3) state_next = S_SIZE;
      S_SIZE: if (check2_bad_reg) state_next = S_END;
        else if (reg_idx_reg == reg_end) state_next = S_CHECK3;
      S_CHECK3: state_next = S_WRITE;
      S_WRITE: if (wend_bad_reg || ftab_bad_reg) state_next = S_END;
        else if (wr_done) state_next = S_RUN;
      S_RUN: if (seq_done) state_next = S_END;
      default: state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      state_reg <= S_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Status and fault event of the command, fixed on the way to S_END
  always @(posedge clk) begin
    if (state_reg == S_CHECK) begin
      st_reg <= `NH_ST_OK;
      ev_en_reg <= 1'b0;
    end else if (state_reg == S_READ && static_bad_reg) begin
      st_reg <= `NH_ST_DESC_ERR;
      ev_en_reg <= 1'b1;
      ev_src_reg <= `NH_FLT_DESC;
      ev_info_reg <= desc_info;
    end else if (state_reg == S_CHECK2 && poison_reg) begin
      st_reg <= `NH_ST_POISON;
      ev_en_reg <= 1'b1;
      ev_src_reg <= `NH_FLT_POISON;
      ev_info_reg <= {8'd0, poison_addr_reg};
    end else if (state_reg == S_SIZE && check2_bad_reg) begin
      st_reg <= `NH_ST_DESC_ERR;
      ev_en_reg <= 1'b1;
      ev_src_reg <= `NH_FLT_DESC;
      ev_info_reg <= desc_info;
    end else if (state_reg == S_WRITE && wend_bad_reg) begin
      st_reg <= `NH_ST_DESC_ERR;
      ev_en_reg <= 1'b1;
      ev_src_reg <= `NH_FLT_DESC;
      ev_info_reg <= desc_info;
    end else if (state_reg == S_WRITE && ftab_bad_reg) begin
      st_reg <= `NH_ST_FTAB;
      ev_en_reg <= 1'b1;
      ev_src_reg <= `NH_FLT_FTAB;
      ev_info_reg <= {20'd0, tag_reg, `NH_OP_ATTN, 4'd0, ftab_missing};
    end else if (state_reg == S_RUN && seq_done) begin
      st_reg <= seq_status;
    end
  end

  // Fault events: the command's own event in its S_END cycle; a refetch
  // error when the sequencer reports it (earlier, never in an S_END cycle:
  // the sequencer ends only after its last completion). A poisoned header
  // or record response taken before the abort, whose POISON event the abort
  // would drop (in S_READ, S_WAIT, S_CHECK2 or S_END: poison_reg leads
  // straight to S_END, and S_CHECK still shows the last command's flag), is
  // raised in the cycle after the abort's first; a busy state with abort_req
  // holds in that first cycle only.
  wire ab_pois = abort_req && poison_reg && ((state_reg == S_READ) ||
      (state_reg == S_WAIT) || (state_reg == S_CHECK2) || (state_reg == S_END));

  always @(posedge clk) begin
    if (rst) begin
      flt_valid <= 1'b0;
    end else if (abort_req) begin
      flt_valid <= ab_pois;
    end else begin
      flt_valid <= (state_reg == S_END && ev_en_reg) || seq_refetch_err;
    end
  end

  always @(posedge clk) begin
    flt_job <= job;
    if (ab_pois) begin
      flt_src <= `NH_FLT_POISON;
      flt_info <= {8'd0, poison_addr_reg};
    end else if (seq_refetch_err) begin
      flt_src <= `NH_FLT_REFETCH;
      flt_info <= seq_refetch_info;
    end else begin
      flt_src <= ev_src_reg;
      flt_info <= ev_info_reg;
    end
  end

  // Completion, layer count, ownership
  wire seq_start = (state_reg == S_WRITE) && wr_done && !wend_bad_reg && !ftab_bad_reg;
  wire dec_start = seq_start & ~many;
  wire many_start = seq_start & many;
  always @(posedge clk) begin
    if (rst || abort_req) begin
      cpl_valid <= 1'b0;
      imp_layer_done <= 1'b0;
      att_own <= {`NH_AT_OWN_W{1'b0}};
    end else begin
      cpl_valid <= (state_reg == S_END);
      imp_layer_done <= (state_reg == S_END) && imp_en && (st_reg == `NH_ST_OK);
      if (accept) begin
        att_own <= ({{(`NH_AT_OWN_W - 1) {1'b0}}, 1'b1} << cmd_w2[`NH_ATTN_K_CHAN]) |
            ({{(`NH_AT_OWN_W - 1) {1'b0}}, 1'b1} << cmd_w2[`NH_ATTN_V_CHAN]) |
            ({{(`NH_AT_OWN_W - 1) {1'b0}}, 1'b1} << `NH_ENG_ARRAY) |
            ({{(`NH_AT_OWN_W - 1) {1'b0}}, 1'b1} << `NH_ENG_VECTOR);
      end else if (state_reg == S_END) begin
        att_own <= {`NH_AT_OWN_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_END) begin
      cpl_status <= st_reg;
    end
  end

  // Ready from a register: high in idle until a command is taken or an
  // abort starts.
  reg ready_reg;
  always @(posedge clk) begin
    if (rst || abort_req) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= (state_next == S_IDLE);
    end
  end
  assign cmd_ready = ready_reg;
  assign busy = (state_reg != S_IDLE) | cpl_valid;
  assign att_cmd_tag = tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      progress <= 1'b0;
      quiesced <= 1'b0;
    end else begin
      progress <= req_taken | seq_progress;
      // Not before the abort's POISON event has left the port
      quiesced <= abort_req && (rd_pend_reg == {(LAT + 1) {1'b0}}) && !ab_pois;
    end
  end

  nh_attn_seq #(
      .RCL      (RCL),
      .MAX_HEADS(MAX_HEADS)
  ) u_seq (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .start         (dec_start),
      .job           (job),
      .kl_slot       (kl_slot),
      .kl_tok        (kl_tok),
      .pruned        (pruned_reg),
      .nibble        (nibble),
      .imp_en        (imp_en),
      .out_fmt       (out_fmt),
      .out_signed    (out_signed),
      .k_chan        (k_chan),
      .v_chan        (v_chan),
      .heads         (heads),
      .dim           (dim),
      .dim_log       (dim_log),
      .tokens        (tokens),
      .kept          (kept_reg),
      .nchunks       (nc_reg),
      .nlast         (nlast_reg),
      .kept_heads    (km_reg),
      .k_tstride     (k_tstride),
      .v_tstride     (v_tstride),
      .k_addr        (k_addr),
      .v_addr        (v_addr),
      .klo_addr      (klo_addr),
      .q_addr        (q_addr),
      .o_addr        (o_addr),
      .scale         (scale),
      .l_thr         (l_thr),
      .k_zp          (k_zp),
      .v_zp          (v_zp),
      .out_zp        (out_zp),
      .slot_addr     (slot_addr),
      .kb0           (base_reg[0]),
      .kb1           (base_reg[0] + ({16'd0, ks_bytes} << RCL)),
      .vb0           (base_reg[1]),
      .vb1           (base_reg[1] + ({16'd0, e_bytes} << RCL)),
      .sb            (base_reg[2]),
      .lb            (base_reg[3]),
      .st            (base_reg[4]),
      .pb            (base_reg[5]),
      .opb           (base_reg[6]),
      .recq          (base_reg[7]),
      .recv          (base_reg[7] + {19'd0, heads, 4'd0}),
      .e_bytes       (e_bytes),
      .ek_bytes      (ek_bytes),
      .ks_bytes      (ks_bytes),
      .tp            (tp_reg),
      .att_cmd_valid (dec_cmd_valid),
      .att_cmd_ready (att_cmd_ready),
      .att_cmd_desc  (dec_cmd_desc),
      .att_cpl_valid (att_cpl_valid),
      .att_cpl_status(att_cpl_status),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag),
      .done          (dec_done),
      .done_status   (dec_status),
      .refetch_err   (dec_refetch_err),
      .refetch_info  (dec_refetch_info),
      .progress      (dec_progress),
      .running       (seq_running)
  );

  nh_attn_many #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .RCL       (RCL),
      .MAX_HEADS (MAX_HEADS)
  ) u_many (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .start         (many_start),
      .job           (job),
      .kl_slot       (kl_slot),
      .kl_tok        (kl_tok),
      .pruned        (pruned_reg),
      .causal        (causal),
      .nibble        (nibble),
      .imp_en        (imp_en),
      .out_fmt       (out_fmt),
      .out_signed    (out_signed),
      .k_chan        (k_chan),
      .v_chan        (v_chan),
      .heads         (heads),
      .dim           (dim),
      .dim_log       (dim_log),
      .tokens        (tokens),
      .kept          (kept_reg),
      .kept_heads    (km_reg),
      .nq            (nq),
      .q_pos0        (q_pos0),
      .k_tstride     (k_tstride),
      .v_tstride     (v_tstride),
      .k_addr        (k_addr),
      .v_addr        (v_addr),
      .klo_addr      (klo_addr),
      .q_addr        (q_addr),
      .o_addr        (o_addr),
      .o_stride      (o_stride),
      .scale         (scale),
      .l_thr         (l_thr),
      .k_zp          (k_zp),
      .v_zp          (v_zp),
      .out_zp        (out_zp),
      .slot_addr     (slot_addr),
      .kreg          (base_reg[0]),
      .vreg          (base_reg[1]),
      .sb0           (base_reg[2]),
      .sb1           (sb1_reg),
      .st0           (base_reg[3]),
      .st1           (st1_reg),
      .pb0           (base_reg[4]),
      .pb1           (pb1_reg),
      .recq          (base_reg[5]),
      .recv          (recv_reg),
      .recd          (recd_reg),
      .dlt           (base_reg[6]),
      .lpb           (base_reg[7]),
      .lsb           (base_reg[8]),
      .e_bytes       (e_bytes),
      .ek_bytes      (ek_bytes),
      .ks_bytes      (ks_bytes),
      .tp            (tp_reg),
      .att_cmd_valid (many_cmd_valid),
      .att_cmd_ready (att_cmd_ready),
      .att_cmd_desc  (many_cmd_desc),
      .att_cpl_valid (att_cpl_valid),
      .att_cpl_status(att_cpl_status),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag),
      .done          (many_done),
      .done_status   (many_status),
      .refetch_err   (many_refetch_err),
      .refetch_info  (many_refetch_info),
      .progress      (many_progress),
      .running       (many_running)
  );

  wire unused_run = seq_running;
  // Fields read elsewhere or not at all (the command processor checks w1's
  // reserved bits; the job and the opcode are known), the slot header's
  // reserved word, and address bits above the scratchpad.
  wire unused_fields = ^{cmd_w2[31:12], cmd_w2[7:0], w0[31:16], w0[7:0], w1[31:7],
                         hdr_reg[63:32], wr_addr_byte, kept_rc[2:0],
                         nc_shift[16]};

endmodule
