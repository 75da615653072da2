"""nh_axil_chk stops the simulation with a_b_after_aw_w when BVALID rises after
AW but before W."""

import cocotb
from cocotb.regression import SimFailure

from axil_port import AxilPort

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axil_chk.a_b_after_aw_w:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await AxilPort.started()
    await port.cycle(awvalid=1, awaddr=0x020)
    await port.cycle(awvalid=0, bvalid=1)
    await port.cycle(bvalid=0)
    await port.idle(8)
