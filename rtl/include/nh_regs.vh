// nh_regs.vh: register map of Nuthatch-NPU (byte offsets on the AXI4-Lite
// port, 32-bit registers). The specification's register map describes every
// field, its access type and reset value; the C register header carries the
// same offsets and a test compares the two files. Unmapped offsets answer SLVERR.
`ifndef NH_REGS_VH
`define NH_REGS_VH

`define NH_REG_ADDR_W 12

// Identification and configuration readback (RO)
`define NH_REG_ID 12'h000   // 0x4E48_4E50, "NHNP"
`define NH_REG_VERSION 12'h004   // major 15:8, minor 7:0
`define NH_REG_CFG0 12'h008   // array rows 15:0, columns 31:16
`define NH_REG_CFG1 12'h00C   // AXI data bits 15:0, scratchpad KiB 31:16
`define NH_REG_CFG2 12'h010   // banks 7:0, rd bursts 15:8, wr bursts 23:16, comparators 31:24
`define NH_REG_CFG3 12'h014   // vector lanes 7:0, heads 15:8, tokens 31:16

// Control and status
`define NH_REG_CTRL 12'h020   // bit0 enable (RW), bit1 abort (W1, self-clearing)
`define NH_REG_STATUS 12'h024   // RO: bit0 init done, bit1 busy, bit2 fatal, bit3 aborting,
//     bits 15:8 current job id, bit16 job active
// Rings: ring r at NH_REG_RING0 + r * NH_REG_RING_STRIDE
`define NH_REG_RING0 12'h040
`define NH_REG_RING_STRIDE 12'h020
`define NH_RING_BASE_LO 12'h000   // RW, 64-byte aligned (bits 5:0 read 0)
`define NH_RING_BASE_HI 12'h004   // RW, address bits 39:32 in 7:0
`define NH_RING_SIZE 12'h008   // RW, entries 1..65535 in 15:0
`define NH_RING_PROD 12'h00C   // RW, producer index (doorbell), 15:0
`define NH_RING_CONS 12'h010   // RO, consumer index, 15:0
`define NH_RING_STATE 12'h014   // RO, 1:0 = NH_RING_ST_*
`define NH_RING_CTRL 12'h018   // bit0 enable (RW), bit1 restart (W1, self-clearing)
`define NH_RING_ST_IDLE 2'd0
`define NH_RING_ST_RUNNING 2'd1
`define NH_RING_ST_HALTED 2'd2

// Interrupts: bit0 done, bit1 fault
`define NH_REG_IRQ_STATUS 12'h080   // W1C
`define NH_REG_IRQ_MASK 12'h084   // RW, 1 = enabled, reset 0
`define NH_REG_IRQ_RAW 12'h088   // RO, status before the mask

// Fault manager
`define NH_REG_FLT_STATUS 12'h100   // W1C, sticky per source
`define NH_REG_FLT_MASK 12'h104   // RW, 1 = source raises irq_fault, reset all ones
`define NH_REG_FLT_SEV0 12'h108   // RW, severities of sources 0..15
`define NH_REG_FLT_SEV1 12'h10C   // RW, severities of sources 16..31
`define NH_REG_FLT_FIRST_SRC 12'h110   // RO, bit31 valid, 4:0 source
`define NH_REG_FLT_FIRST_JOB 12'h114   // RO, 7:0 job id
`define NH_REG_FLT_FIRST_LO 12'h118   // RO, address or detail 31:0
`define NH_REG_FLT_FIRST_HI 12'h11C   // RO, address or detail 39:32 in 7:0
`define NH_REG_FLT_CLEAR 12'h120   // W1: bit0 clears the first-error capture
`define NH_REG_FLT_COUNT0 12'h140   // RO, saturating 16-bit count of source n at +4n
// Watchdogs and timers, in core cycles; 0 disables
`define NH_REG_WDOG_LIMIT 12'h200   // engine busy without progress
`define NH_REG_AXI_TIMEOUT 12'h204   // per-burst response timer
`define NH_REG_QUIESCE_LIMIT 12'h208   // abort drain limit before a fatal fault
// Scratchpad ECC, scrubber, injection and arbitration
`define NH_REG_SCRUB_CTRL 12'h240   // bit0 enable, 31:8 interval in cycles between scrub reads
`define NH_REG_INJ_CTRL 12'h244   // bit0 arm (self-clearing when used), bit1 bank mode,
// bit2 double, 14:8 first bit, 22:16 second bit
`define NH_REG_INJ_ADDR 12'h248   // word address (word mode) or bank index (bank mode)
`define NH_REG_ECC_SBE_COUNT 12'h24C   // RO, corrected single-bit errors, saturating
`define NH_REG_ECC_DBE_COUNT 12'h250   // RO, double-bit errors, saturating
`define NH_REG_SPAD_PRIO 12'h254   // RW, 2-bit priority per client, client n at 2n+1:2n
// Keep-list slots: KL_BASE bits 31:6 are the scratchpad byte address of
// slot 0 (bits 5:0 read 0); KL_SHIFT bits 4:0 are log2 of the slot size in
// bytes (NH_KL_SHIFT_MIN..NH_KL_SHIFT_MAX; other values read back clamped)
`define NH_REG_KL_BASE 12'h258   // RW, reset 0
`define NH_REG_KL_SHIFT 12'h25C   // RW, reset NH_KL_SHIFT_MIN
// Command queue parity injection
`define NH_REG_CMDQ_INJ 12'h280   // bit0 arm, 12:8 bit index 0..31, 19:16 word index
// Checksum fault injection (diagnostic, off after reset): bit0 arm
// (self-clearing when the corrupted tile starts), bit1 target (0 product,
// 1 accumulator), 12:8 PE row, 20:16 PE column; the value XORed into the
// product or accumulator is CSUM_INJ_MASK (nonzero)
`define NH_REG_CSUM_INJ 12'h284
`define NH_REG_CSUM_INJ_MASK 12'h288
// Lockstep comparator self-test: bit0 arm (self-clearing when the inverted
// compare happened), 10:8 group (NH_LS_GRP_*), bit31 RO the pair is built
`define NH_REG_LS_INJ 12'h290
// Performance counters (RO, 32-bit wrapping)
`define NH_REG_PERF_BUSY0 12'h300   // busy cycles of engine n at +4n (NH_ENG_*)
`define NH_REG_PERF_AXI_RD 12'h340   // AXI R beats
`define NH_REG_PERF_AXI_WR 12'h344   // AXI W beats
`define NH_REG_PERF_AR_STALL 12'h348   // cycles ARVALID high and ARREADY low
`define NH_REG_PERF_CYCLES 12'h34C   // core cycles since reset
`define NH_REG_PERF_CTRL 12'h350   // W1 bit0 clears all performance counters

`define NH_ID_VALUE 32'h4E48_4E50
`define NH_VERSION_VALUE 32'h0000_0100

`endif
