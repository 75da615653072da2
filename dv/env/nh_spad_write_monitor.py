"""Scratchpad write monitor of nh_npu_top: the cycles of accepted writes of
the DMA, vector and selector clients."""

import cocotb
from cocotb.triggers import FallingEdge

from env.nh_sample import value as _value


class NhSpadWriteMonitor:
    """Samples the scratchpad request ports of the top level (``<client>_req_
    valid``, ``_ready``, ``_write``, one bit per lane) on the falling edge and
    records, per client, the cycles with an accepted write. A client whose
    ports are missing from the top level makes ``start`` fail: the check it
    serves cannot run."""

    CLIENTS = ("dma", "vec", "sel")

    def __init__(self, dut, clocks, clients=CLIENTS):
        self.dut = dut
        self.top = dut.u_top
        self.clocks = clocks
        self.clients = tuple(clients)
        self.writes = {c: [] for c in self.clients}
        self._task = None

    def start(self):
        self.handles = {}
        for c in self.clients:
            try:
                self.handles[c] = tuple(self.top._id(f"{c}_req_{s}", extended=False)
                                        for s in ("valid", "ready", "write"))
            except AttributeError as err:
                raise AssertionError(f"nh_npu_top has no {c}_req_valid/ready/write: the "
                                     "scratchpad write check cannot run") from err
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    async def _run(self):
        edge = FallingEdge(self.dut.clk)
        while True:
            await edge
            if self.clocks.in_reset:
                continue
            cycle = self.clocks.cycle - 1
            # ready and write are read only with valid high: only then do
            # they decide whether the cycle had an accepted write.
            for c, (valid, ready, write) in self.handles.items():
                v = _value(valid)
                if v:
                    v &= _value(ready)
                if v:
                    v &= _value(write)
                if v:
                    self.writes[c].append(cycle)

    def after(self, cycle, until=None):
        """{client: cycles of accepted writes in (cycle, until]}."""
        return {c: [x for x in w if x > cycle and (until is None or x <= until)]
                for c, w in self.writes.items()}
