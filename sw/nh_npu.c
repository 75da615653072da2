/*
 * nh_npu.c - small driver for the Nuthatch-NPU register port.
 * See nh_npu.h for the functions and the specification's register map for
 * the registers.
 */
#include "nh_npu.h"

#include <stddef.h>

#define NH_IRQ_ALL (NH_IRQ_DONE | NH_IRQ_FAULT)

static uint32_t ring_reg(uint32_t index, uint32_t off)
{
    return NH_RING_REG(index, off);
}

static int poll_status_clear(uint32_t bits, uint32_t max_polls)
{
    uint32_t i;

    for (i = 0; i < max_polls; i++) {
        if ((nh_reg_read32(NH_REG_STATUS) & bits) == 0u) {
            return NH_OK;
        }
    }
    return NH_ERR_TIMEOUT;
}

int nh_npu_init(struct nh_npu_config *cfg, uint32_t max_polls)
{
    uint32_t i;
    int ready = 0;

    if (nh_reg_read32(NH_REG_ID) != NH_ID_VALUE) {
        return NH_ERR_ID;
    }
    for (i = 0; i < max_polls; i++) {
        if ((nh_reg_read32(NH_REG_STATUS) & NH_STATUS_INIT_DONE) != 0u) {
            ready = 1;
            break;
        }
    }
    if (!ready) {
        return NH_ERR_TIMEOUT;
    }
    if (cfg != NULL) {
        uint32_t c0 = nh_reg_read32(NH_REG_CFG0);
        uint32_t c1 = nh_reg_read32(NH_REG_CFG1);
        uint32_t c2 = nh_reg_read32(NH_REG_CFG2);
        uint32_t c3 = nh_reg_read32(NH_REG_CFG3);

        cfg->version = nh_reg_read32(NH_REG_VERSION);
        cfg->array_rows = NH_CFG0_ROWS(c0);
        cfg->array_cols = NH_CFG0_COLS(c0);
        cfg->axi_data_bits = NH_CFG1_AXI_DATA_BITS(c1);
        cfg->spad_kb = NH_CFG1_SPAD_KB(c1);
        cfg->spad_banks = NH_CFG2_BANKS(c2);
        cfg->rd_bursts = NH_CFG2_RD_BURSTS(c2);
        cfg->wr_bursts = NH_CFG2_WR_BURSTS(c2);
        cfg->comparators = NH_CFG2_COMPARATORS(c2);
        cfg->vec_lanes = NH_CFG3_VEC_LANES(c3);
        cfg->heads = NH_CFG3_HEADS(c3);
        cfg->tokens = NH_CFG3_TOKENS(c3);
    }
    /* Stale state from before this driver: acknowledge it. */
    nh_reg_write32(NH_REG_FLT_STATUS, 0xFFFFFFFFu);
    nh_reg_write32(NH_REG_FLT_CLEAR, NH_FLT_CLEAR_FIRST);
    nh_reg_write32(NH_REG_IRQ_STATUS, NH_IRQ_ALL);
    nh_reg_write32(NH_REG_IRQ_MASK, NH_IRQ_ALL);
    nh_reg_write32(NH_REG_CTRL, NH_CTRL_ENABLE);
    return NH_OK;
}

int nh_npu_ring_setup(struct nh_npu_ring *ring, uint32_t index, uint64_t base,
                      uint32_t entries)
{
    if (ring == NULL || index >= NH_NUM_RINGS || entries == 0u ||
        entries > NH_RING_INDEX_MASK || (base % NH_RING_BASE_ALIGN) != 0u ||
        (base >> 40) != 0u) {
        return NH_ERR_ARG;
    }
    ring->index = index;
    ring->base = base;
    ring->entries = entries;
    /* Disable while the geometry changes. */
    nh_reg_write32(ring_reg(index, NH_RING_CTRL), 0u);
    nh_reg_write32(ring_reg(index, NH_RING_BASE_LO), (uint32_t)(base & 0xFFFFFFFFu));
    nh_reg_write32(ring_reg(index, NH_RING_BASE_HI), (uint32_t)((base >> 32) & 0xFFu));
    nh_reg_write32(ring_reg(index, NH_RING_SIZE), entries);
    ring->prod = nh_reg_read32(ring_reg(index, NH_RING_CONS)) & NH_RING_INDEX_MASK;
    if (ring->prod >= entries) {
        ring->prod = 0u;
    }
    nh_reg_write32(ring_reg(index, NH_RING_PROD), ring->prod);
    nh_reg_write32(ring_reg(index, NH_RING_CTRL), NH_RING_CTRL_ENABLE);
    return NH_OK;
}

