"""Fault manager: sticky status, mask, log and fatal severity, counters,
first-error capture and W1C, against the model's fault record.

Events come from real faults: descriptor errors (DESC) inside jobs and
outside a job, SLVERR on DMA read bursts (DMA_RD) and injected scratchpad
single-bit errors (SPAD_SBE). Every phase compares FLT_STATUS, the
first-error capture, all 32 FLT_COUNT registers, IRQ_STATUS and irq_fault
with the model's fault record, and the completion records and memory image
with the model.

1. Log severity for DESC and DMA_RD: a job with a bad descriptor and a
   failing read runs on; both sources are recorded and counted, the first
   event is captured.
2. Mask: with the DMA_RD bit of FLT_MASK clear, a failing read sets status,
   count and capture but not IRQ_STATUS.fault, and irq_fault stays low; an
   unmasked DESC event then raises it.
3. Capture: later events (SPAD_SBE) leave the capture alone; W1C of one
   status bit leaves the others; FLT_CLEAR empties the capture and the next
   event is captured.
4. IRQ_MASK: a fault with IRQ_MASK.fault clear sets IRQ_STATUS only;
   unmasking raises irq_fault.
5. Fatal (severity 2, then 3 after a reset): a DESC event outside a job
   raises fault_fatal and STATUS.fatal, which stay through W1C, FLT_CLEAR
   and thousands of cycles; the command processor then starts no job
   (checked from the specification: the model keeps running jobs after a
   severity-3 event and shows a ring with pending descriptors as idle);
   reset clears them and every fault register returns to its reset value.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

SEED_FAULT_MGR = 0xF417
INFO_CLIENT_LSB = 37
SEV_LOG = 0
SEV_FATAL = 2


def with_sev(word, src, sev):
    """FLT_SEV0 word with source ``src`` (< 16) at severity ``sev``."""
    return (word & ~(0x3 << (2 * src))) | (sev << (2 * src))


@pyuvm.test()
class TestFaultMgr(NhBaseTest):
    """Status, mask, severity, counters and capture of real fault events."""

    SEED = SEED_FAULT_MGR
    CYCLE_LIMIT = 300_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(4, 30), wr_lat=(4, 30), r_stall=0.1, b_stall=0.1)

    # ------------------------------------------------------------ checks
    async def check_all(self, what):
        """Fault record, every counter and the interrupt state vs the model."""
        self.model.run()
        await self.check_fault_record(f"{what}: fault record")
        for n in range(D.FLT_NUM):
            got = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * n)
            exp = self.model.faults.counts[n]
            self.sb.expect(got == exp, f"{what}: FLT_COUNT{n} = {got}, model {exp}")
        irq = await self.regs.rd(D.REG_IRQ_STATUS)
        self.sb.expect(irq == self.model.irq_status,
                       f"{what}: IRQ_STATUS {irq:#x}, model {self.model.irq_status:#x}")
        line = int(self.dut.irq_fault.value)
        self.sb.expect(line == int(self.model.irq_fault),
                       f"{what}: irq_fault {line}, model {int(self.model.irq_fault)}")

    async def run_job(self, job, body, what):
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        cons, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
        exp = next(r for r in self.model.records if r.addr == rec)
        self.check_record(rec, job, exp.status)
        self.check_memory(f"{what}: memory")

    def failing_read(self, job, chan=0):
        """A DMA read whose second burst answers SLVERR (agent and model)."""
        beat = self.cfg.beat_bytes
        src = self.builder.put(self.fill_random(8 * beat))
        self.inject_axi_error(src + 2 * beat, src + 2 * beat + 1, "slverr", "read")
        spad = int(self.rng.integers(0, 32)) * 64
        return D.dma(job, chan, "rd", src, spad, 8 * beat, max_len=1)

    async def nop_outside_job(self, job):
        """A descriptor outside a job: one DESC event, nothing to abort."""
        prod = await self.submit(0, [D.nop(job)])
        for _ in range(100):
            cons, _ = await self.ring_state(0)
            if cons == prod:
                break
            await self.cycles(32)
        self.builder.rings[0].retire(cons)
        await self.cycles(32)

    async def sbe_job(self, job):
        """A job whose scratchpad write-back reads one injected single-bit
        error; returns the event's info."""
        nbytes = 16 * 8
        spad = 0x800
        word = spad // 8 + int(self.rng.integers(0, nbytes // 8))
        await self.regs.wr(D.REG_INJ_ADDR, word)
        await self.regs.wr(D.REG_INJ_CTRL, 0x1 | (int(self.rng.integers(0, 72)) << 8))
        src = self.builder.put(self.fill_random(nbytes))
        dst = self.builder.alloc(nbytes)
        await self.run_job(job, [D.dma(job, 2, "rd", src, spad, nbytes),
                                 D.dma(job, 3, "wr", dst, spad, nbytes, fence=True)],
                           "single-bit error job")
        info = (D.SC_DMA << INFO_CLIENT_LSB) | word
        self.model.faults.spad_event(D.FLT_SPAD_SBE, info, job)
        self.model._fault_irq(D.FLT_SPAD_SBE)
        return info

    # ------------------------------------------------------------ body
    async def body(self):
        sev0 = with_sev(with_sev(D.SEV0_RESET, D.FLT_DESC, SEV_LOG), D.FLT_DMA_RD, SEV_LOG)
        await self.reg_wr(D.REG_FLT_SEV0, sev0)

        # 1. Log severity: the job runs on through both faults.
        job = 0xA1
        copy, _, _ = self.copy_job(job, 4 * self.cfg.beat_bytes)
        body = [D.opcode_only(0x7F, job), self.failing_read(job, chan=0)] + copy[1:-1]
        await self.run_job(job, body, "log severity")
        await self.check_all("log severity")
        status = await self.regs.rd(D.REG_FLT_STATUS)
        self.sb.expect(status == (1 << D.FLT_DESC) | (1 << D.FLT_DMA_RD),
                       f"FLT_STATUS {status:#x} after DESC and DMA_RD")

        # 2. Mask: DMA_RD masked raises no interrupt.
        await self.clear_faults()
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF & ~(1 << D.FLT_DMA_RD))
        self.env.irq.clear()
        job = 0xA2
        await self.run_job(job, [self.failing_read(job, chan=1)], "masked source")
        await self.check_all("masked DMA_RD")
        self.sb.expect(not self.env.irq.rises("irq_fault"),
                       "irq_fault rose for an event of a masked source")
        status = await self.regs.rd(D.REG_FLT_STATUS)
        self.sb.expect(status >> D.FLT_DMA_RD & 1, "a masked source did not set FLT_STATUS")
        job = 0xA3
        await self.run_job(job, [D.opcode_only(0x7E, job)], "unmasked source")
        await self.check_all("unmasked DESC after the masked DMA_RD")

        # 3. Capture kept through later events and W1C; FLT_CLEAR empties it.
        await self.sbe_job(0xA4)
        await self.check_all("single-bit error after the captured DMA_RD")
        await self.reg_wr(D.REG_FLT_STATUS, 1 << D.FLT_DESC)
        await self.check_all("W1C of the DESC bit only")
        await self.reg_wr(D.REG_FLT_CLEAR, 0x1)
        await self.check_all("after FLT_CLEAR")
        await self.nop_outside_job(0xA5)
        await self.check_all("DESC outside a job after FLT_CLEAR")
        job = 0xA6
        await self.run_job(job, [self.failing_read(job, chan=2)], "read after the new capture")
        await self.check_all("DMA_RD after the new capture")

        # 4. IRQ_MASK.fault clear: status only; unmasking raises the line.
        await self.clear_faults()
        await self.reg_wr(D.REG_IRQ_MASK, 0x1)
        await self.nop_outside_job(0xA7)
        await self.check_all("DESC with IRQ_MASK.fault clear")
        self.sb.expect(int(self.dut.irq_fault.value) == 0, "irq_fault high with IRQ_MASK clear")
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        await self.cycles(4)
        self.sb.expect(int(self.dut.irq_fault.value) == 1,
                       "irq_fault low after unmasking a set IRQ_STATUS.fault")
        await self.check_all("after unmasking")

        # 5. Fatal severity, twice: 2, and 3 (treated as fatal).
        for sev in (SEV_FATAL, 3):
            await self.fatal_round(sev)

    async def fatal_round(self, sev):
        what = f"severity {sev}"
        await self.clear_faults()
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.SEV0_RESET, D.FLT_DESC, sev))
        await self.nop_outside_job(0xB0 + sev)
        await self.check_all(f"{what}: DESC outside a job")
        status = await self.regs.rd(D.REG_STATUS)
        self.sb.expect(status >> 2 & 1, f"{what}: STATUS.fatal clear ({status:#x})")
        self.sb.expect(int(self.dut.fault_fatal.value) == 1, f"{what}: fault_fatal low")
        # Held through W1C, FLT_CLEAR and time; the command processor stops.
        await self.clear_faults()
        cons0, _ = await self.ring_state(0)
        descs, rec, _ = self.copy_job(0xC0 + sev, 2 * self.cfg.beat_bytes)
        prod = await self.submit(0, descs)
        await self.cycles(4000)
        self.sb.expect(int(self.dut.fault_fatal.value) == 1, f"{what}: fault_fatal fell")
        status = await self.regs.rd(D.REG_STATUS)
        self.sb.expect(status >> 2 & 1, f"{what}: STATUS.fatal fell ({status:#x})")
        # The specification, not the model: after a fatal fault no job
        # starts, so no descriptor retires and the ring, with descriptors
        # pending, reads running.
        cons, state = await self.ring_state(0)
        self.sb.expect(cons == cons0 and state == D.RING_ST_RUNNING,
                       f"{what}: ring 0 at cons {cons} state {state} after the fatal fault, "
                       f"expected cons {cons0} (prod {prod}) and running")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: a job completed after the fatal fault")
        falls = [c for c, n, v in self.env.irq.events if n == "fault_fatal" and v == 0]
        self.sb.expect(not falls, f"{what}: fault_fatal fell at cycles {falls}")
        # Reset: everything back to the reset values.
        await self.env.clocks.reset()
        self.resync_model()
        await self.wait_init()
        self.sb.expect(int(self.dut.fault_fatal.value) == 0, f"{what}: fault_fatal after reset")
        for off, exp in ((D.REG_STATUS, None), (D.REG_FLT_STATUS, 0),
                         (D.REG_FLT_MASK, 0xFFFFFFFF), (D.REG_FLT_SEV0, D.SEV0_RESET),
                         (D.REG_FLT_SEV1, D.SEV1_RESET), (D.REG_FLT_FIRST_SRC, 0),
                         (D.REG_IRQ_STATUS, 0)):
            got = await self.regs.rd(off)
            if exp is None:
                self.sb.expect(got >> 2 & 1 == 0, f"{what}: STATUS.fatal after reset ({got:#x})")
            else:
                self.sb.expect(got == exp, f"{what}: 0x{off:03x} = {got:#x} after reset, "
                               f"expected {exp:#x}")
        for n in range(D.FLT_NUM):
            got = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * n)
            self.sb.expect(got == 0, f"{what}: FLT_COUNT{n} = {got} after reset")
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        await self.program_rings()
        await self.reg_wr(D.REG_CTRL, 0x1)
        # A clean job runs after the reset.
        descs, rec, _ = self.copy_job(0xD0 + sev, 2 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, 0xD0 + sev, D.ST_OK)
        self.check_memory(f"{what}: memory after the reset")
