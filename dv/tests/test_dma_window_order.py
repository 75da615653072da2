"""DMA gather and scatter windows at the window's first entry: with WINDOW
and FIRST > 0 the channel also reads list entry FIRST-1 and requires the
window's first entry to be strictly above it, so that windows over
consecutive parts of one list check the order of the whole list.

Each job writes a keep-list slot by DMA, then one gather or scatter with a
window (DESC at log severity, so that every job runs and its record holds
the status). Cases:

* the list descends across the window's first entry (entry FIRST-1 above
  entry FIRST), gather and scatter, with and without a head mask: DESC_ERR;
* the list repeats across it (entry FIRST-1 equal to entry FIRST), gather
  and scatter: DESC_ERR;
* controls: the list ascends across it while the entries before FIRST-1
  descend and lie at or above ROWS (not read, not checked): OK, the window's
  rows moved as the model moves them; FIRST at COUNT after a descending
  pair (the window is empty: nothing is moved and nothing compared): OK.

For each job the record, the fault record (the DMA's NH_FLT_DESC with the
MEM field, first capture of the job) and the job's DESC fault count are
checked against the model, and the memory image against the model. For the
DESC_ERR cases besides: no read burst touches the gathered tensor and no
write burst the scattered one (the failing entry is the window's first, so
no row moves), and the scattered tensor's bytes are unchanged. Last, one
descending case at the default severity: the job aborts (ring 0 halted, no
record), the fault record and ring registers as the model gives them, then
RING_CTRL.restart and a clean copy job.
"""

import pyuvm

from env.nh_mem_config import NhMemConfig
from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_DMA_WINDOW_ORDER = 0x3D0B

# (name, kind, gather, head mask, expected status)
CASES = (
    ("descends across FIRST, gather", "descend", True, False, D.ST_DESC_ERR),
    ("descends across FIRST, scatter", "descend", False, False, D.ST_DESC_ERR),
    ("descends across FIRST, gather with head mask", "descend", True, True, D.ST_DESC_ERR),
    ("repeats across FIRST, gather", "repeat", True, False, D.ST_DESC_ERR),
    ("repeats across FIRST, scatter", "repeat", False, True, D.ST_DESC_ERR),
    ("ascends across FIRST, gather", "ascend", True, False, D.ST_OK),
    ("ascends across FIRST, scatter", "ascend", False, True, D.ST_OK),
    ("FIRST at COUNT after a descending pair", "empty", True, False, D.ST_OK),
)


