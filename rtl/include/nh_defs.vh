// nh_defs.vh: shared definitions of Nuthatch-NPU.
// Opcodes, descriptor field positions, engine classes, fault sources and
// severities, completion status codes, and fixed latencies. The register
// offsets are in nh_regs.vh. The specification (descriptor formats, unit
// interfaces, fault sources) describes every definition here; a change here
// is a change of the specification.
`ifndef NH_DEFS_VH
`define NH_DEFS_VH

// ---------------------------------------------------------------------------
// View of the clock-gated registers (nh_cg_reg): the clock gate and a
// register on its gated clock, or, with NH_CG_REG_SIM_ENABLE defined (the
// simulation builds of the test suite), the cycle-equivalent enable
// register.
// ---------------------------------------------------------------------------
`ifdef NH_CG_REG_SIM_ENABLE
`define NH_CG_REG_ENABLE_MODEL 1
`else
`define NH_CG_REG_ENABLE_MODEL 0
`endif

// ---------------------------------------------------------------------------
// Descriptor geometry: 64 bytes = 16 words of 32 bits, little endian.
// ---------------------------------------------------------------------------
`define NH_DESC_BYTES 64
`define NH_DESC_WORDS 16
`define NH_DESC_W 512
// Bit range of 32-bit word n of a descriptor vector.
`define NH_DW(n) ((n)*32+31):((n)*32)

// ---------------------------------------------------------------------------
// Common header, word 0
// ---------------------------------------------------------------------------
`define NH_HDR_OPCODE 7:0
`define NH_HDR_JOB 15:8
`define NH_HDR_WAIT_SEM 19:16
`define NH_HDR_WAIT_EN 20
`define NH_HDR_SIG_SEM 24:21
`define NH_HDR_SIG_EN 25
`define NH_HDR_IRQ_EN 26
`define NH_HDR_FENCE 27
// Common header, word 1: keep-list slot named by the command (read slot for
// gather, matmul and attention; written slot for select).
`define NH_HDR_KL_SLOT 3:0
`define NH_HDR_KL_EN 4
// Readers of a slot (KL_EN set) say what they take from it: the token keep
// list (rows) and/or the head keep mask of the slot header.
`define NH_HDR_KL_TOKENS 5
`define NH_HDR_KL_HEADS 6
// FP8 output (MATMUL, CONV, DWCONV, VEC): OUT_FMT selects NH_OUT_F8_*; on
// every other opcode the bit is reserved (a static descriptor error).
`define NH_HDR_OUT_F8 7
`define NH_HDR_W1_RSVD_LSB 8   // w1 bits 31:8 reserved for every opcode

// ---------------------------------------------------------------------------
// Keep-list slots: slot s is at scratchpad byte address
// KL_BASE + (s << KL_SHIFT) (registers KL_BASE and KL_SHIFT). Layout of a slot:
//   bytes 0..1  count of kept entries (u16)
//   bytes 2..3  head keep mask: bit h set when head h is kept
//   bytes 4..7  zero
//   bytes 8..   count u16 indices, ascending, little endian
// ---------------------------------------------------------------------------
`define NH_KL_HDR_BYTES 8
`define NH_KL_SLOTS 16
`define NH_KL_SHIFT_MIN 6
`define NH_KL_SHIFT_MAX 16

// ---------------------------------------------------------------------------
// Opcodes
// ---------------------------------------------------------------------------
`define NH_OP_W 8
`define NH_OP_NOP 8'h00
`define NH_OP_JOB_BEGIN 8'h01
`define NH_OP_JOB_END 8'h02
`define NH_OP_FENCE 8'h03
`define NH_OP_DMA 8'h10
`define NH_OP_MATMUL 8'h20
`define NH_OP_CONV 8'h21
`define NH_OP_DWCONV 8'h22
`define NH_OP_VEC 8'h30
`define NH_OP_FTAB_LOAD 8'h31
`define NH_OP_SELECT 8'h40
`define NH_OP_IMP_CLEAR 8'h41
`define NH_OP_IMP_STORE 8'h42
`define NH_OP_IMP_LOAD 8'h43
`define NH_OP_IMP_ADD 8'h44
`define NH_OP_ATTN 8'h50

