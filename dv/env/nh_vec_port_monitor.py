"""Cycle monitor of the vector unit's drain port and VECTOR engine port."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_sample import uint as _int
from model import nh_desc as D


class NhVecPortMonitor:
    """Samples once per core cycle, at nh_npu_top, drives nothing:

    * ``drain``: cycles of accepted drain vectors (``dr_valid`` and
      ``dr_ready``), ``held``: cycles with ``dr_valid`` high and ``dr_ready``
      low (the drain back-pressured by the vector unit);
    * ``accept``: cycles in which the VECTOR engine took a command,
      ``cpl``: (cycle, status) of its completions;
    * ``progress``: cycles of the VECTOR engine's ``progress`` pulses (the
      vector unit page: one for every item entering the pipeline, one cycle
      after its entry, and one with each completion).
    """

    def __init__(self, dut, clocks):
        self.top = dut.u_top
        self.clk = dut.clk
        self.clocks = clocks
        self.drain = []
        self.held = []
        self.accept = []
        self.cpl = []
        self.progress = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def marks(self):
        """Lengths of every list, to take the events of one job later."""
        return {name: len(getattr(self, name))
                for name in ("drain", "held", "accept", "cpl", "progress")}

    def since(self, marks):
        """The events recorded after ``marks``, as a dict of lists."""
        return {name: list(getattr(self, name)[n:]) for name, n in marks.items()}

    async def _run(self):
        top = self.top
        eng = D.ENG_VECTOR
        st_mask = (1 << D.ST_W) - 1
        edge = RisingEdge(self.clk)
        read_only = ReadOnly()
        dr_valid = top.dr_valid
        dr_ready = top.dr_ready
        cmd_valid = top.eng_cmd_valid
        cmd_ready = top.eng_cmd_ready
        cpl_valid = top.eng_cpl_valid
        cpl_status = top.eng_cpl_status
        progress = top.eng_progress
        while True:
            await edge
            await read_only
            cycle = self.clocks.cycle
            if self.clocks.in_reset:
                continue
            # dr_ready is read only with dr_valid high, as it matters only then.
            if _int(dr_valid):
                if _int(dr_ready):
                    self.drain.append(cycle)
                else:
                    self.held.append(cycle)
            if _int(cmd_valid) >> eng & 1 and _int(cmd_ready) >> eng & 1:
                self.accept.append(cycle)
            if _int(cpl_valid) >> eng & 1:
                self.cpl.append((cycle, _int(cpl_status) >> (eng * D.ST_W) & st_mask))
            if _int(progress) >> eng & 1:
                self.progress.append(cycle)
