"""Base class of the MANY (prefill) ATTN abort tests: the phase-abort
sequence of the ATTN abort tests on MANY commands over a keep list, with
the phases marked by the K reads (the fetch, a gather of the kept rows:
the software abort at the first K read, the deadline at the middle one of
the reference run), with NIBBLE the first low-plane read (the refetch), and
the first sub-command of each kind in ``SUBCMDS`` taken by the ARRAY or
VECTOR engine. A test gives ``new_case``, ``PHASES``, ``SUBCMDS`` and
``OUTSTANDING_PHASES``."""

from env.nh_attn_abort_test import NhAttnAbortTest
from env.nh_attn_many_test import NhAttnManyTest
from env.nh_attn_subcmd_monitor import NhAttnSubcmdMonitor
from env.nh_mem_config import NhMemConfig


class NhAttnManyAbortTest(NhAttnAbortTest, NhAttnManyTest):
    """Abort and deadline during each phase of a MANY ATTN."""

    CYCLE_LIMIT = 1_500_000
    # Phase name: the sub-command kind (NhAttnSubcmdMonitor) whose first
    # take marks it; the other phases are marked by their memory ranges.
    SUBCMDS = {}

    async def bring_up(self, enable=True):
        if getattr(self, "subcmds", None) is None:
            self.subcmds = NhAttnSubcmdMonitor(self.dut, self.env.clocks).start()
        await super().bring_up(enable)

    def ranges(self, c):
        found = {"fetch": (c.k_mem, c.k_mem + c.t * c.k_ts)}
        if c.nibble:
            found["refetch"] = (c.klo_mem, c.klo_mem + c.t * c.k_ts)
        return found

    def phase_marks(self, c, first_rd, start):
        marks = super().phase_marks(c, first_rd, start)
        # The fetch phase's deadline expires at the middle K burst of the
        # reference run's gather (not at its first, whose address is not yet
        # taken then), so that gathered reads are outstanding at it; the
        # software abort is written at the first K read and reaches the
        # design one register access later.
        lo, hi = self.ranges(c)["fetch"]
        k_ars = [b["ar_cycle"] for b in self.mem.rd_log[first_rd:] if lo <= b["addr"] < hi]
        if k_ars:
            marks["fetch"] = k_ars[len(k_ars) // 2]
        for phase, kind in self.SUBCMDS.items():
            marks[phase] = self.subcmds.first(kind, after=start)
        return marks

    async def wait_phase(self, c, phase, first_rd, start):
        if phase not in self.SUBCMDS:
            await super().wait_phase(c, phase, first_rd, start)
            return
        t0 = self.cycle
        while self.subcmds.first(self.SUBCMDS[phase], after=start) is None \
                and self.cycle - t0 < 200_000:
            await self.cycles(2)

    def mem_config(self):
        return NhMemConfig(rd_lat=(10, 30), wr_lat=(5, 20), r_stall=0.05, w_stall=0.05)

    def command_descs(self, job, c):
        return self.many_descs(job, c)

    def command_outputs(self, job, c):
        return self.many_outputs_out(job, c)

    async def body(self):
        await self.run_phases(0x60)
