// nh_attn_desc: sub-command descriptor builder of the attention sequencer.
// Combinational: from the picked sub-command (type, chunk, head, buffer,
// chunk length, memory address, head offsets) and the command's fields it
// forms the 64-byte DMA, MATMUL or VEC descriptor of the attention
// sequencer page ("Single query (decode)", "Progressive precision") and
// the owned engine it goes to (0..3 a DMA channel, 4 ARRAY, 5 VECTOR).
// Latency: 0 cycles (its output is registered in the offer register of
// nh_attn_seq). No handshake.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_desc #(
    // log2 of the fetch chunk RC
    parameter integer RCL = 5
) (
    // Picked sub-command
    input  wire [ `NH_AT_TYPE_W-1:0] p_type,
    input  wire [              15:0] p_chunk,
    input  wire                      p_first,
    input  wire                      p_last,
    input  wire                      p_buf,
    input  wire [              15:0] p_n,
    input  wire [  `NH_AXI_ADDR_W-1:0] p_mem,
    input  wire [              15:0] p_set,
    input  wire [              31:0] p_head_d,
    input  wire [              31:0] p_head_tp,
    input  wire [              31:0] p_head_8,
    // Command fields
    input  wire [               7:0] job,
    input  wire [               3:0] kl_slot,
    input  wire                      kl_tok,
    input  wire                      pruned,
    input  wire                      nibble,
    input  wire                      imp_en,
    input  wire [               1:0] out_fmt,
    input  wire                      out_signed,
    input  wire [               1:0] k_chan,
    input  wire [               1:0] v_chan,
    input  wire [               7:0] heads,
    input  wire [               7:0] dim,
    input  wire [              15:0] tokens,
    input  wire [              15:0] kept,
    input  wire [              15:0] kept_heads,
    input  wire [              15:0] k_tstride,
    input  wire [              15:0] v_tstride,
    input  wire [              31:0] q_addr,
    input  wire [              31:0] o_addr,
    input  wire [              31:0] scale,
    input  wire [              31:0] l_thr,
    input  wire [               7:0] k_zp,
    input  wire [               7:0] v_zp,
    input  wire [               7:0] out_zp,
    input  wire [              31:0] slot_addr,
    // Work-area addresses and sizes
    input  wire [              31:0] kb0,
    input  wire [              31:0] kb1,
    input  wire [              31:0] vb0,
    input  wire [              31:0] vb1,
    input  wire [              31:0] sb,
    input  wire [              31:0] lb,
    input  wire [              31:0] st,
    input  wire [              31:0] pb,
    input  wire [              31:0] opb,
    input  wire [              31:0] recq,
    input  wire [              31:0] recv,
    input  wire [              15:0] e_bytes,
    input  wire [              15:0] ek_bytes,
    // K buffer row stride KS (EK + 8)
    input  wire [              15:0] ks_bytes,
    input  wire [              31:0] tp,
    // Descriptor and its engine
    output reg  [      `NH_DESC_W-1:0] desc,
    output reg  [               2:0] eng
);

  localparam [2:0] ENG_ARRAY = 3'd4;
  localparam [2:0] ENG_VECTOR = 3'd5;
  localparam [7:0] MAX_LEN_ALL = 8'd255;
  localparam integer RC = 1 << RCL;

  wire is_k = (p_type == `NH_AT_K);
  wire is_kl = (p_type == `NH_AT_KL);
  wire is_v = (p_type == `NH_AT_V) | (p_type == `NH_AT_VL);
  wire is_dma = is_k | is_kl | is_v;
  wire is_a = (p_type == `NH_AT_A);
  wire is_la = (p_type == `NH_AT_LA);
  wire is_pv = (p_type == `NH_AT_PV) | (p_type == `NH_AT_PVL);
  wire is_arr = is_a | is_la | is_pv;
  wire is_p1 = (p_type == `NH_AT_P1);
  wire is_r1 = (p_type == `NH_AT_R1);
  wire is_flag = (p_type == `NH_AT_FLAG);
  wire is_p2u = (p_type == `NH_AT_P2U);
  wire is_p2h = (p_type == `NH_AT_P2H);
  wire is_imp = (p_type == `NH_AT_IMP);

  // Sizes of one head's block: D bytes of K or V, D/2 of a nibble plane.
  wire [15:0] d16 = {8'd0, dim};
  wire [15:0] dk16 = nibble ? {9'd0, dim[7:1]} : d16;
  wire [15:0] dhalf = {9'd0, dim[7:1]};
  wire [15:0] h16 = {8'd0, heads};
  wire [15:0] rc16 = RC[15:0];
  wire [15:0] out_size = (out_fmt == `NH_OUT_BF16) ? 16'd2 : 16'd1;
  wire [31:0] chunk_off4 = {14'd0, p_chunk, 2'b00} << RCL;
  wire [31:0] chunk_off1 = {16'd0, p_chunk} << RCL;
  wire [31:0] tp4 = {tp[29:0], 2'b00};
  wire [31:0] d4 = {14'd0, d16, 2'b00};
  wire [31:0] o_head_stride = {15'd0, d16, 1'b0} >> (out_size == 16'd1);
  // H * n_c with n_c at most RC (RCL + 1 bits)
  wire [31:0] k_heads_n = {16'd0, h16 * {{(15 - RCL) {1'b0}}, p_n[RCL:0]}};
  wire [15:0] head_mask = (heads >= 8'd16) ? 16'hFFFF : ((16'd1 << heads[3:0]) - 16'd1);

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

  // Keep-list slot use: the window gather reads the slot's tokens; the
  // pruned forms of the K and V fetches and of the QK^T read its head mask.
  always @* begin
    w1 = 32'd0;
    if ((is_dma & kl_tok) | ((is_k | is_v | is_a) & pruned)) begin
      w1[`NH_HDR_KL_SLOT] = kl_slot;
      w1[`NH_HDR_KL_EN] = 1'b1;
    end
    if (is_dma & kl_tok) begin
      w1[`NH_HDR_KL_TOKENS] = 1'b1;
    end
    if ((is_k | is_v | is_a) & pruned) begin
      w1[`NH_HDR_KL_HEADS] = 1'b1;
    end
  end

  // DMA body
  reg [31:0] dw[2:15];
  integer i;
  always @* begin
    for (i = 2; i < 16; i = i + 1) dw[i] = 32'd0;
    dw[2][`NH_DMA_CHAN] = is_v ? v_chan : k_chan;
    dw[2][`NH_DMA_GATHER] = kl_tok;
    dw[2][`NH_AT_DMA_WINDOW] = kl_tok;
    dw[2][`NH_DMA_MAX_LEN] = MAX_LEN_ALL;
    dw[3] = p_mem[31:0];
    dw[4] = {24'd0, p_mem[`NH_AXI_ADDR_W-1:32]};
    dw[5] = is_v ? (p_buf ? vb1 : vb0) : (p_buf ? kb1 : kb0);
    dw[6][`NH_DMA_ROWS] = kl_tok ? tokens : p_n;
    dw[7][`NH_DMA_PLANES] = 16'd1;
    if (is_kl) begin
      dw[6][`NH_DMA_ROW_BYTES] = dhalf;
      dw[8] = {16'd0, k_tstride};
      dw[10] = {16'd0, dhalf};
    end else if (pruned) begin
      // Pruned form: one plane per head, pruned heads' planes skipped.
      dw[6][`NH_DMA_ROW_BYTES] = is_v ? d16 : dk16;
      dw[7][`NH_DMA_PLANES] = h16;
      dw[8] = {16'd0, is_v ? v_tstride : k_tstride};
      dw[9] = {16'd0, is_v ? d16 : dk16};
      dw[10] = {16'd0, is_v ? e_bytes : ks_bytes};
      dw[11] = {16'd0, is_v ? d16 : dk16};
    end else begin
      dw[6][`NH_DMA_ROW_BYTES] = is_v ? e_bytes : ek_bytes;
      dw[8] = {16'd0, is_v ? v_tstride : k_tstride};
      dw[10] = {16'd0, is_v ? e_bytes : ks_bytes};
    end
    if (kl_tok) begin
      dw[14] = {rc16, chunk_off1[15:0]};
    end
  end

  // MATMUL body
  reg [31:0] aw[2:15];
  always @* begin
    for (i = 2; i < 16; i = i + 1) aw[i] = 32'd0;
    // The low plane is unsigned: LA leaves A_SIGNED clear.
    aw[2][`NH_AR_A_SIGNED] = ~is_la;
    aw[2][`NH_AR_B_SIGNED] = ~is_pv;
    aw[2][`NH_AR_OUT_FMT] = (is_pv & p_last) ? out_fmt : `NH_OUT_INT32;
    aw[2][`NH_AR_OUT_SIGNED] = is_pv & p_last & out_signed;
    aw[2][`NH_AR_A_ZP] = is_a ? k_zp : (is_pv ? v_zp : 8'd0);
    aw[2][`NH_AR_OUT_ZP] = (is_pv & p_last) ? out_zp : 8'd0;
    aw[`NH_AR_A_ADDR_WORD] = is_pv ? (p_buf ? vb1 : vb0) : (p_buf ? kb1 : kb0);
    aw[`NH_AR_P_ADDR_WORD] = is_pv ? recv : recq;
    aw[`NH_AR_KERN_WORD][`NH_AT_MM_GROUPED] = 1'b1;
    aw[`NH_AR_KERN_WORD][`NH_AT_MM_C_TRANS] = 1'b1;
    if (is_a | is_la) begin
      aw[`NH_AR_B_ADDR_WORD] = is_la ? q_addr + p_head_d : q_addr;
      aw[`NH_AR_C_ADDR_WORD] = (is_la ? lb : sb) + chunk_off4;
      aw[`NH_AR_A_STRIDE_WORD] = {16'd0, is_la ? dhalf : ks_bytes};
      aw[`NH_AR_C_STRIDE_WORD] = tp4;
      aw[`NH_AR_DIM0_WORD] = {is_la ? 16'd1 : h16, p_n};
      aw[`NH_AR_DIM1_WORD] = {16'd0, is_la ? d16 : e_bytes};
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_A_PLANE] = is_la ? `NH_AT_PLANE_LO :
          (nibble ? `NH_AT_PLANE_HI : `NH_AT_PLANE_INT8);
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_GROUP_K] = d16;
    end else begin
      aw[`NH_AR_CLIP_WORD][`NH_AT_MM_ACC_STRIDE] = p_first ? 16'd0 : d4[15:0];
      aw[`NH_AR_B_ADDR_WORD] = pb + chunk_off1;
      aw[`NH_AR_B_STRIDE_WORD] = tp;
      aw[`NH_AR_C_ADDR_WORD] = p_last ? o_addr : opb;
      aw[`NH_AR_C_STRIDE_WORD] = p_last ? o_head_stride : d4;
      aw[`NH_AR_A_STRIDE_WORD] = {16'd0, e_bytes};
      aw[`NH_AR_DIM0_WORD] = {h16, d16};
      aw[`NH_AR_DIM1_WORD] = k_heads_n;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_A_GKMAJOR] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_B_GSTRIDE] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_ACC_C] = ~p_first;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_FP_PATH] = p_last;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_IMP_HEAD] = p_last & imp_en;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_GROUP_K] = p_n;
      aw[`NH_AR_OUT_WORD][`NH_AT_MM_GROUP_SKIP] = ~p_set & head_mask;
      aw[`NH_AR_OUT_WORD][`NH_AT_MM_A_GSTRIDE] = d16;
      aw[`NH_AR_IMG_WORD] = p_first ? 32'd0 : opb;
    end
  end

  // VEC body
  reg [31:0] vw[2:15];
  always @* begin
    for (i = 2; i < 16; i = i + 1) vw[i] = 32'd0;
    vw[`NH_VEC_A_STRIDE_WORD] = tp4;
    vw[`NH_VEC_P_ADDR_WORD] = st;
    vw[`NH_VEC_SCALE_WORD] = is_flag ? l_thr : scale;
    vw[3][`NH_VEC_ROWS] = h16;
    vw[3][`NH_VEC_COLS] = kept;
    vw[`NH_VEC_A_ADDR_WORD] = sb;
    vw[`NH_AT_VEC_MASK_WORD][`NH_AT_VEC_ROW_MASK] = kept_heads;
    if (is_p1 | is_r1) begin
      vw[2][`NH_VEC_OP] = `NH_VOP_ATT_P1;
      vw[2][`NH_VEC_A_FMT] = `NH_VF_INT32;
      vw[2][`NH_AT_VEC_INIT] = p_first | is_r1;
    end else if (is_flag) begin
      vw[2][`NH_VEC_OP] = `NH_VOP_ATT_FLAG;
      vw[3][`NH_VEC_COLS] = 16'd1;
      // ATT_FLAG reads only the state buffer: no A operand.
      vw[`NH_VEC_A_ADDR_WORD] = 32'd0;
      vw[`NH_VEC_A_STRIDE_WORD] = 32'd0;
    end else if (is_p2u | is_p2h) begin
      vw[2][`NH_VEC_OP] = `NH_VOP_ATT_P2;
      vw[2][`NH_VEC_A_FMT] = `NH_VF_INT32;
      vw[2][`NH_VEC_OUT_FMT] = `NH_VF_INT8;
      vw[`NH_VEC_C_ADDR_WORD] = pb;
      vw[`NH_VEC_C_STRIDE_WORD] = tp;
      vw[`NH_AT_VEC_MASK_WORD][`NH_AT_VEC_ROW_MASK] = p_set;
    end else if (is_imp) begin
      vw[2][`NH_VEC_OP] = `NH_VOP_ATT_IMP;
      vw[2][`NH_VEC_A_FMT] = `NH_VF_INT32;
      vw[2][`NH_AT_VEC_KLIST] = kl_tok;
      vw[`NH_VEC_B_ADDR_WORD] = kl_tok ? slot_addr + `NH_KL_HDR_BYTES : 32'd0;
    end
    if (is_p1) begin
      vw[3][`NH_VEC_COLS] = p_n;
      vw[`NH_VEC_A_ADDR_WORD] = sb + chunk_off4;
    end
    if (is_r1) begin
      vw[2][`NH_VEC_B_FMT] = `NH_VF_INT32;
      vw[2][`NH_VEC_OUT_FMT] = `NH_VF_INT32;
      vw[2][`NH_VEC_B_MODE] = `NH_VB_TENSOR;
      vw[`NH_VEC_B_ADDR_WORD] = lb;
      vw[`NH_VEC_B_STRIDE_WORD] = tp4;
      vw[`NH_VEC_C_ADDR_WORD] = sb + p_head_tp;
      vw[`NH_VEC_C_STRIDE_WORD] = tp4;
    end
    if (is_r1 | is_p2h) begin
      vw[3][`NH_VEC_ROWS] = 16'd1;
      vw[`NH_VEC_A_ADDR_WORD] = sb + p_head_tp;
      vw[`NH_VEC_P_ADDR_WORD] = st + p_head_8;
      vw[`NH_AT_VEC_MASK_WORD][`NH_AT_VEC_ROW_MASK] = 16'd1;
    end
    if (is_p2h) begin
      vw[`NH_VEC_C_ADDR_WORD] = pb + {2'b00, p_head_tp[31:2]};
    end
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
