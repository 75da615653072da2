"""Lockstep pair: a one-cycle upset of one copy is detected.

The command processor page ("Lockstep pair") compares every output group
of the main copy with the shadow copy's reproduction of it two cycles
later; a corrupted register of one copy is found when it changes an output.
The test inverts, for one core cycle, the register behind ``cp_busy`` (an
output of the STATUS group) of one copy, as a particle upset would, and
checks against the page and the model (``lockstep_inject`` and
``lockstep_in_job``: the event of a STATUS mismatch alone):

* exactly one LOCKSTEP event per upset (one cycle of mismatch is one run),
  on the comparator's fault port, with info bits 2:0 = 4 (STATUS) and bits
  12:8 = 0x10 (only STATUS differed), and the running or last job's id;
* its cycle: an upset of the main copy's output in cycle t gives the event
  in t+4; an upset of the shadow in cycle s corrupts its reproduction of the
  main copy's output of cycle t = s-2, so the event comes in s+2; at the
  reset severity (fatal) ``fault_fatal`` follows in t+8;
* no event before the upset or after it (the copies agree again);
* at log severity, outside a job and inside one: FLT_STATUS bit 17,
  FLT_COUNT17 and the capture as the model's, and the job completes with
  its record and memory image as the model's;
* at the reset severity inside a job (main copy upset): the job aborts (no
  record, nothing written after ``irq_fault``), ``fault_fatal`` holds until
  reset; after the reset a clean job completes.

The checker rule ``a_copies_agree`` of ``nh_cp_lscmp_chk`` (the copies
agree in every cycle) is turned off with ``+nh_ls_fault_test``; its other
rules stay on. The upset register is ``busy_reg`` of ``nh_cmdproc``, made
visible to the test bench by ``dv/env/nh_public.vlt``: a rename there fails
this test.
"""

import pyuvm
from cocotb.triggers import FallingEdge

from env.nh_base_test import NhBaseTest
from env.nh_copy_traffic import semaphore_copies
from env.nh_fault_event_monitor import NhFaultEventMonitor
from env.nh_lockstep_probe import FP_LOCKSTEP, NhLockstepProbe
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
PLUSARGS = ("+nh_ls_fault_test",)
SEED_LOCKSTEP_UPSET = 0x15E3

SRC = 17  # LOCKSTEP
GROUP_STATUS = 4
# Event and fault_fatal after the cycle t of the differing output
# (command processor page, "Lockstep pair", detection latency).
EVENT_AFTER = 4
FATAL_AFTER = 8
# The shadow reproduces the main copy's outputs two cycles later.
LS_DELAY = 2
QUIET = 64  # cycles watched for further events after an upset


def sev1_lockstep(sev):
    return (D.SEV1_RESET & ~(0x3 << 2 * (SRC - 16))) | (sev << 2 * (SRC - 16))


