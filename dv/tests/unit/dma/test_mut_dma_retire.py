"""Retirement after the last scratchpad write (DMA unit page, "Retirement
and status"): a completion means that every scratchpad write of the
descriptor has been granted by the scratchpad. A monitor of the DMA's
scratchpad client port in the harness records the cycle of every granted
write per scratchpad word; each memory-to-scratchpad (DIR 0) descriptor's
completion must come at or after the last granted write of every word of
its destination (Descriptors, DMA: row y of plane z at SPAD + z * spad
plane stride + y * spad row stride, modulo the scratchpad size).

The window between a descriptor's last R beat and its last scratchpad write
is widened on purpose: the memory answers within a few cycles, so the R
path delivers up to one beat per cycle, while another channel's long
scratchpad-to-memory transfer (DIR 1) takes read groups of the lane issuer
in round robin with the R path's write groups, so the read path's writes
queue in the lane issuer's FIFO. Each round has one channel reading into
the scratchpad (its destinations beat aligned, so that every write is a
data group) beside one channel writing to memory; every channel takes each
role, and a last round has all four channels at once with random
alignments. Memory and scratchpad images and completion statuses are
checked against the model as in every test of the bench."""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from dma_base_test import DmaBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_MUT_DMA_RETIRE = 0x2E71
# (reading channel, writing channel) of the rounds with one reader
ROLES = ((1, 0), (2, 3), (0, 1), (3, 2), (1, 3), (2, 0))


@pyuvm.test()
class TestMutDmaRetire(DmaBaseTest):
    """Completion of a DIR 0 descriptor after its last scratchpad write."""

    SEED = SEED_MUT_DMA_RETIRE
    CYCLE_LIMIT = 100_000

    def mem_config(self):
        return NhMemConfig.quiet(rd_lat=(1, 4), wr_lat=(1, 4), size=self.MEM_SIZE)

    def spad_alloc(self, nbytes, align=8):
        """The base test's allocator; the regions of one round must not wrap
        onto each other."""
        before = getattr(self, "_spad_next", 0)
        base = super().spad_alloc(nbytes, align)
        assert base >= before, "the scratchpad regions of a round overlap"
        return base

    async def watch_writes(self):
        """Granted writes of the DMA's scratchpad client port, sampled where
        the engine agent samples completions (the falling edge)."""
        dut = self.dut
        lanes = self.p.beat // 8
        aw = self.p.waddr_w
        mask = (1 << aw) - 1
        while True:
            await FallingEdge(dut.clk)
            if self.clocks.in_reset:
                continue
            granted = (int(dut.dma_req_valid.value) & int(dut.dma_req_ready.value)
                       & int(dut.dma_req_write.value))
            if not granted:
                continue
            addr = int(dut.dma_req_addr.value)
            cycle = self.cycle()
            for i in range(lanes):
                if (granted >> i) & 1:
                    self.grants.setdefault((addr >> (i * aw)) & mask, []).append(cycle)

    def dest_words(self, spad, rb, rows, planes, spad_rs, spad_ps):
        words = set()
        for z in range(planes):
            for y in range(rows):
                lo = spad + z * spad_ps + y * spad_rs
                for w in range(lo // 8, (lo + rb - 1) // 8 + 1):
                    words.add(w % self.p.spad_words)
        return words

    def reader(self, ch, aligned):
        """A DIR 0 descriptor of random shape on a fresh scratchpad region;
        returns (descriptor, destination words)."""
        rng = self.rng
        beat = self.p.beat
        rows = int(rng.integers(2, 5))
        planes = int(rng.integers(1, 3))
        rb = beat * int(rng.integers(8, 25))
        if not aligned:
            rb += int(rng.integers(0, beat))
        spad_rs = rb + (beat * int(rng.integers(0, 3)) if aligned else int(rng.integers(0, 11)))
        spad_ps = spad_rs * rows + (0 if aligned else int(rng.integers(0, 9)))
        spad = self.spad_alloc(spad_ps * planes + 16, beat)
        if not aligned:
            spad += int(rng.integers(0, beat))
        mem_rs = rb + beat * int(rng.integers(0, 4))
        mem = self.mem_alloc(mem_rs * rows * planes + 64, beat)
        if not aligned:
            mem += int(rng.integers(0, beat))
        desc = D.dma(0x70 + ch, ch, D.DIR_RD, mem, spad, rb, rows=rows, planes=planes,
                     mem_rs=mem_rs, mem_ps=mem_rs * rows, spad_rs=spad_rs, spad_ps=spad_ps,
                     max_len=int(rng.choice([7, 15, 255])))
        return desc, self.dest_words(spad, rb, rows, planes, spad_rs, spad_ps)

    async def writer(self, ch, nbytes):
        """A DIR 1 descriptor of ``nbytes`` in 512-byte rows from a filled
        scratchpad region: the lane issuer's read groups beside the reader."""
        rows = nbytes // 512
        spad = self.spad_alloc(nbytes + 16, self.p.beat)
        await self.spad_fill(spad, spad + nbytes)
        mem = self.mem_alloc(nbytes + 64, self.p.beat)
        return D.dma(0x60 + ch, ch, D.DIR_WR, mem, spad, 512, rows=rows, mem_rs=512,
                     spad_rs=512, max_len=15)

    async def run_round(self, what, readers, writers):
        """Submit the writers' and the readers' descriptors together, wait
        for all, then check every reader completion against the grants."""
        self.grants = {}
        self._spad_next = 0
        base = [len(c) for c in self.env.eng.completions]
        expect = {}
        descs = []
        for ch, nbytes in writers:
            descs.append(await self.writer(ch, nbytes))
        for ch, count, aligned in readers:
            for _ in range(count):
                desc, words = self.reader(ch, aligned)
                expect.setdefault(ch, []).append(words)
                descs.append(desc)
        for desc in descs:
            self.submit(desc)
        if not await self.wait_done():
            return
        margins = []
        for ch, word_sets in expect.items():
            done = self.env.eng.completions[ch][base[ch]:]
            if len(done) != len(word_sets):
                self.sb.error(f"{what}: channel {ch}: {len(done)} completions, "
                              f"{len(word_sets)} descriptors")
            for k, (words, (cpl_cycle, st)) in enumerate(zip(word_sets, done)):
                if st != D.ST_OK:
                    continue  # the scoreboard reports the status
                missing = sorted(w for w in words if w not in self.grants)
                late = sorted(w for w in words if w in self.grants
                              and max(self.grants[w]) > cpl_cycle)
                if missing or late:
                    last = max((max(self.grants[w]) for w in words if w in self.grants),
                               default=None)
                    self.sb.error(f"{what}: channel {ch} descriptor {k} completed in cycle "
                                  f"{cpl_cycle} with {len(missing)} of its {len(words)} "
                                  f"destination words never written and {len(late)} "
                                  f"written later (last write granted in cycle {last})")
                    continue
                margins.append(cpl_cycle - max(max(self.grants[w]) for w in words))
        if margins:
            self.logger.info(f"{what}: completion after the last scratchpad write by "
                             f"{min(margins)} to {max(margins)} cycles")

    async def body(self):
        self.grants = {}
        cocotb.start_soon(self.watch_writes())
        for n, (rd_ch, wr_ch) in enumerate(ROLES):
            await self.run_round(f"round {n} (reader {rd_ch}, writer {wr_ch})",
                                 readers=[(rd_ch, 3, True)], writers=[(wr_ch, 4096)])
        await self.run_round("round with four channels",
                             readers=[(1, 2, False), (2, 2, True), (3, 2, False)],
                             writers=[(0, 2048)])
