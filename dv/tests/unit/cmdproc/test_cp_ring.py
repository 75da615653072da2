"""Ring mechanics (command processor unit page, "Rings, fetch and wrap"):
ring 0 of 7 descriptors placed across a 4 KiB boundary and ring 1 of 64.
Ring 0 runs short jobs, doorbelled one or two at a time as space frees, so
its indices wrap many times, bursts end at the ring end, at the 4 KiB
boundary and after a JOB_END (the descriptor behind it is fetched again by
the next burst). Ring 1 runs one long job against slow engines, so the
queue fills and bursts shrink to the free entries. The scoreboard checks
every burst (start at the fetch index, 1 to 4 descriptors, never past the
ring end, the page or the pending count, and as many as allowed while the
queue has room), the consumer index (one retirement per cycle), the
records and the model's ring registers; the test requires each kind of
burst end to have occurred."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_RING = 0x217C


@pyuvm.test()
class TestCpRing(CpBaseTest):
    """Burst rules, ring wrap and consumer index."""

    SEED = SEED_CP_RING
    RING_SIZES = (7, 64)
    RING_BASES = (0x10F80, 0x20000)

    def configure(self):
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 0.8
            self.eng.cfg[e].cpl_delay = (1, 20)

    def pending(self, ring):
        retired = sum(1 for c in self.sb.cmds if c.ring == ring and c.retired is not None)
        return self.placed[ring] - retired

    def short_job(self, job_id, n):
        engines = [int(e) for e in self.rng.choice((0, 1, 2, 3, 4), size=n)]
        return self.job(job_id, [self.prog.engine_cmd(job_id, e) for e in engines])

    async def body(self):
        job_id = 0x40
        for _ in range(14):
            if self.rng.random() < 0.5:
                items = self.short_job(job_id, 1) + self.short_job(job_id + 1, 1)
                job_id += 2
            else:
                items = self.short_job(job_id, int(self.rng.integers(1, 5)))
                job_id += 1
            while self.pending(0) + len(items) > self.RING_SIZES[0] - 1:
                await ClockCycles(self.dut.clk, 4)
            await self.submit(0, items)
            await ClockCycles(self.dut.clk, int(self.rng.integers(0, 60)))
        await self.wait_idle()
        # Ring 1: a long job against slow engines.
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 0.3
            self.eng.cfg[e].cpl_delay = (20, 60)
        body = [self.prog.engine_cmd(0x60, int(self.rng.integers(0, 5))) for _ in range(40)]
        await self.submit(1, self.job(0x60, body))
        await self.wait_idle()
        self.check_burst_kinds()

    def check_burst_kinds(self):
        per = max(1, D.DESC_BYTES // self.p.beat)
        kinds = {"four": 0, "ring end": 0, "page": 0, "after JOB_END": 0, "short": 0}
        reads = self.env.mem.reads
        for k, rec in enumerate(reads):
            ring = 0 if rec["addr"] < self.RING_BASES[1] else 1
            index = (rec["addr"] - self.RING_BASES[ring]) // D.DESC_BYTES
            n = rec["beats"] // per if self.p.beat < D.DESC_BYTES else rec["beats"]
            end = rec["addr"] + n * D.DESC_BYTES
            if n == 4:
                kinds["four"] += 1
            elif index + n == self.RING_SIZES[ring]:
                kinds["ring end"] += 1
            elif end % 4096 == 0:
                kinds["page"] += 1
            else:
                kinds["short"] += 1
            raw = b"".join(b.to_bytes(self.p.beat, "little") for b in rec["data"])
            for j in range(n - 1):
                if raw[64 * j] == D.OP_JOB_END:
                    kinds["after JOB_END"] += 1
                    break
        self.logger.info(f"read bursts by kind: {kinds}")
        for kind in ("four", "ring end", "page", "after JOB_END"):
            self.sb.expect(kinds[kind] > 0, f"no read burst of kind {kind!r}: {kinds}")
        wraps = sum(1 for c in self.sb.cmds if c.ring == 0) // self.RING_SIZES[0]
        self.sb.expect(wraps >= 4, f"ring 0 wrapped only {wraps} times")
