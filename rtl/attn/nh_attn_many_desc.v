// nh_attn_many_desc: descriptor builder of the MANY (prefill) sub-commands.
// Combinational: from the picked sub-command of nh_attn_many (type, fetch
// chunk or pair fields, slot) and the command's fields it forms the 64-byte
// DMA, MATMUL or VEC descriptor of the attention sequencer page, "Many
// queries (prefill)" (K and V fetch chunks into the resident regions; QK^T
// as a plain MATMUL with the keys as A rows and C_TRANS; ATT_P1 and ATT_P2
// over a row group of the block; PV as a plain MATMUL with B_KMAJOR and FP_PATH),
// and the owned engine it goes to (0..3 a DMA channel, 4 ARRAY, 5 VECTOR).
// The VEC MANY field (w14 bit 0) is set only where a MANY field is used
// (CAUSAL). Latency: 0 cycles (registered in the
// offer register of nh_attn_many). No handshake.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_many_desc (
    // Picked sub-command
    input  wire [ `NH_AT_TYPE_W-1:0] p_type,
    input  wire [              15:0] p_first,
    input  wire [              15:0] p_n,
    input  wire [`NH_AXI_ADDR_W-1:0] p_mem,
    input  wire [              31:0] p_spad,
    input  wire                      p_slot,
    input  wire [               5:0] p_rows,
    input  wire [               5:0] p_r0,
    input  wire [              31:0] p_soff,
    input  wire [              31:0] p_poff,
    input  wire [              16:0] p_qp,
    input  wire [              31:0] p_head_d,
    input  wire [              31:0] p_qrow,
    input  wire [              31:0] p_orow,
    // Command fields
    input  wire [               7:0] job,
    input  wire [               3:0] kl_slot,
    input  wire                      kl_tok,
    input  wire                      pruned,
    input  wire                      causal,
    input  wire [               1:0] out_fmt,
    input  wire                      out_signed,
    input  wire [               1:0] k_chan,
    input  wire [               1:0] v_chan,
    input  wire [               7:0] heads,
    input  wire [               7:0] dim,
    input  wire [              15:0] tokens,
    input  wire [              15:0] k_tstride,
    input  wire [              15:0] v_tstride,
    input  wire [              31:0] o_stride,
    input  wire [              31:0] scale,
    input  wire [               7:0] k_zp,
    input  wire [               7:0] out_zp,
    // Work-area addresses and sizes
    input  wire [              31:0] kreg,
    input  wire [              31:0] vreg,
    input  wire [              31:0] sb0,
    input  wire [              31:0] sb1,
    input  wire [              31:0] st0,
    input  wire [              31:0] st1,
    input  wire [              31:0] pb0,
    input  wire [              31:0] pb1,
    input  wire [              31:0] recq,
    input  wire [              31:0] recv,
    input  wire [              15:0] e_bytes,
    input  wire [              15:0] ek_bytes,
    input  wire [              15:0] ks_bytes,
    input  wire [              31:0] tp,
    // Descriptor and its engine
    output reg  [    `NH_DESC_W-1:0] desc,
    output reg  [               2:0] eng
);

  localparam [2:0] ENG_ARRAY = 3'd4;
  localparam [2:0] ENG_VECTOR = 3'd5;
  localparam [7:0] MAX_LEN_ALL = 8'd255;

  wire is_k = (p_type == `NH_AT_K);
  wire is_v = (p_type == `NH_AT_V);
  wire is_dma = is_k | is_v;
  wire is_qk = (p_type == `NH_AT_A);
  wire is_pv = (p_type == `NH_AT_PV);
  wire is_arr = is_qk | is_pv;
  wire is_p1 = (p_type == `NH_AT_P1);

  wire [15:0] d16 = {8'd0, dim};
  wire [15:0] h16 = {8'd0, heads};
  wire [15:0] rows16 = {10'd0, p_rows};
  wire [31:0] tp4 = {tp[29:0], 2'b00};
  wire out_bf16 = (out_fmt == `NH_OUT_BF16);
  // h*D*size: the head's first output element of a query row
  wire [31:0] head_o = out_bf16 ? {p_head_d[30:0], 1'b0} : p_head_d;
  // Rows taking part: every row of the group (ROWS at most MAX_HEADS)
  wire [15:0] row_mask = (p_rows >= 6'd16) ? 16'hFFFF : ((16'd1 << p_rows[3:0]) - 16'd1);
  wire vec_many = causal;
  wire [31:0] st_off = {23'd0, p_r0, 3'b000};

  // Header words
  reg [31:0] w0;
  reg [31:0] w1;

  always @* begin
    w0 = 32'd0;
    w0[`NH_HDR_JOB] = job;
    if (is_dma) begin
      w0[`NH_HDR_OPCODE] = `NH_OP_DMA;
    end else if (is_arr) begin
      w0[`NH_HDR_OPCODE] = `NH_OP_MATMUL;
    end else begin
      w0[`NH_HDR_OPCODE] = `NH_OP_VEC;
    end
  end

  // Keep-list slot use of the fetches: the window gather reads the slot's
  // tokens, the pruned form its head mask.
  always @* begin
    w1 = 32'd0;
    if (is_dma & (kl_tok | pruned)) begin
      w1[`NH_HDR_KL_SLOT] = kl_slot;
      w1[`NH_HDR_KL_EN] = 1'b1;
      w1[`NH_HDR_KL_TOKENS] = kl_tok;
      w1[`NH_HDR_KL_HEADS] = pruned;
    end
  end

  // DMA body: chunk of K (rows KS apart) or V (rows E apart)
  reg [31:0] dw[2:15];
  integer i;
  always @* begin
    for (i = 2; i < 16; i = i + 1) dw[i] = 32'd0;
    dw[2][`NH_DMA_CHAN] = is_v ? v_chan : k_chan;
    dw[2][`NH_DMA_GATHER] = kl_tok;
    dw[2][`NH_AT_DMA_WINDOW] = kl_tok;
    dw[2][`NH_DMA_MAX_LEN] = MAX_LEN_ALL;
    dw[`NH_DMA_MEM_LO_WORD] = p_mem[31:0];
    dw[`NH_DMA_MEM_HI_WORD] = {24'd0, p_mem[`NH_AXI_ADDR_W-1:32]};
    dw[`NH_DMA_SPAD_WORD] = p_spad;
    dw[`NH_DMA_SIZE_WORD][`NH_DMA_ROWS] = kl_tok ? tokens : p_n;
    dw[`NH_DMA_PLANE_WORD][`NH_DMA_PLANES] = 16'd1;
    dw[`NH_DMA_MEM_RS_WORD] = {16'd0, is_v ? v_tstride : k_tstride};
    dw[`NH_DMA_SPAD_RS_WORD] = {16'd0, is_v ? e_bytes : ks_bytes};
    if (pruned) begin
      // One plane per head; pruned heads' planes are skipped.
      dw[`NH_DMA_SIZE_WORD][`NH_DMA_ROW_BYTES] = d16;
      dw[`NH_DMA_PLANE_WORD][`NH_DMA_PLANES] = h16;
      dw[`NH_DMA_MEM_PS_WORD] = {16'd0, d16};
      dw[`NH_DMA_SPAD_PS_WORD] = {16'd0, d16};
    end else begin
      dw[`NH_DMA_SIZE_WORD][`NH_DMA_ROW_BYTES] = is_v ? e_bytes : ek_bytes;
    end
    if (kl_tok) begin
      dw[`NH_DMA_WIN_WORD] = {p_n, p_first};
    end
  end

  // MATMUL body
  reg [31:0] aw[2:15];
  always @* begin
    for (i = 2; i < 16; i = i + 1) aw[i] = 32'd0;
    aw[2][`NH_AR_IN_FMT] = 4'd0;
    if (is_qk) begin
      // Rows = keys (A, zero point K_ZP), columns = the block's queries
      // (B, zero point Q_ZP from the records), scores stored [q][t].
      aw[2][`NH_AR_A_SIGNED] = 1'b1;
      aw[2][`NH_AR_B_SIGNED] = 1'b1;
      aw[2][`NH_AR_OUT_FMT] = `NH_OUT_INT32;
      aw[2][`NH_AR_A_ZP] = k_zp;
      aw[`NH_AR_A_ADDR_WORD] = kreg + p_head_d;
      aw[`NH_AR_B_ADDR_WORD] = p_qrow + p_head_d;
      aw[`NH_AR_C_ADDR_WORD] = p_slot ? sb1 : sb0;
      aw[`NH_AR_P_ADDR_WORD] = recq;
      aw[`NH_AR_A_STRIDE_WORD] = {16'd0, ks_bytes};
      aw[`NH_AR_B_STRIDE_WORD] = {16'd0, e_bytes};
      aw[`NH_AR_C_STRIDE_WORD] = tp4;
      aw[`NH_AR_DIM0_WORD] = {rows16, p_n};
      aw[`NH_AR_DIM1_WORD] = {16'd0, d16};
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_C_TRANS] = 1'b1;
    end else begin
      // Rows = queries (A = P, u8), columns = dimensions (B = V, K-major,
      // zero point V_ZP from the records), O in the command's format.
      aw[2][`NH_AR_B_SIGNED] = 1'b1;
      aw[2][`NH_AR_B_KMAJOR] = 1'b1;
      aw[2][`NH_AR_OUT_FMT] = out_fmt;
      aw[2][`NH_AR_OUT_SIGNED] = out_signed;
      aw[2][`NH_AR_OUT_ZP] = out_zp;
      aw[`NH_AR_A_ADDR_WORD] = p_slot ? pb1 : pb0;
      aw[`NH_AR_B_ADDR_WORD] = vreg + p_head_d;
      aw[`NH_AR_C_ADDR_WORD] = p_orow + head_o;
      aw[`NH_AR_P_ADDR_WORD] = recv;
      aw[`NH_AR_A_STRIDE_WORD] = tp;
      aw[`NH_AR_B_STRIDE_WORD] = {16'd0, e_bytes};
      aw[`NH_AR_C_STRIDE_WORD] = o_stride;
      aw[`NH_AR_DIM0_WORD] = {d16, rows16};
      aw[`NH_AR_DIM1_WORD] = {16'd0, p_n};
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_FP_PATH] = 1'b1;
    end
  end

  // VEC body: ATT_P1 (ATT_INIT) or ATT_P2 over a row group
  reg [31:0] vw[2:15];
  always @* begin
    for (i = 2; i < 16; i = i + 1) vw[i] = 32'd0;
    vw[2][`NH_VEC_OP] = is_p1 ? `NH_VOP_ATT_P1 : `NH_VOP_ATT_P2;
    vw[2][`NH_VEC_A_FMT] = `NH_VF_INT32;
    vw[2][`NH_AT_VEC_INIT] = is_p1;
    vw[3][`NH_VEC_ROWS] = rows16;
    vw[3][`NH_VEC_COLS] = p_n;
    vw[`NH_VEC_A_ADDR_WORD] = (p_slot ? sb1 : sb0) + p_soff;
    vw[`NH_VEC_A_STRIDE_WORD] = tp4;
    vw[`NH_VEC_P_ADDR_WORD] = (p_slot ? st1 : st0) + st_off;
    vw[`NH_VEC_SCALE_WORD] = scale;
    vw[`NH_AT_VEC_MASK_WORD][`NH_AT_VEC_ROW_MASK] = row_mask;
    if (!is_p1) begin
      vw[2][`NH_VEC_OUT_FMT] = `NH_VF_INT8;
      vw[`NH_VEC_C_ADDR_WORD] = (p_slot ? pb1 : pb0) + p_poff;
      vw[`NH_VEC_C_STRIDE_WORD] = tp;
    end
    vw[`NH_AT_VEC_QPOS_WORD][`NH_AT_VEC_QPOS] = causal ? (p_qp + {11'd0, p_r0}) : 17'd0;
    vw[`NH_AT_VEC_MANY_WORD][`NH_AT_VEC_MANY] = vec_many;
    vw[`NH_AT_VEC_MANY_WORD][`NH_AT_VEC_CAUSAL] = causal;
  end

  always @* begin
    desc = {`NH_DESC_W{1'b0}};
    desc[`NH_DW(0)] = w0;
    desc[`NH_DW(1)] = w1;
    for (i = 2; i < 16; i = i + 1) begin
      desc[i*32+:32] = is_dma ? dw[i] : (is_arr ? aw[i] : vw[i]);
    end
    if (is_dma) begin
      eng = {1'b0, is_v ? v_chan : k_chan};
    end else if (is_arr) begin
      eng = ENG_ARRAY;
    end else begin
      eng = ENG_VECTOR;
    end
  end

endmodule
