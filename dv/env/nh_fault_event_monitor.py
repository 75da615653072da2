"""Monitor of the fault event ports at the fault manager's inputs."""

import cocotb
from cocotb.triggers import FallingEdge

from env.nh_sample import value as _value
from model import nh_desc as D


class NhFaultEventMonitor:
    """Every event the units send to the fault manager: the packed
    ``flt_valid``, ``flt_src``, ``flt_job``, ``flt_no_job`` and ``flt_info``
    vectors of ``nh_npu_top`` (Fault manager, "Blocks": one event port per
    unit), sampled in the middle of every core cycle.

    The first-error capture shows only the first event; this monitor shows
    each one, so that a test can check the info of an event that is not
    first. ``events`` lists dicts (cycle, port, src, job, info); the job
    carries the no-job marker in bit 8 as ``FLT_FIRST_JOB`` does.
    """

    def __init__(self, dut, clocks):
        self.dut = dut
        self.top = dut.u_top
        self.clocks = clocks
        self.ports = len(self.top.flt_valid)
        self.events = []
        self.running = False
        self._task = None

    def start(self):
        self.running = True
        self._task = cocotb.start_soon(self._run())

    def clear(self):
        self.events = []

    def of(self, src):
        """The events of fault source ``src``, in order."""
        return [e for e in self.events if e["src"] == src]

    async def _run(self):
        edge = FallingEdge(self.dut.clk)
        src_mask = (1 << D.FLT_W) - 1
        info_mask = (1 << D.FLT_INFO_W) - 1
        top = self.top
        flt_valid = top.flt_valid
        while self.running:
            await edge
            if self.clocks.in_reset:
                continue
            valid = _value(flt_valid)
            if not valid:
                continue
            src = _value(top.flt_src)
            job = _value(top.flt_job)
            no_job = _value(top.flt_no_job)
            info = _value(top.flt_info)
            for port in range(self.ports):
                if valid >> port & 1:
                    self.events.append({
                        "cycle": self.clocks.cycle,
                        "port": port,
                        "src": src >> (D.FLT_W * port) & src_mask,
                        "job": (job >> (8 * port) & 0xFF) | (no_job >> port & 1) << 8,
                        "info": info >> (D.FLT_INFO_W * port) & info_mask,
                    })
