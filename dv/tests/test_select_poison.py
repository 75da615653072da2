"""A double-bit error in a word read by IMP_LOAD and by IMP_ADD.

Two rounds. In each, the ECC injection registers arm two flipped bits on
the next write of one scratchpad word; the DMA then writes the table image
(round one) or an FP32 score vector (round two) there, and IMP_LOAD or
IMP_ADD reads the poisoned word. SPAD_DBE runs at log severity and masked,
so the selector's POISON report is what aborts the job and raises
irq_fault. Checks: FLT_STATUS holds SPAD_DBE and POISON and nothing else,
their counters rose by one, ECC_DBE_COUNT by one; the first-error capture
is the scratchpad's event (client SEL, job 0, the word) or the selector's
POISON of the job (its info is not fixed by the specification); the job
aborts (ring 0 halted, no completion record, engines idle, no write after
irq_fault); after the restart a clean job with IMP_LOAD and a select
matches the model.
"""

import pyuvm

from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_SEL_POISON = 0x9015
INFO_CLIENT_LSB = 37


@pyuvm.test()
class TestSelectPoison(NhSelectTest):
    """Poisoned scratchpad word consumed by IMP_LOAD and IMP_ADD."""

    SEED = SEED_SEL_POISON
    CYCLE_LIMIT = 300_000
    FINAL_FAULT_CHECK = False

    def clean_image(self):
        cfg = self.cfg
        img = bytearray(self.image_bytes)
        img[0:5] = bytes([cfg.max_tokens & 0xFF, cfg.max_tokens >> 8, 1, 0, 0])
        img[8] = 1
        img[16:16 + cfg.max_tokens // 8] = bytes([0xFF] * (cfg.max_tokens // 8))
        off = 16 + cfg.max_tokens // 8 + 4 * cfg.max_heads
        img[off:] = self.rng.random(cfg.max_tokens).astype("<f4").tobytes()
        return bytes(img)

    async def body(self):
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_SPAD_DBE))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF & ~(1 << D.FLT_SPAD_DBE))
        await self.poison_round(0x91, "IMP_LOAD")
        await self.poison_round(0x93, "IMP_ADD")

    async def poison_round(self, job, what):
        cfg, rng = self.cfg, self.rng
        if what == "IMP_LOAD":
            data = self.clean_image()
            spad = self.img_addr
            consumer = [D.imp_load(job, spad, fence=True)]
        else:
            data = rng.random(cfg.max_tokens).astype("<f4").tobytes()
            spad = 0x400
            consumer = [D.imp_clear(job, cfg.max_tokens, 1),
                        D.imp_add(job, spad, 0, cfg.max_tokens, fence=True)]
        offset = int(rng.integers(2, len(data) // 8 - 2)) * 8
        word = (spad + offset) // 8
        bits = [int(b) for b in rng.choice(72, size=2, replace=False)]
        regs = self.regs
        before = {n: await regs.rd(D.REG_FLT_COUNT0 + 4 * n) for n in (D.FLT_SPAD_DBE,
                                                                      D.FLT_POISON)}
        dbe_before = await regs.rd(D.REG_ECC_DBE_COUNT)
        await regs.wr(D.REG_INJ_ADDR, word)
        await regs.wr(D.REG_INJ_CTRL, 0x5 | (bits[0] << 8) | (bits[1] << 16))
        body = [self.bytes_in(job, 0, data, spad)] + consumer
        descs, rec = self.builder.job(job, body)
        self.model.abort_job(job, src=D.FLT_POISON)
        self.env.irq.clear()
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_fault", 1)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        cons, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.logger.info(f"{what}: word {word} bits {bits}, irq_fault at {fault_cycle}")
        self.check_no_write_after(fault_cycle, what)
        status = await regs.rd(D.REG_FLT_STATUS)
        need = (1 << D.FLT_SPAD_DBE) | (1 << D.FLT_POISON)
        self.sb.expect(status == need, f"{what}: FLT_STATUS {status:#x}, expected {need:#x}")
        for n, old in before.items():
            now = await regs.rd(D.REG_FLT_COUNT0 + 4 * n)
            self.sb.expect(now - old == 1, f"{what}: FLT_COUNT{n} rose by {now - old}")
        dbe = await regs.rd(D.REG_ECC_DBE_COUNT) - dbe_before
        self.sb.expect(dbe == 1, f"{what}: ECC_DBE_COUNT rose by {dbe}")
        got = await self.fault_record()
        fields = {k: got[k] for k in ("valid", "src", "job", "info")}
        dbe_event = {"valid": 1, "src": D.FLT_SPAD_DBE, "job": 0,
                     "info": (D.SC_SEL << INFO_CLIENT_LSB) | word}
        poison_ok = (fields["valid"], fields["src"], fields["job"]) == (1, D.FLT_POISON, job)
        self.sb.expect(fields == dbe_event or poison_ok, f"{what}: first-error capture {fields}, "
                       f"expected {dbe_event} or POISON of job {job}")
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote a completion record")
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory after the abort")

        await self.clear_faults()
        await self.restart_ring(0)
        job += 1
        image = self.clean_image()
        body = [self.bytes_in(job, 0, image, self.img_addr, fence=True),
                D.imp_load(job, self.img_addr, fence=True), D.select(job, 1, 5)]
        d1, _ = self.slot_out(job, 1, 1, fence=True)
        rec, state = await self.run_job(job, body + [d1])
        self.check_all(f"{what}: memory after the clean job")