@pyuvm.test()
class TestLockstepUpset(NhBaseTest):
    """One-cycle upsets of either copy: one LOCKSTEP event, its cycle, its
    record, at log and fatal severity."""

    SEED = SEED_LOCKSTEP_UPSET
    CYCLE_LIMIT = 600_000
    RING_SIZES = (64, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(30, 90), wr_lat=(20, 60), r_stall=0.2)

    def busy_reg(self, copy):
        cp = self.dut.u_top.u_cmdproc
        return cp.u_main.busy_reg if copy == "main" else cp.g_lockstep.u_shadow.busy_reg

    async def upset(self, copy):
        """Invert ``busy_reg`` of ``copy`` in the middle of one cycle (the
        next clock edge loads it again from its logic). Returns the cycle."""
        await FallingEdge(self.dut.clk)
        reg = self.busy_reg(copy)
        reg.value = int(reg.value) ^ 1
        return self.cycle

    def ls_events(self, after):
        return [e for e in self.flt.events if e["port"] == FP_LOCKSTEP and e["cycle"] > after]

    def check_event(self, what, copy, s, job):
        """One event, in its cycle, with the info of a STATUS mismatch."""
        t = s if copy == "main" else s - LS_DELAY
        rises = self.probe.rises("ls_event", s - 1)
        self.sb.expect(rises == [t + EVENT_AFTER],
                       f"{what}: LOCKSTEP event cycles {rises}, upset in {s} (t = {t}): "
                       f"expected one in t+{EVENT_AFTER}")
        evs = self.ls_events(s - 1)
        self.logger.info(f"{what}: upset in cycle {s}, t = {t}, events {evs}")
        self.sb.expect(len(evs) == 1, f"{what}: {len(evs)} LOCKSTEP events, expected one")
        if evs:
            exp = {"src": SRC, "job": job, "info": GROUP_STATUS | 1 << (8 + GROUP_STATUS)}
            self.sb.compare_fields({k: evs[0][k] for k in exp}, exp, f"{what}: event")
        return t

    async def regs_vs_model(self, what):
        await self.check_fault_record(what)
        got = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * SRC)
        exp = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * SRC)
        self.sb.expect(got == exp, f"{what}: FLT_COUNT17 {got}, model {exp}")

    def long_job(self, job, dsts):
        beat = self.cfg.beat_bytes
        blocks = min(24, self.cfg.spad_bytes // (32 * beat))
        body = semaphore_copies(self, job, blocks, 32 * beat, 0, self.cfg.spad_bytes,
                                max_len=1, dsts=dsts)
        return self.builder.job(job, body)

    async def wait_job_active(self, job):
        self.env.watchdog.waiting_for = f"job {job:#x} to be active"
        while True:
            status = await self.regs.rd(D.REG_STATUS)
            if status >> 16 & 1 and status >> 8 & 0xFF == job:
                return
            await self.cycles(32)

    async def clean_job(self, job):
        descs, rec, _ = self.copy_job(job, 4 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, job, D.ST_OK)

    # ------------------------------------------------------------ body
    async def body(self):
        self.flt = NhFaultEventMonitor(self.dut, self.env.clocks)
        self.flt.start()
        self.probe = NhLockstepProbe(self.dut, self.env.clocks)
        self.probe.start()
        await self.reg_wr(D.REG_FLT_SEV1, sev1_lockstep(D.SEV_LOG))
        await self.clean_job(0x10)
        self.sb.expect(not self.ls_events(-1), "LOCKSTEP event before any upset")
        # Outside a job, each copy.
        for copy in ("shadow", "main"):
            what = f"{copy} copy upset, no job"
            await self.cycles(int(self.rng.integers(10, 200)))
            s = await self.upset(copy)
            await self.cycles(QUIET)
            self.model.lockstep_inject(GROUP_STATUS)
            self.check_event(what, copy, s, self.model.last_job)
            await self.regs_vs_model(what)
            await self.clear_faults()
        # Inside a job at log severity: the job goes on.
        await self.in_job(0x21, "shadow", D.SEV_LOG)
        await self.in_job(0x22, "main", D.SEV_LOG)
        # Inside a job at the reset severity (fatal).
        await self.reg_wr(D.REG_FLT_SEV1, D.SEV1_RESET)
        await self.in_job(0x23, "main", D.SEV_FATAL)

    async def in_job(self, job, copy, sev):
        what = f"{copy} copy upset inside job {job:#x}, severity {sev}"
        dsts = []
        descs, rec = self.long_job(job, dsts)
        self.model.lockstep_in_job(job, GROUP_STATUS)
        start = self.cycle
        await self.submit(0, descs)
        await self.wait_job_active(job)
        await self.cycles(int(self.rng.integers(0, 100)))
        s = await self.upset(copy)
        active = self.probe.level_at("cp_job_active", s)
        if sev == D.SEV_FATAL:
            await self.env.irq.wait_level("fault_fatal", 1)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(active == 1, f"{what}: the upset fell outside the job (cp_job_active "
                       f"{active})")
        t = self.check_event(what, copy, s, job)
        await self.regs_vs_model(what)
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory")
        if sev == D.SEV_LOG:
            self.check_record(rec, job, D.ST_OK)
            self.sb.expect(not self.probe.rises("fault_fatal", start), f"{what}: fault_fatal")
            await self.clear_faults()
            return
        fatal = self.probe.first_rise("fault_fatal", start)
        self.sb.expect(fatal == t + FATAL_AFTER, f"{what}: fault_fatal in cycle {fatal}, "
                       f"t = {t}: expected t+{FATAL_AFTER}")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote a completion record")
        rise = self.probe.first_rise("irq_fault", start)
        if rise is not None:
            self.check_no_write_after(rise, what, dsts + [(rec, rec + D.REC_BYTES)])
        await self.clear_faults()
        await self.cycles(4000)
        self.sb.expect(int(self.dut.fault_fatal.value) == 1, f"{what}: fault_fatal fell")
        await self.env.clocks.reset()
        self.mem_cfg.errors.clear()
        self.resync_model()
        await self.wait_init()
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        await self.program_rings()
        await self.reg_wr(D.REG_CTRL, 0x1)
        await self.clean_job(0x31)
        self.check_memory(f"{what}: memory after the reset")
