"""nh_axil_chk stops the simulation with a_rresp_code when a read is answered
DECERR."""

import cocotb
from cocotb.regression import SimFailure

from axil_port import AxilPort

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axil_chk.a_rresp_code:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await AxilPort.started()
    await port.read(0x000, 0, resp=3)
    await port.idle(8)
