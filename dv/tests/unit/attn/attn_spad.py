"""Scratchpad lane stub of the attention sequencer unit testbench: the
``att_req_*`` / ``att_rsp_*`` lane (Unit interfaces, "Scratchpad client
ports")."""

import numpy as np

from model import nh_desc as D


class AttnSpad:
    """Byte image of the scratchpad behind the sequencer's lane.

    ``grant`` is drawn per cycle with probability ``ready_prob`` (the bank
    arbiter's back-pressure); a granted read returns exactly
    ``NH_SPAD_RD_LAT`` cycles later, with ``poison`` for word addresses in
    ``poisoned``. ``writes`` logs (cycle, word, data, mask) of every granted
    write, ``reads`` (cycle, word) of every granted read.
    """

    def __init__(self, size_bytes, rng, ready_prob=0.7):
        self.mem = np.zeros(size_bytes, dtype=np.uint8)
        self.words = size_bytes // 8
        self.rng = rng
        self.ready_prob = ready_prob
        self.poisoned = set()
        self.writes = []
        self.reads = []
        self.rsp = {}

    def write_bytes(self, addr, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        idx = (addr + np.arange(data.size)) % self.mem.size
        self.mem[idx] = data

    def read_bytes(self, addr, n):
        idx = (addr + np.arange(n)) % self.mem.size
        return self.mem[idx].tobytes()

    def word(self, waddr):
        return int.from_bytes(self.mem[8 * waddr:8 * waddr + 8].tobytes(), "little")

    def drive(self, now):
        """(ready, rsp_valid, rsp_data, rsp_poison) for cycle ``now``."""
        ready = int(self.rng.random() < self.ready_prob)
        data, poison = self.rsp.pop(now, (None, 0))
        return ready, int(data is not None), data or 0, poison

    def request(self, now, write, waddr, wdata, wmask):
        waddr %= self.words
        if write:
            raw = wdata.to_bytes(8, "little")
            for b in range(8):
                if wmask >> b & 1:
                    self.mem[8 * waddr + b] = raw[b]
            self.writes.append((now, waddr, wdata, wmask))
        else:
            self.rsp[now + D.SPAD_RD_LAT] = (self.word(waddr), int(waddr in self.poisoned))
            self.reads.append((now, waddr))