// ---------------------------------------------------------------------------
// Engines (issue classes); index into per-engine vectors.
// ---------------------------------------------------------------------------
`define NH_ENG_W 4
`define NH_ENG_NUM 9
`define NH_ENG_DMA0 4'd0
`define NH_ENG_DMA1 4'd1
`define NH_ENG_DMA2 4'd2
`define NH_ENG_DMA3 4'd3
`define NH_ENG_ARRAY 4'd4
`define NH_ENG_VECTOR 4'd5
`define NH_ENG_SELECT 4'd6
`define NH_ENG_ATTN 4'd7
`define NH_ENG_CTRL 4'd8

// ---------------------------------------------------------------------------
// JOB_BEGIN body
// ---------------------------------------------------------------------------
`define NH_JB_DEADLINE_WORD 2    // core cycles, 0 = no deadline

// JOB_END body
`define NH_JE_REC_LO_WORD 2    // completion record address [31:0]
`define NH_JE_REC_HI_WORD 3    // completion record address [63:32]

// Completion record: 16 bytes at a 16-byte aligned address.
//   bytes 0..3  job id (bits 7:0), zero above
//   bytes 4..7  status (NH_ST_*)
//   bytes 8..15 cycle count from JOB_BEGIN issue to JOB_END issue
`define NH_REC_BYTES 16

// ---------------------------------------------------------------------------
// DMA body
// ---------------------------------------------------------------------------
`define NH_DMA_CTRL_WORD 2
`define NH_DMA_CHAN 1:0
`define NH_DMA_DIR 3:2
`define NH_DMA_GATHER 4
`define NH_DMA_SCATTER 5
`define NH_DMA_WINDOW 6     // GATHER or SCATTER moves only the window of word 14
`define NH_DMA_PAD_BYTE 15:8
`define NH_DMA_MAX_LEN 23:16   // maximum AXI burst length - 1
`define NH_DMA_MEM_LO_WORD 3       // memory byte address [31:0]
`define NH_DMA_MEM_HI_WORD 4       // memory byte address [63:32]
`define NH_DMA_SPAD_WORD 5       // scratchpad byte address
`define NH_DMA_SIZE_WORD 6
`define NH_DMA_ROW_BYTES 15:0    // bytes per row, 1..65535
`define NH_DMA_ROWS 31:16   // rows per plane, 1..65535
`define NH_DMA_PLANE_WORD 7
`define NH_DMA_PLANES 15:0    // planes, 1..65535
`define NH_DMA_MEM_RS_WORD 8       // memory row stride, bytes
`define NH_DMA_MEM_PS_WORD 9       // memory plane stride, bytes
`define NH_DMA_SPAD_RS_WORD 10      // scratchpad row stride, bytes
`define NH_DMA_SPAD_PS_WORD 11      // scratchpad plane stride, bytes
`define NH_DMA_HALO_TB_WORD 12
`define NH_DMA_PAD_TOP 15:0    // rows
`define NH_DMA_PAD_BOTTOM 31:16   // rows
`define NH_DMA_HALO_LR_WORD 13
`define NH_DMA_PAD_LEFT 15:0    // bytes
`define NH_DMA_PAD_RIGHT 31:16   // bytes
`define NH_DMA_WIN_WORD 14
`define NH_DMA_WIN_FIRST 15:0    // first keep-list entry moved (WINDOW)
`define NH_DMA_WIN_NUM 31:16   // keep-list entries moved at most, 1..65535 (WINDOW)
// Gather and scatter (GATHER with DIR_RD, SCATTER with DIR_WR) take the
// token keep list of slot KL_SLOT (w1 KL_EN and KL_TOKENS); ROWS is then the
// row count of the memory tensor (an index at or above it is a descriptor
// error). KL_HEADS on any DMA transfer skips plane z when bit z of the slot's
// head keep mask is clear. With WINDOW only the entries j with
// FIRST <= j < min(FIRST + NUM, COUNT) move, to dense row j - FIRST.
// Directions
`define NH_DIR_RD 2'd0    // memory to scratchpad
`define NH_DIR_WR 2'd1    // scratchpad to memory
`define NH_DIR_S2S 2'd2    // scratchpad to scratchpad

// ---------------------------------------------------------------------------
// ARRAY body (MATMUL, CONV, DWCONV)
// ---------------------------------------------------------------------------
`define NH_AR_FLAGS_WORD 2
`define NH_AR_A_SIGNED 0
`define NH_AR_B_SIGNED 1
`define NH_AR_B_KMAJOR 2       // B stored [K][N] (else [N][K])
`define NH_AR_A_KMAJOR 3       // A stored [K][M] (MATMUL only)
`define NH_AR_OUT_FMT 5:4
`define NH_AR_BIAS_EN 6
`define NH_AR_CLIP_EN 7
`define NH_AR_IN_FMT 11:8
`define NH_AR_SPARSE 12      // reserved: 2:4 sparsity
`define NH_AR_OUT_SIGNED 13
`define NH_AR_A_ZP 23:16
`define NH_AR_OUT_ZP 31:24
`define NH_AR_CLIP_WORD 3
`define NH_AR_CLIP_LO 7:0
`define NH_AR_CLIP_HI 15:8
`define NH_AR_A_ADDR_WORD 4
`define NH_AR_B_ADDR_WORD 5
`define NH_AR_C_ADDR_WORD 6
`define NH_AR_P_ADDR_WORD 7       // per-channel parameter table
`define NH_AR_A_STRIDE_WORD 8
`define NH_AR_B_STRIDE_WORD 9
`define NH_AR_C_STRIDE_WORD 10
`define NH_AR_DIM0_WORD 11
`define NH_AR_M 15:0    // MATMUL: rows of A and C
`define NH_AR_N 31:16   // all: output channels / columns
`define NH_AR_DIM1_WORD 12
`define NH_AR_K 15:0    // MATMUL: K; CONV/DWCONV: C
`define NH_AR_BATCH 31:16   // CONV/DWCONV: images
`define NH_AR_KERN_WORD 13
`define NH_AR_KH 3:0
`define NH_AR_KW 7:4
`define NH_AR_SH 11:8
`define NH_AR_SW 15:12
`define NH_AR_DH 19:16
`define NH_AR_DW 23:20
`define NH_AR_OUT_WORD 14
`define NH_AR_OH 15:0
`define NH_AR_OW 31:16
`define NH_AR_IMG_WORD 15      // CONV/DWCONV: image stride, bytes
// Head mask of a MATMUL (w1 KL_EN and KL_HEADS): flags in the flags word and
// the per-head sizes in the OUT word (unused by MATMUL otherwise).
`define NH_AR_HM_N 14      // pruned heads' output columns are skipped
`define NH_AR_HM_K 15      // pruned heads' K ranges are skipped
`define NH_AR_HEAD_N 15:0    // MATMUL w14: output columns per head
`define NH_AR_HEAD_K 31:16   // MATMUL w14: K per head
// Conv A_STRIDE word holds the input row stride (bytes between padded input
// rows); the pixel stride is the C_PITCH field below.
`define NH_AR_PITCH_WORD 3
`define NH_AR_C_PITCH 31:16   // CONV/DWCONV: bytes per pixel, mult. of 8

// Formats
`define NH_FMT_INT8 4'd0
`define NH_FMT_BF16 4'd1
`define NH_FMT_INT4 4'd2    // INT4 weights (B), INT8 activations
`define NH_FMT_FP8E4M3 4'd3    // FP8 E4M3 A and B (OCP, no infinities), widened to BF16
`define NH_FMT_FP8E5M2 4'd4    // FP8 E5M2 A and B (OCP, IEEE-like), widened to BF16
`define NH_OUT_INT8 2'd0
`define NH_OUT_INT32 2'd1
`define NH_OUT_BF16 2'd2
`define NH_OUT_FP32 2'd3
// OUT_FMT codes with the header's OUT_F8 set (2 and 3 are reserved): FP8
// outputs in the OCP formats of the FP8 inputs, saturating, stored as one
// byte per element
`define NH_OUT_F8_E4M3 2'd0
`define NH_OUT_F8_E5M2 2'd1
// Canonical quiet NaN of the floating-point results
`define NH_FP32_QNAN 32'h7FC0_0000
`define NH_BF16_QNAN 16'h7FC0

