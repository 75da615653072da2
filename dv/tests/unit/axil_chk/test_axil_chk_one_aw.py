"""nh_axil_chk stops the simulation with a_one_aw when a second AW is accepted
while a write is open."""

import cocotb
from cocotb.regression import SimFailure

from axil_port import AxilPort

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axil_chk.a_one_aw:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await AxilPort.started()
    await port.cycle(awvalid=1, awaddr=0x020)
    await port.cycle(awaddr=0x024)
    await port.cycle(awvalid=0)
    await port.idle(8)
