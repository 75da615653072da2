"""Saturating fault counter: more than 65,535 events of one source.

One scratchpad word is stored with an injected single-bit error, and DMA
writes with a scratchpad row stride of 0 read that word once per row: every
read returns corrected data and raises one SPAD_SBE event (log severity).
After the first descriptor FLT_COUNT8 and ECC_SBE_COUNT both equal its row
count; after the second, ECC_SBE_COUNT (32 bits) equals the total and
FLT_COUNT8 stays at 0xFFFF, bits 31:16 reading 0. The memory image (every
row holds the corrected word) matches the model, and the first-error
capture still holds the first event.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

SEED_FAULT_SAT = 0x5A7F
INFO_CLIENT_LSB = 37
ROWS = (34_000, 34_000)
COUNT_MAX = 0xFFFF


@pyuvm.test()
class TestFaultSaturate(NhBaseTest):
    """FLT_COUNT8 saturates at 0xFFFF; ECC_SBE_COUNT keeps the total."""

    SEED = SEED_FAULT_SAT
    CYCLE_LIMIT = 1_500_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(1, 4), wr_lat=(1, 4), reorder=False, interleave=False)

    async def body(self):
        spad = 0x100
        word = spad // 8
        await self.regs.wr(D.REG_INJ_ADDR, word)
        await self.regs.wr(D.REG_INJ_CTRL, 0x1 | (int(self.rng.integers(0, 72)) << 8))
        job = 0xF1
        src = self.builder.put(self.fill_random(8))
        descs, rec = self.builder.job(job, [D.dma(job, 0, "rd", src, spad, 8)])
        await self.submit(0, descs)
        await self.wait_ring(0)
        self.check_record(rec, job, D.ST_OK)
        total = 0
        info = (D.SC_DMA << INFO_CLIENT_LSB) | word
        for i, rows in enumerate(ROWS):
            job = 0xF2 + i
            dst = self.builder.alloc(8 * rows)
            body = [D.dma(job, 1 + i, "wr", dst, spad, 8, rows=rows, mem_rs=8, spad_rs=0)]
            descs, rec = self.builder.job(job, body)
            self.env.watchdog.extend(40 * rows)
            await self.submit(0, descs)
            await self.wait_ring(0, poll=2048)
            await self.wait_quiet()
            self.model.run()
            self.check_record(rec, job, D.ST_OK)
            total += rows
            for _ in range(rows):
                self.model.faults.spad_event(D.FLT_SPAD_SBE, info, job)
            sbe = await self.regs.rd(D.REG_ECC_SBE_COUNT)
            flt = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_SPAD_SBE)
            self.logger.info(f"after {total} reads of the word: ECC_SBE_COUNT {sbe}, "
                             f"FLT_COUNT8 {flt:#x}")
            self.sb.expect(sbe == total, f"ECC_SBE_COUNT {sbe} after {total} corrected reads")
            exp = min(total, COUNT_MAX)
            self.sb.expect(flt == exp, f"FLT_COUNT8 {flt:#x} after {total} events, "
                           f"expected {exp:#x}")
            self.check_memory(f"memory after {total} reads")
