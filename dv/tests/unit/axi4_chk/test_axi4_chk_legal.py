"""Legal AXI4 traffic that nh_axi4_chk must accept: W beats ahead of their
AW, back-pressure on every channel with stable payloads, R beats of two IDs
interleaved, bursts ending exactly on a 4 KiB boundary, 256-beat bursts, an
ID reused in the cycle after its last R beat and its B, a B in the cycle
after the last W beat, the command processor's ID (one above the pools),
and a reset in the middle of a burst with every VALID low."""

import cocotb

from axi4_port import Axi4Port

CONFIGS = ("smallcell", "macrocell")


@cocotb.test()
async def legal_traffic(dut):
    port = await Axi4Port.started()
    cfg = port.cfg
    beat = port.beat
    # W ahead of its AW, then the AW, then B right after.
    await port.w_burst(2)
    await port.aw(0, 0x1000, 2)
    await port.b(0)
    # AW held by back-pressure with a stable payload, then W with stalls.
    await port.cycle(awready=0, awvalid=1, awid=1, awaddr=0x2000, awlen=3)
    await port.cycle()
    await port.cycle(awready=1)
    await port.cycle(awvalid=0)
    await port.cycle(wvalid=1, wready=0, wdata=7, wlast=0)
    await port.cycle(wready=1)
    for n in range(1, 4):
        await port.cycle(wvalid=1, wdata=n, wlast=int(n == 3))
    await port.cycle(wvalid=0, wlast=0)
    await port.b(1)
    # Two reads, interleaved R beats, one ending on a 4 KiB boundary.
    await port.ar(2, 0x3000 - 4 * beat, 4)
    await port.ar(3, 0x5000, 2)
    for rid, last in ((2, 0), (3, 0), (2, 0), (3, 1), (2, 0), (2, 1)):
        await port.r_beat(rid, last)
    await port.cycle(rvalid=0, rlast=0)
    # ID 2 reused at once; R held by RREADY low with a stable payload.
    await port.ar(2, 0x6000, 1)
    await port.cycle(rvalid=1, rid=2, rlast=1, rready=0)
    await port.cycle(rready=1)
    await port.cycle(rvalid=0, rlast=0)
    # A 256-beat read that starts on a 4 KiB page, and the command processor
    # ID (RD_BURSTS) for a read and WR_BURSTS for a write.
    await port.ar(0, 0x8000, min(256, 4096 // beat))
    await port.r_burst(0, min(256, 4096 // beat))
    await port.ar(cfg.rd_bursts, 0x9000, 1)
    await port.r_burst(cfg.rd_bursts, 1)
    await port.aw(cfg.wr_bursts, 0xA000, 1)
    await port.w_burst(1)
    await port.b(cfg.wr_bursts)
    # Every read ID of the pool in flight at once, answered in reverse order.
    for i in range(cfg.rd_bursts):
        await port.ar(i, 0x10000 + 0x100 * i, 1)
    for i in reversed(range(cfg.rd_bursts)):
        await port.r_burst(i, 1)
    # Reset in the middle of a write burst: VALIDs low in reset.
    await port.aw(1, 0xB000, 4)
    await port.cycle(wvalid=1, wdata=0, wlast=0)
    await port.cycle(rst_n=0, wvalid=0, awvalid=0, arvalid=0)
    await port.idle(4)
    await port.cycle(rst_n=1)
    # The ID of the burst lost in the reset is free again.
    await port.aw(1, 0xC000, 1)
    await port.w_burst(1)
    await port.b(1)
    await port.idle(4)