@pyuvm.test()
class TestDmaWindowOrder(NhSelectTest):
    """Window order checks at entry FIRST-1: descending, repeating, ascending."""

    SEED = SEED_DMA_WINDOW_ORDER
    CLOCK_RATIO = None
    CYCLE_LIMIT = 400_000

    def mem_config(self):
        return NhMemConfig.stressed()

    def make_list(self, kind, rows):
        """(indices, FIRST, NUM, moved indices) of a case over ``rows``
        memory rows: the window starts at FIRST > 0."""
        rng = self.rng
        first = int(rng.integers(2, 5))
        num = int(rng.integers(2, 5))
        win = sorted(int(i) for i in rng.choice(range(2, rows), num, replace=False))
        # Entries before FIRST-1: descending and at or above ROWS, never read.
        early = [rows + 9 + first - j for j in range(first - 1)]
        if kind == "descend":
            prev = min(win[0] + int(rng.integers(1, 3)), rows - 1)
        elif kind == "repeat":
            prev = win[0]
        else:
            prev = win[0] - int(rng.integers(1, 3))
        # Entries after the window: out of order and out of range, not read.
        indices = early + [prev] + win + [rows + 3, 1]
        if kind == "empty":
            # A descending pair, then FIRST at COUNT: the window is empty.
            indices = early + [win[1], win[0]]
            first = len(indices)
            return indices, first, num, []
        return indices, first, num, win

    def tensor(self, rows, planes):
        rng = self.rng
        row_bytes = int(rng.integers(1, 40))
        mem_rs = row_bytes + int(rng.integers(0, 64))
        mem_ps = rows * mem_rs + int(rng.integers(0, 64))
        span = (planes - 1) * mem_ps + rows * mem_rs
        base = self.builder.alloc(span + 4096, align=4096)
        mem = base + 4096 - int(rng.integers(1, min(4096, 2 * mem_rs + 2)))
        data = self.fill_random(span)
        self.builder.write(mem, data)
        return row_bytes, mem, mem_rs, mem_ps, span, bytes(data)

    def job_body(self, job, kind, gather, heads, slot):
        """Descriptors of one case and what the checks need."""
        rng = self.rng
        rows = int(rng.integers(14, 40))
        planes = int(rng.integers(2, 4)) if heads else 1
        indices, first, num, moved = self.make_list(kind, rows)
        head_mask = (int(rng.integers(0, 1 << planes)) | 1) if heads else 0
        row_bytes, mem, mem_rs, mem_ps, span, data = self.tensor(rows, planes)
        spad_rs = row_bytes + int(rng.integers(0, 9))
        dense_rows = max(1, num)
        spad_ps = dense_rows * spad_rs + int(rng.integers(0, 16))
        spad = int(rng.integers(0, 64))
        dense = (planes - 1) * spad_ps + dense_rows * spad_rs
        flags = dict(kl=slot, kl_tokens=True, kl_heads=heads, window=(first, num))
        body = [self.bytes_in(job, 0, D.keep_slot(indices, head_mask), self.slot_addr(slot)),
                D.fence(job)]
        if gather:
            body.append(self.bytes_in(job, 3, self.fill_random(dense), spad, fence=True))
            body.append(D.dma(job, 1, "rd", mem, spad, row_bytes, rows=rows, planes=planes,
                              mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=spad_rs, spad_ps=spad_ps,
                              gather=True, fence=True, **flags))
            out, _ = self.spad_out(job, 2, spad, dense, fence=True)
            body.append(out)
        else:
            body.append(self.bytes_in(job, 1, self.fill_random(dense), spad, fence=True))
            body.append(D.dma(job, 2, "wr", mem, spad, row_bytes, rows=rows, planes=planes,
                              mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=spad_rs, spad_ps=spad_ps,
                              scatter=True, fence=True, **flags))
        info = dict(indices=indices, first=first, num=num, moved=moved, mem=mem, span=span,
                    data=data, rows=rows, planes=planes)
        return body, info

    def touches(self, bursts, lo, hi):
        beat = self.cfg.beat_bytes
        out = []
        for b in bursts:
            b_lo = b["addr"] - b["addr"] % beat
            if b_lo < hi and lo - lo % beat < b_lo + b["beats"] * beat:
                out.append(b)
        return out

    async def body(self):
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        for n, (name, kind, gather, heads, want) in enumerate(CASES):
            job = 0xC0 + n
            await self.clear_faults()
            count0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
            exp_count0 = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
            body, c = self.job_body(job, kind, gather, heads, n % 4)
            first_ar, first_aw = len(self.mem.rd_log), len(self.mem.wr_log)
            rec, state = await self.run_job(job, body)
            self.model.run()
            what = f"job {job:#x} ({name})"
            self.sb.expect(state != D.RING_ST_HALTED, f"{what}: halted its ring")
            exp = next((r.status for r in self.model.records if r.addr == rec), None)
            self.sb.expect(exp == want, f"{what}: model status {exp}, the test expects {want}")
            self.check_all(f"memory after {what}")
            await self.check_fault_record(f"fault record after {what}")
            count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC) - count0
            exp_count = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC) - exp_count0
            self.sb.expect(count == exp_count, f"{what}: {count} DESC faults counted in the "
                           f"job, model {exp_count}")
            lo, hi = c["mem"], c["mem"] + c["span"]
            if want == D.ST_DESC_ERR:
                if gather:
                    hit = self.touches(self.mem.rd_log[first_ar:], lo, hi)
                    self.sb.expect(not hit, f"{what}: {len(hit)} read bursts in the tensor, "
                                   f"first at {hit[0]['addr']:#x}" if hit else "")
                else:
                    hit = self.touches(self.mem.wr_log[first_aw:], lo, hi)
                    self.sb.expect(not hit, f"{what}: {len(hit)} write bursts into the tensor"
                                   if hit else "")
                    self.sb.expect(self.mem.read_bytes(lo, hi - lo) == c["data"],
                                   f"{what}: the scattered tensor changed")
            self.logger.info(f"{what}: list {c['indices']} FIRST={c['first']} NUM={c['num']} "
                             f"ROWS={c['rows']} planes={c['planes']}: status {exp}")
        await self.check_ring_regs()

        # Default severity: the descending case aborts its job.
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clear_faults()
        job = 0xD0
        body, c = self.job_body(job, "descend", True, False, 1)
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state}: the descending "
                       "window at default severity aborts the job")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
        await self.check_fault_record("fault record of the aborting window error")
        await self.check_ring_regs()
        self.check_memory("memory after the aborted job")
        await self.clear_faults()
        await self.restart_ring(0)
        copy, rec, _ = self.copy_job(0xD1, 2 * self.cfg.beat_bytes)
        await self.submit(0, copy)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, 0xD1, D.ST_OK)
        self.check_all("memory after the clean job")
