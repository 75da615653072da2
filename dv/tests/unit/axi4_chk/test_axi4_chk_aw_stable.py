"""nh_axi4_chk stops the simulation with a_aw_stable when AWADDR changes while
AWVALID waits for AWREADY."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_aw_stable:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.cycle(awready=0, awvalid=1, awid=0, awaddr=0x1000, awlen=0)
    await port.cycle(awaddr=0x1000 + port.beat)
    await port.idle(8)
