"""Issue and completion monitor of the engine ports of nh_npu_top."""

import cocotb
from cocotb.triggers import FallingEdge, First

from model import nh_desc as D


class NhEngineMonitor:
    """Records, per engine port ``e`` (``NH_ENG_*`` except CTRL), the cycle
    of every issue handshake (``eng_cmd_valid`` and ``eng_cmd_ready``) with
    the descriptor's opcode, and of every completion pulse (``eng_cpl_valid``)
    with its status. Signals are sampled on the falling edge, so a cycle is
    the one whose rising edge registered the event; while no port has
    ``cmd_valid`` or ``cpl_valid`` high the monitor sleeps until one of
    those vectors changes instead of sampling every cycle.

    ``issues[e]``: list of (cycle, opcode); ``cpls[e]``: list of (cycle,
    status). ``spans(e)`` pairs the n-th issue with the n-th completion
    (engines complete in order)."""

    def __init__(self, dut, clocks):
        self.top = dut.u_top
        self.dut = dut
        self.clocks = clocks
        self.ports = D.ENG_NUM - 1
        self.issues = [[] for _ in range(self.ports)]
        self.cpls = [[] for _ in range(self.ports)]
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def clear(self):
        for lst in self.issues + self.cpls:
            lst.clear()

    async def _run(self):
        top = self.top
        edge = FallingEdge(self.dut.clk)
        st_w = D.ST_W
        valid_h = top.eng_cmd_valid
        ready_h = top.eng_cmd_ready
        cpl_h = top.eng_cpl_valid
        while True:
            await edge
            if self.clocks.in_reset:
                continue
            cycle = self.clocks.cycle - 1
            valid = int(valid_h.value)
            cpl = int(cpl_h.value)
            if valid:
                taken = valid & int(ready_h.value)
                if taken:
                    desc = int(top.eng_cmd_desc.value)
                    for e in range(self.ports):
                        if taken >> e & 1:
                            opcode = (desc >> (512 * e)) & 0xFF
                            self.issues[e].append((cycle, opcode))
            if cpl:
                status = int(top.eng_cpl_status.value)
                for e in range(self.ports):
                    if cpl >> e & 1:
                        self.cpls[e].append((cycle, status >> (st_w * e) & 0xFF))
            if not valid and not cpl:
                # No offer and no completion: nothing can happen on the
                # ports until one of the two vectors changes (both come
                # from registers, so a change follows a rising edge and the
                # falling edge after it samples it as before).
                await First(valid_h.value_change, cpl_h.value_change)

    def spans(self, e):
        """(issue cycle, completion cycle, opcode, status) of engine ``e``'s
        commands, in order."""
        return [(i[0], c[0], i[1], c[1]) for i, c in zip(self.issues[e], self.cpls[e])]
