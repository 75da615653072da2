"""Base test of the command processor unit testbench: clock and reset from
random initial state, ring and control setup, ``spad_init_done`` raised
after a random delay (nothing may be fetched before it), the test's body,
then the checks of the scoreboard: engine ports, memory port, completion
records, and the reference model's records, fault events and ring
registers."""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from cp_clock import CpClock
from cp_env import CpEnv
from cp_params import CpParams
from cp_program import CpProgram
from model import nh_desc as D
from model.nh_model import ModelConfig, NpuModel

RING_BASES = (0x10000, 0x20000)
REC_BASE = 0x40000


class CpBaseTest(pyuvm.uvm_test):
    """A test sets SEED, CYCLE_LIMIT, RING_SIZES, USE_MODEL and writes
    ``body``; ``self.rng`` is its numpy Generator. Descriptors are placed
    with ``place`` and made visible with ``doorbell`` (the model and the
    DUT see the same rings)."""

    SEED = 1
    CYCLE_LIMIT = 200_000
    MEM_SIZE = 1 << 20
    RING_SIZES = (64, 64)
    RING_BASES = RING_BASES
    QUIESCE_LIMIT = 4000
    USE_MODEL = True

    def build_phase(self):
        self.dut = cocotb.top
        self.p = CpParams.from_env()
        self.rng = np.random.default_rng(self.SEED)
        self.clocks = CpClock(self.dut)
        self.env = CpEnv("env", self, self.dut, self.p, self.clocks, self.rng, self.MEM_SIZE,
                         self.CYCLE_LIMIT)
        cfg = ModelConfig.smallcell if self.p.name == "smallcell" else ModelConfig.macrocell
        self.model = NpuModel(cfg(mem_size=self.MEM_SIZE))
        self.prog = CpProgram()
        self.prod = [0, 0]
        self.placed = [0, 0]
        self.next_rec = REC_BASE
        self.init_done_cycle = None

    @property
    def sb(self):
        return self.env.sb

    @property
    def regs(self):
        return self.env.regs

    @property
    def eng(self):
        return self.env.eng

    def configure(self):
        """Hook: agent settings before reset ends."""

    async def run_phase(self):
        self.raise_objection()
        self.configure()
        self.clocks.start()
        self.env.start()
        await self.clocks.reset(int(self.rng.integers(4, 12)))
        await self.regs.set_level("quiesce_limit", self.QUIESCE_LIMIT)
        for r in (0, 1):
            await self.regs.setup_ring(r, self.RING_BASES[r], self.RING_SIZES[r])
            self.model.setup_ring(r, self.RING_BASES[r], self.RING_SIZES[r])
        await self.regs.set_level("ctrl_enable", 1)
        cocotb.start_soon(self._init_done(int(self.rng.integers(8, 40))))
        await self.body()
        await self.final_checks()
        assert not self.sb.errors, f"{len(self.sb.errors)} errors, first: {self.sb.errors[0]}"
        self.drop_objection()

    async def _init_done(self, delay):
        await ClockCycles(self.dut.clk, delay)
        await RisingEdge(self.dut.clk)
        self.dut.spad_init_done.value = 1
        self.init_done_cycle = self.clocks.cycle

    async def body(self):
        raise NotImplementedError

    # ------------------------------------------------------------ programs
    def cycle(self):
        return self.clocks.cycle

    def rec_addr(self):
        addr = self.next_rec
        self.next_rec += 16
        return addr

    def job(self, job_id, body, deadline=0, irq=True, rec=None):
        """JOB_BEGIN, the (uid, descriptor) pairs of ``body``, JOB_END."""
        rec = self.rec_addr() if rec is None else rec
        return ([self.prog.ctrl(D.job_begin(job_id, deadline))] + list(body)
                + [self.prog.ctrl(D.job_end(job_id, rec, irq=irq))])

    def place(self, ring, items, job=None):
        """Write descriptors at the ring's producer side (memory agent and
        model), without the doorbell. ``job``: the job id the scoreboard
        files them under (default: the JOB field of each descriptor)."""
        size = self.RING_SIZES[ring]
        cmds = []
        for uid, desc in items:
            index = self.placed[ring] % size
            addr = self.RING_BASES[ring] + D.DESC_BYTES * index
            self.env.mem.write(addr, desc)
            self.model.write(addr, desc)
            j = D.decode(desc)["job"] if job is None else job
            cmds.append(self.sb.add(uid, ring, index, addr, desc, j))
            self.placed[ring] += 1
        return cmds

    def aborted(self, job_id):
        """The scoreboard's job ``job_id`` is expected to abort: its commands
        not yet accepted are never offered."""
        for j in reversed(self.sb.jobs):
            if j["job"] == job_id and j.get("aborted") is None:
                self.sb.mark_aborted(j, self.cycle())
                return j
        raise ValueError(f"no job {job_id:#x}")

    async def doorbell(self, ring, run_model=True):
        """Write RING_PROD. The model runs what it can at once, before ring
        slots are reused (it reads descriptors from its memory image)."""
        prod = self.placed[ring] % self.RING_SIZES[ring]
        await self.regs.set_prod(ring, prod)
        self.model.doorbell(ring, prod)
        if run_model and self.USE_MODEL:
            self.model.run()

    async def submit(self, ring, items, run_model=True):
        cmds = self.place(ring, items)
        await self.doorbell(ring, run_model)
        return cmds

    async def wait_for(self, cond, what, limit=20_000):
        start = self.cycle()
        while not cond():
            await RisingEdge(self.dut.clk)
            if self.cycle() - start > limit:
                self.sb.error(f"waited {limit} cycles for {what}")
                return False
        return True

    def rings_idle(self):
        regs = self.regs
        for r in (0, 1):
            if regs.state[r] == D.RING_ST_HALTED:
                continue
            if regs.cons[r] != regs.prod[r]:
                return False
        return True

    async def wait_idle(self, limit=40_000):
        """Both rings retired or halted, engines and memory port quiet, the
        command processor not busy, for 32 cycles."""
        quiet = 0
        start = self.cycle()
        while quiet < 32:
            await RisingEdge(self.dut.clk)
            ok = (self.rings_idle() and not self.eng.busy() and not self.env.mem.outstanding()
                  and not self.regs.status.get("busy", 1))
            quiet = quiet + 1 if ok else 0
            if self.cycle() - start > limit:
                self.sb.error(f"not idle after {limit} cycles: RING_CONS {self.regs.cons}, "
                              f"RING_PROD {self.regs.prod}, states {self.regs.state}, "
                              f"status {self.regs.status}")
                return False
        return True

    # ------------------------------------------------------------ checks
    def expected_records(self):
        """(job, status, address, irq) of every record, in order: the
        model's, or for a test without the model every job that was not
        aborted, with the first nonzero status in completion order."""
        if self.USE_MODEL:
            return [(r.job, r.status, r.addr, r.irq) for r in self.model.records]
        out = []
        for j in self.sb.jobs:
            if j.get("aborted") is not None or j["je"] is None:
                continue
            status = D.ST_OK
            done = sorted((c for c in j["cmds"] if c.completed is not None),
                          key=lambda c: (c.completed, c.eng))
            for c in done:
                if c.status:
                    status = c.status
                    break
            w = D.words_of(j["je"].desc)
            irq = bool(D.get_field(w, 0, D.HDR_IRQ_EN))
            out.append((j["job"], status, w[D.JE_REC_LO_WORD], irq))
        return out

    async def final_checks(self):
        await self.wait_idle()
        await ClockCycles(self.dut.clk, 16)
        if self.USE_MODEL:
            self.model.run()
        sb = self.sb
        mem = self.env.mem
        sb.check_final()
        if self.init_done_cycle is not None:
            early = [r for r in mem.reads if r["valid"] <= self.init_done_cycle]
            sb.expect(not early, f"descriptor read before spad_init_done: {early[:1]}")
        sb.check_fetch(mem.reads, self.regs)
        sb.check_records(mem.writes, self.regs, mem.reads, self.expected_records())
        if self.USE_MODEL:
            sb.check_model(self.model, self.env.faults, self.regs)
        elif self.env.faults.events:
            sb.error(f"unexpected fault events {self.env.faults.events[:4]}")
        self.logger.info(f"{len(sb.cmds)} descriptors, {len(mem.reads)} read bursts, "
                         f"{len(mem.writes)} record writes, {len(self.env.faults.events)} "
                         f"fault events, {len(sb.irq_cycles)} cp_irq_done, "
                         f"{self.cycle()} cycles")
