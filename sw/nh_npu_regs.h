/*
 * nh_npu_regs.h - register map of the Nuthatch-NPU register port.
 *
 * Byte offsets on the AXI4-Lite port; every register is 32 bits wide and
 * accessed as a whole word. The offsets and encodings are the same as in
 * the RTL register definitions (rtl/include/nh_regs.vh), name for name; the
 * specification's register map describes every field and its fault source
 * list every info field. Unmapped offsets answer SLVERR.
 */
#ifndef NH_NPU_REGS_H
#define NH_NPU_REGS_H

#define NH_REG_ADDR_W 12u

/* Identification and configuration readback (RO) */
#define NH_REG_ID      0x000u
#define NH_REG_VERSION 0x004u
#define NH_REG_CFG0    0x008u
#define NH_REG_CFG1    0x00Cu
#define NH_REG_CFG2    0x010u
#define NH_REG_CFG3    0x014u

#define NH_ID_VALUE      0x4E484E50u
#define NH_VERSION_VALUE 0x00000100u

#define NH_VERSION_MINOR(v)      ((v) & 0xFFu)
#define NH_VERSION_MAJOR(v)      (((v) >> 8) & 0xFFu)
#define NH_CFG0_ROWS(v)          ((v) & 0xFFFFu)
#define NH_CFG0_COLS(v)          (((v) >> 16) & 0xFFFFu)
#define NH_CFG1_AXI_DATA_BITS(v) ((v) & 0xFFFFu)
#define NH_CFG1_SPAD_KB(v)       (((v) >> 16) & 0xFFFFu)
#define NH_CFG2_BANKS(v)         ((v) & 0xFFu)
#define NH_CFG2_RD_BURSTS(v)     (((v) >> 8) & 0xFFu)
#define NH_CFG2_WR_BURSTS(v)     (((v) >> 16) & 0xFFu)
#define NH_CFG2_COMPARATORS(v)   (((v) >> 24) & 0xFFu)
#define NH_CFG3_VEC_LANES(v)     ((v) & 0xFFu)
#define NH_CFG3_HEADS(v)         (((v) >> 8) & 0xFFu)
#define NH_CFG3_TOKENS(v)        (((v) >> 16) & 0xFFFFu)

/* Control and status */
#define NH_REG_CTRL   0x020u
#define NH_REG_STATUS 0x024u

#define NH_CTRL_ENABLE (1u << 0)
#define NH_CTRL_ABORT  (1u << 1)

#define NH_STATUS_INIT_DONE  (1u << 0)
#define NH_STATUS_BUSY       (1u << 1)
#define NH_STATUS_FATAL      (1u << 2)
#define NH_STATUS_ABORTING   (1u << 3)
#define NH_STATUS_JOB_ID(v)  (((v) >> 8) & 0xFFu)
#define NH_STATUS_JOB_ACTIVE (1u << 16)

/* Rings: ring r at NH_REG_RING0 + r * NH_REG_RING_STRIDE */
#define NH_REG_RING0       0x040u
#define NH_REG_RING_STRIDE 0x020u
#define NH_RING_BASE_LO    0x000u
#define NH_RING_BASE_HI    0x004u
#define NH_RING_SIZE       0x008u
#define NH_RING_PROD       0x00Cu
#define NH_RING_CONS       0x010u
#define NH_RING_STATE      0x014u
#define NH_RING_CTRL       0x018u
#define NH_RING_ST_IDLE    0u
#define NH_RING_ST_RUNNING 1u
#define NH_RING_ST_HALTED  2u

#define NH_RING_REG(r, off) (NH_REG_RING0 + (unsigned)(r) * NH_REG_RING_STRIDE + (off))
#define NH_RING_BASE_ALIGN  64u
#define NH_RING_INDEX_MASK  0xFFFFu
#define NH_RING_STATE_MASK  0x3u
#define NH_RING_CTRL_ENABLE (1u << 0)
#define NH_RING_CTRL_RESTART (1u << 1)

