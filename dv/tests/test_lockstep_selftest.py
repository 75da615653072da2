"""Lockstep comparator self-test: every group, every severity, the latency.

From the command processor page ("Lockstep pair": self-test injection,
detection latency), the registers page ("Lockstep comparator self-test",
LS_INJ) and the Fault sources page (LOCKSTEP, source 17, fatal by default).
Every expected register value comes from the reference model
(``NpuModel.lockstep_inject`` and ``lockstep_in_job``); the cycle figures
are the page's.

1. Reset: LS_INJ reads 0x80000000 (the pair is built), FLT_SEV1 0x00000009.
2. The registers page's self-test sequence, no job running, LOCKSTEP at log
   severity: for each group 0..4 the arm, a poll of LS_INJ bit 0 (at most
   four reads), FLT_STATUS bit 17, FLT_FIRST_SRC 0x80000011, FLT_FIRST_JOB,
   FLT_FIRST_LO/HI, FLT_COUNT17 = c + g + 1, IRQ_STATUS, then W1C and
   FLT_CLEAR; the groups 5..7 raise nothing. One event per arm on the
   comparator's fault port (source 17, the job of ``cp_job_id``, the info
   of the group), none for 5..7. Timing from the arm pulse in cycle a:
   ``ls_inj_done`` in a+2, the event in a+3, ``irq_fault`` in a+7, no
   ``flt_abort`` or ``flt_fatal`` at log severity.
3. Masked (FLT_MASK bit 17 clear) at log severity: recorded and counted,
   ``irq_fault`` stays low and IRQ_STATUS bit 1 clear.
4. Inside a job at log severity: the event names the running job, the job
   goes on and completes (record, memory image and ring against the model).
5. Inside a job at abort severity: the job aborts (``flt_abort`` in a+6),
   nothing of it is written after ``irq_fault``, no record, ring 0 halted,
   no ``fault_fatal``; a restart and a clean job follow.
6. Inside a job at the reset severity (fatal): ``flt_abort`` and
   ``flt_fatal`` in a+6, ``fault_fatal`` and ``irq_fault`` in a+7; the job
   aborts; ``fault_fatal`` and STATUS.fatal stay high through W1C, FLT_CLEAR
   and 4,000 cycles and no further job starts (ring 1's job stays pending);
   after a reset a clean job completes.
7. Fatal with no job and FLT_MASK bit 17 clear: ``fault_fatal`` in a+7 but
   no ``irq_fault``; no job starts until reset; then a clean job.

Every arm's cycle is checked against ``cp_job_active`` (the injections of
steps 4 to 6 must fall inside the job, those of 2, 3 and 7 outside one).
Every wait is bounded by the test's cycle watchdog.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_copy_traffic import semaphore_copies
from env.nh_fault_event_monitor import NhFaultEventMonitor
from env.nh_lockstep_probe import FP_LOCKSTEP, NhLockstepProbe
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_LOCKSTEP_SELFTEST = 0x15E1

SRC = 17  # LOCKSTEP (Fault sources)
GROUPS = 5  # ENG, RD, WR, FLT, STATUS
# Cycles after the LS_INJ arm pulse in cycle a (command processor page,
# "Lockstep pair", self-test injection and detection latency; the
# differing output counts as cycle t = a-1).
DONE_AFTER_ARM = 2
EVENT_AFTER_ARM = 3
ANSWER_AFTER_ARM = 6  # t+7: FLT_STATUS, flt_abort, flt_fatal
OUTPUT_AFTER_ARM = 7  # t+8: fault_fatal, irq_fault
# The registers page: "a poll budget of a few reads suffices".
POLL_READS = 4
LS_PAIR = 0x80000000


def sev1_lockstep(sev):
    return (D.SEV1_RESET & ~(0x3 << 2 * (SRC - 16))) | (sev << 2 * (SRC - 16))


@pyuvm.test()
class TestLockstepSelftest(NhBaseTest):
    """LS_INJ self-test of the lockstep pair at log, abort and fatal."""

    SEED = SEED_LOCKSTEP_SELFTEST
    CYCLE_LIMIT = 900_000
    RING_SIZES = (64, 16)
    CLOCK_RATIO = None

    def mem_config(self):
        return NhMemConfig(rd_lat=(30, 90), wr_lat=(20, 60), r_stall=0.2)

    # ------------------------------------------------------------ helpers
    def start_monitors(self):
        self.flt = NhFaultEventMonitor(self.dut, self.env.clocks)
        self.flt.start()
        self.probe = NhLockstepProbe(self.dut, self.env.clocks)
        self.probe.start()

    def ls_events(self, after):
        return [e for e in self.flt.events if e["port"] == FP_LOCKSTEP and e["cycle"] > after]

    async def arm(self, group, model=True):
        """Write LS_INJ = (group << 8) | 1 and poll bit 0 low (at most
        POLL_READS reads). Returns the cycle of the ``ls_inj_arm`` pulse."""
        before = self.cycle
        value = (group << 8) | 1
        if model:
            await self.reg_wr(D.REG_LS_INJ, value)
        else:
            # The event is the model's lockstep_in_job; the group field is
            # written all the same.
            await self.regs.wr(D.REG_LS_INJ, value)
            self.model.reg_write(D.REG_LS_INJ, group << 8)
        for _ in range(POLL_READS):
            got = await self.regs.rd(D.REG_LS_INJ)
            if not got & 1:
                break
        self.sb.expect(got == LS_PAIR | (group << 8),
                       f"group {group}: LS_INJ {got:#010x} after {POLL_READS} reads, expected "
                       f"{LS_PAIR | (group << 8):#010x} (arm cleared)")
        arms = self.probe.rises("ls_inj_arm", before)
        self.sb.expect(len(arms) == 1, f"group {group}: {len(arms)} ls_inj_arm pulses for one "
                       "write of LS_INJ")
        return arms[0] if arms else None

    def check_timing(self, what, a, event, abort=False, fatal=False, irq=True):
        """Cycles of the self-test path after the arm pulse in cycle a."""
        p = self.probe
        if a is None:
            return
        done = p.first_rise("ls_inj_done", a - 1)
        self.sb.expect(done == a + DONE_AFTER_ARM,
                       f"{what}: ls_inj_done in cycle {done}, arm in {a}: expected "
                       f"a+{DONE_AFTER_ARM}")
        rise = p.first_rise("ls_event", a - 1)
        if event:
            self.sb.expect(rise == a + EVENT_AFTER_ARM,
                           f"{what}: LOCKSTEP event in cycle {rise}, arm in {a}: expected "
                           f"a+{EVENT_AFTER_ARM}")
        else:
            self.sb.expect(rise is None, f"{what}: LOCKSTEP event in cycle {rise}, none expected")
        for name, want in (("flt_abort", abort), ("flt_fatal", fatal)):
            got = p.first_rise(name, a - 1)
            if want:
                self.sb.expect(got == a + ANSWER_AFTER_ARM,
                               f"{what}: {name} in cycle {got}, arm in {a}: expected "
                               f"a+{ANSWER_AFTER_ARM}")
            else:
                self.sb.expect(got is None, f"{what}: {name} rose in cycle {got}")
        for name, want in (("fault_fatal", fatal), ("irq_fault", irq and event)):
            got = p.first_rise(name, a - 1)
            if want:
                self.sb.expect(got == a + OUTPUT_AFTER_ARM,
                               f"{what}: {name} in cycle {got}, arm in {a}: expected "
                               f"a+{OUTPUT_AFTER_ARM}")
            else:
                self.sb.expect(got is None, f"{what}: {name} rose in cycle {got}")
        self.logger.info(f"{what}: arm {a}, done {done}, event {rise}")

    def check_event_fields(self, what, after, group, job):
        """The one event on the comparator's port since ``after``."""
        evs = self.ls_events(after)
        if group >= GROUPS:
            self.sb.expect(not evs, f"{what}: {len(evs)} LOCKSTEP events for group {group}")
            return
        self.sb.expect(len(evs) == 1, f"{what}: {len(evs)} LOCKSTEP events, expected one")
        if evs:
            exp = {"src": SRC, "job": job, "info": self.model.faults.events[-1].info}
            got = {k: evs[0][k] for k in exp}
            self.sb.compare_fields(got, exp, f"{what}: event")

    def check_job_active(self, what, a, active):
        level = None if a is None else self.probe.level_at("cp_job_active", a)
        self.sb.expect(level == int(active),
                       f"{what}: cp_job_active {level} at the arm, expected {int(active)} "
                       "(the injection is not where the test places it)")

    async def count17(self):
        return await self.regs.rd(D.REG_FLT_COUNT0 + 4 * SRC)

    async def check_regs_vs_model(self, what):
        await self.check_fault_record(what)
        for off, name in ((D.REG_FLT_COUNT0 + 4 * SRC, "FLT_COUNT17"),
                          (D.REG_IRQ_STATUS, "IRQ_STATUS"), (D.REG_FLT_SEV1, "FLT_SEV1"),
                          (D.REG_LS_INJ, "LS_INJ")):
            got = await self.regs.rd(off)
            exp = self.model.reg_read(off)
            self.sb.expect(got == exp, f"{what}: {name} {got:#x}, model {exp:#x}")
        status = await self.regs.rd(D.REG_STATUS)
        exp = self.model.reg_read(D.REG_STATUS)
        self.sb.expect(status >> 2 & 1 == exp >> 2 & 1,
                       f"{what}: STATUS.fatal {status >> 2 & 1}, model {exp >> 2 & 1}")

    async def wait_job_active(self, job):
        self.env.watchdog.waiting_for = f"job {job:#x} to be active"
        while True:
            status = await self.regs.rd(D.REG_STATUS)
            if status >> 16 & 1 and status >> 8 & 0xFF == job:
                return
            await self.cycles(32)

    def long_job(self, job, dsts):
        """DMA copies ordered by semaphores (their data is checked)."""
        beat = self.cfg.beat_bytes
        blocks = min(24, self.cfg.spad_bytes // (32 * beat))
        body = semaphore_copies(self, job, blocks, 32 * beat, 0, self.cfg.spad_bytes,
                                max_len=1, dsts=dsts)
        return self.builder.job(job, body)

    async def clean_job(self, job, ring=0):
        descs, rec, _ = self.copy_job(job, 4 * self.cfg.beat_bytes, ring=ring)
        await self.submit(ring, descs)
        await self.wait_ring(ring)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, job, D.ST_OK)

    async def after_reset(self):
        await self.env.clocks.reset()
        self.mem_cfg.errors.clear()
        self.resync_model()
        await self.wait_init()
        self.sb.expect(int(self.dut.fault_fatal.value) == 0, "fault_fatal high after reset")
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        await self.program_rings()
        await self.reg_wr(D.REG_CTRL, 0x1)

    # ------------------------------------------------------------ body
    async def body(self):
        self.start_monitors()
        await self.check_regs_vs_model("after reset")
        self.sb.expect(await self.regs.rd(D.REG_LS_INJ) == LS_PAIR, "LS_INJ reset value")
        self.sb.expect(await self.regs.rd(D.REG_FLT_SEV1) == 0x00000009, "FLT_SEV1 reset value")
        await self.clean_job(0x10)
        await self.selftest_sequence()
        await self.masked_log()
        await self.in_job(0x21, "log", 0)
        await self.in_job(0x22, "abort", 1)
        await self.in_job(0x23, "fatal", 2)
        await self.fatal_masked_no_job()

    async def selftest_sequence(self):
        """The registers page's sequence with the checks of each step."""
        saved = await self.regs.rd(D.REG_FLT_SEV1)
        await self.reg_wr(D.REG_FLT_SEV1, saved & ~0xC)
        await self.reg_wr(D.REG_FLT_STATUS, 1 << SRC)
        await self.reg_wr(D.REG_FLT_CLEAR, 0x1)
        c = await self.count17()
        job = self.model.last_job
        for g in list(range(GROUPS)) + [5, 6, 7]:
            what = f"self-test group {g}"
            before = self.cycle
            a = await self.arm(g)
            await self.cycles(16)
            self.check_job_active(what, a, False)
            self.check_timing(what, a, event=g < GROUPS)
            self.check_event_fields(what, before, g, job)
            status = await self.regs.rd(D.REG_FLT_STATUS)
            if g < GROUPS:
                self.sb.expect(status >> SRC & 1, f"{what}: FLT_STATUS {status:#x}")
                src = await self.regs.rd(D.REG_FLT_FIRST_SRC)
                self.sb.expect(src == 0x80000011, f"{what}: FLT_FIRST_SRC {src:#x}")
                lo = await self.regs.rd(D.REG_FLT_FIRST_LO)
                self.sb.expect(lo == (1 << (8 + g)) | g, f"{what}: FLT_FIRST_LO {lo:#x}")
                n = await self.count17()
                self.sb.expect(n == min(c + g + 1, 0xFFFF), f"{what}: FLT_COUNT17 {n}, "
                               f"expected {c + g + 1}")
            else:
                self.sb.expect(not status >> SRC & 1, f"{what}: FLT_STATUS {status:#x}")
                n = await self.count17()
                self.sb.expect(n == c + GROUPS, f"{what}: FLT_COUNT17 {n} changed")
            await self.check_regs_vs_model(what)
            await self.reg_wr(D.REG_FLT_STATUS, 1 << SRC)
            await self.reg_wr(D.REG_FLT_CLEAR, 0x1)
            await self.clear_irq()
        await self.reg_wr(D.REG_FLT_SEV1, saved)
        await self.check_regs_vs_model("after the self-test sequence")

    async def masked_log(self):
        await self.reg_wr(D.REG_FLT_SEV1, sev1_lockstep(D.SEV_LOG))
        await self.reg_wr(D.REG_FLT_MASK, ~(1 << SRC) & 0xFFFFFFFF)
        g = int(self.rng.integers(0, GROUPS))
        what = f"masked, log, group {g}"
        before = self.cycle
        a = await self.arm(g)
        await self.cycles(16)
        self.check_job_active(what, a, False)
        self.check_timing(what, a, event=True, irq=False)
        self.check_event_fields(what, before, g, self.model.last_job)
        irq = await self.regs.rd(D.REG_IRQ_STATUS)
        self.sb.expect(not irq & 0x2, f"{what}: IRQ_STATUS {irq:#x}")
        await self.check_regs_vs_model(what)
        await self.clear_faults()
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF)
        await self.reg_wr(D.REG_FLT_SEV1, D.SEV1_RESET)

    async def in_job(self, job, name, sev):
        """An arm while job ``job`` runs at severity ``sev``."""
        await self.reg_wr(D.REG_FLT_SEV1, sev1_lockstep(sev))
        g = int(self.rng.integers(0, GROUPS))
        what = f"{name} inside job {job:#x}, group {g}"
        dsts = []
        descs, rec = self.long_job(job, dsts)
        self.model.lockstep_in_job(job, g)
        self.env.irq.clear()
        before = self.cycle
        await self.submit(0, descs)
        await self.wait_job_active(job)
        a = await self.arm(g, model=False)
        cons, state = await self.wait_ring(0)
        if sev == D.SEV_FATAL:
            await self.env.irq.wait_level("fault_fatal", 1)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.check_job_active(what, a, True)
        self.check_timing(what, a, event=True, abort=sev != D.SEV_LOG, fatal=sev == D.SEV_FATAL)
        self.check_event_fields(what, before, g, job)
        await self.check_regs_vs_model(what)
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory")
        if sev == D.SEV_LOG:
            self.check_record(rec, job, D.ST_OK)
            self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
            await self.clear_faults()
            await self.reg_wr(D.REG_FLT_SEV1, D.SEV1_RESET)
            return
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote a completion record")
        rise = self.probe.first_rise("irq_fault", before)
        if rise is not None:
            self.check_no_write_after(rise, what, dsts + [(rec, rec + D.REC_BYTES)])
        if sev == D.SEV_ABORT:
            self.sb.expect(int(self.dut.fault_fatal.value) == 0, f"{what}: fault_fatal high")
            await self.clear_faults()
            await self.reg_wr(D.REG_FLT_SEV1, D.SEV1_RESET)
            await self.restart_ring(0)
            await self.clean_job(job + 0x10)
            await self.check_ring_regs()
            return
        await self.fatal_holds(what)
        await self.after_reset()
        await self.clean_job(job + 0x10)
        self.check_memory(f"{what}: memory after the reset")

    async def fatal_holds(self, what):
        """After a fatal LOCKSTEP: fault_fatal and STATUS.fatal stay through
        W1C, FLT_CLEAR and 4,000 cycles; a job on ring 1 never starts."""
        await self.clear_faults()
        descs, rec, _ = self.copy_job(0x7E, 4 * self.cfg.beat_bytes, ring=1)
        await self.submit(1, descs)
        await self.cycles(4000)
        self.sb.expect(int(self.dut.fault_fatal.value) == 1, f"{what}: fault_fatal fell")
        status = await self.regs.rd(D.REG_STATUS)
        self.sb.expect(status >> 2 & 1, f"{what}: STATUS.fatal clear ({status:#x})")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: a job ran after the fatal fault")
        await self.check_ring_regs()
        await self.check_fault_record(f"{what}: after W1C and FLT_CLEAR")

    async def fatal_masked_no_job(self):
        await self.reg_wr(D.REG_FLT_MASK, ~(1 << SRC) & 0xFFFFFFFF)
        g = int(self.rng.integers(0, GROUPS))
        what = f"fatal, masked, no job, group {g}"
        before = self.cycle
        a = await self.arm(g)
        await self.env.irq.wait_level("fault_fatal", 1)
        await self.cycles(16)
        self.check_job_active(what, a, False)
        self.check_timing(what, a, event=True, abort=True, fatal=True, irq=False)
        self.check_event_fields(what, before, g, self.model.last_job)
        await self.check_regs_vs_model(what)
        irq = await self.regs.rd(D.REG_IRQ_STATUS)
        self.sb.expect(not irq & 0x2, f"{what}: IRQ_STATUS {irq:#x}")
        await self.fatal_holds(what)
        await self.after_reset()
        await self.clean_job(0x31)
        self.check_memory(f"{what}: memory after the reset")