// Per-channel parameter record: 16 bytes per output channel.
//   bytes 0..3 bias (INT32), 4..7 multiplier (Q31, signed INT32),
//   byte 8 right shift (0..31), byte 9 B zero point, bytes 10..15 reserved
`define NH_PREC_BYTES 16

// ---------------------------------------------------------------------------
// VEC body (standalone vector operation over scratchpad tensors)
// ---------------------------------------------------------------------------
`define NH_VEC_CTRL_WORD 2
`define NH_VEC_OP 7:0
`define NH_VEC_A_FMT 9:8     // element formats: NH_VF_*
`define NH_VEC_B_FMT 11:10
`define NH_VEC_OUT_FMT 13:12
`define NH_VEC_A_SIGNED 14      // INT8 A is int8 (else uint8)
`define NH_VEC_B_SIGNED 15
`define NH_VEC_OUT_SIGNED 16      // INT8 output is int8 (else uint8)
`define NH_VEC_B_MODE 18:17   // NH_VB_*
`define NH_VEC_PCOL 19      // AFFINE: scale and bias per column from P
`define NH_VEC_CLIP_EN 20      // FP32 clip (REQUANT: byte clip)
`define NH_VEC_TRANSPOSE 21      // element (r, c) stored at C + c*C_STRIDE + r*size
`define NH_VEC_CTRL_RSVD_LSB 22      // bits 31:22 reserved
`define NH_VEC_SIZE_WORD 3
`define NH_VEC_ROWS 15:0    // rows, 1..65535
`define NH_VEC_COLS 31:16   // columns (row length), 1..65535
`define NH_VEC_A_ADDR_WORD 4
`define NH_VEC_A_STRIDE_WORD 5
`define NH_VEC_B_ADDR_WORD 6
`define NH_VEC_B_STRIDE_WORD 7
`define NH_VEC_C_ADDR_WORD 8
`define NH_VEC_C_STRIDE_WORD 9
`define NH_VEC_P_ADDR_WORD 10
`define NH_VEC_SCALE_WORD 11      // FP32 scale; LAYERNORM: 1 / COLS
`define NH_VEC_BIAS_WORD 12      // FP32 bias; LAYERNORM: epsilon
`define NH_VEC_CLIP_LO_WORD 13      // FP32 lower clip bound
`define NH_VEC_CLIP_HI_WORD 14      // FP32 upper clip bound
`define NH_VEC_Q_WORD 15
`define NH_VEC_OUT_ZP 7:0     // INT8 output zero point
`define NH_VEC_QCLIP_LO 15:8    // REQUANT byte clip bounds
`define NH_VEC_QCLIP_HI 23:16
`define NH_VEC_Q_RSVD_LSB 24      // bits 31:24 reserved
// Element formats of VEC operands and results (same codes as NH_OUT_*)
`define NH_VF_INT8 2'd0
`define NH_VF_INT32 2'd1
`define NH_VF_BF16 2'd2
`define NH_VF_FP32 2'd3
// Second operand modes
`define NH_VB_NONE 2'd0
`define NH_VB_TENSOR 2'd1
`define NH_VB_ROW 2'd2      // B row 0 serves every row
// Operations
`define NH_VOP_CVT 8'h00
`define NH_VOP_ADD 8'h01
`define NH_VOP_MUL 8'h02
`define NH_VOP_AFFINE 8'h03
`define NH_VOP_REQUANT 8'h04
`define NH_VOP_EXP 8'h08
`define NH_VOP_GELU 8'h09
`define NH_VOP_SILU 8'h0A
`define NH_VOP_RECIP 8'h0B
`define NH_VOP_RSQRT 8'h0C
`define NH_VOP_RMAX 8'h10
`define NH_VOP_RSUM 8'h11
`define NH_VOP_SOFTMAX 8'h12
`define NH_VOP_LAYERNORM 8'h13
// Reserved for the attention sequencer's sub-operations (not built)
`define NH_VOP_ATT_P1 8'h20
`define NH_VOP_ATT_FLAG 8'h21
`define NH_VOP_ATT_P2 8'h22
`define NH_VOP_ATT_IMP 8'h23
// Row reductions: partial sums per lane, used in turn
`define NH_VEC_RED_DEPTH 4
// Fixed constants of the evaluation of the functions (FP32)
`define NH_FP32_ONE 32'h3F80_0000
`define NH_FP32_LOG2E 32'h3FB8_AA3B   // fl(log2(e))
`define NH_FP32_GELU_C1 32'h3FCC_422A   // fl(2 * sqrt(2 / pi))
`define NH_FP32_GELU_C2 32'h3D92_2279   // fl(2 * sqrt(2 / pi) * 0.044715)

// ---------------------------------------------------------------------------
// FTAB_LOAD body and the function table
// ---------------------------------------------------------------------------
`define NH_FTL_CTRL_WORD 2
`define NH_FTL_REGIONS 3:0     // regions to load, a nonzero mask
`define NH_FTL_CTRL_RSVD_LSB 4       // bits 31:4 reserved
`define NH_FTL_ADDR_WORD 3       // scratchpad byte address of the image, 8-aligned
// Table: NH_FTAB_REGIONS regions of NH_FTAB_SEGS 64-bit words (segments);
// word bits 31:0 coefficient c0, bits 63:32 coefficient c1 (FP32).
`define NH_FTAB_REGIONS 4
`define NH_FTAB_SEG_BITS 6
`define NH_FTAB_SEGS 64
`define NH_FTAB_WORDS 256
`define NH_FTAB_TAU_BITS 17      // fraction bits below the segment index
`define NH_FTAB_ADDR_W 8       // table word address: region, segment
`define NH_FTAB_R_EXP2 2'd0    // 2^f, f in [0, 1)
`define NH_FTAB_R_RECIP 2'd1    // 1 / u, u in [1, 2)
`define NH_FTAB_R_RSQRT_E 2'd2    // 1 / sqrt(u), u in [1, 2)
`define NH_FTAB_R_RSQRT_O 2'd3    // 1 / sqrt(2u), u in [1, 2)
// Table read port: a read accepted in cycle t returns its word in t + 2
// (the RAM's read register, then the port's output register).
`define NH_FTAB_RD_LAT 2
// Function evaluation unit (nh_vec_fnu): function codes of a lane vector or
// a row request, and the fixed latency of the lane path in cycles.
`define NH_FNU_FN_W 2
`define NH_FNU_EXP 2'd0    // exp from the reduced argument t = fl(x * LOG2E)
`define NH_FNU_RECIP 2'd1    // recip(x)
`define NH_FNU_RSQRT 2'd2    // rsqrt(x)
`define NH_FNU_PASS 2'd3    // x unchanged
`define NH_FNU_LAT 11
// Width of the vector pipeline's metadata word (fields in
// nh_vec_meta.vh) from rows per vector, column-count width, word-address
// width, element-count width, array columns and head-index width
`define NH_VEC_META_W(RPV, CW, WW, TW, AC, HW) \
  (`NH_ST_W + 83 + (RPV) * ((CW) + (WW) + 2) + (TW) + (WW) + 2 * (AC) + (HW))
