"""Legal AXI4-Lite traffic that nh_axil_chk must accept: writes with AW
first, W first and both together, reads, OKAY and SLVERR responses, every
channel held by back-pressure with a stable payload, a read right after a
write's B and a write right after a read's R, and a reset in the middle of
an access with BVALID and RVALID low."""

import cocotb

from axil_port import SLVERR, AxilPort

CONFIGS = ("smallcell",)


@cocotb.test()
async def legal_traffic(dut):
    port = await AxilPort.started()
    await port.write(0x020, 1, "aw_first")
    await port.write(0x024, 2, "w_first")
    await port.write(0x028, 3, "together", resp=SLVERR)
    await port.read(0x000, 0x4E484E50)
    await port.read(0x018, 0, resp=SLVERR)
    # Back-pressure on every channel, payloads held.
    await port.cycle(awvalid=1, awaddr=0x080, awready=0)
    await port.cycle()
    await port.cycle(awready=1)
    await port.cycle(awvalid=0, wvalid=1, wdata=0x3, wready=0)
    await port.cycle(wready=1)
    await port.cycle(wvalid=0, bvalid=1, bresp=0, bready=0)
    await port.cycle(bready=1)
    await port.cycle(bvalid=0, arvalid=1, araddr=0x084, arready=0)
    await port.cycle(arready=1)
    await port.cycle(arvalid=0, rvalid=1, rdata=0x3, rready=0)
    await port.cycle()
    await port.cycle(rready=1)
    await port.cycle(rvalid=0)
    # Reset with a read accepted and no response yet.
    await port.cycle(arvalid=1, araddr=0x088)
    await port.cycle(arvalid=0, rst_n=0)
    await port.idle(4)
    await port.cycle(rst_n=1)
    await port.write(0x084, 0, "together")
    await port.idle(4)
