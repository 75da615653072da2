// nh_cp_decode: descriptor decode of the command processor.
// Combinational. Maps a 64-byte descriptor to its issue class (NH_ENG_*),
// its ordering attributes (barrier, fence flag, keep-list slot use, table
// hazards), its semaphore fields and its static status: DESC_ERR for an
// unknown opcode, nonzero header bits 31:28, a reserved bit of w1 (OUT_F8
// off MATMUL, CONV, DWCONV and VEC) or a nonzero reserved field of a CTRL
// opcode, NO_ENGINE for a command whose engine is absent from
// ENG_PRESENT. A command with a nonzero static status is classed CTRL: it
// never reaches an engine port. It and a descriptor outside a job (the
// fetch's outside flag; the job check fails it) take no semaphore: WAIT_EN
// is dropped here, SIG_EN kept (it signals at its completion in the issue
// stage). The resource mask (bit e for engine e)
// names the engines an ATTN reserves (ARRAY, VECTOR, ATTN, K_CHAN, V_CHAN)
// or an engine command's own engine; CTRL and error entries name none.
// Latency: 0 cycles (used in the queue write stage). No handshake.
`include "nh_defs.vh"

module nh_cp_decode #(
    // Engines present, bit e for engine NH_ENG_* e; the default holds
    // DMA0..DMA3, ARRAY, VECTOR and CTRL, without SELECT and ATTN.
    parameter [`NH_ENG_NUM-1:0] ENG_PRESENT = 9'h13F
) (
    // Descriptor, and outside a job (taken by the fetch at the job boundary
    // and not a JOB_BEGIN that starts a job)
    input  wire [`NH_DESC_W-1:0] desc,
    input  wire                  outside,
    // Issue class and ordering attributes
    output reg  [  `NH_ENG_W-1:0] eng,
    output wire                   is_jb,
    output wire                   is_je,
    output wire                   barrier,
    output wire                   fence,
    output wire                   kl_rd,
    output wire                   kl_wr,
    output wire [            3:0] kl_slot,
    output wire                   is_attn,
    output wire                   is_selcls,
    output wire                   is_vec,
    output wire                   is_ftab,
    output reg  [`NH_ENG_NUM-2:0] res_mask,
    // Semaphores
    output wire                   wait_en,
    output wire [            3:0] wait_sem,
    output wire                   sig_en,
    output wire [            3:0] sig_sem,
    // Static completion status (NH_ST_OK, NH_ST_DESC_ERR, NH_ST_NO_ENGINE)
    output reg  [   `NH_ST_W-1:0] st_static
);

  // Reserved fields: header bits 31:28; in JOB_END, record address bits
  // 3:0 (16-byte alignment) and bits above the 40-bit address; body words
  // from word 4 on in every CTRL opcode (words 0..3 are the used ones).
  localparam integer HDR_RSVD_LSB = 28;
  localparam integer REC_ALIGN_W = 4;
  localparam integer REC_HI_W = `NH_AXI_ADDR_W - 32;
  localparam integer CTRL_USED_WORDS = 4;

  wire [31:0] w0 = desc[`NH_DW(0)];
  wire [31:0] w1 = desc[`NH_DW(1)];
  wire [31:0] w2 = desc[`NH_DW(2)];
  wire [31:0] w3 = desc[`NH_DW(3)];
  wire [`NH_OP_W-1:0] opcode = w0[`NH_HDR_OPCODE];

  wire op_nop = (opcode == `NH_OP_NOP);
  wire op_fence = (opcode == `NH_OP_FENCE);
  wire op_dma = (opcode == `NH_OP_DMA);
  wire op_array = (opcode == `NH_OP_MATMUL) | (opcode == `NH_OP_CONV) |
      (opcode == `NH_OP_DWCONV);
  wire op_sel = (opcode == `NH_OP_SELECT);
  wire op_impclr = (opcode == `NH_OP_IMP_CLEAR);
  wire op_imptab = (opcode == `NH_OP_IMP_STORE) | (opcode == `NH_OP_IMP_LOAD) |
      (opcode == `NH_OP_IMP_ADD);
  wire op_ctrl = op_nop | is_jb | is_je | op_fence;
  wire op_known = op_ctrl | op_dma | op_array | is_vec | is_ftab | is_selcls | is_attn;

  assign is_jb = (opcode == `NH_OP_JOB_BEGIN);
  assign is_je = (opcode == `NH_OP_JOB_END);
  assign is_vec = (opcode == `NH_OP_VEC);
  assign is_ftab = (opcode == `NH_OP_FTAB_LOAD);
  assign is_attn = (opcode == `NH_OP_ATTN);
  assign is_selcls = op_sel | op_impclr | op_imptab;

  // Engine of a known non-CTRL opcode (the DMA channel comes from CHAN).
  reg [`NH_ENG_W-1:0] eng_op;
  always @* begin
    eng_op = `NH_ENG_CTRL;
    if (op_dma) begin
      eng_op = `NH_ENG_DMA0 + {2'b00, w2[`NH_DMA_CHAN]};
    end else if (op_array) begin
      eng_op = `NH_ENG_ARRAY;
    end else if (is_vec | is_ftab) begin
      eng_op = `NH_ENG_VECTOR;
    end else if (is_selcls) begin
      eng_op = `NH_ENG_SELECT;
    end else if (is_attn) begin
      eng_op = `NH_ENG_ATTN;
    end
  end

  wire eng_absent = ~ENG_PRESENT[eng_op];

  // Reserved fields of CTRL opcodes: header bits 31:28, IRQ_EN except on
  // JOB_END, all of w1 (no keep-list slot), semaphore fields of the job
  // markers, and every body word the opcode does not define.
  wire rsvd_hdr = (|w0[31:HDR_RSVD_LSB]) | (w0[`NH_HDR_IRQ_EN] & ~is_je) | (|w1) |
      ((is_jb | is_je) & (w0[`NH_HDR_WAIT_EN] | w0[`NH_HDR_SIG_EN]));
  wire rsvd_w4up = |desc[`NH_DESC_W-1:CTRL_USED_WORDS*32];
  wire rsvd_body = ((op_nop | op_fence) & ((|w2) | (|w3) | rsvd_w4up)) |
      (is_jb & ((|w3) | rsvd_w4up)) |
      (is_je & ((|w2[REC_ALIGN_W-1:0]) | (|w3[31:REC_HI_W]) | rsvd_w4up));
  wire ctrl_rsvd = op_ctrl & (rsvd_hdr | rsvd_body);
  // Header bits 31:28 of w0 and bits 31:8 of w1 are reserved for every
  // opcode, w1 bit 7 (OUT_F8, an FP8 output) for every opcode but the
  // ARRAY opcodes and VEC.
  wire hdr_rsvd = (|w0[31:HDR_RSVD_LSB]) | (|w1[31:`NH_HDR_W1_RSVD_LSB]) |
      (w1[`NH_HDR_OUT_F8] & ~op_array & ~is_vec);

  always @* begin
    st_static = `NH_ST_OK;
    if (~op_known | ctrl_rsvd | hdr_rsvd) begin
      st_static = `NH_ST_DESC_ERR;
    end else if (~op_ctrl & eng_absent) begin
      st_static = `NH_ST_NO_ENGINE;
    end
  end

  always @* begin
    eng = eng_op;
    if (st_static != `NH_ST_OK) begin
      eng = `NH_ENG_CTRL;
    end
  end

  // Resource mask of the ATTN reservation. An ATTN names the array, the
  // vector unit, itself and its two DMA channels; the command processor
  // orders any entry whose mask meets an ATTN's around it.
  localparam integer NE = `NH_ENG_NUM - 1;
  wire [1:0] attn_k_chan = w2[`NH_ATTN_K_CHAN];
  wire [1:0] attn_v_chan = w2[`NH_ATTN_V_CHAN];
  wire [NE-1:0] attn_res = ({{(NE - 1) {1'b0}}, 1'b1} << `NH_ENG_ARRAY) |
      ({{(NE - 1) {1'b0}}, 1'b1} << `NH_ENG_VECTOR) |
      ({{(NE - 1) {1'b0}}, 1'b1} << `NH_ENG_ATTN) |
      ({{(NE - 1) {1'b0}}, 1'b1} << (`NH_ENG_DMA0 + {2'b00, attn_k_chan})) |
      ({{(NE - 1) {1'b0}}, 1'b1} << (`NH_ENG_DMA0 + {2'b00, attn_v_chan}));

  always @* begin
    res_mask = {NE{1'b0}};
    if (eng == `NH_ENG_ATTN) begin
      res_mask = attn_res;
    end else if (eng != `NH_ENG_CTRL) begin
      res_mask = {{(NE - 1) {1'b0}}, 1'b1} << eng;
    end
  end

  assign barrier = op_fence | is_jb | is_je;
  assign fence = barrier | w0[`NH_HDR_FENCE];
  // Keep-list slot readers are gather (DMA), the array commands and
  // attention; the select writes the slot.
  assign kl_wr = w1[`NH_HDR_KL_EN] & op_sel;
  assign kl_rd = w1[`NH_HDR_KL_EN] & (op_dma | op_array | is_attn);
  assign kl_slot = w1[`NH_HDR_KL_SLOT];

  // The job id is checked at issue against the running job.
  wire unused_job = ^w0[`NH_HDR_JOB];

  // A descriptor with a static error or outside a job never waits: no other
  // command's completion is needed to fail it, and a wait for a semaphore
  // that nothing signals (outside a job no job runs) would hold the queue
  // head.
  assign wait_en = w0[`NH_HDR_WAIT_EN] & (st_static == `NH_ST_OK) & ~outside;
  assign wait_sem = w0[`NH_HDR_WAIT_SEM];
  assign sig_en = w0[`NH_HDR_SIG_EN];
  assign sig_sem = w0[`NH_HDR_SIG_SEM];

endmodule
