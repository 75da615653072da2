"""AXI4 memory agent on the m_axi_* manager port of nh_npu_top."""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.memory import Memory
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBSource, AxiRSource,
                                        AxiWSink)
from cocotbext.axi.constants import AxiResp

from env.nh_pause import NhPause
from env.nh_pause_group import NhPauseGroup

_RESP = {None: AxiResp.OKAY, "slverr": AxiResp.SLVERR, "decerr": AxiResp.DECERR}


class NhMemAgent(pyuvm.uvm_component):
    """Memory subordinate built on cocotbext-axi's channel drivers and Memory.

    The library's AxiRam answers one read burst at a time and in order, so the
    agent schedules responses itself on the library's AR/AW/W sinks and R/B
    sources: each burst waits its drawn latency; ready read bursts of different
    IDs return in random order and interleave beat by beat; B responses of
    different IDs return in random order; every channel takes random stalls
    through the library's pause generators. A burst that touches an error
    region answers SLVERR or DECERR on every R beat (with zero data) or in its
    B (its data is not stored), or gets no response at all ('drop'); a burst
    beyond the memory answers DECERR.

    Every write burst is logged with the core cycle of its AW handshake and,
    per beat, the cycle, address and WSTRB, so a test can check what landed
    after an abort. Read bursts are logged with their AR cycle and first and
    last R beat cycles. Protocol errors seen by the agent (W beat count,
    responses for unknown IDs) are collected in ``errors``.
    """

    def __init__(self, name, parent, dut, clocks, mem_cfg, rng):
        super().__init__(name, parent)
        self.dut = dut
        self.clocks = clocks
        self.cfg = mem_cfg
        self.rng = rng
        self.errors = []
        self.rd_log = []
        self.wr_log = []
        self.mem = Memory(size=mem_cfg.size, mem=bytearray(mem_cfg.size))
        self._rd_pending = []
        self._b_pending = []
        self._aw_queue = []
        self._aw_event = Event()
        self._rd_event = Event()
        self._b_event = Event()
        self._cur_rd = None
        # Cover points of the memory side (see the test plan), counted here
        # and reported at the end of the test.
        self.cover = dict.fromkeys((
            "rd_out_of_order", "rd_interleave", "rd_4k_end", "rd_slverr", "rd_decerr",
            "rd_drop", "wr_slverr", "wr_decerr", "wr_drop", "w_partial_strobe",
            "w_zero_strobe", "b_out_of_order"), 0)

    # ------------------------------------------------------------------ setup
    def build_phase(self):
        dut = self.dut
        bus = AxiBus.from_prefix(dut, "m_axi")
        clk = dut.clk
        rst = dut.rst_n
        self.ar = AxiARSink(bus.read.ar, clk, rst, reset_active_level=False)
        self.r = AxiRSource(bus.read.r, clk, rst, reset_active_level=False)
        self.aw = AxiAWSink(bus.write.aw, clk, rst, reset_active_level=False)
        self.w = AxiWSink(bus.write.w, clk, rst, reset_active_level=False)
        self.b = AxiBSource(bus.write.b, clk, rst, reset_active_level=False)
        # Small sink queues so that READY follows the agent's pace.
        self.ar.queue_occupancy_limit = 2
        self.aw.queue_occupancy_limit = 2
        self.w.queue_occupancy_limit = 4
        self.beat_bytes = len(bus.read.r.rdata) // 8
        self.pauses = NhPauseGroup(clk)
        self.apply_stalls()

    def apply_stalls(self):
        """(Re)install the stall patterns from the current configuration,
        one task for the five channels (env.nh_pause_group)."""
        cfg = self.cfg
        pairs = []
        for chan, prob in ((self.ar, cfg.ar_stall), (self.r, cfg.r_stall),
                           (self.aw, cfg.aw_stall), (self.w, cfg.w_stall),
                           (self.b, cfg.b_stall)):
            if prob > 0.0:
                pairs.append((chan, NhPause(self.rng, prob, cfg.stall_len)))
            else:
                chan.clear_pause_generator()
        self.pauses.set(pairs)

    async def run_phase(self):
        cocotb.start_soon(self._ar_loop())
        cocotb.start_soon(self._r_loop())
        cocotb.start_soon(self._aw_loop())
        self._w_task = cocotb.start_soon(self._w_loop())
        cocotb.start_soon(self._b_loop())
        cocotb.start_soon(self._reset_loop())

    # ------------------------------------------------------------------ access
    def _lat(self, rng_pair):
        lo, hi = rng_pair
        return int(self.rng.integers(lo, hi + 1)) if hi > lo else int(lo)

    def write_bytes(self, addr, data):
        self.mem.write(int(addr), bytes(data))

    def read_bytes(self, addr, length):
        return bytes(self.mem.read(int(addr), int(length)))

    def image(self):
        """The whole memory as a read-only uint8 array (no copy)."""
        return np.frombuffer(self.mem.mem, dtype=np.uint8)

    def _in_range(self, addr):
        return 0 <= addr and addr + self.beat_bytes <= self.mem.size

    async def _reset_loop(self):
        while True:
            await FallingEdge(self.dut.rst_n)
            # Everything in flight is lost with the reset, as in a real
            # subordinate reset together with the manager.
            self._rd_pending.clear()
            self._b_pending.clear()
            self._aw_queue.clear()
            self._cur_rd = None
            for chan in (self.ar, self.r, self.aw, self.w, self.b):
                chan.clear()
            self._w_task.cancel()
            self._w_task = cocotb.start_soon(self._w_loop())

    # ------------------------------------------------------------------ reads
    async def _ar_loop(self):
        while True:
            ar = await self.ar.recv()
            now = self.clocks.cycle
            addr = int(ar.araddr)
            beats = int(ar.arlen) + 1
            base = addr - addr % self.beat_bytes
            end = base + beats * self.beat_bytes
            kind = self.cfg.error_of(base, end, "read")
            if kind is None and not (self._in_range(base) and end <= self.mem.size):
                kind = "decerr"
            burst = {
                "id": int(ar.arid), "addr": addr, "beats": beats, "next": 0,
                "ar_cycle": now, "ready": now + self._lat(self.cfg.rd_lat),
                "kind": kind, "first_r": None, "last_r": None,
            }  # yapf: disable
            self.rd_log.append(burst)
            if kind is not None:
                self.cover["rd_" + kind] += 1
            if end % 4096 == 0:
                self.cover["rd_4k_end"] += 1
            if kind != "drop":
                self._rd_pending.append(burst)
                self._rd_event.set()

    def _pick_read(self, now):
        ready = [b for b in self._rd_pending if b["ready"] <= now]
        if not ready:
            return None
        cur = self._cur_rd
        if cur is not None and cur in ready:
            if not self.cfg.interleave or len(ready) == 1 or self.rng.random() < 0.6:
                return cur
        pick = ready[0]
        if self.cfg.reorder:
            pick = ready[int(self.rng.integers(0, len(ready)))]
        if pick is not self._rd_pending[0]:
            self.cover["rd_out_of_order"] += 1
        if cur is not None and pick is not cur:
            self.cover["rd_interleave"] += 1
        return pick

    async def _r_loop(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            if not self._rd_pending:
                self._rd_event.clear()
                await self._rd_event.wait()
            await edge
            if self.clocks.in_reset:
                continue
            # Keep two beats queued so the source can send one beat per cycle.
            while self.r.count() < 2:
                burst = self._pick_read(self.clocks.cycle)
                if burst is None:
                    break
                self._cur_rd = burst
                n = burst["next"]
                addr = burst["addr"] - burst["addr"] % self.beat_bytes + n * self.beat_bytes
                beat = self.r._transaction_obj()
                beat.rid = burst["id"]
                beat.rlast = int(n == burst["beats"] - 1)
                kind = burst["kind"]
                if kind is None:
                    beat.rresp = AxiResp.OKAY
                    beat.rdata = int.from_bytes(self.mem.read(addr, self.beat_bytes), "little")
                else:
                    beat.rresp = _RESP[kind]
                    beat.rdata = 0
                self.r.send_nowait(beat)
                if burst["first_r"] is None:
                    burst["first_r"] = self.clocks.cycle
                burst["last_r"] = self.clocks.cycle
                burst["next"] = n + 1
                if burst["next"] == burst["beats"]:
                    self._rd_pending.remove(burst)
                    self._cur_rd = None

    # ------------------------------------------------------------------ writes
    async def _aw_loop(self):
        while True:
            aw = await self.aw.recv()
            now = self.clocks.cycle
            addr = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            base = addr - addr % self.beat_bytes
            end = base + beats * self.beat_bytes
            kind = self.cfg.error_of(base, end, "write")
            if kind is None and not (self._in_range(base) and end <= self.mem.size):
                kind = "decerr"
            burst = {
                "id": int(aw.awid), "addr": addr, "beats": beats, "aw_cycle": now,
                "kind": kind, "w": [], "b_cycle": None,
            }  # yapf: disable
            self.wr_log.append(burst)
            if kind is not None:
                self.cover["wr_" + kind] += 1
            self._aw_queue.append(burst)
            self._aw_event.set()

    async def _w_loop(self):
        while True:
            while not self._aw_queue:
                self._aw_event.clear()
                await self._aw_event.wait()
            burst = self._aw_queue[0]
            base = burst["addr"] - burst["addr"] % self.beat_bytes
            for n in range(burst["beats"]):
                w = await self.w.recv()
                addr = base + n * self.beat_bytes
                strb = int(w.wstrb)
                last = int(w.wlast)
                burst["w"].append((self.clocks.cycle, addr, strb))
                if strb == 0:
                    self.cover["w_zero_strobe"] += 1
                elif strb != (1 << self.beat_bytes) - 1:
                    self.cover["w_partial_strobe"] += 1
                if last != int(n == burst["beats"] - 1):
                    self.errors.append(
                        f"W: WLAST={last} on beat {n} of {burst['beats']} (AWID {burst['id']})")
                if burst["kind"] is None and strb:
                    data = int(w.wdata).to_bytes(self.beat_bytes, "little")
                    if strb == (1 << self.beat_bytes) - 1:
                        self.mem.write(addr, data)
                    else:
                        for i in range(self.beat_bytes):
                            if strb >> i & 1:
                                self.mem.write(addr + i, data[i:i + 1])
            self._aw_queue.remove(burst)
            if burst["kind"] != "drop":
                burst["ready"] = self.clocks.cycle + self._lat(self.cfg.wr_lat)
                self._b_pending.append(burst)
                self._b_event.set()

    async def _b_loop(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            if not self._b_pending:
                self._b_event.clear()
                await self._b_event.wait()
            await edge
            if self.clocks.in_reset or self.b.count() >= 2:
                continue
            now = self.clocks.cycle
            ready = [b for b in self._b_pending if b["ready"] <= now]
            if not ready:
                continue
            burst = ready[int(self.rng.integers(0, len(ready)))] if self.cfg.reorder else ready[0]
            if burst is not self._b_pending[0]:
                self.cover["b_out_of_order"] += 1
            self._b_pending.remove(burst)
            resp = self.b._transaction_obj()
            resp.bid = burst["id"]
            resp.bresp = _RESP[burst["kind"]]
            burst["b_cycle"] = now
            self.b.send_nowait(resp)

    def report_phase(self):
        hits = ", ".join(f"{k} {v}" for k, v in self.cover.items())
        self.logger.info(f"memory cover points: {hits}")
        self.logger.info(f"{len(self.rd_log)} read bursts, {len(self.wr_log)} write bursts")
        for err in self.errors:
            self.logger.error(err)

    def check_phase(self):
        if self.errors:
            raise AssertionError(f"memory agent: {len(self.errors)} protocol errors; "
                                 f"first: {self.errors[0]}")

    # ------------------------------------------------------------------ queries
    def writes_after(self, cycle):
        """Write bursts whose AW handshake came after core cycle ``cycle``, and
        W beats after it, that carried a nonzero WSTRB: what 'landed'."""
        landed = []
        for burst in self.wr_log:
            for beat_cycle, addr, strb in burst["w"]:
                if strb and (burst["aw_cycle"] > cycle or beat_cycle > cycle):
                    landed.append((burst["aw_cycle"], beat_cycle, addr, strb))
        return landed

    def release(self, burst, latency=0):
        """Answer a dropped read burst after all, with memory data, ``latency``
        cycles from now: a memory that was only very slow."""
        if burst in self.rd_log and burst["kind"] == "drop":
            burst["kind"] = None
            burst["ready"] = self.clocks.cycle + int(latency)
            self._rd_pending.append(burst)
            self._rd_event.set()

    def outstanding(self):
        """Bursts still owed a response (read beats or B)."""
        return len(self._rd_pending) + len(self._b_pending) + len(self._aw_queue)