/* Interrupts: bit0 done, bit1 fault */
#define NH_REG_IRQ_STATUS 0x080u
#define NH_REG_IRQ_MASK   0x084u
#define NH_REG_IRQ_RAW    0x088u

#define NH_IRQ_DONE  (1u << 0)
#define NH_IRQ_FAULT (1u << 1)

/* Fault manager */
#define NH_REG_FLT_STATUS    0x100u
#define NH_REG_FLT_MASK      0x104u
#define NH_REG_FLT_SEV0      0x108u
#define NH_REG_FLT_SEV1      0x10Cu
#define NH_REG_FLT_FIRST_SRC 0x110u
#define NH_REG_FLT_FIRST_JOB 0x114u
#define NH_REG_FLT_FIRST_LO  0x118u
#define NH_REG_FLT_FIRST_HI  0x11Cu
#define NH_REG_FLT_CLEAR     0x120u
#define NH_REG_FLT_COUNT0    0x140u

#define NH_FLT_COUNT_REG(src)    (NH_REG_FLT_COUNT0 + 4u * (unsigned)(src))
#define NH_FLT_FIRST_VALID       (1u << 31)
/* FLT_FIRST_JOB of a scratchpad event raised while no job ran */
#define NH_FLT_NO_JOB            0x100u
#define NH_FLT_FIRST_SRC_MASK    0x1Fu
#define NH_FLT_CLEAR_FIRST       (1u << 0)
#define NH_FLT_COUNT_MASK        0xFFFFu

/* Fault sources (bit index in FLT_STATUS, FLT_MASK; severity field index) */
#define NH_FLT_NUM         32u
#define NH_FLT_CMDQ_PARITY 0u
#define NH_FLT_DESC        1u
#define NH_FLT_FETCH       2u
#define NH_FLT_CPL_WRITE   3u
#define NH_FLT_DEADLINE    4u
#define NH_FLT_DMA_RD      5u
#define NH_FLT_DMA_WR      6u
#define NH_FLT_DMA_TIMEOUT 7u
#define NH_FLT_SPAD_SBE    8u
#define NH_FLT_SPAD_DBE    9u
#define NH_FLT_POISON      10u
#define NH_FLT_WATCHDOG    11u
#define NH_FLT_CHECKSUM    12u
#define NH_FLT_FTAB        13u
#define NH_FLT_QUIESCE     14u
#define NH_FLT_REFETCH     15u
#define NH_FLT_SW_ABORT    16u
#define NH_FLT_LOCKSTEP    17u

/*
 * Info field of the first-error capture, FLT_FIRST_HI:FLT_FIRST_LO (40 bits,
 * pass it as a 64-bit value). The layout depends on the source and on the
 * unit that raised it; the specification's fault source list gives each.
 */
#define NH_FLT_INFO_MASK 0xFFFFFFFFFFull
/* SPAD_SBE, SPAD_DBE: client NH_SC_* in bits 39:37, word address below */
#define NH_FLT_INFO_SPAD_CLIENT(i) ((unsigned)(((unsigned long long)(i) >> 37) & 0x7u))
#define NH_FLT_INFO_SPAD_WADDR(i)  ((unsigned long long)(i) & 0x1FFFFFFFFFull)
/* WATCHDOG: engine index NH_ENG_* */
#define NH_FLT_INFO_WDOG_ENGINE(i) ((unsigned)((unsigned long long)(i) & 0xFu))
/* DESC of the vector unit: opcode in bits 7:0, command queue slot in 11:8 */
#define NH_FLT_INFO_VEC_OPCODE(i)  ((unsigned)((unsigned long long)(i) & 0xFFu))
#define NH_FLT_INFO_VEC_SLOT(i)    ((unsigned)(((unsigned long long)(i) >> 8) & 0xFu))
/* DESC of the operand sequencer: one bit per failed descriptor check */
#define NH_FLT_OPSEQ_CHK_OPCODE  (1u << 0)
#define NH_FLT_OPSEQ_CHK_ALIGN   (1u << 1)
#define NH_FLT_OPSEQ_CHK_PITCH   (1u << 2)
#define NH_FLT_OPSEQ_CHK_ZERO    (1u << 3)
#define NH_FLT_OPSEQ_CHK_IN_FMT  (1u << 4)
#define NH_FLT_OPSEQ_CHK_SPARSE  (1u << 5)
#define NH_FLT_OPSEQ_CHK_OUT_FMT (1u << 6)
#define NH_FLT_OPSEQ_CHK_DW_N    (1u << 7)
#define NH_FLT_OPSEQ_CHK_RSVD    (1u << 8)
/* QUIESCE: engines 0..7 not quiesced in bits 7:0, then fetch, record write,
 * retirement not idle */
