"""Base test of the DMA unit testbench: clock and reset from random initial
state, the scratchpad init sweep, random memory contents, the test's body,
then the checks of every descriptor's completion, the fault events, the AXI
bursts against the burst split rule, the memory image and the scratchpad
image against the reference model."""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from dma_clock import DmaClock
from dma_env import DmaEnv
from dma_params import DmaParams
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D


class DmaBaseTest(pyuvm.uvm_test):
    """A test sets SEED, CYCLE_LIMIT, AXI_TIMEOUT, overrides ``mem_config``
    and writes ``body``; ``self.rng`` is its numpy Generator. Descriptors go
    through ``submit`` (model first, then the engine port)."""

    SEED = 1
    CYCLE_LIMIT = 300_000
    AXI_TIMEOUT = 20_000
    MEM_SIZE = 4 << 20
    CHECK_BURSTS = True

    def mem_config(self):
        return NhMemConfig.stressed(size=self.MEM_SIZE)

    def build_phase(self):
        self.dut = cocotb.top
        self.p = DmaParams.from_env()
        self.rng = np.random.default_rng(self.SEED)
        self.clocks = DmaClock(self.dut)
        self.mem_cfg = self.mem_config()
        self.env = DmaEnv("env", self, self.dut, self.p, self.clocks, self.mem_cfg, self.rng)

    @property
    def sb(self):
        return self.env.sb

    def init_inputs(self):
        d = self.dut
        d.axi_timeout.value = self.AXI_TIMEOUT
        d.scrub_en.value = 0
        d.inj_arm.value = 0
        d.inj_double.value = 0
        d.inj_bit0.value = 0
        d.inj_bit1.value = 0
        d.inj_addr.value = 0

    async def run_phase(self):
        self.raise_objection()
        self.init_inputs()
        self.clocks.start()
        self.env.start()
        await self.clocks.reset()
        for _ in range(self.p.spad_words // self.p.banks + 200):
            await FallingEdge(self.dut.clk)
            if int(self.dut.spad_init_done.value):
                break
        assert int(self.dut.spad_init_done.value), "spad_init_done not reached"
        image = self.rng.integers(0, 256, size=self.MEM_SIZE, dtype=np.uint8)
        self.sb.mem[:] = image
        self.env.mem.mem.mem[:] = image.tobytes()
        await self.body()
        await self.final_checks()
        assert not self.sb.errors, f"{len(self.sb.errors)} errors, first: {self.sb.errors[0]}"
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    # ------------------------------------------------------------ steps
    def cycle(self):
        return self.clocks.cycle

    def mem_alloc(self, nbytes, align=64):
        """A fresh memory region of ``nbytes`` (bump allocator)."""
        if not hasattr(self, "_mem_next"):
            self._mem_next = 0x1000
        base = self._mem_next + (-self._mem_next) % align
        self._mem_next = base + nbytes + 64
        assert self._mem_next < self.MEM_SIZE, "test memory exhausted"
        return base

    def spad_alloc(self, nbytes, align=8):
        """A fresh scratchpad region; wraps to 0 at the end of the
        scratchpad (a test that wraps must not need the old contents)."""
        if not hasattr(self, "_spad_next"):
            self._spad_next = 0
        base = self._spad_next + (-self._spad_next) % align
        if base + nbytes > self.p.spad_bytes:
            base = 0
        self._spad_next = base + nbytes + 16
        return base

    def submit(self, desc, poison_word=None):
        res = self.sb.submit(desc, poison_word)
        self.env.eng.push(D.decode(desc)["chan"], desc, res)
        return res

    async def wait_done(self, limit=None):
        limit = limit or self.CYCLE_LIMIT
        start = self.cycle()
        while not self.env.eng.idle():
            await RisingEdge(self.dut.clk)
            if self.cycle() - start > limit:
                self.sb.error(f"commands not complete after {limit} cycles: outstanding "
                              f"{self.env.eng.outstanding}, queued "
                              f"{[len(q) for q in self.env.eng.queues]}")
                self.env.eng.flush()
                return False
        await ClockCycles(self.dut.clk, 4)
        return True

    async def spad_fill(self, lo, hi):
        """Random scratchpad contents in [lo, hi) (word-rounded), in the model
        and in the DUT."""
        lo, hi = lo - lo % 8, hi + (-hi) % 8
        n = hi - lo
        idx = (lo + np.arange(n)) % self.p.spad_bytes
        self.sb.spad[idx] = self.rng.integers(0, 256, size=n, dtype=np.uint8)
        self.sb.spad_undet[idx] = False
        await self.env.spad.load(self.sb.spad, lo, hi)

    def mem_image(self):
        return np.frombuffer(bytes(self.env.mem.mem.mem), dtype=np.uint8)

    def channel_bursts(self):
        ar = [a for a in self.env.axi.ar if a[2] != self.p.cp_rd_id]
        aw = [a for a in self.env.axi.aw if a[2] != self.p.cp_wr_id]
        return ar, aw

    async def check_spad(self):
        for lo, hi in self.sb.merged_regions():
            if hi - lo > self.p.spad_bytes:
                lo, hi = 0, self.p.spad_bytes
            data, poison = await self.env.spad.dump(lo, hi)
            self.sb.check_spad_region(lo, data, poison)

    async def final_checks(self):
        await self.wait_done()
        await ClockCycles(self.dut.clk, 20)
        self.sb.check_completions()
        if self.CHECK_BURSTS:
            self.sb.check_bursts(*self.channel_bursts())
        self.sb.check_mem(self.mem_image())
        await self.check_spad()
        axi = self.env.axi
        counts = {"axi_rd_beat": len(axi.r), "axi_wr_beat": len(axi.w),
                  "axi_ar_stall": axi.ar_stall_cycles}
        if axi.perf != counts:
            self.sb.error(f"performance pulses {axi.perf}, bus events {counts}")
        self.logger.info(f"{self.sb.completed_count} descriptors completed, "
                         f"{len(self.env.axi.ar)} AR, {len(self.env.axi.aw)} AW, "
                         f"{len(self.env.axi.w)} W beats, {len(self.sb.faults_seen)} faults, "
                         f"{self.cycle()} cycles")
