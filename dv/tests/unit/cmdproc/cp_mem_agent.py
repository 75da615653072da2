"""Agent of the command processor memory port (Command processor memory
port), in the role of the DMA and the memory behind it: a byte-addressed
memory image, ``cp_rd_ready`` and ``cp_wr_ready`` from flops with random
back-pressure, R beats after a random latency with random gaps (no
back-pressure on R), B responses after a random latency, and error regions
that answer SLVERR. Every accepted request is answered, also while
``abort_req`` is high, as the port's specification requires of the DMA;
optionally a request accepted shortly before an abort is dropped, as a DMA
that had not yet issued it on AR or AW may do."""

from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from model import nh_desc as D

SLVERR = D.RESP_SLVERR
OKAY = D.RESP_OKAY


class CpMemAgent(pyuvm.uvm_component):
    """Reads and writes are logged as dictionaries in ``reads`` and
    ``writes`` (cycle stamps of the request, the acceptance, the beats or the
    B response, the response codes)."""

    def __init__(self, name, parent, dut, params, clocks, rng, size=1 << 20):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params
        self.clocks = clocks
        self.rng = rng
        self.mem = bytearray(size)
        self.rd_lat = (6, 30)
        self.wr_lat = (4, 24)
        self.rd_ready_prob = 0.7
        self.wr_ready_prob = 0.7
        self.beat_gap_prob = 0.2
        # (lo, hi, side, beat) regions: a burst whose span touches [lo, hi)
        # answers SLVERR on beat ``beat`` (None: every beat; -1: last beat).
        self.errors = []
        # Drop a request accepted within this many cycles before abort_req
        # rises (0: never drop).
        self.drop_window = 0
        self.reads = []
        self.writes = []
        self.dropped = []
        self.violations = []
        self._rd_beats = deque()  # (cycle, data, last, resp, record)
        self._wr_resps = deque()  # (cycle, resp, record)
        self._rd_ready = 0
        self._wr_ready = 0
        self._rd_valid_since = None
        self._wr_valid_since = None
        self.abort_seen = False
        dut.cp_rd_ready.value = 0
        dut.cp_rd_data_valid.value = 0
        dut.cp_rd_data.value = 0
        dut.cp_rd_data_last.value = 0
        dut.cp_rd_data_resp.value = 0
        dut.cp_wr_ready.value = 0
        dut.cp_wr_resp_valid.value = 0
        dut.cp_wr_resp.value = 0

    def start(self):
        cocotb.start_soon(self._run())

    # ---------------------------------------------------------------- memory
    def write(self, addr, data):
        self.mem[addr:addr + len(data)] = bytes(data)

    def read(self, addr, length):
        return bytes(self.mem[addr:addr + length])

    def outstanding(self):
        """Accepted requests not yet fully answered (the DMA holds the
        quiesced of its channels low while any is outstanding)."""
        return len(self._rd_beats) + len(self._wr_resps)

    def _error(self, lo, hi, side):
        for e_lo, e_hi, e_side, beat in self.errors:
            if e_side in (side, "both") and lo < e_hi and e_lo < hi:
                return True, beat
        return False, None

    # ---------------------------------------------------------------- loop
    def _accept_read(self, cycle):
        addr = int(self.dut.cp_rd_addr.value)
        beats = int(self.dut.cp_rd_len.value) + 1
        rec = dict(valid=self._rd_valid_since, acc=cycle, addr=addr, beats=beats, data=[],
                   resp=[], last_cycle=None, dropped=False)
        self.reads.append(rec)
        err, err_beat = self._error(addr, addr + beats * self.p.beat, "read")
        t = cycle + int(self.rng.integers(self.rd_lat[0], self.rd_lat[1] + 1))
        if self._rd_beats:
            t = max(t, self._rd_beats[-1][0] + 1)
        for i in range(beats):
            while self.rng.random() < self.beat_gap_prob:
                t += 1
            a = addr + i * self.p.beat
            data = int.from_bytes(self.mem[a:a + self.p.beat], "little")
            bad = err and (err_beat is None or err_beat == i or (err_beat == -1 and i == beats - 1))
            self._rd_beats.append((t, data, i == beats - 1, SLVERR if bad else OKAY, rec))
            t += 1

    def _accept_write(self, cycle):
        addr = int(self.dut.cp_wr_addr.value)
        beats = int(self.dut.cp_wr_len.value) + 1
        data = int(self.dut.cp_wr_data.value)
        strb = int(self.dut.cp_wr_strb.value)
        rec = dict(valid=self._wr_valid_since, acc=cycle, addr=addr, beats=beats, data=data,
                   strb=strb, b_cycle=None, resp=None)
        self.writes.append(rec)
        err, _ = self._error(addr, addr + beats * self.p.beat, "write")
        if not err:
            nbytes = 2 * self.p.beat
            raw = data.to_bytes(nbytes, "little")
            for i in range(beats * self.p.beat):
                if (strb >> i) & 1:
                    self.mem[addr + i] = raw[i]
        t = cycle + int(self.rng.integers(self.wr_lat[0], self.wr_lat[1] + 1))
        self._wr_resps.append((t, SLVERR if err else OKAY, rec))

    def _on_abort(self, cycle):
        """A request accepted within ``drop_window`` cycles is dropped."""
        if not self.drop_window:
            return
        if self._rd_beats:
            rec = self._rd_beats[0][4]
            if not rec["data"] and cycle - rec["acc"] <= self.drop_window:
                rec["dropped"] = True
                self.dropped.append(("read", rec))
                self._rd_beats.clear()
        if self._wr_resps:
            rec = self._wr_resps[0][2]
            if cycle - rec["acc"] <= self.drop_window:
                self.dropped.append(("write", rec))
                self._wr_resps.clear()

    async def _run(self):
        dut = self.dut
        beat_out = None
        b_out = None
        while True:
            await RisingEdge(dut.clk)
            dut.cp_rd_ready.value = self._rd_ready
            dut.cp_wr_ready.value = self._wr_ready
            if beat_out is not None:
                dut.cp_rd_data_valid.value = 1
                dut.cp_rd_data.value = beat_out[1]
                dut.cp_rd_data_last.value = int(beat_out[2])
                dut.cp_rd_data_resp.value = beat_out[3]
            else:
                dut.cp_rd_data_valid.value = 0
            if b_out is not None:
                dut.cp_wr_resp_valid.value = 1
                dut.cp_wr_resp.value = b_out[1]
            else:
                dut.cp_wr_resp_valid.value = 0
            await FallingEdge(dut.clk)
            cycle = self.clocks.cycle
            if self.clocks.in_reset:
                self._rd_beats.clear()
                self._wr_resps.clear()
                beat_out = b_out = None
                self._rd_ready = self._wr_ready = 0
                continue
            if beat_out is not None:
                rec = beat_out[4]
                rec["data"].append(beat_out[1])
                rec["resp"].append(beat_out[3])
                if beat_out[2]:
                    rec["last_cycle"] = cycle
            if b_out is not None:
                b_out[2]["b_cycle"] = cycle
                b_out[2]["resp"] = b_out[1]
            abort = int(dut.abort_req.value)
            if abort and not self.abort_seen:
                self._on_abort(cycle)
            self.abort_seen = bool(abort)
            rd_valid = int(dut.cp_rd_valid.value)
            wr_valid = int(dut.cp_wr_valid.value)
            if rd_valid and self._rd_valid_since is None:
                self._rd_valid_since = cycle
            if wr_valid and self._wr_valid_since is None:
                self._wr_valid_since = cycle
            if rd_valid and self._rd_ready:
                self._accept_read(cycle)
                self._rd_valid_since = None
            elif not rd_valid:
                self._rd_valid_since = None
            if wr_valid and self._wr_ready:
                self._accept_write(cycle)
                self._wr_valid_since = None
            elif not wr_valid:
                self._wr_valid_since = None
            # Next cycle's outputs.
            beat_out = None
            if self._rd_beats and self._rd_beats[0][0] <= cycle + 1:
                beat_out = self._rd_beats.popleft()
            b_out = None
            if self._wr_resps and self._wr_resps[0][0] <= cycle + 1:
                b_out = self._wr_resps.popleft()
            self._rd_ready = int(self.rng.random() < self.rd_ready_prob)
            self._wr_ready = int(self.rng.random() < self.wr_ready_prob)
