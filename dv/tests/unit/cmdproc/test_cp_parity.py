"""Command queue parity (command processor unit page, "Queue"; Fault
sources, CMDQ_PARITY): while a job runs (a held DMA0 command), the parity
injection is armed (word, bit) and the job's next descriptors are
doorbelled, so the first of them is written into the queue with a flipped
bit. At its issue the mismatch must be found: the entry is not offered to
its engine, CMDQ_PARITY carries the job's id and the descriptor address,
``cmdq_inj_done`` pulses once, the job is aborted without a record and its
ring halts; after the restart a clean job completes. Two rounds (word 2
bit 5, word 15 bit 31). Records and ring registers against the reference
model; the event's info from the specification's fault table (descriptor
address), which the model does not give for this source."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_PARITY = 0xC0D1


@pyuvm.test()
class TestCpParity(CpBaseTest):
    """An injected parity error stops the entry and aborts the job."""

    SEED = SEED_CP_PARITY

    def configure(self):
        self.sb.allow_refetch = True
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 0.8
            self.eng.cfg[e].cpl_delay = (5, 40)

    async def one_round(self, job_id, word, bit):
        p = self.prog
        held = p.dma(job_id, 0)
        self.eng.cfg[0].hold.add(held[0])
        self.model.abort_job(job_id, src=D.FLT_CMDQ_PARITY)
        # The model runs once the whole job is in the ring.
        await self.submit(0, [p.ctrl(D.job_begin(job_id)), held], run_model=False)
        await self.wait_for(lambda: self.sb.by_uid[held[0]].accepted is not None, "held DMA0")
        n_done = len(self.regs.inj_done)
        await self.regs.inject(word, bit)
        await ClockCycles(self.dut.clk, 4)
        cmds = self.place(0, [p.dma(job_id, 1), p.matmul(job_id),
                              p.ctrl(D.job_end(job_id, self.rec_addr()))])
        await self.doorbell(0)
        # The model aborts at the job's start with info 0; the fault table
        # gives the descriptor address for this source.
        ev = self.model.faults.events[-1]
        ev.info = cmds[0].addr
        await self.wait_for(lambda: self.env.faults.of_src(D.FLT_CMDQ_PARITY) and
                            len(self.env.faults.of_src(D.FLT_CMDQ_PARITY)) > n_done,
                            "CMDQ_PARITY")
        self.aborted(job_id)
        await self.wait_idle()
        self.sb.expect(len(self.regs.inj_done) == n_done + 1,
                       f"{len(self.regs.inj_done) - n_done} cmdq_inj_done pulses")
        self.sb.expect(cmds[0].offered is None, f"{cmds[0].name} with bad parity was offered")
        self.sb.expect(self.regs.state[0] == D.RING_ST_HALTED, "ring 0 not halted")
        await self.regs.restart(0)
        self.model.restart(0)
        await ClockCycles(self.dut.clk, 4)
        await self.submit(0, self.job(job_id + 1, [p.dma(job_id + 1, 1), p.matmul(job_id + 1)]))
        await self.wait_idle()

    async def body(self):
        await self.one_round(0xC1, 2, 5)
        await self.one_round(0xC5, 15, 31)