#define NH_FLT_QUIESCE_ENGINES(i)  ((unsigned)((unsigned long long)(i) & 0xFFu))
#define NH_FLT_QUIESCE_FETCH       (1u << 8)
#define NH_FLT_QUIESCE_REC_WRITE   (1u << 9)
#define NH_FLT_QUIESCE_RETIRE      (1u << 10)
/* LOCKSTEP: first differing output group NH_LS_GRP_* in bits 2:0, mask of
 * the differing groups (bit g for group g) in bits 12:8 */
#define NH_LS_INFO_GRP_LSB         0u
#define NH_LS_INFO_MASK_LSB        8u
#define NH_FLT_INFO_LS_GRP(i)      ((unsigned)((unsigned long long)(i) & 0x7u))
#define NH_FLT_INFO_LS_MASK(i)     ((unsigned)(((unsigned long long)(i) >> 8) & 0x1Fu))

/* Severities: 2 bits per source, source n at bits 2(n%16)+1:2(n%16) of SEV0/SEV1 */
#define NH_SEV_LOG     0u
#define NH_SEV_ABORT   1u
#define NH_SEV_FATAL   2u
#define NH_SEV0_RESET  0x65545555u
#define NH_SEV1_RESET  0x00000009u

/* Watchdogs and timers, in core cycles; 0 disables */
#define NH_REG_WDOG_LIMIT    0x200u
#define NH_REG_AXI_TIMEOUT   0x204u
#define NH_REG_QUIESCE_LIMIT 0x208u

/* Scratchpad ECC, scrubber, injection and arbitration */
#define NH_REG_SCRUB_CTRL     0x240u
#define NH_REG_INJ_CTRL       0x244u
#define NH_REG_INJ_ADDR       0x248u
#define NH_REG_ECC_SBE_COUNT  0x24Cu
#define NH_REG_ECC_DBE_COUNT  0x250u
#define NH_REG_SPAD_PRIO      0x254u

#define NH_SCRUB_ENABLE          (1u << 0)
#define NH_SCRUB_INTERVAL(n)     (((unsigned)(n) & 0xFFFFFFu) << 8)
#define NH_INJ_ARM               (1u << 0)
#define NH_INJ_BANK_MODE         (1u << 1)
#define NH_INJ_DOUBLE            (1u << 2)
#define NH_INJ_BIT0(b)           (((unsigned)(b) & 0x7Fu) << 8)
#define NH_INJ_BIT1(b)           (((unsigned)(b) & 0x7Fu) << 16)
#define NH_SPAD_PRIO_FIELD(c, p) (((unsigned)(p) & 0x3u) << (2u * (unsigned)(c)))
#define NH_SPAD_PRIO_RESET       0x000001BEu

/* Scratchpad clients (SPAD_PRIO field index) */
#define NH_SC_DMA   0u
#define NH_SC_OPA   1u
#define NH_SC_OPB   2u
#define NH_SC_VEC   3u
#define NH_SC_SEL   4u
#define NH_SC_SCRUB 5u

