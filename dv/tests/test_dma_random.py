"""Random 3-D DMA transfers on all four channels against the model.

Random row lengths, row and plane counts and strides, any byte alignment on
both sides, rows that cross 4 KiB boundaries, small MAX_LEN, halo padding
with a random pad byte, scratchpad-to-scratchpad copies and scratchpad
address wrap; the memory agent adds random latency, stalls on every
channel, reordering and interleaving across IDs. Each job loads, copies and
writes back; the whole memory image is compared with the model.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_DMA = 0xD4A1
JOBS = 8


@pyuvm.test()
class TestDmaRandom(NhBaseTest):
    """3-D transfers, halo, alignment, 4 KiB crossings, stressed memory."""

    SEED = SEED_DMA
    # Register clock period drawn from the seed, AXI4-Lite back-pressure.
    CLOCK_RATIO = None
    REG_STALL = 0.2
    CYCLE_LIMIT = 300_000
    RING_SIZES = (16, 16)

    def mem_config(self):
        return NhMemConfig.stressed()

    def transfer(self, job, chan):
        """One random memory-to-scratchpad load, a scratchpad copy and a
        write back, each fenced (transfers of one job may overlap in the
        scratchpad)."""
        rng = self.rng
        spad_half = self.cfg.spad_bytes // 2
        row = int(rng.integers(1, 200))
        rows = int(rng.integers(1, 6))
        planes = int(rng.integers(1, 3))
        mem_rs = row + int(rng.integers(0, 300))
        mem_ps = rows * mem_rs + int(rng.integers(0, 500))
        pad = tuple(int(v) for v in rng.integers(0, 3, size=4)) if rng.integers(0, 2) else (0,) * 4
        out_row = pad[2] + row + pad[3]
        out_rows = pad[0] + rows + pad[1]
        spad_rs = out_row + int(rng.integers(0, 24))
        spad_ps = out_rows * spad_rs + int(rng.integers(0, 64))
        footprint = (planes - 1) * spad_ps + out_rows * spad_rs
        if footprint > spad_half // 2:
            planes, spad_ps = 1, 0
        # Place the source so that some rows cross a 4 KiB boundary.
        span = (planes - 1) * mem_ps + rows * mem_rs
        base = self.builder.alloc(span + 4096, align=4096)
        src = base + 4096 - int(rng.integers(1, min(4096, max(2, mem_rs))))
        self.builder.write(src, self.fill_random(span))
        # Scratchpad placement, sometimes wrapping past the end.
        if rng.integers(0, 4) == 0:
            spad = self.cfg.spad_bytes - int(rng.integers(1, 64))
        else:
            spad = int(rng.integers(0, spad_half // 2))
        spad2 = spad_half + int(rng.integers(0, spad_half // 2))
        dst = self.builder.alloc(planes * out_rows * out_row + 64, offset=int(rng.integers(0, 8)))
        max_len = int(rng.choice([0, 1, 3, 15, 255]))
        pad_byte = int(rng.integers(0, 256))
        return [
            D.dma(job, chan, "rd", src, spad, row, rows=rows, planes=planes, mem_rs=mem_rs,
                  mem_ps=mem_ps, spad_rs=spad_rs, spad_ps=spad_ps, pad=pad, pad_byte=pad_byte,
                  max_len=max_len, fence=True),
            D.dma(job, (chan + 1) % 4, "s2s", spad, spad2, out_row, rows=out_rows * planes,
                  mem_rs=spad_rs, spad_rs=out_row, max_len=max_len, fence=True)
            if planes == 1 or spad_ps == out_rows * spad_rs else
            D.dma(job, (chan + 1) % 4, "s2s", spad, spad2, out_row, rows=out_rows,
                  planes=planes, mem_rs=spad_rs, mem_ps=spad_ps, spad_rs=out_row,
                  spad_ps=out_rows * out_row, max_len=max_len, fence=True),
            D.dma(job, (chan + 2) % 4, "wr", dst, spad2, out_row, rows=out_rows, planes=planes,
                  mem_rs=out_row, mem_ps=out_rows * out_row, spad_rs=out_row,
                  spad_ps=out_rows * out_row, max_len=max_len, fence=True),
        ]  # yapf: disable

    async def body(self):
        for n in range(JOBS):
            job = 0x90 + n
            body = []
            for t in range(2):
                body += self.transfer(job, (n + 2 * t) % 4)
            descs, rec = self.builder.job(job, body)
            await self.submit(n % 2, descs)
            await self.wait_ring(n % 2)
            await self.wait_quiet(16)
            self.check_memory(f"memory after job {job}")
        await self.wait_quiet()
        self.model.run()
        for rec, job, _ in self.builder.records:
            self.check_record(rec, job, D.ST_OK)
        self.check_memory()
        await self.check_ring_regs()
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
        crossing = sum(1 for b in self.mem.rd_log
                       if (b["addr"] % 4096) + b["beats"] * self.cfg.beat_bytes == 4096)
        self.logger.info(f"{len(self.mem.rd_log)} read bursts, {len(self.mem.wr_log)} write "
                         f"bursts, {crossing} read bursts ending on a 4 KiB boundary")
