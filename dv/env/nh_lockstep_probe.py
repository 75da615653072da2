"""Cycle probe of the lockstep comparator's paths at nh_npu_top."""

import cocotb
from cocotb.triggers import FallingEdge

from env.nh_sample import value as _value

# Fault event port of the lockstep comparator (interfaces page, "Fault event
# ports": command processor, DMA, scratchpad, operand sequencer, vector
# unit, SELECT engine, attention sequencer, comparator = ports 0 to 7).
FP_LOCKSTEP = 7


class NhLockstepProbe:
    """Samples, in the middle of every core cycle after reset, the
    self-test handshake of the register file and the comparator
    (``ls_inj_arm``, ``ls_inj_done``), the comparator's event port
    (``flt_valid`` bit FP_LOCKSTEP), the fault manager's answers
    (``flt_abort``, ``flt_fatal``), the command processor's
    ``cp_job_active`` and the outputs ``irq_fault`` and ``fault_fatal``.

    ``changes[name]`` lists (cycle, level) at every change (the level at
    the first sampled cycle included), so that pulses and levels can be
    timed against one another in core cycles.
    """

    TOP = ("ls_inj_arm", "ls_inj_done", "flt_abort", "flt_fatal", "cp_job_active")
    PORTS = ("irq_fault", "fault_fatal")

    def __init__(self, dut, clocks):
        self.dut = dut
        self.top = dut.u_top
        self.clocks = clocks
        self.changes = {n: [] for n in self.TOP + self.PORTS + ("ls_event",)}
        self._level = {}
        self._task = None

    def start(self):
        self._handles = ([(name, getattr(self.top, name)) for name in self.TOP]
                         + [(name, getattr(self.dut, name)) for name in self.PORTS])
        self._flt_valid = self.top.flt_valid
        self._task = cocotb.start_soon(self._run())

    def _sample(self):
        out = {name: _value(handle) for name, handle in self._handles}
        out["ls_event"] = _value(self._flt_valid) >> FP_LOCKSTEP & 1
        return out

    async def _run(self):
        edge = FallingEdge(self.dut.clk)
        while True:
            await edge
            if self.clocks.in_reset:
                self._level = {}
                continue
            cycle = self.clocks.cycle
            for name, level in self._sample().items():
                if self._level.get(name) != level:
                    self._level[name] = level
                    self.changes[name].append((cycle, level))

    def rises(self, name, after=-1):
        """Cycles after ``after`` in which ``name`` went from low to high."""
        return [c for c, v in self.changes[name] if v and c > after]

    def first_rise(self, name, after=-1):
        found = self.rises(name, after)
        return found[0] if found else None

    def level_at(self, name, cycle):
        """The sampled level of ``name`` in ``cycle`` (None before the first
        sample)."""
        level = None
        for c, v in self.changes[name]:
            if c > cycle:
                break
            level = v
        return level
