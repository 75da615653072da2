"""DMA gather and scatter over keep lists, with head masks, against the
model.

Software writes each keep-list slot (a DMA into the slot, then a FENCE),
and a gather moves the listed rows of a memory tensor densely into the
scratchpad, or a scatter writes dense scratchpad rows back to the listed
token positions. Lists: empty, one row, every row, and random subsets;
rows that cross 4 KiB boundaries, unaligned memory and scratchpad strides
and row lengths, small MAX_LEN, several planes with a head mask that skips
planes (on a gather, on a scatter and on a plain 3-D read with halo). The
memory agent adds random latency, stalls, reordering and interleaving.
Gathered data is copied back to memory; the whole memory image is compared
with the model, and the AR record is checked: no burst reads a row that is
not on the list or a plane whose head is pruned.
"""

import pyuvm

from env.nh_mem_config import NhMemConfig
from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_GATHER = 0x6A7E
JOBS = 12


@pyuvm.test()
class TestGatherRandom(NhSelectTest):
    """Gather and scatter over random keep lists and head masks."""

    SEED = SEED_GATHER
    CLOCK_RATIO = None
    CYCLE_LIMIT = 400_000

    def mem_config(self):
        return NhMemConfig.stressed()

    def make_list(self, n, rows):
        rng = self.rng
        kind = (n // 2) % 4  # gathers (even n) and scatters (odd n) each see every kind
        if kind == 0:
            return []
        if kind == 1:
            return [int(rng.integers(0, rows))]
        if kind == 2:
            return list(range(rows))
        # A random subset of at least two rows (all rows of a tensor of two or
        # fewer rows).
        count = int(rng.integers(2, rows)) if rows > 2 else rows
        return sorted(int(i) for i in rng.choice(rows, count, replace=False))

    def tensor(self, rows, planes):
        """A memory tensor placed so that rows cross 4 KiB boundaries."""
        rng = self.rng
        row_bytes = int(rng.integers(1, 48))
        mem_rs = row_bytes + int(rng.integers(0, 100))
        mem_ps = rows * mem_rs + int(rng.integers(0, 64))
        span = (planes - 1) * mem_ps + rows * mem_rs
        base = self.builder.alloc(span + 4096, align=4096)
        mem = base + 4096 - int(rng.integers(1, min(4096, 2 * mem_rs + 2)))
        self.builder.write(mem, self.fill_random(span))
        return row_bytes, mem, mem_rs, mem_ps, span

    async def body(self):
        rng = self.rng
        self.checked_ars = []
        for n in range(JOBS):
            job = 0xA0 + n
            rows = int(rng.integers(1, 48))
            planes = int(rng.integers(1, 4))
            indices = self.make_list(n, rows)
            heads = n % 3 == 1
            head_mask = int(rng.integers(0, 1 << planes)) | 1 if heads else 0
            slot = n % 4
            row_bytes, mem, mem_rs, mem_ps, span = self.tensor(rows, planes)
            spad_rs = row_bytes + int(rng.integers(0, 9))
            spad_ps = max(1, len(indices)) * spad_rs + int(rng.integers(0, 16))
            spad = int(rng.integers(0, 64))
            max_len = int(rng.choice([0, 1, 3, 255]))
            flags = dict(kl=slot, kl_tokens=True, kl_heads=heads)
            body = [self.bytes_in(job, 0, D.keep_slot(indices, head_mask),
                                  self.slot_addr(slot)), D.fence(job)]
            if n % 2 == 0:
                body.append(D.dma(job, 1, "rd", mem, spad, row_bytes, rows=rows, planes=planes,
                                  mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=spad_rs, spad_ps=spad_ps,
                                  max_len=max_len, gather=True, **flags))
                out, _ = self.spad_out(job, 2, spad, (planes - 1) * spad_ps
                                       + max(1, len(indices)) * spad_rs, fence=True)
                body.append(out)
                lo, hi = mem, mem + span
            else:
                # Dense rows into the scratchpad, then scattered into a fresh
                # tensor whose unlisted rows keep their random content.
                dense = (planes - 1) * spad_ps + max(1, len(indices)) * spad_rs
                body.append(self.bytes_in(job, 1, self.fill_random(dense), spad, fence=True))
                body.append(D.dma(job, 2, "wr", mem, spad, row_bytes, rows=rows, planes=planes,
                                  mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=spad_rs, spad_ps=spad_ps,
                                  max_len=max_len, scatter=True, fence=True, **flags))
                lo, hi = None, None
            first_ar = len(self.mem.rd_log)
            rec, state = await self.run_job(job, body)
            self.sb.expect(state != D.RING_ST_HALTED, f"job {job} halted its ring")
            if lo is not None:
                self.check_gather_reads(job, self.mem.rd_log[first_ar:], lo, hi, mem, mem_rs,
                                        mem_ps, row_bytes, indices, planes, head_mask, heads)
            self.logger.info(f"job {job}: {'gather' if lo else 'scatter'} of {len(indices)} "
                             f"of {rows} rows x {planes} planes, row {row_bytes} bytes, head "
                             f"mask {head_mask if heads else 'none'}")
            self.check_all(f"memory after job {job}")
        # A plain 3-D read with halo under a head mask.
        job = 0xAF
        row_bytes, mem, mem_rs, mem_ps, span = self.tensor(4, 3)
        body = [self.bytes_in(job, 0, D.keep_slot([], 0b101), self.slot_addr(0)), D.fence(job),
                D.dma(job, 1, "rd", mem, 0x40, row_bytes, rows=4, planes=3, mem_rs=mem_rs,
                      mem_ps=mem_ps, spad_rs=row_bytes + 4, spad_ps=6 * (row_bytes + 4),
                      pad=(1, 1, 2, 2), pad_byte=0x5C, kl=0, kl_heads=True)]
        out, _ = self.spad_out(job, 2, 0x40, 18 * (row_bytes + 4), fence=True)
        body.append(out)
        await self.run_job(job, body)
        self.check_all("memory after the head-masked 3-D read")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")

    def check_gather_reads(self, job, bursts, lo, hi, mem, mem_rs, mem_ps, row_bytes, indices,
                           planes, head_mask, heads):
        """Every read burst into the tensor touches listed rows of kept
        planes only, and each listed row of a kept plane is read."""
        beat = self.cfg.beat_bytes
        wanted = []
        for z in range(planes):
            if heads and not head_mask >> z & 1:
                continue
            for i in indices:
                start = mem + z * mem_ps + i * mem_rs
                wanted.append((start - start % beat, start + row_bytes))
        seen = set()
        for b in bursts:
            b_lo = b["addr"] - b["addr"] % beat
            b_hi = b_lo + b["beats"] * beat
            if b_hi <= lo - lo % beat or b_lo >= hi:
                continue
            hit = [w for w in wanted if w[0] < b_hi and b_lo < w[1]]
            self.sb.expect(bool(hit), f"job {job}: read burst at {b['addr']:#x} "
                           f"({b['beats']} beats) touches no listed row of a kept plane")
            seen.update(hit)
        self.sb.expect(len(seen) == len(set(wanted)), f"job {job}: {len(set(wanted)) - len(seen)} "
                       "listed rows were not read")
