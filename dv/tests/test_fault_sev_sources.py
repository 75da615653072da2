"""Severity reprogramming per fault source: the halves the other tests leave.

Each fault source of the fault table is raised once at log and once at
abort severity somewhere in the suite (the test plan lists where). This
test raises, inside a job, the cases no other test has:

* DMA_WR at log: DECERR on one write burst; the job runs to its record with
  status AXI_DECERR, the ring stays running (model);
* CPL_WRITE at log: DECERR on the completion record write; the ring stays
  running and the next job completes (model);
* POISON and SPAD_DBE at log: a double-bit word read by a DMA store; the job
  runs to its record with status POISON, the AXI beat that carries the
  poisoned word goes out with WSTRB zero and its memory bytes keep their old
  content, the other bytes arrive (architecture, "Scratchpad"; fault table,
  "Info field");
* SPAD_SBE at abort: a corrected single-bit error read by a DMA store now
  aborts the job (no record, ring halted, capture SPAD_SBE with client DMA,
  the word and the job id);
* WATCHDOG at abort: a semaphore wait that nothing signals; the command
  processor's watchdog (engine 8) expires and aborts the job;
* the sources that abort whatever their severity (SW_ABORT, DEADLINE,
  CMDQ_PARITY, FETCH) set to log: the job still aborts.

Per case: FLT_STATUS, the source's counter, the first-error capture (source,
job, info) and irq_fault; for an abort: ring 0 halted with RING_CONS =
RING_PROD, no completion record, STATUS idle, no write landing after
irq_fault, then RING_CTRL.restart and a clean job.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_SEV_SOURCES = 0x5E78
INFO_CLIENT_LSB = 37
SEV_LOG = 0
SEV_ABORT = 1
WDOG_LIMIT = 600


def with_sev(src, sev, word=None):
    word = D.SEV0_RESET if word is None else word
    return (word & ~(0x3 << (2 * src))) | (sev << (2 * src))


def sev1_with(src, sev):
    return (D.SEV1_RESET & ~(0x3 << (2 * (src - 16)))) | (sev << (2 * (src - 16)))


@pyuvm.test()
class TestFaultSevSources(NhBaseTest):
    """Log and abort halves of the severity of each source not covered elsewhere."""

    SEED = SEED_SEV_SOURCES
    CYCLE_LIMIT = 400_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(4, 24), wr_lat=(4, 24), r_stall=0.05, b_stall=0.05)

    # ------------------------------------------------------------ helpers
    async def count(self, src):
        return await self.regs.rd(D.REG_FLT_COUNT0 + 4 * src)

    async def clean_job(self, job):
        descs, rec, _ = self.copy_job(job, 4 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, f"clean job {job:#x} halted ring 0")
        self.check_record(rec, job, D.ST_OK)

    async def expect_abort(self, what, job, rec, exp):
        """Abort checks; ``exp`` the expected capture fields."""
        await self.env.irq.wait_level("irq_fault", 1)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}, not halted")
        await self.check_ring_regs((0, ))
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote its completion record")
        self.check_no_write_after(fault_cycle, what, [(rec, rec + D.REC_BYTES)])
        got = await self.fault_record()
        self.sb.compare_fields({k: got[k] for k in exp}, exp, f"{what}: first-error capture")
        self.sb.expect(got["status"] >> exp["src"] & 1,
                       f"{what}: FLT_STATUS {got['status']:#x} lacks source {exp['src']}")
        self.sb.expect(int(self.dut.fault_fatal.value) == 0, f"{what}: fault_fatal high")
        await self.check_fault_record(f"{what}: fault record against the model")
        await self.clear_faults()
        await self.restart_ring(0)
        self.env.irq.clear()

    # ------------------------------------------------------------ body
    async def body(self):
        await self.dma_wr_log(0x81)
        await self.cpl_write_log(0x83)
        await self.poison_log(0x86)
        await self.sbe_abort(0x88)
        await self.watchdog_abort(0x8A)
        await self.forced_at_log(0x8C)

    async def dma_wr_log(self, job):
        beat = self.cfg.beat_bytes
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.FLT_DMA_WR, SEV_LOG))
        nbytes = 8 * beat
        src = self.builder.put(self.fill_random(nbytes))
        dst = self.builder.alloc(nbytes)
        self.inject_axi_error(dst + 2 * beat, dst + 2 * beat + 1, "decerr", "write")
        descs, rec = self.builder.job(job, [
            D.dma(job, 0, "rd", src, 0x300, nbytes),
            D.dma(job, 1, "wr", dst, 0x300, nbytes, fence=True, max_len=1),
        ])  # yapf: disable
        before = await self.count(D.FLT_DMA_WR)
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        what = "DMA_WR at log"
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
        exp = next(r for r in self.model.records if r.addr == rec)
        self.sb.expect(exp.status == D.ST_AXI_DECERR, f"{what}: model record status {exp.status}")
        self.check_record(rec, job, exp.status)
        await self.check_fault_record(what)
        after = await self.count(D.FLT_DMA_WR)
        self.sb.expect(after == before + 1, f"{what}: FLT_COUNT6 {before} -> {after}")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{what}: irq_fault low")
        self.check_memory(f"{what}: memory")
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        await self.clear_faults()
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        self.env.irq.clear()
        await self.clean_job(job + 1)

    async def cpl_write_log(self, job):
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.FLT_CPL_WRITE, SEV_LOG))
        rec = self.builder.rec_alloc()
        self.inject_axi_error(rec, rec + D.REC_BYTES, "decerr", "write")
        src = self.builder.put(self.fill_random(4 * self.cfg.beat_bytes))
        descs, _ = self.builder.job(job, [D.dma(job, 2, "rd", src, 0x500,
                                                4 * self.cfg.beat_bytes)], rec_addr=rec)
        before = await self.count(D.FLT_CPL_WRITE)
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        what = "CPL_WRITE at log"
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
        await self.check_ring_regs((0, ))
        got = await self.check_fault_record(what)
        self.sb.expect(got["src"] == D.FLT_CPL_WRITE and got["info"] == rec,
                       f"{what}: capture {got}, expected CPL_WRITE with info {rec:#x}")
        after = await self.count(D.FLT_CPL_WRITE)
        self.sb.expect(after == before + 1, f"{what}: FLT_COUNT3 {before} -> {after}")
        self.check_memory(f"{what}: memory")
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        await self.clear_faults()
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        self.env.irq.clear()
        # The ring did not halt: the next job needs no restart.
        await self.clean_job(job + 1)

    async def poison_log(self, job):
        """SPAD_DBE and POISON at log: the store completes with POISON."""
        beat = self.cfg.beat_bytes
        sev0 = with_sev(D.FLT_POISON, SEV_LOG, with_sev(D.FLT_SPAD_DBE, SEV_LOG))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        nbytes = 8 * beat
        spad = 0x600
        word = spad // 8 + int(self.rng.integers(0, nbytes // 8))
        bit0 = int(self.rng.integers(0, 72))
        bit1 = int((bit0 + self.rng.integers(1, 72)) % 72)
        await self.regs.wr(D.REG_INJ_ADDR, word)
        await self.regs.wr(D.REG_INJ_CTRL, 0x1 | 0x4 | bit0 << 8 | bit1 << 16)
        data = self.fill_random(nbytes)
        src = self.builder.put(data)
        dst = self.builder.alloc(nbytes, offset=0)
        old = self.mem.read_bytes(dst, nbytes)
        descs, rec = self.builder.job(job, [
            D.dma(job, 0, "rd", src, spad, nbytes),
            D.dma(job, 3, "wr", dst, spad, nbytes, fence=True),
        ])  # yapf: disable
        # The model has no ECC: it runs the job as clean, and the test
        # checks the record and the poisoned word from the fault table.
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        what = "SPAD_DBE and POISON at log"
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
        self.check_record(rec, job, D.ST_POISON)
        got = await self.fault_record()
        off = (word - spad // 8) * 8
        burst = [b for b in self.mem.wr_log if b["addr"] <= dst + off < b["addr"]
                 + b["beats"] * beat]
        dbe = {"src": D.FLT_SPAD_DBE, "job": job, "info": (D.SC_DMA << INFO_CLIENT_LSB) | word}
        poison = [{"src": D.FLT_POISON, "job": job, "info": b["addr"]} for b in burst]
        fields = {k: got[k] for k in ("src", "job", "info")}
        self.sb.expect(fields == dbe or fields in poison,
                       f"{what}: capture {fields}, expected {dbe} or one of {poison}")
        need = 1 << D.FLT_SPAD_DBE | 1 << D.FLT_POISON
        self.sb.expect(got["status"] == need, f"{what}: FLT_STATUS {got['status']:#x}")
        # The AXI beat that carries the poisoned word goes out with WSTRB
        # zero: its bytes keep their old content, every other byte arrives.
        lo = max(0, (dst + off) // beat * beat - dst)
        hi = min(nbytes, lo + beat - (dst + lo) % beat)
        out = self.mem.read_bytes(dst, nbytes)
        self.sb.expect(out[lo:hi] == old[lo:hi],
                       f"{what}: bytes {lo}..{hi} of the store (the poisoned beat) changed")
        self.sb.expect(out[:lo] + out[hi:] == bytes(data[:lo]) + bytes(data[hi:]),
                       f"{what}: the other bytes of the store differ from the source")
        # Keep the model in step: the poisoned beat kept its old bytes and
        # the record holds POISON, both checked above.
        self.model.write(dst + lo, bytes(out[lo:hi]))
        self.model.write(rec, self.mem.read_bytes(rec, D.REC_BYTES))
        await self.clear_faults()
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        self.env.irq.clear()
        # A full write of the word repairs it for later jobs.
        await self.clean_job(job + 1)

    async def sbe_abort(self, job):
        beat = self.cfg.beat_bytes
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.FLT_SPAD_SBE, SEV_ABORT))
        nbytes = 8 * beat
        spad = 0x900
        word = spad // 8 + int(self.rng.integers(0, nbytes // 8))
        await self.regs.wr(D.REG_INJ_ADDR, word)
        await self.regs.wr(D.REG_INJ_CTRL, 0x1 | int(self.rng.integers(0, 72)) << 8)
        src = self.builder.put(self.fill_random(nbytes))
        dst = self.builder.alloc(nbytes)
        descs, rec = self.builder.job(job, [
            D.dma(job, 1, "rd", src, spad, nbytes),
            D.dma(job, 2, "wr", dst, spad, nbytes, fence=True),
        ])  # yapf: disable
        info = (D.SC_DMA << INFO_CLIENT_LSB) | word
        self.model.abort_job(job, src=D.FLT_SPAD_SBE, info=info)
        await self.submit(0, descs)
        await self.expect_abort("SPAD_SBE at abort", job, rec,
                                {"valid": 1, "src": D.FLT_SPAD_SBE, "job": job, "info": info})
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clean_job(job + 1)

    async def watchdog_abort(self, job):
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.FLT_WATCHDOG, SEV_ABORT))
        await self.regs.wr(D.REG_WDOG_LIMIT, WDOG_LIMIT)
        dst = self.builder.alloc(self.cfg.beat_bytes)
        descs, rec = self.builder.job(job, [
            D.dma(job, 0, "wr", dst, 0x0, self.cfg.beat_bytes, wait=7),
        ])  # yapf: disable
        self.model.abort_job(job, src=D.FLT_WATCHDOG, info=D.ENG_CTRL)
        await self.submit(0, descs)
        await self.expect_abort("WATCHDOG at abort", job, rec,
                                {"valid": 1, "src": D.FLT_WATCHDOG, "job": job,
                                 "info": D.ENG_CTRL})
        await self.regs.wr(D.REG_WDOG_LIMIT, 0)
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clean_job(job + 1)

    async def forced_at_log(self, job):
        # SW_ABORT at log: CTRL.abort still aborts.
        await self.reg_wr(D.REG_FLT_SEV1, sev1_with(D.FLT_SW_ABORT, SEV_LOG))
        dst = self.builder.alloc(self.cfg.beat_bytes)
        descs, rec = self.builder.job(job, [
            D.dma(job, 0, "wr", dst, 0x0, self.cfg.beat_bytes, wait=9),
        ])  # yapf: disable
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        await self.submit(0, descs)
        await self.cycles(300)
        await self.regs.wr(D.REG_CTRL, 0x3)
        await self.expect_abort("SW_ABORT at log", job, rec,
                                {"valid": 1, "src": D.FLT_SW_ABORT, "job": job, "info": 0})
        await self.reg_wr(D.REG_FLT_SEV1, D.SEV1_RESET)
        await self.clean_job(job + 1)

        # DEADLINE at log: the expiry still aborts.
        job += 2
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.FLT_DEADLINE, SEV_LOG))
        dst = self.builder.alloc(self.cfg.beat_bytes)
        descs, rec = self.builder.job(job, [
            D.dma(job, 0, "wr", dst, 0x0, self.cfg.beat_bytes, wait=10),
        ], deadline=1500)  # yapf: disable
        self.model.abort_job(job, src=D.FLT_DEADLINE)
        await self.submit(0, descs)
        await self.expect_abort("DEADLINE at log", job, rec,
                                {"valid": 1, "src": D.FLT_DEADLINE, "job": job, "info": 0})
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clean_job(job + 1)

        # CMDQ_PARITY at log: the entry is not issued and the job aborts.
        job += 2
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.FLT_CMDQ_PARITY, SEV_LOG))
        await self.regs.wr(D.REG_CMDQ_INJ, 0x1 | 5 << 8 | 2 << 16)
        descs, rec, _ = self.copy_job(job, 4 * self.cfg.beat_bytes)
        self.model.abort_job(job, src=D.FLT_CMDQ_PARITY)
        await self.submit(0, descs)
        await self.expect_abort("CMDQ_PARITY at log", job, rec,
                                {"valid": 1, "src": D.FLT_CMDQ_PARITY})
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clean_job(job + 1)

        # FETCH at log: SLVERR on a descriptor fetch inside a job still aborts.
        job += 2
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.FLT_FETCH, SEV_LOG))
        ring0 = self.builder.rings[0]
        slot = ring0.slot_addr(ring0.prod + 7)
        self.inject_axi_error(slot, slot + D.DESC_BYTES, "slverr", "read")
        beat = self.cfg.beat_bytes
        src = self.builder.put(self.fill_random(8 * beat))
        body = [D.dma(job, i % 4, "rd", src + i * beat, 0x800 + i * 64, beat) for i in range(8)]
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.expect_abort("FETCH at log", job, rec, {"valid": 1, "src": D.FLT_FETCH,
                                                           "job": job})
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clean_job(job + 1)