/* Keep-list slots: slot s at scratchpad byte address KL_BASE + (s << KL_SHIFT) */
#define NH_REG_KL_BASE  0x258u
#define NH_REG_KL_SHIFT 0x25Cu

#define NH_KL_SLOTS       16u
#define NH_KL_HDR_BYTES   8u
#define NH_KL_SHIFT_MIN   6u
#define NH_KL_SHIFT_MAX   16u
#define NH_KL_BASE_MASK   0xFFFFFFC0u
#define NH_KL_SLOT_ADDR(base, shift, s) \
    (((unsigned)(base) & NH_KL_BASE_MASK) + ((unsigned)(s) << (unsigned)(shift)))

/* Command queue parity injection */
#define NH_REG_CMDQ_INJ 0x280u

#define NH_CMDQ_INJ_ARM     (1u << 0)
#define NH_CMDQ_INJ_BIT(b)  (((unsigned)(b) & 0x1Fu) << 8)
#define NH_CMDQ_INJ_WORD(w) (((unsigned)(w) & 0xFu) << 16)

/* Checksum fault injection (diagnostic): CSUM_INJ arms the corruption of one
 * product (target 0) or accumulator (target 1) of PE (row, col) for the next
 * INT8 tile; the arm bit clears itself when that tile starts. The value
 * XORed in is CSUM_INJ_MASK, which must be nonzero. */
#define NH_REG_CSUM_INJ 0x284u
#define NH_REG_CSUM_INJ_MASK 0x288u
#define NH_CSUM_INJ_ARM        (1u << 0)
#define NH_CSUM_INJ_TGT_ACC    (1u << 1)
#define NH_CSUM_INJ_ROW(r)     (((unsigned)(r) & 0x1Fu) << 8)
#define NH_CSUM_INJ_COL(c)     (((unsigned)(c) & 0x1Fu) << 16)

/* Lockstep comparator self-test of the command processor pair: LS_INJ arms
 * the inversion of the chosen group's self-test bit on the shadow side of
 * one compare (a LOCKSTEP event of that group); the arm bit clears itself
 * when the compare happened. Bit 31 reads 1 when the pair is built. */
#define NH_REG_LS_INJ 0x290u
#define NH_LS_INJ_ARM          (1u << 0)
#define NH_LS_INJ_GRP(g)       (((unsigned)(g) & 0x7u) << 8)
#define NH_LS_INJ_PRESENT      (1u << 31)

/* Lockstep output groups (LS_INJ group, LOCKSTEP info) */
#define NH_LS_GRP_NUM    5u
#define NH_LS_GRP_ENG    0u
#define NH_LS_GRP_RD     1u
#define NH_LS_GRP_WR     2u
#define NH_LS_GRP_FLT    3u
#define NH_LS_GRP_STATUS 4u

/* Performance counters (RO, 32-bit wrapping) */
#define NH_REG_PERF_BUSY0    0x300u
#define NH_REG_PERF_AXI_RD   0x340u
#define NH_REG_PERF_AXI_WR   0x344u
#define NH_REG_PERF_AR_STALL 0x348u
#define NH_REG_PERF_CYCLES   0x34Cu
#define NH_REG_PERF_CTRL     0x350u

#define NH_PERF_BUSY_REG(eng) (NH_REG_PERF_BUSY0 + 4u * (unsigned)(eng))
#define NH_PERF_CLEAR         (1u << 0)

/* Engines (index of PERF_BUSY registers and watchdog info) */
#define NH_ENG_NUM    9u
#define NH_ENG_DMA0   0u
#define NH_ENG_DMA1   1u
#define NH_ENG_DMA2   2u
#define NH_ENG_DMA3   3u
#define NH_ENG_ARRAY  4u
#define NH_ENG_VECTOR 5u
#define NH_ENG_SELECT 6u
#define NH_ENG_ATTN   7u
#define NH_ENG_CTRL   8u

#endif /* NH_NPU_REGS_H */
