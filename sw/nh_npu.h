/*
 * nh_npu.h - small driver for the Nuthatch-NPU register port.
 *
 * The driver programs the rings, rings the doorbell, waits for job
 * completion by polling IRQ_STATUS, reads out the fault record, aborts the
 * running job and restarts a halted ring. It does not write descriptors:
 * the caller places 64-byte descriptors in ring memory (see the descriptor
 * format specification) before calling nh_npu_ring_push().
 *
 * Register access goes through two functions that the integrator supplies;
 * the offset is the byte offset on the AXI4-Lite port.
 */
#ifndef NH_NPU_H
#define NH_NPU_H

#include <stdint.h>

#include "nh_npu_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Supplied by the integrator: one 32-bit access at a register offset. */
void nh_reg_write32(uint32_t offset, uint32_t value);
uint32_t nh_reg_read32(uint32_t offset);

/* Return codes */
#define NH_OK             0
#define NH_ERR_ID         (-1) /* ID register does not read NH_ID_VALUE */
#define NH_ERR_TIMEOUT    (-2) /* poll budget used up */
#define NH_ERR_FAULT      (-3) /* IRQ_STATUS.fault is set: read the fault record */
#define NH_ERR_ARG        (-4) /* illegal argument (ring index, alignment, size) */
#define NH_ERR_RING_FULL  (-5) /* no room for the descriptors in the ring */
#define NH_ERR_FATAL      (-6) /* a fatal fault occurred; only a reset recovers */
#define NH_ERR_LOCKSTEP   (-7) /* the lockstep comparator self-test failed */
#define NH_ERR_NO_PAIR    (-8) /* the command processor is not a lockstep pair */

#define NH_NUM_RINGS 2u

/* Configuration read back from CFG0..CFG3 */
struct nh_npu_config {
    uint32_t version;
    uint32_t array_rows;
    uint32_t array_cols;
    uint32_t axi_data_bits;
    uint32_t spad_kb;
    uint32_t spad_banks;
    uint32_t rd_bursts;
    uint32_t wr_bursts;
    uint32_t comparators;
    uint32_t vec_lanes;
    uint32_t heads;
    uint32_t tokens;
};

/* Software view of one ring: the producer index is kept here */
struct nh_npu_ring {
    uint32_t index;   /* 0 slot-critical, 1 background */
    uint64_t base;    /* byte address of entry 0, 64-byte aligned, 40 bits */
    uint32_t entries; /* 1..65535 */
    uint32_t prod;    /* next entry software writes */
};

/* Fault record: sticky status and the first-error capture */
struct nh_npu_fault {
    uint32_t status;     /* FLT_STATUS, one bit per source */
    int first_valid;     /* 1 when the capture holds an event */
    uint32_t first_src;  /* NH_FLT_* */
    uint32_t first_job;  /* job id */
    uint64_t first_info; /* 40-bit address or detail */
    int fatal;           /* STATUS.fatal */
};

/*
 * Checks the ID, waits up to max_polls reads for the scratchpad
 * initialization, reads the configuration (cfg may be NULL), clears stale
 * interrupt and fault state, enables the done and fault interrupt outputs
 * in IRQ_MASK and sets CTRL.enable. Completion is found by polling
 * IRQ_STATUS, which shows its bits whatever the mask.
 */
int nh_npu_init(struct nh_npu_config *cfg, uint32_t max_polls);

/* Programs base and size of a ring, aligns prod with the hardware consumer
 * index and enables the ring. */
int nh_npu_ring_setup(struct nh_npu_ring *ring, uint32_t index, uint64_t base,
                      uint32_t entries);

/* Free entries software may write before the next doorbell. */
uint32_t nh_npu_ring_space(const struct nh_npu_ring *ring);

/* Byte address of the entry that the next push publishes first. */
uint64_t nh_npu_ring_slot_addr(const struct nh_npu_ring *ring, uint32_t ahead);

/* Publishes count descriptors already written at the producer index:
 * advances prod modulo the ring size and writes the doorbell. */
int nh_npu_ring_push(struct nh_npu_ring *ring, uint32_t count);

/* Polls IRQ_STATUS until done or fault. Done is acknowledged (W1C) and
 * returns NH_OK; a fault returns NH_ERR_FAULT and is left set. */
int nh_npu_wait_done(uint32_t max_polls);

/* Reads the fault record. */
void nh_npu_fault_read(struct nh_npu_fault *fault);

/* Clears the sticky fault bits given, the first-error capture and the
 * fault interrupt. */
void nh_npu_fault_clear(uint32_t status_bits);

/* Requests an abort of the running job and waits until the command
 * processor has drained every engine (STATUS.aborting low). */
int nh_npu_abort(uint32_t max_polls);

/* Returns a halted ring to idle (RING_CTRL.restart) and realigns the
 * software producer index with the hardware consumer index, which the
 * abort moved past the discarded descriptors. */
int nh_npu_ring_restart(struct nh_npu_ring *ring, uint32_t max_polls);

/*
 * Self-test of the command processor's lockstep comparator (the register
 * map's self-test sequence): with LOCKSTEP at log severity, injects a
 * mismatch of each output group through LS_INJ and checks FLT_STATUS, the
 * first-error capture and FLT_COUNT17 for each, then one injection with no
 * group and no event; restores FLT_SEV1 and clears the test's fault state
 * and fault interrupt. Run it while no job runs and no other fault event
 * can arrive. Returns NH_OK, NH_ERR_LOCKSTEP on a failed check,
 * NH_ERR_TIMEOUT when an arm bit stays set for max_polls reads, or
 * NH_ERR_NO_PAIR when LS_INJ shows no pair.
 */
int nh_npu_lockstep_selftest(uint32_t max_polls);

#ifdef __cplusplus
}
#endif

#endif /* NH_NPU_H */