// Result classes of a decoded argument (inside nh_vec_fnu)
`define NH_FNU_CLS_W 3
`define NH_FNU_CLS_NORM 3'd0    // scale2 of the table value
`define NH_FNU_CLS_NAN 3'd1    // canonical NaN
`define NH_FNU_CLS_INF 3'd2    // infinity of the carried sign
`define NH_FNU_CLS_ZERO 3'd3    // zero of the carried sign
`define NH_FNU_CLS_PASS 3'd4    // the argument itself

// ---------------------------------------------------------------------------
// SELECT-class bodies (SELECT, IMP_CLEAR, IMP_STORE, IMP_LOAD, IMP_ADD)
// ---------------------------------------------------------------------------
`define NH_SEL_WORD 2
`define NH_SEL_K 15:0    // SELECT: entries to keep, 1..65535
`define NH_SEL_SRC 16      // SELECT, IMP_ADD: 0 token scores, 1 head scores
`define NH_SEL_MASS 17      // SELECT: 0 top-k, 1 probability-mass selection
`define NH_SEL_P_WORD 3
`define NH_SEL_P 16:0    // SELECT with MASS: mass fraction P/65536, 1..65536
`define NH_SEL_P_ONE 17'h10000  // P of the whole mass (65536)
// Probability-mass selection: key of a finite non-negative score (exponent
// and top two fraction bits), significand width, histogram bins
`define NH_MASS_KEY 30:21
`define NH_MASS_KEY_W 10
`define NH_MASS_SIG_W 24
`define NH_MASS_BINS 64
`define NH_IMPC_WORD 2
`define NH_IMPC_TOKENS 15:0    // IMP_CLEAR: valid tokens, 1..MAX_TOKENS
`define NH_IMPC_HEADS 23:16   // IMP_CLEAR: valid heads, 1..MAX_HEADS
`define NH_IMPC_WARMUP 31:24   // IMP_CLEAR: ATTN layers before a select prunes
`define NH_IMP_ADDR_WORD 3       // IMP_STORE, IMP_LOAD, IMP_ADD: scratchpad byte address
`define NH_IMPA_WORD 4
`define NH_IMPA_FIRST 15:0    // IMP_ADD: first table index
`define NH_IMPA_COUNT 31:16   // IMP_ADD: entries, 1..65535
// Importance-table image (IMP_STORE writes, IMP_LOAD reads), byte offsets:
//   0  u16 valid tokens, u8 valid heads, u8 warm-up, u8 layers done, 3 zero
//   8  u16 head not-pruned bits, 6 zero
//   16 token not-pruned bits, MAX_TOKENS/8 bytes (token i: byte i/8, bit i%8)
//   then head scores, MAX_HEADS FP32, then token scores, MAX_TOKENS FP32
`define NH_IMG_HDR_BYTES 16

