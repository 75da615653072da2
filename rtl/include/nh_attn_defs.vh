// nh_attn_defs.vh: definitions of the attention sequencer: its sub-command
// types and the descriptor fields of its sub-commands that extend the DMA,
// MATMUL and VEC formats (attention sequencer page, "Extensions of other
// units" and "VEC sub-operations"). A change here is a change of the
// specification.
`ifndef NH_ATTN_DEFS_VH
`define NH_ATTN_DEFS_VH

// ATTN descriptor w2 bit 12 KV_STREAM (MANY only): K and V streamed through
// per-chunk buffers; w2 bits 31:13 (and 7) stay reserved
`define NH_ATTN_KV_STREAM 12
`define NH_ATTN_FLAGS_RSVD_KVS 31:13

// Sub-command types of the sequencer
`define NH_AT_TYPE_W 4
`define NH_AT_K 4'd0     // DMA: chunk of K (or the high plane)
`define NH_AT_A 4'd1     // MATMUL: chunk scores (QK^T)
`define NH_AT_P1 4'd2     // VEC ATT_P1: pass 1 of the chunk
`define NH_AT_V 4'd3     // DMA: chunk of V
`define NH_AT_FLAG 4'd4     // VEC ATT_FLAG
`define NH_AT_P2U 4'd5     // VEC ATT_P2 of the unflagged heads
`define NH_AT_PV 4'd6     // MATMUL: chunk of PV, unflagged heads
`define NH_AT_IMP 4'd7     // VEC ATT_IMP
`define NH_AT_KL 4'd8     // DMA: chunk of a flagged head's low plane
`define NH_AT_LA 4'd9     // MATMUL: chunk low-plane scores of that head
`define NH_AT_R1 4'd10    // VEC ATT_P1 rerun of a flagged head
`define NH_AT_P2H 4'd11    // VEC ATT_P2 of a flagged head (MANY: P2R of a row)
`define NH_AT_VL 4'd12    // DMA: chunk of V for the flagged heads
`define NH_AT_PVL 4'd13    // MATMUL: chunk of PV, flagged heads (MANY: PVR of a row)
`define NH_AT_TS 4'd14    // VEC ATT_IMP with STREAM (MANY: the token deltas)

// DMA: gather/scatter window (w2 bit 6; w14 FIRST 15:0, NUM 31:16)
`define NH_AT_DMA_WINDOW 6

// MATMUL mode word (w13) and the grouped fields of w3, w14, w15
`define NH_AT_MM_GROUPED 0
`define NH_AT_MM_A_PLANE 2:1
`define NH_AT_MM_C_TRANS 3
`define NH_AT_MM_A_GKMAJOR 4
`define NH_AT_MM_B_GSTRIDE 5
`define NH_AT_MM_ACC_C 6
`define NH_AT_MM_FP_PATH 7
`define NH_AT_MM_IMP_HEAD 8
`define NH_AT_MM_GROUP_K 31:16
`define NH_AT_MM_GROUP_SKIP 15:0    // w14
`define NH_AT_MM_A_GSTRIDE 31:16   // w14
`define NH_AT_MM_ACC_STRIDE 31:16   // w3; w15 is the ACC address
`define NH_AT_MM_IMP_HIDX 7:0     // w14, IMP_HEAD without GROUPED
// Padding of a K buffer row in bytes (KS = EK + NH_AT_KS_PAD): one word
`define NH_AT_KS_PAD 16'd8
`define NH_AT_PLANE_INT8 2'd0
`define NH_AT_PLANE_HI 2'd1
`define NH_AT_PLANE_LO 2'd2

// VEC attention sub-operations
`define NH_AT_VEC_INIT 22      // w2: ATT_P1 starts from m = -inf, l = +0
`define NH_AT_VEC_KLIST 23      // w2: ATT_IMP token of position t is B[t]
`define NH_AT_VEC_MASK_WORD 13
`define NH_AT_VEC_ROW_MASK 15:0
// MANY fields: w12 QPOS (16:0); w14 bit 0 MANY, 1 CAUSAL, 2 DELTA, 3 STREAM,
// 31:16 INIT_FROM (DELTA) or VALID (STREAM); w15 the delta buffer (DELTA);
// with MANY, w13 bits 31:16 are ROW_MASK bits of rows 16..31
`define NH_AT_VEC_QPOS_WORD 12
`define NH_AT_VEC_QPOS 16:0
`define NH_AT_VEC_MANY_WORD 14
`define NH_AT_VEC_MANY 0
`define NH_AT_VEC_CAUSAL 1
`define NH_AT_VEC_DELTA 2
`define NH_AT_VEC_STREAM 3
`define NH_AT_VEC_FROM 31:16
`define NH_AT_VEC_DELTA_WORD 15

// Owned engine issue ports: DMA0..DMA3, ARRAY, VECTOR
`define NH_AT_OWN_W 6

`endif
