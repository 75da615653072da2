// nh_attn_setup: command setup of the attention sequencer, stepped by the
// command states of nh_attn (one strobe per state). Reads the slot header
// and the two words of the parameter record through the scratchpad lane
// (one request register, responses in request order), records the first
// poisoned word, checks what depends on them (COUNT, K_ZP, IMP_EN, MANY
// with a keep list), forms the chunk shape (T', NC, the last chunk, TP, KM,
// pruned form), takes the MANY products and H*TP and H*T' on one
// multiplier, walks the work-area regions one per cycle (base, next offset,
// end) with one adder, checks the work-area and MANY bounds and the
// function table, and writes the ARRAY column records (and the zero words
// of T' = 0). Latency: results registered in their step. Handshakes:
// scratchpad client rules (requests from flops, held until taken, gated by
// abort_req). Region bases are scratchpad byte addresses of BADDR_W + 1
// bits (the scratchpad's end included); they are read only after the
// bounds have passed. Abort: requests withdrawn at once, the request and
// read state clear; rd_idle tracks the reads in flight through the abort.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_setup #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer SPAD_KB    = 512,
    parameter integer MAX_TOKENS = 4096,
    parameter integer WADDR_W    = 16,
    parameter integer BADDR_W    = 19
) (
    // Clock, reset, abort
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        abort_req,
    // Command steps of nh_attn
    input  wire                        st_check,
    input  wire                        st_read,
    input  wire                        st_check2,
    input  wire                        st_mul,
    input  wire                        st_size,
    input  wire                        st_check3,
    input  wire                        st_write,
    input  wire                        static_bad,
    // Command fields (stable from acceptance)
    input  wire                        many,
    input  wire                        kvs,
    input  wire                        nibble,
    input  wire                        imp_en,
    input  wire [                 3:0] kl_slot,
    input  wire                        kl_en,
    input  wire                        kl_tok,
    input  wire                        kl_head,
    input  wire [                 7:0] heads,
    input  wire [                 7:0] dim,
    input  wire [                 2:0] dim_log,
    input  wire [                15:0] tokens,
    input  wire [                15:0] nq,
    input  wire [                15:0] q_pos0,
    input  wire [                31:0] q_addr,
    input  wire [                31:0] o_addr,
    input  wire [                31:0] o_stride,
    input  wire [                31:0] work,
    input  wire [                31:0] param,
    input  wire [                15:0] e_bytes,
    input  wire [                15:0] ks_bytes,
    input  wire [                31:0] o_bytes,
    // Keep-list slot registers, importance tables, the function table's
    // regions that the command needs and are not loaded
    input  wire [         BADDR_W-1:0] kl_base,
    input  wire [                 4:0] kl_shift,
    input  wire                        imp_cleared,
    input  wire [`NH_FTAB_REGIONS-1:0] ftab_missing,
    // Scratchpad lane
    output wire                        att_req_valid,
    input  wire                        att_req_ready,
    output wire                        att_req_write,
    output wire [         WADDR_W-1:0] att_req_addr,
    output wire [                63:0] att_req_wdata,
    output wire [                 7:0] att_req_wmask,
    input  wire                        att_rsp_valid,
    input  wire [                63:0] att_rsp_rdata,
    input  wire                        att_rsp_poison,
    // Step results for the command states
    output wire                        req_taken,
    output wire                        rd_issued,
    output wire                        rd_done,
    output wire                        rd_idle,
    output wire                        poison,
    output wire [                31:0] poison_addr,
    output wire                        mul_done,
    output wire                        check2_bad,
    output wire                        size_done,
    output wire                        wend_bad,
    output wire                        ftab_bad,
    output wire                        wr_done,
    // Chunk shape, parameter record and slot address for the schedulers
    output wire [                15:0] kept,
    output wire [                15:0] nchunks,
    output wire [                15:0] nlast,
    output wire [                31:0] tp,
    output wire [                15:0] kept_heads,
    output wire                        pruned,
    output wire [                31:0] scale,
    output wire [                31:0] l_thr,
    output wire [                 7:0] k_zp,
    output wire [                 7:0] v_zp,
    output wire [                 7:0] out_zp,
    output wire [                31:0] slot_addr,
    // Region bases in the page's order (decode or MANY work area) and the
    // second buffers and slots: decode K and V buffer 1 and PV records;
    // MANY score, state and P slot 1, PV records, decode PV records
    output wire [                31:0] base0,
    output wire [                31:0] base1,
    output wire [                31:0] base2,
    output wire [                31:0] base3,
    output wire [                31:0] base4,
    output wire [                31:0] base5,
    output wire [                31:0] base6,
    output wire [                31:0] base7,
    output wire [                31:0] base8,
    output wire [                31:0] kb1,
    output wire [                31:0] vb1,
    output wire [                31:0] recv_dec,
    output wire [                31:0] sb1,
    output wire [                31:0] st1,
    output wire [                31:0] pb1,
    output wire [                31:0] recv_many,
    output wire [                31:0] recd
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
  // Widths of T' (at most MAX_TOKENS), of TP (MAX_TOKENS rounded up to the
  // chunk) and of NC (TP / RC): every command that passes the checks fits.
  localparam integer TP_MAX = ((MAX_TOKENS + RC - 1) / RC) * RC;
  localparam integer KT_W = $clog2(MAX_TOKENS + 1);
  localparam integer TP_W = $clog2(TP_MAX + 1);
  localparam integer NC_W = TP_W - RCL;
  // Scratchpad byte address with the scratchpad's end: BADDR_W + 1 bits
  localparam integer SA_W = BADDR_W + 1;
  // MANY: query block of ARRAY_ROWS rows
  localparam integer QB = ARRAY_ROWS;
  localparam integer QBL = $clog2(QB);
  localparam integer QB_REC_I = QB * 16;  // bytes of QB records, or of two state slots
  localparam integer QB_ST_I = QB * 8;  // bytes of one state slot
  localparam [31:0] QB_REC = QB_REC_I[31:0];
  localparam [31:0] QB_ST = QB_ST_I[31:0];

  generate
    if (BADDR_W != WADDR_W + 3 || SA_W > 31 || SA_W < 13 || (1 << RCL) != RC ||
        (1 << QBL) != QB || MAX_TOKENS > 65535 || MAX_TOKENS < 1) begin : g_check_params
      $fatal(1, "nh_attn_setup: BADDR_W = WADDR_W + 3 in 12..30, power-of-two chunk and block");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Scratchpad reads (slot header, parameter record) and record writes
  // ---------------------------------------------------------------------
  wire need_slot = kl_en & (kl_tok | kl_head);
  wire [BADDR_W-1:0] slot_byte = kl_base + ({{(BADDR_W - 4) {1'b0}}, kl_slot} << kl_shift);
  assign slot_addr = {{(32 - BADDR_W) {1'b0}}, slot_byte};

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

  assign req_taken = req_valid_reg & att_req_ready;
  wire [1:0] rd_first = need_slot ? 2'd0 : 2'd1;
  wire [WADDR_W-1:0] par_word = param[WADDR_W+2:3];
  wire [WADDR_W-1:0] slot_word = slot_byte[BADDR_W-1:3];
  wire [WADDR_W-1:0] rd_addr_next = (rd_sent_reg == 2'd0) ? slot_word :
      ((rd_sent_reg == 2'd1) ? par_word : par_word + {{(WADDR_W - 1) {1'b0}}, 1'b1});

  // Region bases and the offsets of the region walk
  reg [SA_W-1:0] base_reg[0:NREG-1];
  reg [31:0] off_reg;
  reg [31:0] wend_reg;
  reg [3:0] reg_idx_reg;
  reg [31:0] htp_reg;  // H * TP
  reg [KT_W-1:0] kept_reg;
  reg [NC_W-1:0] nc_reg;
  reg [15:0] nlast_reg;
  reg [TP_W-1:0] tp_reg;
  reg [15:0] km_reg;
  reg pruned_reg;
  reg check2_bad_reg;
  reg ftab_bad_reg;
  reg wend_bad_reg;

  // Record words: decode H QK^T and H PV records; MANY QB QK^T and D PV
  // records, with NIBBLE then H decode PV records (its records region, base
  // 5); KV_STREAM QB QK^T and QB decode-form PV records. Two words each.
  localparam integer QB_WORDS_I = QB * 2;
  localparam [8:0] QB_WORDS = QB_WORDS_I[8:0];
  wire [8:0] many_pv_end = QB_WORDS + (kvs ? QB_WORDS : {dim, 1'b0});
  wire [8:0] n_rec_words = many ? (many_pv_end + (nibble ? {heads, 1'b0} : 9'd0)) :
      {1'b0, heads[5:0], 2'b00};
  wire [8:0] n_zero_words = (!many && nchunks == 16'd0) ? {1'b0, heads} : 9'd0;
  wire [8:0] n_wr_words = n_rec_words + n_zero_words;
  wire in_rec = (wr_idx_reg < n_rec_words);
  wire [8:0] zero_head = wr_idx_reg - n_rec_words;
  wire rec_pv = many ? (wr_idx_reg >= QB_WORDS) : (wr_idx_reg >= {2'b00, heads[5:0], 1'b0});
  wire [SA_W-1:0] rec_base = many ? base_reg[5] : base_reg[7];
  wire [SA_W-1:0] rec_word_addr = rec_base + {{(SA_W - 12) {1'b0}}, wr_idx_reg, 3'b000};
  // T' = 0: row h of the P buffer starts at PB + h*RC (TP = RC)
  wire [SA_W-1:0] zero_word_addr = base_reg[5] + ({{(SA_W - 9) {1'b0}}, zero_head} << RCL);
  wire [SA_W-1:0] wr_addr_byte = in_rec ? rec_word_addr : zero_word_addr;
  wire [7:0] q_zp = par1_reg[39:32];
  assign k_zp = par1_reg[47:40];
  assign v_zp = par1_reg[55:48];
  assign out_zp = par1_reg[63:56];
  assign scale = par0_reg[31:0];
  assign l_thr = par0_reg[63:32];
  wire [31:0] out_scale = par1_reg[31:0];
  // QK^T record: B zero point Q_ZP in byte 9; PV record: FP32 scale in
  // bytes 4..7, B zero point 0 (decode and the decode PV records of MANY
  // with NIBBLE) or V_ZP (MANY, V is the B side).
  wire [7:0] pv_zp = (many && !kvs && wr_idx_reg < many_pv_end) ? v_zp : 8'd0;
  wire [63:0] rec_data = rec_pv ? (wr_idx_reg[0] ? {48'd0, pv_zp, 8'd0} : {out_scale, 32'd0}) :
      (wr_idx_reg[0] ? {48'd0, q_zp, 8'd0} : 64'd0);
  wire [63:0] wr_data_next = in_rec ? rec_data : 64'd0;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      req_valid_reg <= 1'b0;
      rd_sent_reg <= 2'd0;
      wr_idx_reg <= 9'd0;
    end else begin
      if (st_check) begin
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
      end else if (!req_valid_reg && st_read && !static_bad && rd_sent_reg != 2'd3) begin
        req_valid_reg <= 1'b1;
      end else if (!req_valid_reg && st_write && !wend_bad_reg && !ftab_bad_reg &&
                   wr_idx_reg < n_wr_words) begin
        req_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!req_valid_reg) begin
      req_write_reg <= st_write;
      req_addr_reg <= st_write ? wr_addr_byte[WADDR_W+2:3] : rd_addr_next;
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
      if (st_check) begin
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

  assign rd_issued = (rd_sent_reg == 2'd3);
  assign rd_done = (rd_sent_reg == 2'd3) & (rd_got_reg == 2'd3) & ~req_valid_reg;
  assign rd_idle = (rd_pend_reg == {(LAT + 1) {1'b0}});
  assign poison = poison_reg;
  assign poison_addr = poison_addr_reg;
  assign wr_done = (wr_idx_reg == n_wr_words) & ~req_valid_reg;

  // ---------------------------------------------------------------------
  // Checks on the slot and the record, chunk shape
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
  wire [31:0] tp_next = ((nc_next == 16'd0) ? 32'd1 : {16'd0, nc_next}) << RCL;

  always @(posedge clk) begin
    if (st_check2) begin
      // MANY with a keep list: the queries are kept tokens, Q_POS0 + NQ at
      // most COUNT.
      check2_bad_reg <= (nibble & (k_zp != 8'd0)) |
          (imp_en & ~imp_cleared) | (kl_tok & (count > tokens)) |
          (many & kl_tok & (q_end_all > {1'b0, count}));
      kept_reg <= kept_next[KT_W-1:0];
      nc_reg <= nc_next[NC_W-1:0];
      nlast_reg <= (nlast_next == 16'd0) ? RC16 : nlast_next;
      tp_reg <= tp_next[TP_W-1:0];
      km_reg <= km_next;
      pruned_reg <= kl_head & (km_next != hmask_valid);
    end
  end

  assign check2_bad = check2_bad_reg;
  assign kept = {{(16 - KT_W) {1'b0}}, kept_reg};
  assign nchunks = {{(16 - NC_W) {1'b0}}, nc_reg};
  assign nlast = nlast_reg;
  assign tp = {{(32 - TP_W) {1'b0}}, tp_reg};
  assign kept_heads = km_reg;
  assign pruned = pruned_reg;

  // ---------------------------------------------------------------------
  // Products on one multiplier: MANY's four in S_MUL, one per cycle (the K
  // and V regions TP*KS and TP*E, the Q bytes NQ*E and the O rows before
  // the last (NQ-1)*O_STRIDE, O_STRIDE below 1 MiB or the bound fails);
  // H*TP in the first cycle of the region walk and H*T' (MANY with NIBBLE:
  // the PVR's K) in the second (TP at most MAX_TOKENS rounded up to the
  // chunk, 17 bits)
  // ---------------------------------------------------------------------
  reg [1:0] mul_idx_reg;
  reg [31:0] prod_k_reg;
  reg [31:0] prod_v_reg;
  reg [31:0] q_bytes_reg;
  reg [36:0] o_rows_reg;
  reg [24:0] ht_kept_reg;
  reg [19:0] mul_a;
  reg [16:0] mul_b;
  wire [16:0] htp_b = (reg_idx_reg == 4'd1) ? {1'b0, kept} : tp[16:0];
  always @* begin
    case (mul_idx_reg)
      2'd0: begin
        mul_a = {4'd0, ks_bytes};
        mul_b = tp[16:0];
      end
      2'd1: begin
        mul_a = {4'd0, e_bytes};
        mul_b = tp[16:0];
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
    if (st_size) begin
      mul_a = {12'd0, heads};
      mul_b = htp_b;
    end
  end
  wire [36:0] mul_p = {17'd0, mul_a} * {20'd0, mul_b};

  always @(posedge clk) begin
    if (st_check2) begin
      mul_idx_reg <= 2'd0;
    end else if (st_mul) begin
      mul_idx_reg <= mul_idx_reg + 2'd1;
      case (mul_idx_reg)
        2'd0: prod_k_reg <= mul_p[31:0];
        2'd1: prod_v_reg <= mul_p[31:0];
        2'd2: q_bytes_reg <= mul_p[31:0];
        default: o_rows_reg <= mul_p;
      endcase
    end
  end

  assign mul_done = (mul_idx_reg == 2'd3);

  // ---------------------------------------------------------------------
  // Work-area regions, one per cycle
  // ---------------------------------------------------------------------
  // Region sizes in the page's order (decode; MANY: K and V regions, score,
  // state and P slots, records)
  reg [31:0] reg_size;
  reg [31:0] reg_size_one;
  reg [31:0] reg_size_kvs;
  always @* begin
    case (reg_idx_reg)
      4'd0: reg_size = prod_k_reg;
      4'd1: reg_size = prod_v_reg;
      4'd2: reg_size = tp << (QBL + 3);
      4'd3: reg_size = QB_REC;
      4'd4: reg_size = tp << (QBL + 1);
      4'd5: reg_size = QB_REC + {20'd0, dim, 4'd0} + (nibble ? {20'd0, heads, 4'd0} : 32'd0);
      4'd6: reg_size = imp_en ? {tp[29:0], 2'b00} : 32'd0;
      4'd7: reg_size = nibble ? (tp << (dim_log - 3'd1)) : 32'd0;
      4'd8: reg_size = nibble ? {tp[29:0], 2'b00} : 32'd0;
      default: reg_size = 32'd0;
    endcase
    if (!many) begin
      reg_size = reg_size_one;
    end else if (kvs) begin
      reg_size = reg_size_kvs;
    end
  end
  // KV_STREAM: K and V buffers of one head (rows D + 8 and D bytes), score
  // and P buffers of 3*RC positions per row, state, records, O partial
  localparam integer KVS_SB_I = 12 * QB * RC;
  localparam integer KVS_PB_I = 3 * QB * RC;
  localparam [31:0] KVS_SB = KVS_SB_I[31:0];
  localparam [31:0] KVS_PB = KVS_PB_I[31:0];
  always @* begin
    case (reg_idx_reg)
      4'd0: reg_size_kvs = ({24'd0, dim} + 32'd8) << (RCL + 1);
      4'd1: reg_size_kvs = {24'd0, dim} << (RCL + 1);
      4'd2: reg_size_kvs = KVS_SB;
      4'd3: reg_size_kvs = QB_ST;
      4'd4: reg_size_kvs = KVS_PB;
      4'd5: reg_size_kvs = {QB_REC[30:0], 1'b0};
      4'd6: reg_size_kvs = {24'd0, dim} << (QBL + 2);
      default: reg_size_kvs = 32'd0;
    endcase
  end
  always @* begin
    case (reg_idx_reg)
      4'd0: reg_size_one = {16'd0, ks_bytes} << (RCL + 1);
      4'd1: reg_size_one = {16'd0, e_bytes} << (RCL + 1);
      4'd2: reg_size_one = {htp_reg[29:0], 2'b00};
      4'd3: reg_size_one = nibble ? {tp[29:0], 2'b00} : 32'd0;
      4'd4: reg_size_one = {21'd0, heads, 3'b000};
      4'd5: reg_size_one = htp_reg;
      4'd6: reg_size_one = {14'd0, e_bytes, 2'b00};
      4'd7: reg_size_one = {19'd0, heads, 5'b00000};
      default: reg_size_one = 32'd0;
    endcase
  end

  wire [31:0] size_r64 = (reg_size + 32'd63) & ~32'd63;
  wire [31:0] base_next = work + off_reg;

  // Regions walked: the ninth (the low-score buffer) only with MANY and
  // NIBBLE; every other command takes the eight cycles of decode.
  localparam [3:0] NREG_END = NREG[3:0];
  wire [3:0] reg_end = (many & nibble) ? NREG_END : (NREG_END - 4'd1);
  integer ri;
  always @(posedge clk) begin
    if (st_check2) begin
      reg_idx_reg <= 4'd0;
      off_reg <= 32'd0;
      wend_reg <= 32'd0;
    end else if (st_size) begin
      if (reg_idx_reg == 4'd0) begin
        htp_reg <= {7'd0, mul_p[24:0]};
      end
      if (reg_idx_reg == 4'd1) begin
        ht_kept_reg <= mul_p[24:0];
      end
      reg_idx_reg <= reg_idx_reg + 4'd1;
      // One region per cycle: its base, then the offset of the next one.
      // The product H*TP, taken in the first cycle, is used from the third.
      for (ri = 0; ri < NREG; ri = ri + 1) begin
        if (reg_idx_reg == ri[3:0]) begin
          base_reg[ri] <= base_next[SA_W-1:0];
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

  assign size_done = (reg_idx_reg == reg_end);

  // ---------------------------------------------------------------------
  // Bounds, second buffers and slots, function table
  // ---------------------------------------------------------------------
  // MANY bounds: Q ends at Q + NQ*E, O at O + (NQ-1)*O_STRIDE + E*size.
  wire [36:0] o_end_many = {5'd0, o_addr} + o_rows_reg + {5'd0, o_bytes};
  wire many_bound_bad = (({1'b0, q_addr} + {1'b0, q_bytes_reg}) > SPAD_END) |
      ((|o_stride[31:20]) & (nq != 16'd1)) | (o_end_many > {4'd0, SPAD_END});
  // Second K and V buffers and the PV records of decode; second slots of
  // the MANY score, state and P regions and its PV records
  reg [SA_W-1:0] kb1_reg;
  reg [SA_W-1:0] vb1_reg;
  reg [SA_W-1:0] recv_dec_reg;
  reg [SA_W-1:0] sb1_reg;
  reg [SA_W-1:0] st1_reg;
  reg [SA_W-1:0] pb1_reg;
  reg [SA_W-1:0] recv_many_reg;
  reg [SA_W-1:0] recd_reg;
  wire [31:0] ks_chunk = {16'd0, ks_bytes} << RCL;
  wire [31:0] e_chunk = {16'd0, e_bytes} << RCL;
  wire [31:0] sb_slot = tp << (QBL + 2);
  wire [31:0] pb_slot = tp << QBL;
  wire [31:0] qb_rec_d = QB_REC + {20'd0, dim, 4'd0};

  always @(posedge clk) begin
    if (st_check3) begin
      kb1_reg <= base_reg[0] + ks_chunk[SA_W-1:0];
      vb1_reg <= base_reg[1] + e_chunk[SA_W-1:0];
      recv_dec_reg <= base_reg[7] + {{(SA_W - 12) {1'b0}}, heads, 4'd0};
      sb1_reg <= base_reg[2] + sb_slot[SA_W-1:0];
      st1_reg <= base_reg[3] + QB_ST[SA_W-1:0];
      pb1_reg <= base_reg[4] + pb_slot[SA_W-1:0];
      recv_many_reg <= base_reg[5] + QB_REC[SA_W-1:0];
      recd_reg <= base_reg[5] + qb_rec_d[SA_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (st_check3) begin
      wend_bad_reg <= (({1'b0, work} + {1'b0, wend_reg}) > SPAD_END) | (many & many_bound_bad) |
          (many & nibble & (ht_kept_reg > 25'd65535));
      ftab_bad_reg <= (ftab_missing != {`NH_FTAB_REGIONS{1'b0}});
    end
  end

  assign wend_bad = wend_bad_reg;
  assign ftab_bad = ftab_bad_reg;

  // Bases as 32-bit scratchpad byte addresses
  localparam integer SA_PAD = 32 - SA_W;
  assign base0 = {{SA_PAD{1'b0}}, base_reg[0]};
  assign base1 = {{SA_PAD{1'b0}}, base_reg[1]};
  assign base2 = {{SA_PAD{1'b0}}, base_reg[2]};
  assign base3 = {{SA_PAD{1'b0}}, base_reg[3]};
  assign base4 = {{SA_PAD{1'b0}}, base_reg[4]};
  assign base5 = {{SA_PAD{1'b0}}, base_reg[5]};
  assign base6 = {{SA_PAD{1'b0}}, base_reg[6]};
  assign base7 = {{SA_PAD{1'b0}}, base_reg[7]};
  assign base8 = {{SA_PAD{1'b0}}, base_reg[8]};
  assign kb1 = {{SA_PAD{1'b0}}, kb1_reg};
  assign vb1 = {{SA_PAD{1'b0}}, vb1_reg};
  assign recv_dec = {{SA_PAD{1'b0}}, recv_dec_reg};
  assign sb1 = {{SA_PAD{1'b0}}, sb1_reg};
  assign st1 = {{SA_PAD{1'b0}}, st1_reg};
  assign pb1 = {{SA_PAD{1'b0}}, pb1_reg};
  assign recv_many = {{SA_PAD{1'b0}}, recv_many_reg};
  assign recd = {{SA_PAD{1'b0}}, recd_reg};

  // The slot header's reserved word; record addresses beside the word
  // address; low bits of the chunk count; bits above TP, above the
  // multiplier's products and above the scratchpad's address range.
  wire unused_setup = ^{hdr_reg[63:32], wr_addr_byte[2:0], wr_addr_byte[SA_W-1:WADDR_W+3],
                        kept_rc[2:0], nc_shift[16], tp_next[31:TP_W], mul_p[36:32],
                        base_next[31:SA_W], ks_chunk[31:SA_W], e_chunk[31:SA_W],
                        sb_slot[31:SA_W], pb_slot[31:SA_W], qb_rec_d[31:SA_W]};

endmodule