// ---------------------------------------------------------------------------
// ATTN body (attention sequencer page, "Descriptor"; header word 1 carries
// KL_SLOT, KL_EN, KL_TOKENS and KL_HEADS)
// ---------------------------------------------------------------------------
`define NH_ATTN_FLAGS_WORD 2
`define NH_ATTN_MANY 0       // many queries (prefill); else one query
`define NH_ATTN_CAUSAL 1       // MANY only: key t masked when t > Q_POS0 + q
`define NH_ATTN_NIBBLE 2       // keys as a high and a low nibble plane
`define NH_ATTN_IMP_EN 3       // importance table updates and layer count
`define NH_ATTN_OUT_FMT 5:4     // NH_OUT_INT8 or NH_OUT_BF16
`define NH_ATTN_OUT_SIGNED 6       // INT8 output signed
`define NH_ATTN_K_CHAN 9:8     // DMA channel of the K and low-plane fetches
`define NH_ATTN_V_CHAN 11:10   // DMA channel of the V fetches
`define NH_ATTN_FLAGS_RSVD 31:12   // reserved (bit 7 too)
`define NH_ATTN_FLAGS_RSVD7 7
`define NH_ATTN_DIM_WORD 3
`define NH_ATTN_H 7:0     // heads, 1..MAX_HEADS
`define NH_ATTN_D 15:8    // head dimension: 16, 32, 64 or 128
`define NH_ATTN_T 31:16   // tokens, 1..MAX_TOKENS
`define NH_ATTN_QRY_WORD 4
`define NH_ATTN_NQ 15:0    // queries (1 without MANY)
`define NH_ATTN_Q_POS0 31:16   // token position of query 0
`define NH_ATTN_Q_WORD 5       // scratchpad byte address of Q [q][h][d]
`define NH_ATTN_O_WORD 6       // scratchpad byte address of O [q][h][d]
`define NH_ATTN_O_STRIDE_WORD 7       // bytes between query rows of O
`define NH_ATTN_K_LO_WORD 8       // K memory address bits 31:0
`define NH_ATTN_V_LO_WORD 9       // V memory address bits 31:0
`define NH_ATTN_KLO_LO_WORD 10      // low-plane memory address bits 31:0
`define NH_ATTN_ADDR_HI_WORD 11
`define NH_ATTN_K_HI 7:0     // K address bits 39:32
`define NH_ATTN_V_HI 15:8    // V address bits 39:32
`define NH_ATTN_KLO_HI 23:16   // low-plane address bits 39:32
`define NH_ATTN_STRIDE_WORD 12
`define NH_ATTN_K_TSTRIDE 15:0    // bytes between tokens of K and of each plane
`define NH_ATTN_V_TSTRIDE 31:16   // bytes between tokens of V
`define NH_ATTN_WORK_WORD 13      // scratchpad byte address of the work area
`define NH_ATTN_PARAM_WORD 14      // scratchpad byte address of the parameter record
`define NH_ATTN_WORK_ALIGN 64      // work area and region alignment, bytes
`define NH_ATTN_PARAM_ALIGN 8       // parameter record alignment, bytes
// Parameter record (16 bytes): FP32 SCALE, FP32 L_THR, FP32 OUT_SCALE, then
// the int8 zero points Q_ZP, K_ZP, V_ZP and OUT_ZP (output signedness)
`define NH_ATTN_PARAM_BYTES 16
`define NH_ATTN_PAR_SCALE 0       // byte offsets in the parameter record
`define NH_ATTN_PAR_L_THR 4
`define NH_ATTN_PAR_OUT_SCALE 8
`define NH_ATTN_PAR_Q_ZP 12
`define NH_ATTN_PAR_K_ZP 13
`define NH_ATTN_PAR_V_ZP 14
`define NH_ATTN_PAR_OUT_ZP 15

// ---------------------------------------------------------------------------
// Completion status of a command (engine completion and completion record)
// ---------------------------------------------------------------------------
`define NH_ST_W 8
`define NH_ST_OK 8'h00
`define NH_ST_DESC_ERR 8'h01   // unknown opcode or illegal field
`define NH_ST_NO_ENGINE 8'h02   // engine not present in this release
`define NH_ST_AXI_SLVERR 8'h03
`define NH_ST_AXI_DECERR 8'h04
`define NH_ST_AXI_TIMEOUT 8'h05
`define NH_ST_POISON 8'h06   // consumed data with a double-bit error
`define NH_ST_ABORTED 8'h07
`define NH_ST_FTAB 8'h08   // a function-table region used was never loaded

// ---------------------------------------------------------------------------
// Fault sources (bit index in the fault status register) and severities
// ---------------------------------------------------------------------------
`define NH_FLT_W 5
`define NH_FLT_NUM 32
`define NH_FLT_CMDQ_PARITY 5'd0
`define NH_FLT_DESC 5'd1
`define NH_FLT_FETCH 5'd2
`define NH_FLT_CPL_WRITE 5'd3
`define NH_FLT_DEADLINE 5'd4
`define NH_FLT_DMA_RD 5'd5
`define NH_FLT_DMA_WR 5'd6
`define NH_FLT_DMA_TIMEOUT 5'd7
`define NH_FLT_SPAD_SBE 5'd8
`define NH_FLT_SPAD_DBE 5'd9
`define NH_FLT_POISON 5'd10
`define NH_FLT_WATCHDOG 5'd11
`define NH_FLT_CHECKSUM 5'd12
`define NH_FLT_FTAB 5'd13
`define NH_FLT_QUIESCE 5'd14
`define NH_FLT_REFETCH 5'd15
`define NH_FLT_SW_ABORT 5'd16
`define NH_FLT_LOCKSTEP 5'd17

`define NH_SEV_W 2
`define NH_SEV_LOG 2'd0
`define NH_SEV_ABORT 2'd1
`define NH_SEV_FATAL 2'd2
// Reset values of the severity registers, 2 bits per source, source 0 in
// bits 1:0. Sources 0..15 and 16..31.
`define NH_SEV0_RESET 32'h6554_5555
`define NH_SEV1_RESET 32'h0000_0009

// Fault event detail: 40-bit address or detail field.
`define NH_FLT_INFO_W 40
// First-error capture job field: bits 7:0 the job id, bit 8 set (job id 0)
// for an event raised while no job runs (a port's flt_no_job).
`define NH_FLT_JOB_W 9
`define NH_FLT_NO_JOB 9'h100

