"""Register accesses on the first clk_reg edges after the release of both
resets.

Both resets are asserted together (24 core cycles, then 6 register cycles,
clocks running) and released together, at a chosen point after a clk_reg
rising edge (edge 0), as the integration page asks of an SoC ("Resets": no
wait after the release is stated). A manager may first drive VALID high at
a rising edge after ARESETn is high (AMBA AXI, "Reset"): edge 1, so that
edge 2 is the earliest edge that samples it. For each first edge 2..8, an
access is started with its VALID first sampled at that edge, held until its
handshake:

* a read of ID (AR), expected 0x4E484E50 with OKAY;
* a write (AW and W together) of a random value to RING1_BASE_LO, then a
  read-back, expected the value under the register's writable mask with
  OKAY on both.

at register clock periods from 0.5 to 8 core periods and at three release
points within the register period (and a random phase of clk_reg against
clk per ratio). Per access (``NhAxilEdgeDriver``, which places VALID on the
chosen edge; cocotbext-axi's master cannot):

* every response arrives within a bound of register edges (a hang fails);
* the port's synchronous reset (``rst_reg`` of ``nh_npu_top``) is high as
  the edges 1 and 2 sample it and low from edge 3 on (common cells,
  ``nh_reset_sync``: release takes two edges), and ARREADY, AWREADY and
  WREADY are low at every edge that samples it high and at the edge after
  (integration, "AXI4-Lite subordinate": a register slice's ready output is
  low while its synchronous reset is asserted and in the cycle after it), so
  no handshake happens while the port is in reset;
* the address and data handshakes take place.

The bound AXI4-Lite checker (``nh_axil_chk``) is active from the release on
and allows VALID from then on; it checks the held VALID and payload.
Results are collected per check over all accesses and reported with the
first cases that fail.
"""

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from env.nh_axil_edge_driver import NhAxilEdgeDriver
from env.nh_base_test import NhBaseTest, ring_reg
from env.nh_clock_reset import CORE_PERIOD_PS
from model import nh_desc as D

CONFIGS = ("smallcell", )
SEED_REG_PORT_RESET = 0x29E5
RATIOS = (0.5, 0.8, 1.0, 1.6, 2.5, 4.0, 5.7, 8.0)
# Release points: fractions of the register period after edge 0.
RELEASE_POINTS = (0.1, 0.45, 0.85)
FIRST_EDGES = range(2, 9)
# Edges at which the port's reset synchronizer still holds the reset.
RESET_EDGES = (1, 2)
WRITE_REG = ring_reg(1, D.RING_BASE_LO)
WRITE_MASK = 0xFFFFFFC0
RESP_OKAY = 0
# Register edges an access may take from its first edge to its response,
# plus this many core periods expressed in register edges.
LIMIT_REG_EDGES = 64
LIMIT_CORE_CYCLES = 96
SHOWN = 6


@pyuvm.test()
class TestRegPortReset(NhBaseTest):
    """AR and AW/W accesses on each of the first clk_reg edges after reset."""

    SEED = SEED_REG_PORT_RESET
    CYCLE_LIMIT = 600_000

    async def body(self):
        dut = self.dut
        clocks = self.env.clocks
        self.regs.release_bus()
        self.fails = {}
        self.cases = 0
        for ratio in RATIOS:
            phase_ps = int(self.rng.integers(0, CORE_PERIOD_PS))
            await clocks.set_reg_ratio(ratio, phase_ps)
            limit = LIMIT_REG_EDGES + int(np.ceil(LIMIT_CORE_CYCLES / ratio))
            drv = NhAxilEdgeDriver(dut, limit)
            for point in RELEASE_POINTS:
                for first in FIRST_EDGES:
                    for kind in ("read", "write"):
                        await self.case(drv, ratio, point, first, kind)
            self.logger.info(f"register period {ratio} core periods (clk_reg phase {phase_ps} "
                             f"ps): {self.cases} accesses so far, failures "
                             f"{ {k: len(v) for k, v in self.fails.items()} }")
        for check, cases in self.fails.items():
            self.sb.expect(False, f"{check}: {len(cases)} of {self.cases} accesses, first "
                           f"{cases[:SHOWN]}")
        self.logger.info(f"{self.cases} accesses, {sum(map(len, self.fails.values()))} "
                         "failed checks")
        # Back to the normal agent and a normal bring-up.
        NhAxilEdgeDriver(dut).idle()
        self.regs.take_bus()
        await clocks.set_reg_ratio(self.CLOCK_RATIO, 0)
        await clocks.reset()
        self.resync_model()
        await self.wait_init()
        self.sb.expect(await self.regs.rd(D.REG_ID) == D.ID_VALUE, "ID after the last reset")

    def fail(self, check, case):
        self.fails.setdefault(check, []).append(case)

    async def reset_and_release(self, drv, point):
        dut = self.dut
        clocks = self.env.clocks
        clocks.in_reset = True
        drv.idle()
        dut.rst_n.value = 0
        dut.rst_reg_n.value = 0
        await ClockCycles(dut.clk, 24)
        await ClockCycles(dut.clk_reg, 6)
        await RisingEdge(dut.clk_reg)
        await Timer(max(1, int(point * clocks.reg_period_ps)), unit="ps")
        dut.rst_n.value = 1
        dut.rst_reg_n.value = 1
        clocks.in_reset = False

    async def case(self, drv, ratio, point, first, kind):
        self.cases += 1
        name = (ratio, point, first, kind)
        await self.reset_and_release(drv, point)
        if kind == "read":
            res = await drv.read(D.REG_ID, first)
            samples = list(drv.samples)
            handshakes = {"ar": res["ar"]}
            self.expect_response(name, res, "r", D.ID_VALUE)
        else:
            value = int(self.rng.integers(0, 1 << 32))
            res = await drv.write(WRITE_REG, value, first)
            samples = list(drv.samples)
            handshakes = {"aw": res["aw"], "w": res["w"]}
            if self.expect_response(name, res, "b", None):
                back = await drv.read(WRITE_REG, 1)
                samples += [(s[0] + res["b"], s[1]) for s in drv.samples]
                self.expect_response(name + ("read-back", ), back, "r", value & WRITE_MASK)
        self.check_reset_edges(name, samples, handshakes)

    def expect_response(self, name, res, channel, data):
        if res["resp"] is None:
            self.fail(f"no {channel.upper()} response within the bound", name)
            return False
        if res["resp"] != RESP_OKAY:
            self.fail(f"{channel.upper()} response not OKAY", name + (res["resp"], ))
            return False
        if data is not None and res["data"] != data:
            self.fail("read data differs", name + (hex(res["data"]), hex(data)))
            return False
        return True

    def check_reset_edges(self, name, samples, handshakes):
        in_reset = [edge for edge, v in samples if v["rst_reg"]]
        early = [edge for edge in RESET_EDGES if edge not in in_reset]
        late = [edge for edge in in_reset if edge not in RESET_EDGES]
        if early or late:
            self.fail("the port's reset is not held for exactly edges 1 and 2 after the "
                      "release", name + (in_reset, ))
        held = set(in_reset) | {edge + 1 for edge in in_reset}
        ready_high = [(edge, sig) for edge, v in samples if edge in held
                      for sig in ("s_axil_arready", "s_axil_awready", "s_axil_wready") if v[sig]]
        if ready_high:
            self.fail("a READY output high while the port is in reset or in the cycle after",
                      name + (ready_high[:4], ))
        for channel, edge in handshakes.items():
            if edge is None:
                self.fail(f"no {channel.upper()} handshake", name)
            elif edge in held:
                self.fail("a handshake while the port is in reset", name + (channel, edge))
