"""Abort with bursts outstanding (Unit interfaces, Engine issue ports; DMA
abort in the architecture of the block): long reads on two channels and long
writes on two channels against a slow memory, abort_req raised while many
bursts are in flight. From the cycle after abort_req rises: no new AR or AW
(only one whose VALID was already high may complete its handshake), no W beat
with a nonzero WSTRB, no scratchpad write by the DMA, cmd_ready low; every
accepted AW still gets all its W beats; quiesced rises on all four channels
only when every burst has its last R beat or its B response, and falls when
abort_req falls. Afterwards the channels accept new work and complete it
correctly (checked against the model)."""

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dma_base_test import DmaBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_ABORT = 0xAB07


@pyuvm.test()
class TestDmaAbort(DmaBaseTest):
    """No write after abort, quiesce when drained, clean restart."""

    SEED = SEED_ABORT

    def mem_config(self):
        # W stalls long and often, so that W beats are still owed for
        # accepted AWs when the abort comes.
        return NhMemConfig(rd_lat=(80, 140), wr_lat=(60, 120), ar_stall=0.1, r_stall=0.1,
                           aw_stall=0.1, w_stall=0.5, b_stall=0.1, stall_len=12,
                           size=self.MEM_SIZE)

    async def one_abort(self, round_no):
        beat = self.p.beat
        rows = 8 * self.p.rd_bursts
        rb = 2 * beat + 5
        for ch in range(4):
            direction = D.DIR_RD if ch < 2 else D.DIR_WR
            mem = self.mem_alloc(rows * rb * 2 + 64) + ch
            spad = self.spad_alloc(rows * rb + 64, 8)
            if direction == D.DIR_WR:
                await self.spad_fill(spad, spad + rows * rb)
            self.submit(D.dma(0x80 + round_no, ch, direction, mem, spad, rb, rows=rows,
                              mem_rs=2 * rb, spad_rs=rb))
        axi = self.env.axi
        ar0, aw0 = len(axi.ar), len(axi.aw)
        # Abort once reads and writes are both in flight.
        for _ in range(20000):
            await RisingEdge(self.dut.clk)
            if len(axi.ar) - ar0 >= self.p.rd_bursts + 2 and len(axi.aw) - aw0 >= 2:
                break
        await ClockCycles(self.dut.clk, int(self.rng.integers(0, 7)))
        eng = self.env.eng
        await eng.set_abort(True)
        abort = eng.abort_cycle
        self.sb.abort_all()
        for _ in range(20000):
            await RisingEdge(self.dut.clk)
            if eng.quiesced_cycle is not None:
                break
        quiesced = eng.quiesced_cycle
        if quiesced is None:
            self.sb.error("quiesced not reached on all channels within 20000 cycles")
            quiesced = self.cycle()
        self.logger.info(f"abort in cycle {abort}, quiesced in {quiesced}; after the abort: "
                         f"{sum(1 for w in axi.w if w[0] > abort)} W beats, "
                         f"{sum(1 for c, _, _ in axi.r if c > abort)} R beats, "
                         f"{sum(1 for c, _ in axi.b if c > abort)} B")
        for c, since, i, addr, _ in axi.ar + axi.aw:
            if c > abort and since > abort:
                self.sb.error(f"AXI address handshake ID {i} addr {addr:#x} in cycle {c} "
                              f"requested in {since}, after the abort in {abort}")
        # A W beat already presented before the abort must complete as it is
        # (AXI keeps the payload stable until WREADY); any later one carries
        # WSTRB zero.
        for c, strb, since in axi.w:
            if c > abort and since > abort and strb:
                self.sb.error(f"W beat with WSTRB {strb:#x} in cycle {c} (presented in "
                              f"{since}) after the abort in {abort}")
        for c, lanes in axi.spad_writes:
            if c > abort:
                self.sb.error(f"scratchpad write (lanes {lanes:#x}) in cycle {c} after the abort")
        # Quiesced only when drained: every burst answered by then.
        rlast = {}
        for c, i, last in axi.r:
            if last:
                rlast.setdefault(i, []).append(c)
        n_ar = len([a for a in axi.ar if a[2] != self.p.cp_rd_id])
        n_rl = sum(1 for c, i, last in axi.r if last and i != self.p.cp_rd_id)
        n_aw = len([a for a in axi.aw if a[2] != self.p.cp_wr_id])
        n_b = len([b for b in axi.b if b[1] != self.p.cp_wr_id])
        late = [c for c, i, last in axi.r if last and c > quiesced] + \
            [c for c, _ in axi.b if c > quiesced]
        if n_ar != n_rl or n_aw != n_b or late:
            self.sb.error(f"quiesced in {quiesced} with {n_ar} AR / {n_rl} last R, {n_aw} AW / "
                          f"{n_b} B, responses after quiesced: {late[:4]}")
        await ClockCycles(self.dut.clk, 10)
        if int(self.dut.quiesced.value) != 0xF:
            self.sb.error("quiesced fell while abort_req is high")
        await eng.set_abort(False)
        await ClockCycles(self.dut.clk, 4)
        if int(self.dut.quiesced.value) or int(self.dut.busy.value):
            self.sb.error(f"after abort_req fell: quiesced {int(self.dut.quiesced.value):#x} "
                          f"busy {int(self.dut.busy.value):#x}")
        eng.flush()
        if self.env.mem.outstanding():
            self.sb.error(f"memory still owes {self.env.mem.outstanding()} responses")

    async def body(self):
        beat = self.p.beat
        for round_no in range(2):
            await self.one_abort(round_no)
            # Clean work after the abort, on every channel and direction.
            for ch in range(4):
                for direction in (D.DIR_RD, D.DIR_WR):
                    rb = 3 * beat + ch
                    mem = self.mem_alloc(4 * rb + 64) + 3
                    spad = self.spad_alloc(2 * rb + 64, 8) + 1
                    if direction == D.DIR_WR:
                        await self.spad_fill(spad, spad + 2 * rb)
                    self.submit(D.dma(0x90, ch, direction, mem, spad, rb, rows=2,
                                      mem_rs=2 * rb, spad_rs=rb))
            await self.wait_done()