// Lockstep comparator of the command processor pair: output groups (flt_info
// bits 2:0 the first differing group, bits 12:8 the mask of differing groups)
`define NH_LS_GRP_W 3
`define NH_LS_GRP_NUM 5
`define NH_LS_GRP_ENG 3'd0   // cmd_valid, abort_req; cmd_desc, cmd_tag
`define NH_LS_GRP_RD 3'd1   // cp_rd_valid; cp_rd_addr, cp_rd_len
`define NH_LS_GRP_WR 3'd2   // cp_wr_valid; cp_wr_addr, cp_wr_len, cp_wr_data, cp_wr_strb
`define NH_LS_GRP_FLT 3'd3   // flt_valid; flt_src, flt_job, flt_info
`define NH_LS_GRP_STATUS 3'd4   // ring_cons, ring_state and the cp_* status outputs
`define NH_LS_INFO_GRP_LSB 0
`define NH_LS_INFO_MASK_LSB 8

// ---------------------------------------------------------------------------
// Scratchpad
// ---------------------------------------------------------------------------
`define NH_SPAD_WORD_W 64
`define NH_SPAD_CODE_W 72
`define NH_SPAD_MASK_W 8
// Read latency: a read accepted in cycle t returns its data in cycle
// t + NH_SPAD_RD_LAT, with no back-pressure on the response.
`define NH_SPAD_RD_LAT 5
// Scratchpad clients (priority register fields, fault detail)
`define NH_SC_DMA 3'd0
`define NH_SC_OPA 3'd1
`define NH_SC_OPB 3'd2
`define NH_SC_VEC 3'd3
`define NH_SC_SEL 3'd4
`define NH_SC_SCRUB 3'd5

// ---------------------------------------------------------------------------
// AXI encodings
// ---------------------------------------------------------------------------
`define NH_AXI_ADDR_W 40
`define NH_RESP_OKAY 2'b00
`define NH_RESP_EXOKAY 2'b01
`define NH_RESP_SLVERR 2'b10
`define NH_RESP_DECERR 2'b11
`define NH_BURST_INCR 2'b01

`endif
