// nh_attn: attention sequencer (ATTN engine). Takes an ATTN command, checks
// its fields, steps nh_attn_setup through the slot header and parameter
// record reads, the checks that depend on them (COUNT, K_ZP, the work-area
// size, the importance tables, the function table) and the ARRAY column
// record writes, then hands the command to nh_attn_sched, whose decode or
// MANY scheduler issues the sub-commands on the owned engines (att_own from
// acceptance to completion). Completes in order, one command at a time
// (ATTN is one engine; the owned engines give the throughput). Latency from
// acceptance to the first sub-command offer: about 30 cycles plus 4 per
// head (reads, region sizes, record writes); MANY adds four product cycles.
// Handshakes: engine issue port (cmd_ready while idle), scratchpad client
// rules (requests from flops, gated by abort_req), fault events one per
// cycle. Abort: requests and offers are withdrawn in the cycle abort_req
// rises, quiesced rises once the reads in flight are answered and a
// poisoned header or record word's POISON event (raised then if the abort
// dropped it) has left.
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
  // MANY: query block of ARRAY_ROWS rows
  localparam integer QB = ARRAY_ROWS;
  localparam integer QBL = $clog2(QB);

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
  wire kvs = w2[`NH_ATTN_KV_STREAM];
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
  wire rsvd = w2[`NH_ATTN_FLAGS_RSVD7] | (|w2[`NH_ATTN_FLAGS_RSVD_KVS]) | (|w11[31:24]) | (|w15);
  wire range_bad = (heads == 8'd0) | ({24'd0, heads} > MAX_HEADS) | ~d_ok |
      (tokens == 16'd0) | ({16'd0, tokens} > MAX_TOKENS) | (nq == 16'd0) |
      (~many & (nq != 16'd1)) | (causal & ~many) | (kvs & (~many | nibble | imp_en));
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
  // Setup steps: reads, checks, work area, record writes
  // ---------------------------------------------------------------------
  wire req_taken;
  wire rd_issued;
  wire rd_done;
  wire rd_idle;
  wire poison;
  wire [31:0] poison_addr;
  wire mul_done;
  wire check2_bad;
  wire size_done;
  wire wend_bad;
  wire ftab_bad;
  wire wr_done;
  wire [15:0] kept;
  wire [15:0] nchunks;
  wire [15:0] nlast;
  wire [31:0] tp;
  wire [15:0] kept_heads;
  wire pruned;
  wire [31:0] scale;
  wire [31:0] l_thr;
  wire [7:0] k_zp;
  wire [7:0] v_zp;
  wire [7:0] out_zp;
  wire [31:0] slot_addr;
  // Function-table regions that the command needs and are not loaded
  wire [3:0] ftab_need = (4'd1 << `NH_FTAB_R_EXP2) | (4'd1 << `NH_FTAB_R_RECIP);
  wire [3:0] ftab_missing = ~ftab_loaded & ftab_need;
  wire [31:0] base0;
  wire [31:0] base1;
  wire [31:0] base2;
  wire [31:0] base3;
  wire [31:0] base4;
  wire [31:0] base5;
  wire [31:0] base6;
  wire [31:0] base7;
  wire [31:0] base8;
  wire [31:0] kb1;
  wire [31:0] vb1;
  wire [31:0] recv_dec;
  wire [31:0] sb1;
  wire [31:0] st1;
  wire [31:0] pb1;
  wire [31:0] recv_many;
  wire [31:0] recd;

  nh_attn_setup #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .SPAD_KB   (SPAD_KB),
      .MAX_TOKENS(MAX_TOKENS),
      .WADDR_W   (WADDR_W),
      .BADDR_W   (BADDR_W)
  ) u_setup (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .st_check      (state_reg == S_CHECK),
      .st_read       (state_reg == S_READ),
      .st_check2     (state_reg == S_CHECK2),
      .st_mul        (state_reg == S_MUL),
      .st_size       (state_reg == S_SIZE),
      .st_check3     (state_reg == S_CHECK3),
      .st_write      (state_reg == S_WRITE),
      .static_bad    (static_bad_reg),
      .many          (many),
      .kvs           (kvs),
      .nibble        (nibble),
      .imp_en        (imp_en),
      .kl_slot       (kl_slot),
      .kl_en         (kl_en),
      .kl_tok        (kl_tok),
      .kl_head       (kl_head),
      .heads         (heads),
      .dim           (dim),
      .dim_log       (dim_log),
      .tokens        (tokens),
      .nq            (nq),
      .q_pos0        (q_pos0),
      .q_addr        (q_addr),
      .o_addr        (o_addr),
      .o_stride      (o_stride),
      .work          (work),
      .param         (param),
      .e_bytes       (e_bytes),
      .ks_bytes      (ks_bytes),
      .o_bytes       (o_bytes),
      .kl_base       (kl_base),
      .kl_shift      (kl_shift),
      .imp_cleared   (imp_cleared),
      .ftab_missing  (ftab_missing),
      .att_req_valid (att_req_valid),
      .att_req_ready (att_req_ready),
      .att_req_write (att_req_write),
      .att_req_addr  (att_req_addr),
      .att_req_wdata (att_req_wdata),
      .att_req_wmask (att_req_wmask),
      .att_rsp_valid (att_rsp_valid),
      .att_rsp_rdata (att_rsp_rdata),
      .att_rsp_poison(att_rsp_poison),
      .req_taken     (req_taken),
      .rd_issued     (rd_issued),
      .rd_done       (rd_done),
      .rd_idle       (rd_idle),
      .poison        (poison),
      .poison_addr   (poison_addr),
      .mul_done      (mul_done),
      .check2_bad    (check2_bad),
      .size_done     (size_done),
      .wend_bad      (wend_bad),
      .ftab_bad      (ftab_bad),
      .wr_done       (wr_done),
      .kept          (kept),
      .nchunks       (nchunks),
      .nlast         (nlast),
      .tp            (tp),
      .kept_heads    (kept_heads),
      .pruned        (pruned),
      .scale         (scale),
      .l_thr         (l_thr),
      .k_zp          (k_zp),
      .v_zp          (v_zp),
      .out_zp        (out_zp),
      .slot_addr     (slot_addr),
      .base0         (base0),
      .base1         (base1),
      .base2         (base2),
      .base3         (base3),
      .base4         (base4),
      .base5         (base5),
      .base6         (base6),
      .base7         (base7),
      .base8         (base8),
      .kb1           (kb1),
      .vb1           (vb1),
      .recv_dec      (recv_dec),
      .sb1           (sb1),
      .st1           (st1),
      .pb1           (pb1),
      .recv_many     (recv_many),
      .recd          (recd)
  );

  // ---------------------------------------------------------------------
  // Command state
  // ---------------------------------------------------------------------
  // Scheduler results (nh_attn_sched: the decode or the MANY scheduler)
  wire seq_done;
  wire [`NH_ST_W-1:0] seq_status;
  wire seq_refetch_err;
  wire [`NH_AXI_ADDR_W-1:0] seq_refetch_info;
  wire seq_progress;
  reg [`NH_ST_W-1:0] st_reg;
  reg [`NH_FLT_W-1:0] ev_src_reg;
  reg ev_en_reg;
  reg [`NH_FLT_INFO_W-1:0] ev_info_reg;
  wire [`NH_FLT_INFO_W-1:0] desc_info = {28'd0, tag_reg, `NH_OP_ATTN};

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: if (accept) state_next = S_CHECK;
      S_CHECK: state_next = S_READ;
      S_READ: if (static_bad_reg) state_next = S_END;
        else if (rd_issued) state_next = S_WAIT;
      S_WAIT: if (rd_done && rd_idle) state_next = S_CHECK2;
      S_CHECK2: state_next = poison ? S_END : (many ? S_MUL : S_SIZE);
      S_MUL: if (mul_done) state_next = S_SIZE;
      S_SIZE: if (check2_bad) state_next = S_END;
        else if (size_done) state_next = S_CHECK3;
      S_CHECK3: state_next = S_WRITE;
      S_WRITE: if (wend_bad || ftab_bad) state_next = S_END;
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
    end else if (state_reg == S_CHECK2 && poison) begin
      st_reg <= `NH_ST_POISON;
      ev_en_reg <= 1'b1;
      ev_src_reg <= `NH_FLT_POISON;
      ev_info_reg <= {8'd0, poison_addr};
    end else if (state_reg == S_SIZE && check2_bad) begin
      st_reg <= `NH_ST_DESC_ERR;
      ev_en_reg <= 1'b1;
      ev_src_reg <= `NH_FLT_DESC;
      ev_info_reg <= desc_info;
    end else if (state_reg == S_WRITE && wend_bad) begin
      st_reg <= `NH_ST_DESC_ERR;
      ev_en_reg <= 1'b1;
      ev_src_reg <= `NH_FLT_DESC;
      ev_info_reg <= desc_info;
    end else if (state_reg == S_WRITE && ftab_bad) begin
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
  // would drop (in S_READ, S_WAIT, S_CHECK2 or S_END: poison leads
  // straight to S_END, and S_CHECK still shows the last command's flag), is
  // raised in the cycle after the abort's first; a busy state with abort_req
  // holds in that first cycle only.
  wire ab_pois = abort_req && poison && ((state_reg == S_READ) ||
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
      flt_info <= {8'd0, poison_addr};
    end else if (seq_refetch_err) begin
      flt_src <= `NH_FLT_REFETCH;
      flt_info <= seq_refetch_info;
    end else begin
      flt_src <= ev_src_reg;
      flt_info <= ev_info_reg;
    end
  end

  // Completion, layer count, ownership
  wire seq_start = (state_reg == S_WRITE) && wr_done && !wend_bad && !ftab_bad;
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
      quiesced <= abort_req && rd_idle && !ab_pois;
    end
  end


  // ---------------------------------------------------------------------
  // Schedulers (decode and MANY), their completion tracking and offer
  // ---------------------------------------------------------------------
  nh_attn_sched #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .RCL       (RCL),
      .MAX_HEADS (MAX_HEADS),
      .MAX_TOKENS(MAX_TOKENS),
      .SA_W      (BADDR_W + 1)
  ) u_sched (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .dec_start     (dec_start),
      .many_start    (many_start),
      .kvs           (kvs),
      .job           (job),
      .kl_slot       (kl_slot),
      .kl_tok        (kl_tok),
      .pruned        (pruned),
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
      .kept          (kept),
      .nchunks       (nchunks),
      .nlast         (nlast),
      .kept_heads    (kept_heads),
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
      .base0         (base0),
      .base1         (base1),
      .base2         (base2),
      .base3         (base3),
      .base4         (base4),
      .base5         (base5),
      .base6         (base6),
      .base7         (base7),
      .base8         (base8),
      .kb1           (kb1),
      .vb1           (vb1),
      .recv_dec      (recv_dec),
      .sb1           (sb1),
      .st1           (st1),
      .pb1           (pb1),
      .recv_many     (recv_many),
      .recd          (recd),
      .e_bytes       (e_bytes),
      .ek_bytes      (ek_bytes),
      .ks_bytes      (ks_bytes),
      .tp            (tp),
      .att_cmd_valid (att_cmd_valid),
      .att_cmd_ready (att_cmd_ready),
      .att_cmd_desc  (att_cmd_desc),
      .att_cpl_valid (att_cpl_valid),
      .att_cpl_status(att_cpl_status),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag),
      .done          (seq_done),
      .done_status   (seq_status),
      .refetch_err   (seq_refetch_err),
      .refetch_info  (seq_refetch_info),
      .progress      (seq_progress)
  );

  // Fields read elsewhere or not at all (the command processor checks w1's
  // reserved bits; the job and the opcode are known).
  wire unused_fields = ^{cmd_w2[31:12], cmd_w2[7:0], w0[31:16], w0[7:0], w1[31:7]};

endmodule
