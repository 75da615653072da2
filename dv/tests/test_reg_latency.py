"""Register access latency at the AXI4-Lite port.

The register map ("Access rules") and the register unit page ("Latency of
one access") count the cycles of one access from the registers on its
path: behind the port's register slices, two ``clk_reg`` edges launch the
request and flip its toggle, the core side takes seven core cycles (two or
three ``clk_reg`` cycles with the register clock at 100 MHz and the core
clock at 400 MHz, by the phase of the two clocks), three edges bring the
acknowledge back and one sets RVALID or BVALID; the input and the output
slice add one ``clk_reg`` cycle each. So at the port a read takes 10 or 11
``clk_reg`` cycles from its AR handshake to RVALID, and a write as many
from its last AW or W handshake to BVALID.

The test runs at that clock ratio with no stalls on the port and issues 32
reads of the ID register and 32 writes of INJ_ADDR (no injection is armed,
so the value has no effect), each started after a different number of core
cycles so that the phase of the access against the core clock changes. It
samples the port's own signals at every ``clk_reg`` edge and checks every
latency against the count above, the read data against the model's ID value
and every response OKAY.
"""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi.constants import AxiResp

from env.nh_base_test import NhBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_REG_LATENCY = 0x1A7E
ACCESSES = 32
# The register unit page's count at 100 MHz against 400 MHz, plus the two
# register slices of the port.
LAT_MIN = 10
LAT_MAX = 11
# An answer later than this is a hang, not a slow access.
LAT_GIVE_UP = 64


@pyuvm.test()
class TestRegLatency(NhBaseTest):
    """AR to RVALID and last AW/W to BVALID at the s_axil port."""

    SEED = SEED_REG_LATENCY
    CYCLE_LIMIT = 60_000
    CLOCK_RATIO = 4.0
    REG_STALL = 0.0

    async def measure(self, start, done):
        """clk_reg cycles from the last edge at which start() is true to the
        first edge after it at which done() is true."""
        dut = self.dut
        count = None
        for _ in range(4 * LAT_GIVE_UP):
            await RisingEdge(dut.clk_reg)
            await ReadOnly()
            if start():
                count = 0
            elif count is not None:
                count += 1
                if done():
                    return count
                if count > LAT_GIVE_UP:
                    break
        return None

    async def body(self):
        dut = self.dut
        val = lambda sig: int(sig.value)  # noqa: E731
        ar = lambda: val(dut.s_axil_arvalid) and val(dut.s_axil_arready)  # noqa: E731
        aw_w = lambda: ((val(dut.s_axil_awvalid) and val(dut.s_axil_awready))  # noqa: E731
                        or (val(dut.s_axil_wvalid) and val(dut.s_axil_wready)))
        reads, writes = [], []
        for i in range(ACCESSES):
            task = cocotb.start_soon(self.regs.read(D.REG_ID))
            lat = await self.measure(ar, lambda: val(dut.s_axil_rvalid))
            data, resp = await task
            reads.append(lat)
            self.sb.expect(data == D.ID_VALUE, f"read {i}: ID 0x{data:08X}")
            self.sb.expect(resp == AxiResp.OKAY, f"read {i}: response {resp}")
            self.sb.expect(lat is not None and LAT_MIN <= lat <= LAT_MAX,
                           f"read {i}: {lat} clk_reg cycles from AR to RVALID, "
                           f"expected {LAT_MIN} to {LAT_MAX}")
            await self.cycles(1 + i % 7)
            task = cocotb.start_soon(self.regs.write(D.REG_INJ_ADDR, 8 * i))
            lat = await self.measure(aw_w, lambda: val(dut.s_axil_bvalid))
            resp = await task
            writes.append(lat)
            self.sb.expect(resp == AxiResp.OKAY, f"write {i}: response {resp}")
            self.sb.expect(lat is not None and LAT_MIN <= lat <= LAT_MAX,
                           f"write {i}: {lat} clk_reg cycles from the last AW/W to "
                           f"BVALID, expected {LAT_MIN} to {LAT_MAX}")
            await self.cycles(1 + (3 * i) % 5)
        self.logger.info(f"read latencies (clk_reg cycles): {reads}")
        self.logger.info(f"write latencies (clk_reg cycles): {writes}")
