"""Base test of the scratchpad unit testbench: clock, reset with random
initial state, the init sweep, the test's body, a drain and the scoreboard's
final checks."""

import cocotb
import numpy as np
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from spad_env import SpadEnv
from spad_params import PRIO_RESET, SpadParams
from spad_req import SpadReq

PERIOD_PS = 2500


class SpadBaseTest(pyuvm.uvm_test):
    """A test sets SEED and CYCLE_LIMIT and writes ``body``; ``self.rng`` is
    its numpy Generator. Its methods queue requests on lanes and wait for the
    lanes to empty."""

    SEED = 1
    CYCLE_LIMIT = 200_000

    def build_phase(self):
        self.dut = cocotb.top
        self.p = SpadParams.from_env()
        self.rng = np.random.default_rng(self.SEED)
        self.env = SpadEnv("env", self, self.dut, self.p)

    @property
    def sb(self):
        return self.env.sb

    def cycle(self):
        return int(cocotb.utils.get_sim_time("ps")) // PERIOD_PS

    async def reset(self, cycles=5):
        self.dut.rst.value = 1
        self.dut.spad_prio.value = self.p.prio_word(PRIO_RESET)
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.reset_release_cycle = self.cycle()

    async def wait_init(self):
        limit = self.p.rows + 100
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if int(self.dut.spad_init_done.value):
                return
        raise AssertionError(f"spad_init_done not high {limit} cycles after reset")

    async def run_phase(self):
        self.raise_objection()
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start())
        self.env.start()
        cocotb.start_soon(self._late_events())
        await self.reset()
        await self.start_body()
        await self.body()
        await self.drain()
        self.sb.final_check(len(self.env.ctrl.inj_done_cycles))
        self.logger.info(f"{self.sb.reads_checked} reads checked, "
                         f"{len(self.sb.events_seen)} events, {self.cycle()} cycles")
        assert not self.sb.errors, f"{len(self.sb.errors)} errors, first: {self.sb.errors[0]}"
        self.drop_objection()

    async def start_body(self):
        await self.wait_init()

    async def _late_events(self):
        while True:
            await ClockCycles(self.dut.clk, 50)
            self.sb.check_late(self.cycle())
            assert self.cycle() < self.CYCLE_LIMIT, f"cycle limit {self.CYCLE_LIMIT} reached"

    async def body(self):
        raise NotImplementedError

    # ------------------------------------------------------------ steps
    def push(self, client, lane, req):
        self.env.clients[client].push(lane, req)

    def read(self, client, lane, addr, gap=0):
        self.push(client, lane, SpadReq(False, addr, gap=gap))

    def write(self, client, lane, addr, data, mask=0xFF, gap=0):
        self.push(client, lane, SpadReq(True, addr, data, mask, gap=gap))

    async def wait_idle(self, extra=0):
        """Wait until every queued request was granted, then ``extra``
        cycles."""
        while not self.env.idle():
            await RisingEdge(self.dut.clk)
        if extra:
            await ClockCycles(self.dut.clk, extra)

    async def drain(self):
        await self.wait_idle(extra=40)

    def rand_word(self):
        return int(self.rng.integers(0, 1 << 63)) | (int(self.rng.integers(0, 2)) << 63)

    def addr_in_bank(self, bank, row):
        return self.p.addr_of(bank, row)
