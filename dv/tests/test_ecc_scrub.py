"""Scrubber: interval, correction of a single-bit error, report of a
double-bit error.

Round one arms a single-bit injection on a word at a chosen position of the
scrub walk ({row, bank} order from 0), writes the word with a one-word DMA
read, and only then enables the scrubber with a programmed interval. The
scrubber must find the error in idle cycles: one SPAD_SBE event with client
SCRUB, the no-job value and the word address (first-error capture against the model's
fault record), ECC_SBE_COUNT and FLT_COUNT8 up by one, no earlier than the
interval times the word's walk position after the enable (consecutive scrub
reads are at least SCRUB_CTRL.interval cycles apart) and no later than that
with 8 cycles of overhead per scrub read. The corrected word is written
back: a second full walk adds no event, and a DMA write of the word to
memory returns the original data with no error.

Round two injects a double-bit error: the scrubber reports SPAD_DBE (client
SCRUB, the no-job value; no job runs, so nothing aborts) and ECC_DBE_COUNT rises; the
word is not repaired, so the next walk reports it once more. A full write of
the word (DMA read) clears it, and a further walk finds nothing.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

SEED_ECC_SCRUB = 0x5C2B
INTERVAL = 8
INFO_CLIENT_LSB = 37
OVERHEAD = 8


@pyuvm.test()
class TestEccScrub(NhBaseTest):
    """Scrub interval, single-bit repair, double-bit report."""

    SEED = SEED_ECC_SCRUB
    CYCLE_LIMIT = 400_000
    RING_SIZES = (16, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(4, 20), wr_lat=(4, 20))

    def word_at(self, pos):
        """Word address at position ``pos`` of the scrub walk: {row, bank},
        the bank index XORed with the row's low bits back into the address
        (scratchpad, "Address mapping")."""
        banks = self.cfg.spad_banks
        row, bank = divmod(pos, banks)
        return row * banks + (bank ^ (row & (banks - 1)))

    async def counts(self):
        return {
            "sbe": await self.regs.rd(D.REG_ECC_SBE_COUNT),
            "dbe": await self.regs.rd(D.REG_ECC_DBE_COUNT),
            "flt8": await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_SPAD_SBE),
            "flt9": await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_SPAD_DBE),
        }

    async def run_job(self, job, body):
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        cons, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.sb.expect(state != D.RING_ST_HALTED, f"job {job:#x} halted ring 0")
        self.check_record(rec, job, D.ST_OK)

    async def write_word(self, job, word, inject=None):
        """One-word DMA read into the scratchpad word ``word``; with
        ``inject`` = (bit0, bit1 or None), the write is the armed one."""
        if inject is not None:
            bit0, bit1 = inject
            value = 0x1 | (bit0 << 8)
            if bit1 is not None:
                value |= 0x4 | (bit1 << 16)
            await self.regs.wr(D.REG_INJ_ADDR, word)
            await self.regs.wr(D.REG_INJ_CTRL, value)
        src = self.builder.put(self.fill_random(8))
        await self.run_job(job, [D.dma(job, 0, "rd", src, 8 * word, 8)])
        ctrl = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(ctrl & 1 == 0, f"INJ_CTRL.arm still set ({ctrl:#x})")

    async def wait_count(self, key, before, limit, poll=128):
        """Poll until counter ``key`` exceeds ``before``; return the cycle."""
        start = self.cycle
        self.env.watchdog.waiting_for = f"the scrubber to raise {key}"
        while self.cycle - start < limit:
            now = await self.counts()
            if now[key] > before[key]:
                return self.cycle, now
            await self.cycles(poll)
        self.sb.expect(False, f"{key} did not rise within {limit} cycles of the scrub enable")
        return None, await self.counts()

    def walk_cycles(self):
        words = self.cfg.spad_bytes // 8
        return words * (INTERVAL + OVERHEAD) + 1000

    async def body(self):
        words = self.cfg.spad_bytes // 8
        scrub_on = (INTERVAL << 8) | 1
        # Round one: a single-bit error at walk position pos.
        pos = int(self.rng.integers(words // 8, words // 4))
        word = self.word_at(pos)
        bit = int(self.rng.integers(0, 72))
        await self.write_word(0x90, word, inject=(bit, None))
        before = await self.counts()
        self.sb.expect(before["sbe"] == 0 and before["dbe"] == 0, f"ECC counts {before}")
        await self.regs.wr(D.REG_SCRUB_CTRL, scrub_on)
        self.sb.expect(await self.regs.rd(D.REG_SCRUB_CTRL) == scrub_on, "SCRUB_CTRL readback")
        t0 = self.cycle
        t1, after = await self.wait_count("sbe", before, self.walk_cycles())
        if t1 is not None:
            took = t1 - t0
            lo, hi = pos * INTERVAL, pos * (INTERVAL + OVERHEAD) + 400
            self.logger.info(f"single-bit error at walk position {pos} (word {word}, bit {bit}) "
                             f"found {took} cycles after the enable (bounds {lo}..{hi})")
            self.sb.expect(lo <= took <= hi, f"scrubber found walk position {pos} after {took} "
                           f"cycles with interval {INTERVAL}, expected {lo}..{hi}")
        self.sb.expect(after["flt8"] == before["flt8"] + 1, f"FLT_COUNT8 {after}")
        self.model.faults.spad_event(D.FLT_SPAD_SBE, (D.SC_SCRUB << INFO_CLIENT_LSB) | word)
        await self.check_fault_record("fault record of the scrubbed single-bit error")
        # A second walk: the write-back repaired the word.
        await self.cycles(words * (INTERVAL + OVERHEAD))
        again = await self.counts()
        self.sb.expect(again == after, f"ECC counts {after} -> {again} on the next walk: the "
                       "corrected word was not written back")
        await self.regs.wr(D.REG_SCRUB_CTRL, 0)
        dst = self.builder.alloc(8)
        await self.run_job(0x91, [D.dma(0x91, 1, "wr", dst, 8 * word, 8)])
        self.check_memory("memory after reading the repaired word")
        self.sb.expect(await self.counts() == again, "the repaired word reported an error")
        await self.clear_faults()

        # Round two: a double-bit error, reported on every walk until a full
        # write replaces the word.
        word2 = self.word_at(int(self.rng.integers(words // 4, words // 2)))
        bits = [int(b) for b in self.rng.choice(72, size=2, replace=False)]
        await self.write_word(0x92, word2, inject=(bits[0], bits[1]))
        before = await self.counts()
        await self.regs.wr(D.REG_SCRUB_CTRL, scrub_on)
        t1, after = await self.wait_count("dbe", before, self.walk_cycles())
        self.logger.info(f"double-bit error (word {word2}, bits {bits}): counts {before} -> "
                         f"{after}")
        self.sb.expect(after["flt9"] == before["flt9"] + 1, f"FLT_COUNT9 {after}")
        self.sb.expect(after["sbe"] == before["sbe"], "a double-bit error counted as corrected")
        self.model.faults.spad_event(D.FLT_SPAD_DBE, (D.SC_SCRUB << INFO_CLIENT_LSB) | word2)
        await self.check_fault_record("fault record of the scrubbed double-bit error")
        status = await self.regs.rd(D.REG_STATUS)
        self.sb.expect(status & 0xE == 0, f"STATUS {status:#x}: busy, fatal or aborting after "
                       "an event with no job running")
        t2, again = await self.wait_count("dbe", after, self.walk_cycles())
        await self.regs.wr(D.REG_SCRUB_CTRL, 0)
        self.sb.expect(again["dbe"] == after["dbe"] + 1,
                       f"the unrepaired word was reported {again['dbe'] - after['dbe']} times "
                       "on the next walk")
        self.model.faults.spad_event(D.FLT_SPAD_DBE, (D.SC_SCRUB << INFO_CLIENT_LSB) | word2)
        if t1 is not None and t2 is not None:
            self.logger.info(f"the walk took {t2 - t1} cycles for {words} words")
            self.sb.expect(t2 - t1 >= words * INTERVAL,
                           f"a full walk took {t2 - t1} cycles, under {words} x {INTERVAL}")
        # A full write clears the word; one more walk finds nothing.
        await self.write_word(0x93, word2)
        cleared = await self.counts()
        await self.regs.wr(D.REG_SCRUB_CTRL, scrub_on)
        await self.cycles(words * (INTERVAL + OVERHEAD))
        await self.regs.wr(D.REG_SCRUB_CTRL, 0)
        final = await self.counts()
        self.sb.expect(final == cleared, f"ECC counts {cleared} -> {final} after the full write")
        dst = self.builder.alloc(8)
        await self.run_job(0x94, [D.dma(0x94, 1, "wr", dst, 8 * word2, 8)])
        self.check_memory("memory at the end")
