"""nh_eng_port_chk stops the simulation with a_ready_held when port 1 lowers
cmd_ready without a command taken and without abort_req."""

import cocotb
from cocotb.regression import SimFailure

from port_drive import PortDrive

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_eng_port_chk.g_port[1].a_ready_held:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await PortDrive.started()
    await port.cycle(cmd_ready=0b11)
    await port.idle(2)
    await port.cycle(cmd_ready=0b01)
    await port.idle(8)
