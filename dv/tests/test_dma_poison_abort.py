"""A double-bit error consumed by a DMA store: SPAD_DBE and the DMA's
POISON, also when the SPAD_DBE event's abort comes first.

Job 1 reads 512 bytes from memory into scratchpad 0x400 with the ECC
injection armed (word mode, two bits) on word 133 (byte 0x428), so that its
write of that word stores it poisoned; FENCE, JOB_END. Job 2 writes the 512
bytes from scratchpad 0x400 back to memory; FENCE, JOB_END. The store reads
the poisoned word (Fault sources, "Info field": the scratchpad's SPAD_DBE
names the word, the DMA's POISON the AxADDR of the write burst that carried
the poisoned beat; both are recorded for one consumed double-bit error; a
DMA descriptor's one event is raised also when the job's abort drops it).
Two rounds, each on a fresh scratchpad region of the same shape:

1. FLT_SEV0 and FLT_SEV1 at their reset values: SPAD_DBE (abort) aborts
   job 2, and the POISON event is still raised;
2. SPAD_DBE at log severity and masked: the POISON event (abort) aborts
   job 2.

Expected values come from the model (``nh_ecc``): FLT_STATUS, the rise of
FLT_COUNT9, FLT_COUNT10 and ECC_DBE_COUNT, the ring state, no completion
record of job 2, the memory image (the job's destination not determined
after the abort) and the events. The first-error capture is one of the
model's two events (the specification does not order them); the fault
event monitor shows each event at the fault manager's inputs, so the
POISON event's info is checked whichever is captured first. If the beat
with the poisoned word was sent on W, its WSTRB is zero and it belongs to
the burst whose AxADDR the POISON event names; nothing lands after
irq_fault. After each round a clean job completes.
"""

import pyuvm

from env.nh_base_test import NhBaseTest, with_sev
from env.nh_fault_event_monitor import NhFaultEventMonitor
from env.nh_mem_config import NhMemConfig
from env.nh_poison_checks import NhPoisonChecks
from model import nh_desc as D

CONFIGS = ("smallcell", )
SEED_DMA_POISON_ABORT = 0xD0A5
REGION_BYTES = 512
SEV_LOG = 0
ALL = 0xFFFFFFFF
# (name, FLT_SEV0, FLT_MASK, scratchpad region, poisoned word's offset in
# it): round 1 is the reported input (region 0x400, word 133 at byte
# 0x428); in round 2 SPAD_DBE is masked, so that irq_fault marks the POISON
# event that aborts the job.
ROUNDS = (
    ("default severities", D.SEV0_RESET, ALL, 0x400, 0x28),
    ("SPAD_DBE at log", with_sev(D.SEV0_RESET, D.FLT_SPAD_DBE, SEV_LOG),
     ALL & ~(1 << D.FLT_SPAD_DBE), 0xC00, 0x28),
)


@pyuvm.test()
class TestDmaPoisonAbort(NhPoisonChecks, NhBaseTest):
    """DMA store of a poisoned word: SPAD_DBE and POISON at both severities."""

    SEED = SEED_DMA_POISON_ABORT
    CYCLE_LIMIT = 200_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(4, 30), wr_lat=(4, 30), w_stall=0.1, b_stall=0.1)

    async def body(self):
        self.flt = NhFaultEventMonitor(self.dut, self.env.clocks)
        self.flt.start()
        job = 0x31
        for name, sev0, mask, spad, offset in ROUNDS:
            await self.reg_wr(D.REG_FLT_SEV0, sev0)
            await self.reg_wr(D.REG_FLT_MASK, mask)
            await self.poison_round(name, job, spad, offset)
            job += 3
        self.flt.running = False

    async def poison_round(self, what, job, spad, offset):
        word = (spad + offset) // 8
        beat = self.cfg.beat_bytes
        before, model_before = await self.poison_counts(), self.model_poison_counts()
        n_events = len(self.model.faults.events)
        await self.reg_wr(D.REG_INJ_ADDR, word)
        await self.reg_wr(D.REG_INJ_CTRL, 0x5 | 3 << 8 | 61 << 16)

        # Job 1: the poisoned word is stored.
        src = self.builder.put(self.fill_random(REGION_BYTES))
        descs, rec1 = self.builder.job(job, [D.dma(job, 0, "rd", src, spad, REGION_BYTES),
                                             D.fence(job)])
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec1, job, D.ST_OK)
        inj = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(inj & 1 == 0, f"{what}: INJ_CTRL.arm still set after job {job:#x}")
        self.sb.expect(word in self.model.ecc.poisoned,
                       f"{what}: the model did not poison word {word}")

        # Job 2: the store reads it.
        job2 = job + 1
        dst = self.builder.put(self.fill_random(REGION_BYTES))
        descs, rec2 = self.builder.job(job2, [D.dma(job2, 1, "wr", dst, spad, REGION_BYTES),
                                              D.fence(job2)])
        self.env.irq.clear()
        self.flt.clear()
        first_w = len(self.mem.wr_log)
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_fault", 1)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()

        # Fault state against the model.
        self.logger.info(f"{what}: word {word}")
        exp_events, _, _ = await self.check_poison_faults(what, n_events, before, model_before,
                                                          self.flt)

        # The beat of the poisoned word, if it went out.
        target = dst + offset
        poison_info = [e[2] for e in exp_events if e[0] == D.FLT_POISON]
        sent = [b["addr"] for b in self.mem.wr_log[first_w:]
                if any(addr <= target < addr + beat for _, addr, _ in b["w"])]
        self.logger.info(f"{what}: {len(self.mem.wr_log) - first_w} write bursts of job "
                         f"{job2:#x}; the poisoned beat went out in {sent}")
        for burst in self.mem.wr_log[first_w:]:
            for cyc, addr, strb in burst["w"]:
                if addr <= target < addr + beat:
                    self.sb.expect(strb == 0, f"{what}: the beat of the poisoned word went "
                                   f"out with WSTRB {strb:#x} (cycle {cyc})")
                    self.sb.expect(burst["addr"] in poison_info,
                                   f"{what}: the poisoned beat went out in the burst at "
                                   f"{burst['addr']:#x}, the POISON info is {poison_info}")
        self.check_no_write_after(fault_cycle, what)
        exp_state = self.model.reg_read(D.REG_RING0 + D.RING_STATE)
        self.sb.expect(state == exp_state, f"{what}: ring 0 state {state}, model {exp_state}")
        self.sb.expect(self.mem.read_bytes(rec2, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote a completion record")
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory after the abort")

        # Recovery: a clean job.
        await self.clear_faults()
        await self.restart_ring(0)
        descs, rec3, _ = self.copy_job(job + 2, 8 * beat)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec3, job + 2, D.ST_OK)
        self.check_memory(f"{what}: memory after the clean job")
