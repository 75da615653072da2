"""DMA gather and scatter windows over random keep lists, with and without
head masks, against the model.

Each job writes a keep-list slot by DMA, then a gather moves the list
entries FIRST <= j < min(FIRST + NUM, COUNT) of a memory tensor densely into
the scratchpad (entry j to dense row j - FIRST), or a scatter writes dense
scratchpad rows back to the positions of those entries. Windows: inside
the list, NUM past the end, FIRST at or past COUNT (nothing moves), the
whole list, one entry, the last entry with a large NUM; gathers and
scatters each see every kind, a third of them with a head mask over
several planes. In half of the jobs the entries outside the window are out
of order and at or above ROWS on purpose: they must be neither moved nor
checked, except entry FIRST-1 of a window that moves something: it is
compared with the window's first entry, and is below it here
(test_dma_window_order has the failing cases). The memory agent
adds random latency, stalls, reordering and interleaving. Gathered rows are
copied back to memory and the whole memory image is compared with the
model; the AR record is checked against the window itself: no burst reads
a row outside the window or a plane of a pruned head, and every row of the
window in a kept plane is read. DESC faults log only, so that every job
runs whatever its status.
"""

import pyuvm

from env.nh_mem_config import NhMemConfig
from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_DMA_WINDOW = 0x3D0A
JOBS = 12
KINDS = ("inside", "num past end", "first past count", "whole list", "one entry",
         "last entry")


@pyuvm.test()
class TestDmaWindow(NhSelectTest):
    """Gather and scatter windows over random keep lists and head masks."""

    SEED = SEED_DMA_WINDOW
    CLOCK_RATIO = None
    CYCLE_LIMIT = 400_000

    def mem_config(self):
        return NhMemConfig.stressed()

    def make_window(self, kind, count):
        """(FIRST, NUM) of a window kind over a list of ``count`` entries."""
        rng = self.rng
        if kind == "inside" and count >= 3:
            first = int(rng.integers(1, count - 1))
            return first, int(rng.integers(1, count - first))
        if kind == "num past end":
            first = int(rng.integers(0, max(1, count)))
            return first, count - first + int(rng.integers(1, 40))
        if kind == "first past count":
            return count + int(rng.integers(0, 3)), int(rng.integers(1, 8))
        if kind == "one entry" and count:
            return int(rng.integers(0, count)), 1
        if kind == "last entry" and count:
            return count - 1, 0xFFFF
        return 0, max(1, count)

    async def body(self):
        rng = self.rng
        # DESC at log severity: a descriptor error leaves its status in the
        # record and the ring running, so that every job runs.
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        for n in range(JOBS):
            job = 0xB0 + n
            kind = KINDS[(n // 2) % len(KINDS)]
            rows = int(rng.integers(4, 40))
            planes = int(rng.integers(1, 4))
            count = int(rng.integers(3, rows + 1))
            first, num = self.make_window(kind, count)
            lo, hi = min(first, count), min(first + num, count)
            if n % 4 < 2:
                # A list that is legal as a whole.
                indices = sorted(int(i) for i in rng.choice(rows, count, replace=False))
                moved = indices[lo:hi]
            else:
                # Entries outside the window descending and at or above
                # ROWS: only a reader that checks and moves the window alone
                # gets this right. Entry FIRST-1 of a window that moves
                # something is compared with the window's first entry, so
                # it is below it.
                moved = sorted(int(i) for i in rng.choice(range(1 if lo else 0, rows),
                                                          hi - lo, replace=False))
                before = [rows + 5 + lo - j for j in range(lo)]
                if 0 < lo < hi:
                    before[-1] = int(rng.integers(0, moved[0]))
                after = [rows + j for j in range(count - hi)]
                indices = before + moved + after
            heads = n % 3 == 1
            head_mask = int(rng.integers(0, 1 << planes)) | 1 if heads else 0
            slot = n % 4
            row_bytes, mem, mem_rs, mem_ps, span = self.tensor(rows, planes)
            spad_rs = row_bytes + int(rng.integers(0, 9))
            dense_rows = max(1, hi - lo)
            spad_ps = dense_rows * spad_rs + int(rng.integers(0, 16))
            spad = int(rng.integers(0, 64))
            max_len = int(rng.choice([0, 1, 3, 255]))
            flags = dict(kl=slot, kl_tokens=True, kl_heads=heads, window=(first, num))
            body = [self.bytes_in(job, 0, D.keep_slot(indices, head_mask),
                                  self.slot_addr(slot)), D.fence(job)]
            dense = (planes - 1) * spad_ps + dense_rows * spad_rs
            gather = n % 2 == 0
            if gather:
                # The dense region starts from known bytes, so that a row
                # moved to a wrong place shows in the copy. The gather is
                # fenced behind the fill: the two run on different channels,
                # which issue out of order.
                body.append(self.bytes_in(job, 3, self.fill_random(dense), spad, fence=True))
                body.append(D.dma(job, 1, "rd", mem, spad, row_bytes, rows=rows, planes=planes,
                                  mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=spad_rs, spad_ps=spad_ps,
                                  max_len=max_len, gather=True, fence=True, **flags))
                out, _ = self.spad_out(job, 2, spad, dense, fence=True)
                body.append(out)
            else:
                body.append(self.bytes_in(job, 1, self.fill_random(dense), spad, fence=True))
                body.append(D.dma(job, 2, "wr", mem, spad, row_bytes, rows=rows, planes=planes,
                                  mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=spad_rs, spad_ps=spad_ps,
                                  max_len=max_len, scatter=True, fence=True, **flags))
            first_ar = len(self.mem.rd_log)
            rec, state = await self.run_job(job, body)
            self.sb.expect(state != D.RING_ST_HALTED, f"job {job} halted its ring")
            self.model.run()
            exp = next((r.status for r in self.model.records if r.addr == rec), None)
            self.sb.expect(exp == D.ST_OK, f"job {job}: model status {exp}, the test expects OK")
            if gather:
                self.check_window_reads(job, self.mem.rd_log[first_ar:], mem, mem + span, mem,
                                        mem_rs, mem_ps, row_bytes, moved, planes, head_mask, heads)
            self.logger.info(f"job {job}: {'gather' if gather else 'scatter'} window {kind} "
                             f"FIRST={first} NUM={num} of COUNT={count} ({hi - lo} moved) over "
                             f"{rows} rows x {planes} planes, row {row_bytes} bytes, head mask "
                             f"{head_mask if heads else 'none'}")
            self.check_all(f"memory after job {job}")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")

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

    def check_window_reads(self, job, bursts, lo, hi, mem, mem_rs, mem_ps, row_bytes, moved,
                           planes, head_mask, heads):
        """Every read burst into the tensor touches rows of the window in
        kept planes only, and each such row is read."""
        beat = self.cfg.beat_bytes
        wanted = []
        for z in range(planes):
            if heads and not head_mask >> z & 1:
                continue
            for i in moved:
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
                           f"({b['beats']} beats) touches no row of the window in a kept plane")
            seen.update(hit)
        self.sb.expect(len(seen) == len(set(wanted)), f"job {job}: {len(set(wanted)) - len(seen)} "
                       "rows of the window were not read")
