"""Error responses (DMA errors; Statuses): SLVERR and DECERR on R, and SLVERR
and DECERR on B, each hitting a burst in the middle of a multi-row transfer
(and one on the first burst), on every channel. The descriptor must complete
with the status of its first failing burst (AXI_SLVERR or AXI_DECERR), raise
one fault event (DMA_RD or DMA_WR, the descriptor's job, the failing burst's
AxADDR), write none of a failing read burst's data to the scratchpad, and
the channel must go on with the next descriptor. The expected values come
from the reference model on the same error map."""

import pyuvm

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_AXI_ERRORS = 0xE44


@pyuvm.test()
class TestDmaAxiErrors(DmaBaseTest):
    """SLVERR and DECERR on R and B: status, fault event, no data."""

    SEED = SEED_AXI_ERRORS

    async def body(self):
        beat = self.p.beat
        k = 0
        for side, direction in (("read", D.DIR_RD), ("write", D.DIR_WR)):
            for kind in ("slverr", "decerr"):
                for which in (0, 2):
                    ch = k % 4
                    rb = 3 * beat + 5
                    rows = 4
                    mem_rs = 4096 + 2 * beat
                    mem = self.mem_alloc(mem_rs * rows + 4096, 4096) + 7
                    row = mem + which * mem_rs
                    # The error region covers the failing row's only burst.
                    self.mem_cfg.add_error(row, row + 1, kind, side)
                    spad = self.spad_alloc(rb * rows + 64, 8) + 3
                    await self.spad_fill(spad - 16, spad + rb * rows + 16)
                    job = 0x60 + k
                    res = self.submit(D.dma(job, ch, direction, mem, spad, rb, rows=rows,
                                            mem_rs=mem_rs, spad_rs=rb, max_len=255))
                    want = D.ST_AXI_SLVERR if kind == "slverr" else D.ST_AXI_DECERR
                    assert res.status == want, "the model must see the error"
                    # The channel goes on: a clean transfer right after.
                    mem2 = self.mem_alloc(4 * beat) + 1
                    spad2 = self.spad_alloc(4 * beat, 8)
                    if direction == D.DIR_WR:
                        await self.spad_fill(spad2, spad2 + 2 * beat)
                    self.submit(D.dma(job, ch, direction, mem2, spad2, 2 * beat))
                    k += 1
            await self.wait_done()
        if len(self.sb.faults_seen) != 8:
            self.sb.error(f"{len(self.sb.faults_seen)} fault events, 8 expected")
