"""Drain counter of the abort tests: counts the drain vectors that the
vector unit accepts and the ARRAY completions, sampled once per core cycle
in the read-only phase after the rising edge. Drives nothing."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


class NhDrainCounter:
    """Counts accepted drain vectors (``drained``) and ARRAY completions
    (``array_cpl``) at ``top`` (nh_npu_top) on ``clk``."""

    def __init__(self, top, clk):
        self.top = top
        self.clk = clk
        self.drained = 0
        self.array_cpl = 0
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            if _int(self.top.dr_valid) and _int(self.top.dr_ready):
                self.drained += 1
            if _int(self.top.array_cpl_valid):
                self.array_cpl += 1
