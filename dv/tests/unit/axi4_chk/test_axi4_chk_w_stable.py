"""nh_axi4_chk stops the simulation with a_w_stable when WVALID falls before WREADY."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_w_stable:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.cycle(wready=0, wvalid=1, wdata=5, wlast=1)
    await port.cycle(wvalid=0)
    await port.idle(8)
