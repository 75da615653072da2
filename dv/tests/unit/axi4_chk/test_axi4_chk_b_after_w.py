"""nh_axi4_chk stops the simulation with a_b_after_w when B comes before the burst's last W beat."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_b_after_w:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.aw(0, 0x1000, 2)
    await port.cycle(wvalid=1, wdata=0, wlast=0)
    await port.cycle(wvalid=0)
    await port.b(0)
    await port.idle(8)
