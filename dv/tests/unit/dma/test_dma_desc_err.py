"""Descriptor errors (Descriptors, DMA and reserved fields; the reference
model's legality check): ROW_BYTES, ROWS or PLANES zero, DIR 3, GATHER,
SCATTER, halo fields with DIR 1 and 2, and nonzero reserved bits of the
control word, the high address word, the plane word and words 14 and 15,
interleaved with legal transfers on all channels. An illegal descriptor
moves nothing, completes in order with DESC_ERR and raises one DESC fault
event with its job; the legal ones around it complete normally."""

import pyuvm

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_DESC_ERR = 0xDE5


@pyuvm.test()
class TestDmaDescErr(DmaBaseTest):
    """Illegal DMA descriptors: DESC_ERR, one event, nothing moved."""

    SEED = SEED_DESC_ERR

    def bad(self, job, ch, kind, mem, spad):
        words = list(D.words_of(D.dma(job, ch, D.DIR_RD, mem, spad, 40, rows=2, mem_rs=64,
                                      spad_rs=48)))
        size = D.DMA_SIZE_WORD
        if kind == 0:
            words[size] &= ~0xFFFF
        elif kind == 1:
            words[size] &= 0xFFFF
        elif kind == 2:
            words[D.DMA_PLANE_WORD] = 0
        elif kind == 3:
            words[D.DMA_CTRL_WORD] |= 3 << 2
        elif kind == 4:
            words[D.DMA_CTRL_WORD] |= 1 << 4
        elif kind == 5:
            words[D.DMA_CTRL_WORD] |= 1 << 5
        elif kind == 6:
            words[D.DMA_CTRL_WORD] = (words[D.DMA_CTRL_WORD] & ~(3 << 2)) | (1 << 2)
            words[D.DMA_HALO_TB_WORD] = 1
        elif kind == 7:
            words[D.DMA_CTRL_WORD] = (words[D.DMA_CTRL_WORD] & ~(3 << 2)) | (2 << 2)
            words[D.DMA_HALO_LR_WORD] = 1 << 16
        elif kind == 8:
            words[D.DMA_CTRL_WORD] |= 1 << 6
        elif kind == 9:
            words[D.DMA_CTRL_WORD] |= 1 << 28
        elif kind == 10:
            words[D.DMA_MEM_HI_WORD] |= 1 << 12
        elif kind == 11:
            words[D.DMA_PLANE_WORD] |= 1 << 20
        elif kind == 12:
            words[14] = 1
        else:
            words[15] = 0x80000000
        return D.raw(words)

    async def body(self):
        beat = self.p.beat
        for kind in range(14):
            ch = kind % 4
            mem = self.mem_alloc(256) + 3
            spad = self.spad_alloc(128, 8)
            res = self.submit(self.bad(0xE0 + kind, ch, kind, mem, spad))
            assert res.status == D.ST_DESC_ERR, f"kind {kind} must be illegal in the model"
            # Its would-be destination must stay as it was.
            self.sb.spad_regions.append((spad, spad + 128))
            mem2 = self.mem_alloc(2 * beat + 8) + 1
            spad2 = self.spad_alloc(2 * beat + 16, 8) + 2
            self.submit(D.dma(0xE0 + kind, ch, D.DIR_RD, mem2, spad2, 2 * beat))
        await self.wait_done()
        await self.check_spad()
