"""Issue-port traffic that nh_eng_port_chk must accept on both ports:
cmd_ready held for several cycles until an offer is taken, cmd_ready
falling in the cycle after a take, a port whose ready is low until it
raises it, cmd_ready falling while abort_req is high, an offer held while
cmd_ready is low, and a reset with cmd_ready high."""

import cocotb

from port_drive import PortDrive

CONFIGS = ("smallcell",)


@cocotb.test()
async def legal_traffic(dut):
    port = await PortDrive.started()
    # Port 0 ready, waits three cycles, takes an offer, then drops ready.
    await port.cycle(cmd_ready=0b01)
    await port.idle(3)
    await port.cycle(cmd_valid=0b01)
    await port.cycle(cmd_valid=0b00, cmd_ready=0b00)
    await port.idle(2)
    # Port 1 offered while not ready: the offer waits, ready rises, taken.
    await port.cycle(cmd_valid=0b10)
    await port.idle(2)
    await port.cycle(cmd_ready=0b10)
    await port.cycle(cmd_valid=0b00, cmd_ready=0b00)
    # Both ready; an abort: ready falls while abort_req is high.
    await port.cycle(cmd_ready=0b11)
    await port.idle(2)
    await port.cycle(abort_req=1)
    await port.cycle(cmd_ready=0b00)
    await port.idle(2)
    await port.cycle(abort_req=0)
    await port.cycle(cmd_ready=0b11)
    await port.idle(2)
    # Reset with ready high: ready may fall during it.
    await port.cycle(rst=1)
    await port.cycle(cmd_ready=0b00)
    await port.idle(3)
    await port.cycle(rst=0)
    await port.idle(4)
