"""Reference of the engine watchdogs, run on the engines' activity levels."""

import cocotb
from cocotb.triggers import FallingEdge

from env.nh_sample import value as _value
from model import nh_desc as D


class NhWdogMonitor:
    """The WDOG_LIMIT rule of the register map, applied per engine to the
    ``eng_busy`` levels and ``eng_progress`` pulses that reach the fault
    manager: a count of consecutive cycles busy without progress, cleared in
    a cycle that is idle or has progress, stopping at the limit. The command
    processor (CTRL) also takes every other engine's progress pulse as its
    own progress (fault manager, "Watchdogs"). An expiry is a cycle in which
    the count equals the limit after a cycle in which it did not.

    Sampled in the middle of every core cycle (values of the flops updated
    at that cycle's rising edge), so cycle numbers match the interrupt
    monitor's. ``expiries`` lists (cycle, engine); ``busy_cycles`` and
    ``progress_pulses`` count per engine while the monitor runs.
    """

    def __init__(self, dut, clocks, limit, engines=None):
        self.dut = dut
        self.top = dut.u_top
        self.clocks = clocks
        self.limit = int(limit)
        self.eng_num = D.ENG_NUM
        self.engines = range(self.eng_num) if engines is None else list(engines)
        self.count = [0] * self.eng_num
        self.last = [0] * self.eng_num
        self.expiries = []
        self.busy_cycles = [0] * self.eng_num
        self.progress_pulses = [0] * self.eng_num
        self.running = False
        self._task = None

    def start(self):
        self.running = True
        self._task = cocotb.start_soon(self._run())

    async def stop(self):
        self.running = False
        if self._task is not None:
            await self._task

    async def _run(self):
        edge = FallingEdge(self.dut.clk)
        busy_h = self.top.eng_busy
        prog_h = self.top.eng_progress
        while self.running:
            await edge
            if self.clocks.in_reset:
                self.count = [0] * self.eng_num
                self.last = [0] * self.eng_num
                continue
            cycle = self.clocks.cycle - 1
            busy = _value(busy_h)
            prog = _value(prog_h)
            for e in self.engines:
                b = busy >> e & 1
                p = int(prog != 0) if e == D.ENG_CTRL else prog >> e & 1
                self.busy_cycles[e] += b
                self.progress_pulses[e] += p
                # count[e] is this cycle's count, formed from the last cycle.
                if self.count[e] == self.limit and self.last[e] != self.limit:
                    self.expiries.append((cycle, e))
                self.last[e] = self.count[e]
                if not b or p:
                    self.count[e] = 0
                elif self.count[e] < self.limit:
                    self.count[e] += 1
