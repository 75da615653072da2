"""Scrubber under client traffic: a corrected word's write-back slot taken by
a client.

Sixteen words at random positions of the first half of the scrub walk are
written with one injected single-bit error each (ECC injection, word mode).
The scrubber is then enabled with a short interval while one job keeps the
DMA reading into and writing out of the other half of the scratchpad, so
every bank sees client accesses at random cycles. The scrubber reads only
in idle cycles, but the write-back of a corrected word, three cycles later,
may find a client access in the bank's first stage; the write-back is then
dropped and the word read again (scratchpad unit page, "Scrubber"). A
read-only probe of the banks counts those lost slots; the test fails unless
at least one occurred, so the stimulus is known to cover the case.

Checked against the specification: every corrupted word is reported exactly
once (ECC_SBE_COUNT and FLT_COUNT8 rise by 16 and stay there through a
further pass over the positions, so each word was repaired, lost slot or
not); no double-bit error; the traffic job completes with its data intact;
the first-error capture is SPAD_SBE with client SCRUB and one of the
corrupted words, and the job id of the traffic job or the no-job value; a
DMA store of the sixteen words returns the original data with no further
event.

Smallcell only: the macrocell walk is 65,536 words, and the bank logic is
the same module in both configurations.
"""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIG = "smallcell"
SEED_SCRUB_CONTEND = 0x5C2C
WORDS_HIT = 16
INTERVAL = 1
OVERHEAD = 8
INFO_CLIENT_LSB = 37


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


@pyuvm.test()
class TestEccScrubContend(NhBaseTest):
    """Scrub write-back slots lost to client accesses; every word still repaired once."""

    SEED = SEED_SCRUB_CONTEND
    CYCLE_LIMIT = 600_000
    RING_SIZES = (64, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(2, 8), wr_lat=(2, 8))

    def word_at(self, pos):
        """Word address at scrub walk position ``pos`` ({row, bank} order, the
        bank XORed with the row's low bits: scratchpad, "Address mapping")."""
        banks = self.cfg.spad_banks
        row, bank = divmod(pos, banks)
        return row * banks + (bank ^ (row & (banks - 1)))

    async def counts(self):
        return (await self.regs.rd(D.REG_ECC_SBE_COUNT),
                await self.regs.rd(D.REG_ECC_DBE_COUNT),
                await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_SPAD_SBE))

    async def run_job(self, job, body):
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, f"job {job:#x} halted ring 0")
        self.check_record(rec, job, D.ST_OK)

    async def probe_lost(self, state):
        """Count cycles in which a bank drops a scrub write-back for a client."""
        banks = [self.dut.u_top.u_spad.g_bank[b].u_bank for b in range(self.cfg.spad_banks)]
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            for bank in banks:
                if _int(bank.scrub_lost_slot):
                    state["lost"] += 1

    def traffic(self, job):
        """DMA reads into the first 4 KiB of the upper half of the scratchpad
        (channels 0 and 2) and stores from the next 4 KiB, which nothing
        writes during the job (channels 1 and 3), so the stored data do not
        depend on the order of the channels."""
        half = self.cfg.spad_bytes // 2
        block = 1024
        body = []
        for i in range(48):
            n = (i // 2) % 4
            if i % 2 == 0:
                src = self.builder.put(self.fill_random(block))
                body.append(D.dma(job, 2 * (n % 2), "rd", src, half + n * block, block,
                                  max_len=7))
            else:
                dst = self.builder.alloc(block)
                body.append(D.dma(job, 1 + 2 * (n % 2), "wr", dst, half + 4096 + n * block,
                                  block, max_len=7))
        return body

    async def body(self):
        words = self.cfg.spad_bytes // 8
        positions = sorted(int(p) for p in self.rng.choice(words // 2, WORDS_HIT, replace=False))
        hit = [self.word_at(p) for p in positions]
        job = 0xA0
        for word in hit:
            await self.regs.wr(D.REG_INJ_ADDR, word)
            await self.regs.wr(D.REG_INJ_CTRL, 0x1 | int(self.rng.integers(0, 72)) << 8)
            src = self.builder.put(self.fill_random(8))
            await self.run_job(job, [D.dma(job, 0, "rd", src, 8 * word, 8)])
            job += 1
        before = await self.counts()
        self.sb.expect(before == (0, 0, 0), f"ECC counts {before} before the scrubber ran")

        state = {"lost": 0}
        probe = cocotb.start_soon(self.probe_lost(state))
        traffic_job = job
        descs, rec = self.builder.job(job, self.traffic(job))
        await self.submit(0, descs)
        await self.regs.wr(D.REG_SCRUB_CTRL, INTERVAL << 8 | 1)
        limit = words * (INTERVAL + OVERHEAD) * 4 + 20_000
        start = self.cycle
        self.env.watchdog.waiting_for = "the scrubber to report every corrupted word"
        got = before
        while self.cycle - start < limit:
            got = await self.counts()
            if got[0] >= WORDS_HIT:
                break
            await self.cycles(256)
        self.logger.info(f"{got[0]} corrected words reported after {self.cycle - start} cycles, "
                         f"{state['lost']} scrub write-back slots lost to clients")
        _, ring_st = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, traffic_job, D.ST_OK)
        # A further pass over the corrupted positions adds no event.
        await self.cycles(positions[-1] * (INTERVAL + OVERHEAD) + 2000)
        await self.regs.wr(D.REG_SCRUB_CTRL, 0)
        probe.cancel()
        after = await self.counts()
        self.sb.expect(after == (WORDS_HIT, 0, WORDS_HIT),
                       f"ECC_SBE_COUNT, ECC_DBE_COUNT, FLT_COUNT8 {after}, expected "
                       f"({WORDS_HIT}, 0, {WORDS_HIT})")
        self.sb.expect(state["lost"] > 0, "no scrub write-back slot was lost to a client: the "
                       "stimulus did not cover the case")
        flt = await self.fault_record()
        infos = {(D.SC_SCRUB << INFO_CLIENT_LSB) | w for w in hit}
        self.sb.expect(flt["valid"] == 1 and flt["src"] == D.FLT_SPAD_SBE
                       and flt["info"] in infos and flt["job"] in (traffic_job, D.FLT_NO_JOB),
                       f"first-error capture {flt}: expected SPAD_SBE, client SCRUB, a corrupted "
                       f"word, job {traffic_job:#x} or {D.FLT_NO_JOB:#x}")
        self.sb.expect(flt["status"] == 1 << D.FLT_SPAD_SBE, f"FLT_STATUS {flt['status']:#x}")
        # Store the repaired words: original data, no event.
        job += 1
        dst = self.builder.alloc(8 * WORDS_HIT)
        await self.run_job(job, [D.dma(job, 1 + i % 3, "wr", dst + 8 * i, 8 * w, 8)
                                 for i, w in enumerate(hit)])
        self.check_memory("memory after storing the repaired words")
        final = await self.counts()
        self.sb.expect(final == after, f"ECC counts {after} -> {final}: a repaired word reported")
        # The model has no timing and raises no scrubber event.
        await self.clear_faults()
