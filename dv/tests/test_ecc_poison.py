"""A double-bit error in the source region of a DMA store.

A job reads a block into the scratchpad (the armed write of one word stores
it with two bits flipped) and writes the block back to memory behind a
fence. The store reads the poisoned word. Two rounds:

1. SPAD_DBE at log severity and masked, so that the consuming engine's
   report is what aborts the job and raises irq_fault: the AXI W beat that
   carries the word has WSTRB zero and the memory bytes of the word keep
   their old content; the scratchpad reports SPAD_DBE (client DMA, the job's id,
   word address) and the DMA reports POISON (the job's id, address of the
   AXI burst the word was bound for); the first-error capture holds one of
   the two (the specification does not order them).
2. Default severities: the scratchpad's SPAD_DBE event aborts the job, which
   may stop the store before its burst is issued; the poisoned word still
   never lands (no W beat with a strobe on it), SPAD_DBE is recorded, and a
   POISON event, if the DMA got that far, names the job and its burst; when
   a W beat carried the poisoned word (with WSTRB zero) the DMA consumed it,
   so POISON is then required (Fault sources, "Info field": a consumed
   double-bit error raises the consumer's POISON also when the SPAD_DBE
   event's abort comes first).

In both rounds: FLT_STATUS, FLT_COUNT9, FLT_COUNT10 and ECC_DBE_COUNT agree
with the events; the job aborts (no completion record, ring 0 halted, the
engines back to idle, no write lands after irq_fault); after the restart a
clean job completes and matches the model.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_ECC_POISON = 0xDB1E
INFO_CLIENT_LSB = 37


def burst_of(addr, nbytes, target, beat, max_beats):
    """AxADDR of the burst that carries byte ``target`` of a one-row
    transfer, by the burst split rule (descriptor formats, DMA)."""
    start = addr - addr % beat
    end = addr + nbytes
    while start < end:
        stop = min(start + max_beats * beat, (start // 4096 + 1) * 4096)
        if start <= target < stop:
            return start
        start = stop
    return None


@pyuvm.test()
class TestEccPoison(NhBaseTest):
    """Poisoned word in a DMA store: WSTRB zero, SPAD_DBE and POISON, abort."""

    SEED = SEED_ECC_POISON
    CYCLE_LIMIT = 200_000
    FINAL_FAULT_CHECK = False

    def mem_config(self):
        return NhMemConfig(rd_lat=(4, 30), wr_lat=(4, 30), w_stall=0.1, b_stall=0.1)

    async def body(self):
        # Round one: SPAD_DBE logged and masked, so that irq_fault marks the
        # POISON event that aborts the job.
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_SPAD_DBE))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF & ~(1 << D.FLT_SPAD_DBE))
        await self.poison_round(0xD1, spad=0x400, consumer_abort=True)
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF)
        await self.poison_round(0xD3, spad=0x1400, consumer_abort=False)

    async def poison_round(self, job, spad, consumer_abort):
        what = "log SPAD_DBE" if consumer_abort else "default severities"
        beat = self.cfg.beat_bytes
        nbytes = 32 * beat
        offset = int(self.rng.integers(4, nbytes // 8 - 4)) * 8
        word = (spad + offset) // 8
        bits = [int(b) for b in self.rng.choice(72, size=2, replace=False)]
        before = {n: await self.regs.rd(D.REG_FLT_COUNT0 + 4 * n)
                  for n in (D.FLT_SPAD_DBE, D.FLT_POISON)}
        dbe_before = await self.regs.rd(D.REG_ECC_DBE_COUNT)
        await self.regs.wr(D.REG_INJ_ADDR, word)
        await self.regs.wr(D.REG_INJ_CTRL, 0x5 | (bits[0] << 8) | (bits[1] << 16))
        src = self.builder.put(self.fill_random(nbytes))
        old = self.fill_random(nbytes)
        dst = self.builder.put(old)
        descs, rec = self.builder.job(job, [
            D.dma(job, 0, "rd", src, spad, nbytes, max_len=7),
            D.dma(job, 1, "wr", dst, spad, nbytes, max_len=3, fence=True),
        ])  # yapf: disable
        self.model.abort_job(job, src=D.FLT_POISON if consumer_abort else D.FLT_SPAD_DBE)
        self.env.irq.clear()
        first_w = len(self.mem.wr_log)
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_fault", 1)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        cons, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.logger.info(f"{what}: word {word} with bits {bits} flipped, irq_fault at "
                         f"{fault_cycle}")

        # The beat of the poisoned word: WSTRB zero on its bytes, memory
        # unchanged.
        target = dst + offset
        carrying = [(b, cyc, strb) for b in self.mem.wr_log[first_w:]
                    for cyc, addr, strb in b["w"] if addr <= target < addr + beat]
        self.logger.info(f"{what}: {len(carrying)} W beats carried the poisoned word")
        if consumer_abort:
            self.sb.expect(bool(carrying), f"{what}: no W beat was sent for the poisoned "
                           "word's address")
        for burst, cyc, strb in carrying:
            lanes = (strb >> (target % beat)) & 0xFF
            self.sb.expect(lanes == 0, f"{what}: the poisoned word went out with WSTRB "
                           f"{strb:#x} (cycle {cyc}, burst at {burst['addr']:#x})")
        landed = self.mem.read_bytes(target, 8)
        self.sb.expect(landed == bytes(old[offset:offset + 8]),
                       f"{what}: memory of the poisoned word changed to {landed.hex()}")
        self.check_no_write_after(fault_cycle, what)

        # Fault state.
        regs = self.regs
        status = await regs.rd(D.REG_FLT_STATUS)
        counts = {n: await regs.rd(D.REG_FLT_COUNT0 + 4 * n) - before[n] for n in before}
        # A W beat that carried the poisoned word means the DMA consumed it,
        # and a consumed word raises the channel's POISON also when the
        # SPAD_DBE event's abort comes first (Fault sources, "Info field").
        poison_certain = consumer_abort or bool(carrying)
        need = (1 << D.FLT_SPAD_DBE) | ((1 << D.FLT_POISON) if poison_certain else 0)
        allowed = (1 << D.FLT_SPAD_DBE) | (1 << D.FLT_POISON)
        self.sb.expect(status & need == need and status & ~allowed == 0,
                       f"{what}: FLT_STATUS {status:#x}, expected {need:#x}"
                       + ("" if poison_certain else " (POISON optional: no W beat carried the "
                          "poisoned word)"))
        self.logger.info(f"{what}: FLT_STATUS {status:#x}")
        for n, count in counts.items():
            self.sb.expect(count == (status >> n & 1), f"{what}: FLT_COUNT{n} rose by {count} "
                           f"with FLT_STATUS {status:#x}")
        dbe = await regs.rd(D.REG_ECC_DBE_COUNT) - dbe_before
        self.sb.expect(dbe == 1, f"{what}: ECC_DBE_COUNT rose by {dbe}")
        got = await self.fault_record()
        dbe_event = {"valid": 1, "src": D.FLT_SPAD_DBE, "job": job,
                     "info": (D.SC_DMA << INFO_CLIENT_LSB) | word}
        bursts = [b["addr"] for b, _, _ in carrying]
        if not bursts:
            bursts = [burst_of(dst, nbytes, target, beat, 4)]
        poison = [{"valid": 1, "src": D.FLT_POISON, "job": job, "info": a} for a in bursts]
        fields = {k: got[k] for k in ("valid", "src", "job", "info")}
        self.sb.expect(fields == dbe_event or fields in poison,
                       f"{what}: first-error capture {fields}, expected {dbe_event} or one "
                       f"of {poison}")
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state} after the abort")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote a completion record")
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory after the abort")

        # Recovery: a clean job in another scratchpad region.
        await self.clear_faults()
        await self.restart_ring(0)
        descs, rec, _ = self.copy_job(job + 1, 8 * beat)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, job + 1, D.ST_OK)
        self.check_memory(f"{what}: memory after the clean job")
