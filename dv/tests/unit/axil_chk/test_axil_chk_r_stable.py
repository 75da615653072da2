"""nh_axil_chk stops the simulation with a_r_stable when RDATA changes while
RVALID waits for RREADY."""

import cocotb
from cocotb.regression import SimFailure

from axil_port import AxilPort

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axil_chk.a_r_stable:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await AxilPort.started()
    await port.cycle(arvalid=1, araddr=0x000)
    await port.cycle(arvalid=0, rvalid=1, rdata=1, rready=0)
    await port.cycle(rdata=2)
    await port.idle(8)
