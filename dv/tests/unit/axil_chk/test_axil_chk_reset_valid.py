"""nh_axil_chk stops the simulation with a_reset_valid_low when BVALID stays
high through a reset."""

import cocotb
from cocotb.regression import SimFailure

from axil_port import AxilPort

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axil_chk.a_reset_valid_low:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await AxilPort.started()
    await port.cycle(awvalid=1, awaddr=0x020, wvalid=1)
    await port.cycle(awvalid=0, wvalid=0, bvalid=1, bready=0)
    await port.cycle(rst_n=0)
    await port.cycle()
    await port.cycle()
    await port.cycle()
    await port.idle(8)