uint32_t nh_npu_ring_space(const struct nh_npu_ring *ring)
{
    uint32_t cons = nh_reg_read32(ring_reg(ring->index, NH_RING_CONS)) & NH_RING_INDEX_MASK;
    uint32_t used;

    /* One entry stays empty so that prod == cons means an empty ring. */
    used = (ring->prod >= cons) ? (ring->prod - cons) : (ring->prod + ring->entries - cons);
    return ring->entries - 1u - used;
}

uint64_t nh_npu_ring_slot_addr(const struct nh_npu_ring *ring, uint32_t ahead)
{
    uint32_t slot = ring->prod + (ahead % ring->entries);

    if (slot >= ring->entries) {
        slot -= ring->entries;
    }
    return ring->base + (uint64_t)slot * 64u;
}

int nh_npu_ring_push(struct nh_npu_ring *ring, uint32_t count)
{
    uint32_t next;

    if (ring == NULL || count == 0u) {
        return NH_ERR_ARG;
    }
    if (count > nh_npu_ring_space(ring)) {
        return NH_ERR_RING_FULL;
    }
    next = ring->prod + count;
    if (next >= ring->entries) {
        next -= ring->entries;
    }
    ring->prod = next;
    nh_reg_write32(ring_reg(ring->index, NH_RING_PROD), next);
    return NH_OK;
}

int nh_npu_wait_done(uint32_t max_polls)
{
    uint32_t i;

    for (i = 0; i < max_polls; i++) {
        uint32_t irq = nh_reg_read32(NH_REG_IRQ_STATUS);

        if ((irq & NH_IRQ_FAULT) != 0u) {
            return NH_ERR_FAULT;
        }
        if ((irq & NH_IRQ_DONE) != 0u) {
            nh_reg_write32(NH_REG_IRQ_STATUS, NH_IRQ_DONE);
            return NH_OK;
        }
    }
    return NH_ERR_TIMEOUT;
}

void nh_npu_fault_read(struct nh_npu_fault *fault)
{
    uint32_t src = nh_reg_read32(NH_REG_FLT_FIRST_SRC);

    fault->status = nh_reg_read32(NH_REG_FLT_STATUS);
    fault->first_valid = (src & NH_FLT_FIRST_VALID) != 0u;
    fault->first_src = src & NH_FLT_FIRST_SRC_MASK;
    fault->first_job = nh_reg_read32(NH_REG_FLT_FIRST_JOB) & 0xFFu;
    fault->first_info = ((uint64_t)(nh_reg_read32(NH_REG_FLT_FIRST_HI) & 0xFFu) << 32) |
                        (uint64_t)nh_reg_read32(NH_REG_FLT_FIRST_LO);
    fault->fatal = (nh_reg_read32(NH_REG_STATUS) & NH_STATUS_FATAL) != 0u;
}

void nh_npu_fault_clear(uint32_t status_bits)
{
    nh_reg_write32(NH_REG_FLT_STATUS, status_bits);
    nh_reg_write32(NH_REG_FLT_CLEAR, NH_FLT_CLEAR_FIRST);
    nh_reg_write32(NH_REG_IRQ_STATUS, NH_IRQ_FAULT);
}

int nh_npu_abort(uint32_t max_polls)
{
    uint32_t i;
    int rc;

    nh_reg_write32(NH_REG_CTRL, NH_CTRL_ENABLE | NH_CTRL_ABORT);
    /* The abort pulse takes a few register-clock cycles to raise
     * STATUS.aborting; an abort with no job running may never show it. */
    for (i = 0; i < 4u; i++) {
        if ((nh_reg_read32(NH_REG_STATUS) & NH_STATUS_ABORTING) != 0u) {
            break;
        }
    }
    rc = poll_status_clear(NH_STATUS_ABORTING, max_polls);
    if ((nh_reg_read32(NH_REG_STATUS) & NH_STATUS_FATAL) != 0u) {
        return NH_ERR_FATAL;
    }
    return rc;
}

