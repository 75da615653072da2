"""nh_axi4_chk stops the simulation with a_reset_valid_low when ARVALID stays
high through a reset."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_reset_valid_low:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.cycle(rst_n=0, arvalid=1, arid=0, araddr=0x1000, arlen=0)
    await port.cycle()
    await port.cycle()
    await port.cycle()
    await port.idle(8)
