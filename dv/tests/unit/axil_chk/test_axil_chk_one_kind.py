"""nh_axil_chk stops the simulation with a_one_kind when a read and a write are
accepted in the same cycle."""

import cocotb
from cocotb.regression import SimFailure

from axil_port import AxilPort

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axil_chk.a_one_kind:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await AxilPort.started()
    await port.cycle(awvalid=1, awaddr=0x020, arvalid=1, araddr=0x000)
    await port.cycle(awvalid=0, arvalid=0)
    await port.idle(8)
