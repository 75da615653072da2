// nh_attn_many_desc: P register and descriptor build of the MANY (prefill)
// sub-commands. From the picked sub-command of nh_attn_many_pick (type,
// fetch chunk, pair, row group or flagged row fields, slot), held in the P
// register, and the command's fields it forms the 64-byte DMA, MATMUL or
// VEC descriptor of the attention sequencer page, "Many queries (prefill)":
// K, V and the low-plane chunks KL; QK^T (plain, keys as A rows, C_TRANS,
// A_PLANE with NIBBLE), PV (plain, B_KMAJOR, FP_PATH, IMP_HEAD with
// IMP_HIDX), LA and PVR (the grouped forms of decode); ATT_P1, ATT_FLAG,
// ATT_P2 per row group, R1 and P2R of a row, ATT_IMP with DELTA and with
// STREAM; and the owned engine it goes to (0..3 a DMA channel, 4 ARRAY, 5
// VECTOR). The VEC MANY field (w14 bit 0) is set only where a MANY field
// is used (p_many). Latency: pick to P register one cycle; the descriptor
// is combinational from the P register (into the shared offer register of
// nh_attn_sched). Handshakes: a pick only while p_valid and the offer are
// low; clear empties the P register.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_many_desc (
    // Clock, reset, clear at a command start or an abort
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      clear,
    // Picked sub-command (into the P register)
    input  wire                      pick,
    input  wire [ `NH_AT_TYPE_W-1:0] pick_type,
    input  wire [              15:0] pick_first,
    // Fetch chunk on the other channel (odd K chunks on V_CHAN, odd V
    // chunks on K_CHAN)
    input  wire                      pick_alt,
    input  wire [              15:0] pick_n,
    input  wire [`NH_AXI_ADDR_W-1:0] pick_mem,
    input  wire [              31:0] pick_spad,
    input  wire                      pick_slot,
    input  wire [               5:0] pick_rows,
    input  wire [               5:0] pick_r0,
    input  wire [              31:0] pick_soff,
    input  wire [              31:0] pick_poff,
    input  wire [              16:0] pick_qp,
    input  wire [               3:0] pick_head,
    input  wire [              31:0] pick_head_d,
    input  wire [              31:0] pick_qrow,
    input  wire [              31:0] pick_orow,
    input  wire [              31:0] pick_rmask,
    input  wire                      pick_many,
    input  wire [              15:0] pick_aux,
    // Command fields
    input  wire [               7:0] job,
    input  wire [               3:0] kl_slot,
    input  wire                      kl_tok,
    input  wire                      pruned,
    input  wire                      causal,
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
    input  wire [              15:0] k_tstride,
    input  wire [              15:0] v_tstride,
    input  wire [              31:0] o_stride,
    input  wire [              31:0] scale,
    input  wire [              31:0] l_thr,
    input  wire [               7:0] k_zp,
    input  wire [               7:0] v_zp,
    input  wire [               7:0] out_zp,
    input  wire [              31:0] slot_addr,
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
    input  wire [              31:0] recd,
    input  wire [              31:0] dlt,
    input  wire [              31:0] lpb,
    input  wire [              31:0] lsb,
    input  wire [              15:0] e_bytes,
    input  wire [              15:0] ek_bytes,
    input  wire [              15:0] ks_bytes,
    input  wire [              31:0] tp,
    // P register state, descriptor and its engine
    output reg                       p_valid,
    output reg  [    `NH_DESC_W-1:0] desc,
    output reg  [               2:0] eng
);

  // ---------------------------------------------------------------------
  // P register
  // ---------------------------------------------------------------------
  reg [`NH_AT_TYPE_W-1:0] p_type;
  reg [15:0] p_first;
  reg p_alt;
  reg [15:0] p_n;
  reg [`NH_AXI_ADDR_W-1:0] p_mem;
  reg [31:0] p_spad;
  reg p_slot;
  reg [5:0] p_rows;
  reg [5:0] p_r0;
  reg [31:0] p_soff;
  reg [31:0] p_poff;
  reg [16:0] p_qp;
  reg [3:0] p_head;
  reg [31:0] p_head_d;
  reg [31:0] p_qrow;
  reg [31:0] p_orow;
  reg [31:0] p_rmask;
  reg p_many;
  reg [15:0] p_aux;

  always @(posedge clk) begin
    if (rst || clear) begin
      p_valid <= 1'b0;
    end else begin
      p_valid <= pick;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      p_type <= pick_type;
      p_first <= pick_first;
      p_alt <= pick_alt;
      p_n <= pick_n;
      p_mem <= pick_mem;
      p_spad <= pick_spad;
      p_slot <= pick_slot;
      p_rows <= pick_rows;
      p_r0 <= pick_r0;
      p_soff <= pick_soff;
      p_poff <= pick_poff;
      p_qp <= pick_qp;
      p_head <= pick_head;
      p_head_d <= pick_head_d;
      p_qrow <= pick_qrow;
      p_orow <= pick_orow;
      p_rmask <= pick_rmask;
      p_many <= pick_many;
      p_aux <= pick_aux;
    end
  end

  // ---------------------------------------------------------------------
  // Descriptor build (combinational from the P register)
  // ---------------------------------------------------------------------

  localparam [2:0] ENG_ARRAY = 3'd4;
  localparam [2:0] ENG_VECTOR = 3'd5;
  localparam [7:0] MAX_LEN_ALL = 8'd255;

  wire is_k = (p_type == `NH_AT_K);
  wire is_v = (p_type == `NH_AT_V);
  wire is_kl = (p_type == `NH_AT_KL);
  wire is_dma = is_k | is_v | is_kl;
  // Channel of a fetch: V_CHAN for V, K_CHAN for K and KL, swapped for an
  // odd chunk
  wire on_v = is_v ^ p_alt;
  wire is_qk = (p_type == `NH_AT_A);
  wire is_pv = (p_type == `NH_AT_PV);
  wire is_la = (p_type == `NH_AT_LA);
  wire is_pvr = (p_type == `NH_AT_PVL);
  wire is_arr = is_qk | is_pv | is_la | is_pvr;
  wire is_p1 = (p_type == `NH_AT_P1);
  wire is_flag = (p_type == `NH_AT_FLAG);
  wire is_p2 = (p_type == `NH_AT_P2U);
  wire is_r1 = (p_type == `NH_AT_R1);
  wire is_p2r = (p_type == `NH_AT_P2H);
  wire is_imp = (p_type == `NH_AT_IMP);
  wire is_ts = (p_type == `NH_AT_TS);

  wire [15:0] d16 = {8'd0, dim};
  wire [15:0] dhalf = {9'd0, dim[7:1]};
  // One head's block of K: D bytes, D/2 of a nibble plane
  wire [15:0] dk16 = nibble ? dhalf : d16;
  wire [15:0] h16 = {8'd0, heads};
  wire [15:0] rows16 = {10'd0, p_rows};
  wire [31:0] tp4 = {tp[29:0], 2'b00};
  wire out_bf16 = (out_fmt == `NH_OUT_BF16);
  // h*D*size: the head's first output element of a query row
  wire [31:0] head_o = out_bf16 ? {p_head_d[30:0], 1'b0} : p_head_d;
  // h*DK: the head's block of a K region row
  wire [31:0] head_k = nibble ? {1'b0, p_head_d[31:1]} : p_head_d;
  wire [15:0] o_head_stride = out_bf16 ? {d16[14:0], 1'b0} : d16;
  // PVR: heads below h skipped, column h computed (N = h + 1)
  wire [15:0] skip_below = (16'd1 << p_head) - 16'd1;
  wire [15:0] n_pvr = {12'd0, p_head} + 16'd1;
  wire [31:0] st_off = {23'd0, p_r0, 3'b000};
  wire [31:0] sbase = p_slot ? sb1 : sb0;
  wire [31:0] stbase = p_slot ? st1 : st0;
  wire [31:0] pbase = p_slot ? pb1 : pb0;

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
  // tokens, the pruned form of K and V its head mask (a KL chunk is one
  // head's block).
  wire kl_heads = (is_k | is_v) & pruned;
  always @* begin
    w1 = 32'd0;
    if (is_dma & (kl_tok | kl_heads)) begin
      w1[`NH_HDR_KL_SLOT] = kl_slot;
      w1[`NH_HDR_KL_EN] = 1'b1;
      w1[`NH_HDR_KL_TOKENS] = kl_tok;
      w1[`NH_HDR_KL_HEADS] = kl_heads;
    end
  end

  // DMA body: chunk of K (rows KS apart), V (rows E apart) or a head's low
  // plane (rows D/2 apart)
  reg [31:0] dw[2:15];
  integer i;
  always @* begin
    for (i = 2; i < 16; i = i + 1) dw[i] = 32'd0;
    dw[2][`NH_DMA_CHAN] = on_v ? v_chan : k_chan;
    dw[2][`NH_DMA_GATHER] = kl_tok;
    dw[2][`NH_AT_DMA_WINDOW] = kl_tok;
    dw[2][`NH_DMA_MAX_LEN] = MAX_LEN_ALL;
    dw[`NH_DMA_MEM_LO_WORD] = p_mem[31:0];
    dw[`NH_DMA_MEM_HI_WORD] = {24'd0, p_mem[`NH_AXI_ADDR_W-1:32]};
    dw[`NH_DMA_SPAD_WORD] = p_spad;
    dw[`NH_DMA_SIZE_WORD][`NH_DMA_ROWS] = kl_tok ? tokens : p_n;
    dw[`NH_DMA_PLANE_WORD][`NH_DMA_PLANES] = 16'd1;
    dw[`NH_DMA_MEM_RS_WORD] = {16'd0, is_v ? v_tstride : k_tstride};
    if (is_kl) begin
      dw[`NH_DMA_SIZE_WORD][`NH_DMA_ROW_BYTES] = dhalf;
      dw[`NH_DMA_SPAD_RS_WORD] = {16'd0, dhalf};
    end else if (pruned) begin
      // One plane per head; pruned heads' planes are skipped.
      dw[`NH_DMA_SIZE_WORD][`NH_DMA_ROW_BYTES] = is_v ? d16 : dk16;
      dw[`NH_DMA_PLANE_WORD][`NH_DMA_PLANES] = h16;
      dw[`NH_DMA_MEM_PS_WORD] = {16'd0, is_v ? d16 : dk16};
      dw[`NH_DMA_SPAD_RS_WORD] = {16'd0, is_v ? e_bytes : ks_bytes};
      dw[`NH_DMA_SPAD_PS_WORD] = {16'd0, is_v ? d16 : dk16};
    end else begin
      dw[`NH_DMA_SIZE_WORD][`NH_DMA_ROW_BYTES] = is_v ? e_bytes : ek_bytes;
      dw[`NH_DMA_SPAD_RS_WORD] = {16'd0, is_v ? e_bytes : ks_bytes};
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
      // Rows = keys (A, zero point K_ZP; the high plane with NIBBLE),
      // columns = the block's queries (B, zero point Q_ZP from the
      // records), scores stored [q][t].
      aw[2][`NH_AR_A_SIGNED] = 1'b1;
      aw[2][`NH_AR_B_SIGNED] = 1'b1;
      aw[2][`NH_AR_OUT_FMT] = `NH_OUT_INT32;
      aw[2][`NH_AR_A_ZP] = k_zp;
      aw[`NH_AR_A_ADDR_WORD] = kreg + head_k;
      aw[`NH_AR_B_ADDR_WORD] = p_qrow + p_head_d;
      aw[`NH_AR_C_ADDR_WORD] = sbase;
      aw[`NH_AR_P_ADDR_WORD] = recq;
      aw[`NH_AR_A_STRIDE_WORD] = {16'd0, ks_bytes};
      aw[`NH_AR_B_STRIDE_WORD] = {16'd0, e_bytes};
      aw[`NH_AR_C_STRIDE_WORD] = tp4;
      aw[`NH_AR_DIM0_WORD] = {rows16, p_n};
      aw[`NH_AR_DIM1_WORD] = {16'd0, d16};
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_C_TRANS] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_A_PLANE] = nibble ? `NH_AT_PLANE_HI : `NH_AT_PLANE_INT8;
    end else if (is_la) begin
      // One flagged row's low-plane scores: the grouped form with one
      // column (the row's query), the low plane unsigned.
      aw[2][`NH_AR_B_SIGNED] = 1'b1;
      aw[2][`NH_AR_OUT_FMT] = `NH_OUT_INT32;
      aw[`NH_AR_A_ADDR_WORD] = lpb;
      aw[`NH_AR_B_ADDR_WORD] = p_qrow;
      aw[`NH_AR_C_ADDR_WORD] = lsb;
      aw[`NH_AR_P_ADDR_WORD] = recq;
      aw[`NH_AR_A_STRIDE_WORD] = {16'd0, dhalf};
      aw[`NH_AR_C_STRIDE_WORD] = tp4;
      aw[`NH_AR_DIM0_WORD] = {16'd1, p_n};
      aw[`NH_AR_DIM1_WORD] = {16'd0, d16};
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_GROUPED] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_C_TRANS] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_A_PLANE] = `NH_AT_PLANE_LO;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_GROUP_K] = d16;
    end else if (is_pvr) begin
      // One flagged row's output through the grouped PV of decode: column
      // h is the row (heads below h skipped), A = V K-major per head, B =
      // the row's pq for every group (B stride 0).
      aw[2][`NH_AR_A_SIGNED] = 1'b1;
      aw[2][`NH_AR_A_ZP] = v_zp;
      aw[2][`NH_AR_OUT_FMT] = out_fmt;
      aw[2][`NH_AR_OUT_SIGNED] = out_signed;
      aw[2][`NH_AR_OUT_ZP] = out_zp;
      aw[`NH_AR_A_ADDR_WORD] = vreg;
      aw[`NH_AR_B_ADDR_WORD] = pbase + p_poff;
      aw[`NH_AR_C_ADDR_WORD] = p_orow;
      aw[`NH_AR_P_ADDR_WORD] = recd;
      aw[`NH_AR_A_STRIDE_WORD] = {16'd0, e_bytes};
      aw[`NH_AR_C_STRIDE_WORD] = {16'd0, o_head_stride};
      aw[`NH_AR_DIM0_WORD] = {n_pvr, d16};
      aw[`NH_AR_DIM1_WORD] = {16'd0, p_aux};
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_GROUPED] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_C_TRANS] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_A_GKMAJOR] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_B_GSTRIDE] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_FP_PATH] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_IMP_HEAD] = imp_en;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_GROUP_K] = p_n;
      aw[`NH_AR_OUT_WORD][`NH_AT_MM_GROUP_SKIP] = skip_below;
      aw[`NH_AR_OUT_WORD][`NH_AT_MM_A_GSTRIDE] = d16;
    end else begin
      // PV: rows = queries (A = P, u8), columns = dimensions (B = V,
      // K-major, zero point V_ZP from the records), O in the command's
      // format; with IMP_EN every column's sum updates head h.
      aw[2][`NH_AR_B_SIGNED] = 1'b1;
      aw[2][`NH_AR_B_KMAJOR] = 1'b1;
      aw[2][`NH_AR_OUT_FMT] = out_fmt;
      aw[2][`NH_AR_OUT_SIGNED] = out_signed;
      aw[2][`NH_AR_OUT_ZP] = out_zp;
      aw[`NH_AR_A_ADDR_WORD] = pbase;
      aw[`NH_AR_B_ADDR_WORD] = vreg + p_head_d;
      aw[`NH_AR_C_ADDR_WORD] = p_orow + head_o;
      aw[`NH_AR_P_ADDR_WORD] = recv;
      aw[`NH_AR_A_STRIDE_WORD] = tp;
      aw[`NH_AR_B_STRIDE_WORD] = {16'd0, e_bytes};
      aw[`NH_AR_C_STRIDE_WORD] = o_stride;
      aw[`NH_AR_DIM0_WORD] = {d16, rows16};
      aw[`NH_AR_DIM1_WORD] = {16'd0, p_n};
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_FP_PATH] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_IMP_HEAD] = imp_en;
      aw[`NH_AR_OUT_WORD][`NH_AT_MM_IMP_HIDX] = imp_en ? {4'd0, p_head} : 8'd0;
    end
  end

  // VEC body: the passes of a row group (ATT_P1, ATT_FLAG, ATT_P2), the
  // rerun and pass 2 of a flagged row (R1, P2R), ATT_IMP into the delta
  // buffer (IMP) and the final stream of the deltas (TS)
  reg [31:0] vw[2:15];
  wire vec_causal = causal & ~is_flag & ~is_ts;
  wire [31:0] score_addr = sbase + p_soff;
  always @* begin
    for (i = 2; i < 16; i = i + 1) vw[i] = 32'd0;
    vw[2][`NH_VEC_A_FMT] = `NH_VF_INT32;
    vw[3][`NH_VEC_ROWS] = rows16;
    vw[3][`NH_VEC_COLS] = p_n;
    vw[`NH_VEC_A_ADDR_WORD] = score_addr;
    vw[`NH_VEC_A_STRIDE_WORD] = tp4;
    vw[`NH_VEC_P_ADDR_WORD] = stbase + st_off;
    vw[`NH_VEC_SCALE_WORD] = scale;
    vw[`NH_AT_VEC_MASK_WORD] = p_rmask;
    if (is_p1 | is_r1) begin
      vw[2][`NH_VEC_OP] = `NH_VOP_ATT_P1;
      vw[2][`NH_AT_VEC_INIT] = 1'b1;
    end else if (is_flag) begin
      // ATT_FLAG reads only the state slot: no A operand.
      vw[2][`NH_VEC_OP] = `NH_VOP_ATT_FLAG;
      vw[2][`NH_VEC_A_FMT] = 2'd0;
      vw[3][`NH_VEC_COLS] = 16'd1;
      vw[`NH_VEC_A_ADDR_WORD] = 32'd0;
      vw[`NH_VEC_A_STRIDE_WORD] = 32'd0;
      vw[`NH_VEC_SCALE_WORD] = l_thr;
    end else if (is_p2 | is_p2r) begin
      vw[2][`NH_VEC_OP] = `NH_VOP_ATT_P2;
      vw[2][`NH_VEC_OUT_FMT] = `NH_VF_INT8;
      vw[`NH_VEC_C_ADDR_WORD] = pbase + p_poff;
      vw[`NH_VEC_C_STRIDE_WORD] = tp;
    end else begin
      vw[2][`NH_VEC_OP] = `NH_VOP_ATT_IMP;
    end
    if (is_r1) begin
      // The recomputed scores 16*hi + lo replace 16*hi in the score slot.
      vw[2][`NH_VEC_B_FMT] = `NH_VF_INT32;
      vw[2][`NH_VEC_OUT_FMT] = `NH_VF_INT32;
      vw[2][`NH_VEC_B_MODE] = `NH_VB_TENSOR;
      vw[`NH_VEC_B_ADDR_WORD] = lsb;
      vw[`NH_VEC_B_STRIDE_WORD] = tp4;
      vw[`NH_VEC_C_ADDR_WORD] = score_addr;
      vw[`NH_VEC_C_STRIDE_WORD] = tp4;
    end
    if (is_imp) begin
      vw[`NH_AT_VEC_MANY_WORD][`NH_AT_VEC_DELTA] = 1'b1;
      vw[`NH_AT_VEC_MANY_WORD][`NH_AT_VEC_FROM] = p_aux;
      vw[`NH_AT_VEC_DELTA_WORD] = dlt;
    end
    if (is_ts) begin
      // The deltas of positions below VALID, +0 above, to the tokens.
      vw[3][`NH_VEC_COLS] = kept;
      vw[`NH_VEC_A_ADDR_WORD] = dlt;
      vw[`NH_VEC_P_ADDR_WORD] = 32'd0;
      vw[`NH_VEC_SCALE_WORD] = 32'd0;
      vw[2][`NH_AT_VEC_KLIST] = kl_tok;
      vw[`NH_VEC_B_ADDR_WORD] = kl_tok ? slot_addr + `NH_KL_HDR_BYTES : 32'd0;
      vw[`NH_AT_VEC_MANY_WORD][`NH_AT_VEC_STREAM] = 1'b1;
      vw[`NH_AT_VEC_MANY_WORD][`NH_AT_VEC_FROM] = p_aux;
    end
    vw[`NH_AT_VEC_QPOS_WORD][`NH_AT_VEC_QPOS] = vec_causal ? (p_qp + {11'd0, p_r0}) : 17'd0;
    vw[`NH_AT_VEC_MANY_WORD][`NH_AT_VEC_MANY] = p_many;
    vw[`NH_AT_VEC_MANY_WORD][`NH_AT_VEC_CAUSAL] = vec_causal;
  end

  always @* begin
    desc = {`NH_DESC_W{1'b0}};
    desc[`NH_DW(0)] = w0;
    desc[`NH_DW(1)] = w1;
    for (i = 2; i < 16; i = i + 1) begin
      desc[i*32+:32] = is_dma ? dw[i] : (is_arr ? aw[i] : vw[i]);
    end
    if (is_dma) begin
      eng = {1'b0, on_v ? v_chan : k_chan};
    end else if (is_arr) begin
      eng = ENG_ARRAY;
    end else begin
      eng = ENG_VECTOR;
    end
  end

endmodule
