"""Scratchpad client model of the SELECT engine unit testbench: one lane
of the ``sel`` client port (Unit interfaces, "Scratchpad client ports")."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from model import nh_desc as D


class SelSpad:
    """Word-addressed scratchpad image behind ``sel_req_*`` / ``sel_rsp_*``.

    Inputs are driven after each falling edge and the engine's request is
    read once the outputs have settled, so a request seen with ``ready``
    high is the handshake of the next rising edge. ``ready_prob`` is the
    probability of a grant per cycle (back-pressure of the bank arbiter).
    A read returns exactly ``NH_SPAD_RD_LAT`` cycles after its grant, with
    ``poison`` set for words in ``poisoned``. ``writes`` logs (cycle, word,
    mask) of every granted write; ``reads`` the cycles of granted reads.
    """

    def __init__(self, dut, clocks, size_bytes, rng, ready_prob=1.0):
        self.dut = dut
        self.clocks = clocks
        self.mem = np.zeros(size_bytes, dtype=np.uint8)
        self.words = size_bytes // 8
        self.rng = rng
        self.ready_prob = ready_prob
        self.poisoned = set()
        self.writes = []
        self.reads = []
        self.rsp = {}  # cycle -> (data, poison)
        self.protocol_errors = []
        self._task = None

    def write_bytes(self, addr, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        idx = (addr + np.arange(data.size)) % self.mem.size
        self.mem[idx] = data

    def read_bytes(self, addr, n):
        idx = (addr + np.arange(n)) % self.mem.size
        return self.mem[idx].tobytes()

    def start(self):
        d = self.dut
        d.sel_req_ready.value = 0
        d.sel_rsp_valid.value = 0
        d.sel_rsp_rdata.value = 0
        d.sel_rsp_poison.value = 0
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        d = self.dut
        lat = D.SPAD_RD_LAT
        while True:
            await FallingEdge(d.clk)
            now = self.clocks.cycle
            # The handshake of the next rising edge is cycle ``now``.
            ready = int(self.rng.random() < self.ready_prob)
            d.sel_req_ready.value = ready
            data, poison = self.rsp.pop(now, (None, 0))
            d.sel_rsp_valid.value = int(data is not None)
            d.sel_rsp_rdata.value = data if data is not None else 0
            d.sel_rsp_poison.value = poison
            await ReadOnly()
            if self.clocks.in_reset or not int(d.sel_req_valid.value) or not ready:
                continue
            word = int(d.sel_req_addr.value) % self.words
            if int(d.sel_req_write.value):
                mask = int(d.sel_req_wmask.value)
                wdata = int(d.sel_req_wdata.value).to_bytes(8, "little")
                for b in range(8):
                    if mask >> b & 1:
                        self.mem[8 * word + b] = wdata[b]
                self.writes.append((now, word, mask))
            else:
                raw = int.from_bytes(self.mem[8 * word:8 * word + 8].tobytes(), "little")
                self.rsp[now + lat] = (raw, int(word in self.poisoned))
                self.reads.append(now)
