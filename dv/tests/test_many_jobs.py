"""Many jobs on both rings: ring wrap and ring-0 priority at job boundaries.

Ring 0 has 8 slots and ring 1 has 16, so both indices wrap several times.
In each priority round a long job runs from ring 1; while it runs, another
ring-1 job and then a ring-0 job are queued: at the boundary the ring-0 job
must run first (order observed from the completion-record writes on AXI).
Then a stream of short jobs alternates between the rings. Every record and
the whole memory image are checked against the model.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_MANY_JOBS = 0x3A7B


@pyuvm.test()
class TestManyJobs(NhBaseTest):
    """Ring wrap on both rings and ring-0 priority at job boundaries."""

    SEED = SEED_MANY_JOBS
    # Register clock period drawn from the seed, AXI4-Lite back-pressure.
    CLOCK_RATIO = None
    REG_STALL = 0.2
    CYCLE_LIMIT = 300_000
    RING_SIZES = (8, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(10, 50), wr_lat=(5, 30), r_stall=0.1, w_stall=0.1)

    async def wait_running(self, ring):
        for _ in range(2000):
            _, state = await self.ring_state(ring)
            if state == D.RING_ST_RUNNING:
                return True
            await self.cycles(8)
        return False

    async def body(self):
        job_id = 1
        for rnd in range(2):
            long_descs, long_rec, _ = self.copy_job(job_id, 512 * self.cfg.beat_bytes, ring=1)
            job_id += 1
            await self.submit(1, long_descs)
            self.sb.expect(await self.wait_running(1), "ring 1 never ran its long job")
            b_descs, b_rec, _ = self.copy_job(job_id, 2 * self.cfg.beat_bytes, ring=1)
            job_id += 1
            a_descs, a_rec, _ = self.copy_job(job_id, 2 * self.cfg.beat_bytes)
            job_id += 1
            await self.submit(1, b_descs)
            await self.submit(0, a_descs)
            self.sb.expect(self.record_write_cycle(long_rec) is None,
                           f"round {rnd}: the long job ended before both jobs were queued")
            await self.wait_ring(1)
            await self.wait_ring(0)
            await self.wait_quiet()
            order = [self.record_write_cycle(r) for r in (long_rec, a_rec, b_rec)]
            self.logger.info(f"round {rnd}: record write cycles long/ring0/ring1 {order}")
            ok = None not in order and order[0] < order[1] < order[2]
            self.sb.expect(ok, f"round {rnd}: jobs retired in cycles {order}; expected the "
                           "long ring-1 job, then the ring-0 job, then the second ring-1 job")
            self.check_memory(f"memory after round {rnd}")
        # A stream of short jobs on both rings; each ring wraps.
        for n in range(10):
            ring = n % 2
            nbytes = int(self.rng.integers(1, 5 * self.cfg.beat_bytes))
            descs, rec, _ = self.copy_job(job_id, nbytes, ring=ring)
            job_id += 1
            await self.submit(ring, descs)
            if n % 2 == 1:
                await self.wait_ring(0)
                await self.wait_ring(1)
                await self.wait_quiet(16)
                self.check_memory(f"memory after stream jobs {n - 1} and {n}")
        await self.wait_ring(0)
        await self.wait_ring(1)
        await self.wait_quiet()
        for rec, job, ring in self.builder.records:
            self.check_record(rec, job, D.ST_OK)
        self.check_memory()
        await self.check_ring_regs()
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
        for r, ring in enumerate(self.builder.rings):
            self.logger.info(f"ring {r}: producer index {ring.prod}, size {ring.size}")
