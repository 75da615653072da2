// nh_attn_kvs_desc: P register and descriptor build of the streamed MANY
// sub-commands (KV_STREAM). From the picked sub-command of nh_attn_kvs
// (type, chunk, length, buffer, memory address, score/P offset, row group,
// QPOS, pair fields), held in the P register, and the command's fields it
// forms the 64-byte descriptor of the attention sequencer page, "Streamed
// keys and values (KV_STREAM)": K and V chunks of one head (rows D bytes,
// gather window with KL_TOKENS), QK^T (plain, keys as A rows, C_TRANS),
// ATT_P1 and ATT_P2 of a step and row group, and the grouped PV of a chunk
// (one group per query, A_GKMAJOR, B_GSTRIDE, ACC_C after the first
// chunk, the last chunk to O through FP_PATH); and the owned engine it
// goes to (0..3 a DMA channel, 4 ARRAY, 5 VECTOR). Latency: pick to P
// register one cycle; the descriptor is combinational from the P register.
// Handshakes: a pick only while p_valid and the offer are low; clear
// empties the P register.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_kvs_desc #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer RCL        = 5
) (
    // Clock, reset, clear at a command start or an abort
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      clear,
    // Picked sub-command (into the P register)
    input  wire                      pick,
    input  wire [ `NH_AT_TYPE_W-1:0] pick_type,
    input  wire [              15:0] pick_c,
    input  wire [              15:0] pick_n,
    input  wire                      pick_buf,
    input  wire [`NH_AXI_ADDR_W-1:0] pick_mem,
    input  wire [               1:0] pick_off,
    input  wire [               5:0] pick_rows,
    input  wire [               5:0] pick_r0,
    input  wire [              16:0] pick_qpos,
    input  wire                      pick_init,
    input  wire                      pick_last,
    input  wire                      pick_acc,
    input  wire [              31:0] pick_qrow,
    input  wire [              31:0] pick_orow,
    input  wire [              31:0] pick_head_d,
    // Command fields
    input  wire [               7:0] job,
    input  wire [               3:0] kl_slot,
    input  wire                      kl_tok,
    input  wire                      causal,
    input  wire [               1:0] out_fmt,
    input  wire                      out_signed,
    input  wire [               1:0] k_chan,
    input  wire [               1:0] v_chan,
    input  wire [               7:0] dim,
    input  wire [              15:0] tokens,
    input  wire [              15:0] k_tstride,
    input  wire [              15:0] v_tstride,
    input  wire [              31:0] o_stride,
    input  wire [              31:0] scale,
    input  wire [               7:0] k_zp,
    input  wire [               7:0] v_zp,
    input  wire [               7:0] out_zp,
    input  wire [              15:0] e_bytes,
    // Streamed work area: K and V buffers, score, state and P buffers,
    // records (QK^T, then PV), O partial
    input  wire [              31:0] kbuf,
    input  wire [              31:0] vbuf,
    input  wire [              31:0] sbuf,
    input  wire [              31:0] stbuf,
    input  wire [              31:0] pbuf,
    input  wire [              31:0] recq,
    input  wire [              31:0] opart,
    // P register state, descriptor and its engine
    output reg                       p_valid,
    output reg  [    `NH_DESC_W-1:0] desc,
    output reg  [               2:0] eng
);

  localparam integer QB = ARRAY_ROWS;
  localparam integer RC = 1 << RCL;
  localparam integer QB_REC_I = QB * 16;
  localparam [31:0] QB_REC = QB_REC_I[31:0];
  // Row lengths of the score buffer (4*SW bytes, SW = 3*RC) and of the P
  // buffer (SW bytes)
  localparam integer SW_I = 3 * RC;
  localparam [31:0] SW = SW_I[31:0];
  localparam [31:0] SW4 = SW << 2;
  localparam [2:0] ENG_ARRAY = 3'd4;
  localparam [2:0] ENG_VECTOR = 3'd5;
  localparam [7:0] MAX_LEN_ALL = 8'd255;

  generate
    if (RCL < 3 || RCL > 8 || ARRAY_ROWS < 4 || ARRAY_ROWS > 32) begin : g_check_params
      $fatal(1, "nh_attn_kvs_desc: RC of 8..256 positions, 4..32 array rows");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // P register
  // ---------------------------------------------------------------------
  reg [`NH_AT_TYPE_W-1:0] p_type;
  reg [15:0] p_c;
  reg [15:0] p_n;
  reg p_buf;
  reg [`NH_AXI_ADDR_W-1:0] p_mem;
  reg [1:0] p_off;
  reg [5:0] p_rows;
  reg [5:0] p_r0;
  reg [16:0] p_qpos;
  reg p_init;
  reg p_last;
  reg p_acc;
  reg [31:0] p_qrow;
  reg [31:0] p_orow;
  reg [31:0] p_head_d;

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
      p_c <= pick_c;
      p_n <= pick_n;
      p_buf <= pick_buf;
      p_mem <= pick_mem;
      p_off <= pick_off;
      p_rows <= pick_rows;
      p_r0 <= pick_r0;
      p_qpos <= pick_qpos;
      p_init <= pick_init;
      p_last <= pick_last;
      p_acc <= pick_acc;
      p_qrow <= pick_qrow;
      p_orow <= pick_orow;
      p_head_d <= pick_head_d;
    end
  end

  // ---------------------------------------------------------------------
  // Addresses and sizes (combinational from the P register)
  // ---------------------------------------------------------------------
  wire is_k = (p_type == `NH_AT_K);
  wire is_v = (p_type == `NH_AT_V);
  wire is_dma = is_k | is_v;
  wire is_qk = (p_type == `NH_AT_A);
  wire is_pv = (p_type == `NH_AT_PV);
  wire is_arr = is_qk | is_pv;
  wire is_p2 = (p_type == `NH_AT_P2U);

  wire [15:0] d16 = {8'd0, dim};
  // K buffer rows are D + 8 bytes apart (one word of padding), V rows D
  wire [15:0] kr16 = d16 + `NH_AT_KS_PAD;
  wire [31:0] kb_sel = p_buf ? ({16'd0, kr16} << RCL) : 32'd0;
  wire [31:0] vb_sel = p_buf ? ({16'd0, d16} << RCL) : 32'd0;
  wire [31:0] kb_addr = kbuf + kb_sel;
  wire [31:0] vb_addr = vbuf + vb_sel;
  // Offset of the chunk or step in positions (0, RC, 2*RC)
  wire [31:0] off_pos = {30'd0, p_off} << RCL;
  // Row group r0: r0*4*SW bytes into the score buffer, r0*SW into the P
  // buffer (SW = 3*RC: two shifted terms), 8*r0 into the state buffer
  wire [31:0] r0_32 = {26'd0, p_r0};
  wire [31:0] r0_p = (r0_32 << (RCL + 1)) + (r0_32 << RCL);
  wire [31:0] r0_s = {r0_p[29:0], 2'b00};
  wire [31:0] s_addr = sbuf + r0_s + {off_pos[29:0], 2'b00};
  wire [31:0] p_addr = pbuf + r0_p + off_pos;
  wire [31:0] recv = recq + QB_REC;
  wire [15:0] rows16 = {10'd0, p_rows};
  // K of the grouped PV: QB_b groups of n_c k-steps (n_c at most RC)
  wire [15:0] pv_k = rows16 * {7'd0, p_n[8:0]};
  wire out_bf16 = (out_fmt == `NH_OUT_BF16);
  wire [31:0] head_o = out_bf16 ? {p_head_d[30:0], 1'b0} : p_head_d;
  wire [15:0] d4 = {6'd0, dim, 2'b00};
  wire [31:0] row_mask = ~(32'hFFFF_FFFF << p_rows);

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

  // The window gather of a fetch reads the slot's tokens
  always @* begin
    w1 = 32'd0;
    if (is_dma & kl_tok) begin
      w1[`NH_HDR_KL_SLOT] = kl_slot;
      w1[`NH_HDR_KL_EN] = 1'b1;
      w1[`NH_HDR_KL_TOKENS] = 1'b1;
    end
  end

  // DMA body: chunk of one head's K (rows D + 8 apart) or V (rows D apart)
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
    dw[`NH_DMA_SPAD_WORD] = is_v ? vb_addr : kb_addr;
    dw[`NH_DMA_SIZE_WORD][`NH_DMA_ROWS] = kl_tok ? tokens : p_n;
    dw[`NH_DMA_SIZE_WORD][`NH_DMA_ROW_BYTES] = d16;
    dw[`NH_DMA_PLANE_WORD][`NH_DMA_PLANES] = 16'd1;
    dw[`NH_DMA_MEM_RS_WORD] = {16'd0, is_v ? v_tstride : k_tstride};
    dw[`NH_DMA_SPAD_RS_WORD] = {16'd0, is_v ? d16 : kr16};
    if (kl_tok) begin
      dw[`NH_DMA_WIN_WORD] = {p_n, p_c << RCL};
    end
  end

  // MATMUL body
  reg [31:0] aw[2:15];
  always @* begin
    for (i = 2; i < 16; i = i + 1) aw[i] = 32'd0;
    aw[2][`NH_AR_IN_FMT] = 4'd0;
    aw[2][`NH_AR_A_SIGNED] = 1'b1;
    if (is_qk) begin
      // Rows = the chunk's keys (A, zero point K_ZP), columns = the
      // block's queries (B, zero point Q_ZP from the records), scores
      // stored [q][o] at the chunk's offset.
      aw[2][`NH_AR_B_SIGNED] = 1'b1;
      aw[2][`NH_AR_OUT_FMT] = `NH_OUT_INT32;
      aw[2][`NH_AR_A_ZP] = k_zp;
      aw[`NH_AR_A_ADDR_WORD] = kb_addr;
      aw[`NH_AR_B_ADDR_WORD] = p_qrow;
      aw[`NH_AR_C_ADDR_WORD] = sbuf + {off_pos[29:0], 2'b00};
      aw[`NH_AR_P_ADDR_WORD] = recq;
      aw[`NH_AR_A_STRIDE_WORD] = {16'd0, kr16};
      aw[`NH_AR_B_STRIDE_WORD] = {16'd0, e_bytes};
      aw[`NH_AR_C_STRIDE_WORD] = SW4;
      aw[`NH_AR_DIM0_WORD] = {rows16, p_n};
      aw[`NH_AR_DIM1_WORD] = {16'd0, d16};
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_C_TRANS] = 1'b1;
    end else begin
      // PV of a chunk: rows = dimensions (A = V K-major, zero point V_ZP,
      // every group the same rows: A_GSTRIDE 0), column n = query n (B =
      // its pq row of the chunk, u8); the INT32 partial of the earlier
      // chunks added by ACC_C; the last chunk to O (FP_PATH, OUT_SCALE),
      // the others INT32 to the O partial.
      aw[2][`NH_AR_A_ZP] = v_zp;
      aw[2][`NH_AR_OUT_FMT] = p_last ? out_fmt : `NH_OUT_INT32;
      aw[2][`NH_AR_OUT_SIGNED] = p_last & out_signed;
      aw[2][`NH_AR_OUT_ZP] = p_last ? out_zp : 8'd0;
      aw[3][`NH_AT_MM_ACC_STRIDE] = p_acc ? d4 : 16'd0;
      aw[`NH_AR_A_ADDR_WORD] = vb_addr;
      aw[`NH_AR_B_ADDR_WORD] = p_addr;
      aw[`NH_AR_C_ADDR_WORD] = p_last ? (p_orow + head_o) : opart;
      aw[`NH_AR_P_ADDR_WORD] = recv;
      aw[`NH_AR_A_STRIDE_WORD] = {16'd0, d16};
      aw[`NH_AR_B_STRIDE_WORD] = SW;
      aw[`NH_AR_C_STRIDE_WORD] = p_last ? o_stride : {16'd0, d4};
      aw[`NH_AR_DIM0_WORD] = {rows16, d16};
      aw[`NH_AR_DIM1_WORD] = {16'd0, pv_k};
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_GROUPED] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_C_TRANS] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_A_GKMAJOR] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_B_GSTRIDE] = 1'b1;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_ACC_C] = p_acc;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_FP_PATH] = p_last;
      aw[`NH_AR_KERN_WORD][`NH_AT_MM_GROUP_K] = p_n;
      aw[15] = p_acc ? opart : 32'd0;
    end
  end

  // VEC body: ATT_P1 or ATT_P2 of a step and row group
  reg [31:0] vw[2:15];
  always @* begin
    for (i = 2; i < 16; i = i + 1) vw[i] = 32'd0;
    vw[2][`NH_VEC_OP] = is_p2 ? `NH_VOP_ATT_P2 : `NH_VOP_ATT_P1;
    vw[2][`NH_VEC_A_FMT] = `NH_VF_INT32;
    vw[2][`NH_AT_VEC_INIT] = ~is_p2 & p_init;
    vw[3][`NH_VEC_ROWS] = rows16;
    vw[3][`NH_VEC_COLS] = p_n;
    vw[`NH_VEC_A_ADDR_WORD] = s_addr;
    vw[`NH_VEC_A_STRIDE_WORD] = SW4;
    vw[`NH_VEC_P_ADDR_WORD] = stbuf + {23'd0, p_r0, 3'b000};
    vw[`NH_VEC_SCALE_WORD] = scale;
    vw[`NH_AT_VEC_MASK_WORD] = row_mask;
    if (is_p2) begin
      vw[2][`NH_VEC_OUT_FMT] = `NH_VF_INT8;
      vw[`NH_VEC_C_ADDR_WORD] = p_addr;
      vw[`NH_VEC_C_STRIDE_WORD] = SW;
    end
    vw[`NH_AT_VEC_QPOS_WORD][`NH_AT_VEC_QPOS] = causal ? p_qpos : 17'd0;
    vw[`NH_AT_VEC_MANY_WORD][`NH_AT_VEC_MANY] = causal;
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

  wire unused_desc = ^{off_pos[31:30], r0_p[31:30]};

endmodule
