"""Descriptor fetch error (command processor unit page, "Burst calculation",
F_DONE; Fault sources, FETCH): a job on ring 0 is running (a held DMA0
command) when the rest of it is doorbelled; the burst that holds its next
descriptors answers SLVERR on one beat. Nothing of the burst may be issued;
the FETCH event carries the running job's id and the burst's AxADDR; the
job is aborted (engines drained, no record), ring 0 halts with its consumer
index at the producer index, while a ring 1 job goes on. After
RING_CTRL.restart a clean ring 0 job completes. The second round puts the
error on the last beat of the burst only. Records, events and ring
registers against the reference model."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_FETCH = 0xFE7C


@pyuvm.test()
class TestCpFetchError(CpBaseTest):
    """A failed descriptor burst aborts its job and halts its ring."""

    SEED = SEED_CP_FETCH

    def configure(self):
        self.sb.allow_refetch = True
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 0.7
            self.eng.cfg[e].cpl_delay = (2, 25)

    async def one_round(self, job_id, err_beat):
        p = self.prog
        mem = self.env.mem
        held = p.dma(job_id, 0)
        self.eng.cfg[0].hold.add(held[0])
        head = [p.ctrl(D.job_begin(job_id)), held]
        rest = [p.dma(job_id, 1), p.matmul(job_id), p.dma(job_id, 2),
                p.ctrl(D.job_end(job_id, self.rec_addr()))]
        await self.submit(0, head)
        await self.wait_for(lambda: self.sb.by_uid[held[0]].accepted is not None, "held DMA0")
        cmds = self.place(0, rest)
        bad = cmds[0].addr
        mem.errors.append((bad, bad + D.DESC_BYTES, "read", err_beat))
        self.model.axi_error(bad, bad + D.DESC_BYTES, "slverr", "read")
        n_reads = len(mem.reads)
        self.aborted(job_id)
        await self.doorbell(0)
        # A ring 1 job meanwhile: it runs after the abort.
        await self.submit(1, self.job(job_id + 8, [p.dma(job_id + 8, 3)]))
        await self.wait_idle()
        fetch = self.env.faults.of_src(D.FLT_FETCH)
        failed = [r for r in mem.reads[n_reads:] if any(x != D.RESP_OKAY for x in r["resp"])]
        self.sb.expect(len(failed) == 1, f"{len(failed)} failing bursts")
        if fetch and failed:
            self.sb.expect(fetch[-1][3] == failed[0]["addr"],
                           f"FETCH info {fetch[-1][3]:#x}, failing burst at "
                           f"{failed[0]['addr']:#x}")
            self.sb.expect(fetch[-1][2] == job_id, f"FETCH job {fetch[-1][2]:#x}")
        for c in cmds:
            self.sb.expect(c.offered is None, f"{c.name} of the failed burst was offered")
        self.sb.expect(self.regs.state[0] == D.RING_ST_HALTED,
                       f"ring 0 state {self.regs.state[0]} after the fetch error")
        mem.errors.clear()
        self.model.clear_axi_errors()
        await self.regs.restart(0)
        self.model.restart(0)
        await ClockCycles(self.dut.clk, 4)
        await self.submit(0, self.job(job_id + 1, [p.dma(job_id + 1, 1), p.matmul(job_id + 1)]))
        await self.wait_idle()

    async def body(self):
        await self.one_round(0x80, None)
        await self.one_round(0x90, -1)
