"""Agent of the four DMA engine issue ports (Engine issue ports): queues
descriptors per channel, holds cmd_valid and the descriptor until cmd_ready,
records acceptances and completion pulses, drives abort_req and watches
quiesced, busy and cmd_ready during an abort."""

from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from model import nh_desc as D

NCH = 4


class DmaEngineAgent(pyuvm.uvm_component):
    """Drives after the rising edge, samples at the falling edge."""

    def __init__(self, name, parent, dut, clocks, scoreboard):
        super().__init__(name, parent)
        self.dut = dut
        self.clocks = clocks
        self.sb = scoreboard
        self.queues = [deque() for _ in range(NCH)]
        self.cur = [None] * NCH
        self.tag = [0] * NCH
        self.abort = False
        self.abort_cycle = None
        self.quiesced_cycle = None
        self.accepted = [[] for _ in range(NCH)]
        self.completions = [[] for _ in range(NCH)]
        self.outstanding = [0] * NCH
        self.valid = 0
        dut.cmd_valid.value = 0
        dut.cmd_desc.value = 0
        dut.cmd_tag.value = 0
        dut.abort_req.value = 0

    def start(self):
        cocotb.start_soon(self._run())

    def push(self, chan, desc, meta):
        self.queues[chan].append((desc, meta))

    def idle(self):
        return (not any(self.queues) and all(c is None for c in self.cur)
                and not any(self.outstanding))

    async def set_abort(self, level):
        await RisingEdge(self.dut.clk)
        self.dut.abort_req.value = int(level)
        self.abort = bool(level)
        if level:
            self.abort_cycle = self.clocks.cycle
            self.quiesced_cycle = None

    def flush(self):
        """Forget queued and outstanding commands (after an abort)."""
        for q in self.queues:
            q.clear()
        self.cur = [None] * NCH
        self.outstanding = [0] * NCH

    def _drive(self):
        valid = 0
        desc_all = 0
        tag_all = 0
        for ch in range(NCH):
            if self.cur[ch] is None and self.queues[ch] and not self.abort:
                self.cur[ch] = self.queues[ch].popleft()
            if self.cur[ch] is None:
                continue
            valid |= 1 << ch
            desc_all |= int.from_bytes(self.cur[ch][0], "little") << (ch * D.DESC_W)
            tag_all |= self.tag[ch] << (4 * ch)
        self.dut.cmd_valid.value = valid
        if valid:
            self.dut.cmd_desc.value = desc_all
            self.dut.cmd_tag.value = tag_all
        self.valid = valid

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self._drive()
            await FallingEdge(dut.clk)
            if self.clocks.in_reset:
                continue
            cycle = self.clocks.cycle
            ready = int(dut.cmd_ready.value)
            # cmd_ready comes from a flop: it may still be high in the first
            # cycle of abort_req, never later.
            if self.abort and ready and cycle > self.abort_cycle:
                self.sb.error(f"cmd_ready {ready:#x} while abort_req is high (cycle {cycle})")
            acc = ready & self.valid
            for ch in range(NCH):
                if (acc >> ch) & 1:
                    _, meta = self.cur[ch]
                    self.cur[ch] = None
                    self.tag[ch] = (self.tag[ch] + 1) % 16
                    self.accepted[ch].append((cycle, meta))
                    self.outstanding[ch] += 1
                    self.sb.accepted(ch, meta, cycle)
            cpl = int(dut.cpl_valid.value)
            if cpl:
                status = int(dut.cpl_status.value)
                for ch in range(NCH):
                    if (cpl >> ch) & 1:
                        st = (status >> (ch * D.ST_W)) & 0xFF
                        self.completions[ch].append((cycle, st))
                        if self.abort:
                            continue
                        if self.outstanding[ch] == 0:
                            self.sb.error(f"channel {ch}: completion without a command "
                                          f"(cycle {cycle})")
                            continue
                        self.outstanding[ch] -= 1
                        self.sb.completed(ch, st, cycle)
            if self.abort and self.quiesced_cycle is None:
                if int(dut.quiesced.value) == 0xF:
                    self.quiesced_cycle = cycle