int nh_npu_ring_restart(struct nh_npu_ring *ring, uint32_t max_polls)
{
    uint32_t i;
    uint32_t reg;

    if (ring == NULL || ring->index >= NH_NUM_RINGS) {
        return NH_ERR_ARG;
    }
    reg = ring_reg(ring->index, NH_RING_STATE);
    if ((nh_reg_read32(reg) & NH_RING_STATE_MASK) != NH_RING_ST_HALTED) {
        return NH_OK;
    }
    nh_reg_write32(ring_reg(ring->index, NH_RING_CTRL), NH_RING_CTRL_ENABLE | NH_RING_CTRL_RESTART);
    for (i = 0; i < max_polls; i++) {
        if ((nh_reg_read32(reg) & NH_RING_STATE_MASK) != NH_RING_ST_HALTED) {
            ring->prod = nh_reg_read32(ring_reg(ring->index, NH_RING_CONS)) & NH_RING_INDEX_MASK;
            return NH_OK;
        }
    }
    return NH_ERR_TIMEOUT;
}

/* Writes LS_INJ with the arm bit and group g and waits for the arm to clear. */
static int lockstep_inject(uint32_t group, uint32_t max_polls)
{
    uint32_t i;

    nh_reg_write32(NH_REG_LS_INJ, NH_LS_INJ_GRP(group) | NH_LS_INJ_ARM);
    for (i = 0; i < max_polls; i++) {
        if ((nh_reg_read32(NH_REG_LS_INJ) & NH_LS_INJ_ARM) == 0u) {
            return NH_OK;
        }
    }
    return NH_ERR_TIMEOUT;
}

int nh_npu_lockstep_selftest(uint32_t max_polls)
{
    const uint32_t bit = 1u << NH_FLT_LOCKSTEP;
    const uint32_t sev_shift = 2u * (NH_FLT_LOCKSTEP - 16u);
    uint32_t sev1;
    uint32_t count;
    uint32_t expect;
    uint32_t g;
    int rc = NH_OK;

    if ((nh_reg_read32(NH_REG_LS_INJ) & NH_LS_INJ_PRESENT) == 0u) {
        return NH_ERR_NO_PAIR;
    }
    sev1 = nh_reg_read32(NH_REG_FLT_SEV1);
    nh_reg_write32(NH_REG_FLT_SEV1, sev1 & ~(0x3u << sev_shift));
    nh_reg_write32(NH_REG_FLT_STATUS, bit);
    nh_reg_write32(NH_REG_FLT_CLEAR, NH_FLT_CLEAR_FIRST);
    count = nh_reg_read32(NH_FLT_COUNT_REG(NH_FLT_LOCKSTEP)) & NH_FLT_COUNT_MASK;
    for (g = 0; g < NH_LS_GRP_NUM && rc == NH_OK; g++) {
        rc = lockstep_inject(g, max_polls);
        if (rc != NH_OK) {
            break;
        }
        expect = count + g + 1u;
        if (expect > NH_FLT_COUNT_MASK) {
            expect = NH_FLT_COUNT_MASK;
        }
        if ((nh_reg_read32(NH_REG_FLT_STATUS) & bit) == 0u ||
            nh_reg_read32(NH_REG_FLT_FIRST_SRC) != (NH_FLT_FIRST_VALID | NH_FLT_LOCKSTEP) ||
            nh_reg_read32(NH_REG_FLT_FIRST_LO) != ((1u << (NH_LS_INFO_MASK_LSB + g)) | g) ||
            (nh_reg_read32(NH_FLT_COUNT_REG(NH_FLT_LOCKSTEP)) & NH_FLT_COUNT_MASK) != expect) {
            rc = NH_ERR_LOCKSTEP;
        }
        nh_reg_write32(NH_REG_FLT_STATUS, bit);
        nh_reg_write32(NH_REG_FLT_CLEAR, NH_FLT_CLEAR_FIRST);
    }
    if (rc == NH_OK) {
        /* A group code past the last group inverts nothing: no event. */
        count = nh_reg_read32(NH_FLT_COUNT_REG(NH_FLT_LOCKSTEP)) & NH_FLT_COUNT_MASK;
        rc = lockstep_inject(NH_LS_GRP_NUM, max_polls);
        if (rc == NH_OK &&
            ((nh_reg_read32(NH_REG_FLT_STATUS) & bit) != 0u ||
             (nh_reg_read32(NH_FLT_COUNT_REG(NH_FLT_LOCKSTEP)) & NH_FLT_COUNT_MASK) != count)) {
            rc = NH_ERR_LOCKSTEP;
        }
    }
    nh_reg_write32(NH_REG_IRQ_STATUS, NH_IRQ_FAULT);
    nh_reg_write32(NH_REG_FLT_SEV1, sev1);
    return rc;
}
