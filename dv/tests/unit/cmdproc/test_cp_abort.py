"""Software abort (architecture, Commands, ordering and jobs, abort; command
processor unit page, "Abort sequence"): ``sw_abort`` while a job has
commands in flight on several engines. ``abort_req`` rises, no command is
offered while it is high, every engine drops its work and raises
``quiesced`` after a random delay (the DMA channels only once the memory
port owes nothing), the descriptor read of the other ring that was just
accepted is dropped unanswered (round one, as a DMA that had not yet
issued it may do) or answered during the drain (round two), ``abort_req`` falls only after every engine showed quiesced
for two cycles, no command of the aborted job is offered afterwards, the
job writes no record, its ring halts with the consumer index at the
producer index, and the other ring's job goes on. RING_CTRL.restart
returns the ring to idle and a clean job completes. Round one aborts a
ring 0 job with a ring 1 job waiting, round two a ring 1 job; round three
aborts with no job active (queue flushed, no ring halted, the event
carries the last job's id). Records, events and ring registers against the
reference model."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_ABORT = 0xAB0C


@pyuvm.test()
class TestCpAbort(CpBaseTest):
    """Drain, flush, halt and restart."""

    SEED = SEED_CP_ABORT

    def configure(self):
        self.sb.allow_refetch = True
        self.env.mem.drop_window = 4
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 0.8
            self.eng.cfg[e].cpl_delay = (60, 200)
            self.eng.cfg[e].quiesce_delay = (1, 40)

    def long_job(self, job_id):
        engines = [int(e) for e in self.rng.choice((0, 1, 2, 3, 4), size=8)]
        return self.job(job_id, [self.prog.engine_cmd(job_id, e) for e in engines])

    async def abort_now(self, job_id):
        """Pulse sw_abort; mark the job aborted once abort_req is up; check
        the drain."""
        n_abort = len(self.sb.abort_cycles)
        await self.regs.sw_abort()
        await self.wait_for(lambda: len(self.sb.abort_cycles) > n_abort, "abort_req")
        rise = self.sb.abort_cycles[-1]
        if job_id is not None:
            self.aborted(job_id)
        n_fall = len(self.sb.abort_fall_cycles)
        await self.wait_for(lambda: len(self.sb.abort_fall_cycles) > n_fall, "abort_req to fall")
        fall = self.sb.abort_fall_cycles[-1]
        present = [e for e in range(self.p.PORTS) if self.p.present(e)]
        q = [self.eng.quiesced_cycle[e] for e in present]
        if any(c is None for c in q):
            self.sb.error(f"abort_req fell in cycle {fall} before every engine was quiesced {q}")
        else:
            self.sb.expect(fall >= max(q) + 2, f"abort_req fell in cycle {fall}, last engine "
                           f"quiesced in {max(q)}")
        self.sb.expect(any(rise <= c <= fall for c in self.regs.aborting_log) or
                       self.regs.status.get("aborting") == 0,
                       "cp_aborting not raised during the drain")
        self.logger.info(f"abort: abort_req {rise}..{fall}, engines quiesced by {max(q or [0])}, "
                         f"dropped memory requests {len(self.env.mem.dropped)}")

    async def round(self, ring, job_id):
        other = 1 - ring
        # The model aborts the job as it starts (it has no timing).
        self.model.abort_job(job_id, src=D.FLT_SW_ABORT)
        await self.submit(ring, self.long_job(job_id))
        await self.wait_for(lambda: sum(1 for c in self.sb.cmds if c.job == job_id and
                                        c.accepted is not None) >= 3, "commands in flight")
        n_reads = len(self.env.mem.reads)
        await self.submit(other, self.job(job_id + 8, [self.prog.dma(job_id + 8, 1)]),
                          run_model=False)
        # Abort as the other ring's descriptor read is accepted: the memory
        # agent drops it (round one) or answers it during the drain.
        await self.wait_for(lambda: len(self.env.mem.reads) > n_reads, "the other ring's fetch")
        n_dropped = len(self.env.mem.dropped)
        await self.abort_now(job_id)
        if self.env.mem.drop_window:
            self.sb.expect(len(self.env.mem.dropped) > n_dropped, "no request dropped at the "
                           "abort")
        self.model.run()
        await self.wait_idle()
        self.sb.expect(self.regs.state[ring] == D.RING_ST_HALTED,
                       f"ring {ring} state {self.regs.state[ring]} after the abort")
        self.sb.expect(self.regs.cons[ring] == self.regs.prod[ring],
                       f"ring {ring}: RING_CONS {self.regs.cons[ring]}, RING_PROD "
                       f"{self.regs.prod[ring]}")
        await self.regs.restart(ring)
        self.model.restart(ring)
        await ClockCycles(self.dut.clk, 4)
        self.sb.expect(self.regs.state[ring] == D.RING_ST_IDLE,
                       f"ring {ring} state {self.regs.state[ring]} after the restart")
        await self.submit(ring, self.job(job_id + 1, [self.prog.dma(job_id + 1, 2),
                                                      self.prog.matmul(job_id + 1)]))
        await self.wait_idle()

    async def body(self):
        await self.round(0, 0xA0)
        self.env.mem.drop_window = 0
        await self.round(1, 0xB0)
        # No job active: queue flushed, no ring halted. The job controller's
        # events carry the last job's id (command processor unit page,
        # "Fault events").
        last_job = 0xB1
        await self.abort_now(None)
        self.model.sw_abort()
        ev = self.model.faults.events[-1]
        ev.job = last_job
        await self.wait_idle()
        for r in (0, 1):
            self.sb.expect(self.regs.state[r] == D.RING_ST_IDLE,
                           f"ring {r} state {self.regs.state[r]} after an abort without a job")
        await self.submit(0, self.job(0xC0, [self.prog.dma(0xC0, 3)]))
        await self.wait_idle()
