"""A descriptor outside a job with WAIT_EN takes no semaphore.

Descriptors, "Job selection", and command processor unit page, "CTRL
commands and jobs" and "Semaphores": a descriptor that the fetch takes at a
job boundary and that is not a JOB_BEGIN is outside a job; it does not wait
for its WAIT_SEM, completes at the job check with DESC_ERR and a DESC event
(its JOB field, its descriptor address ``RING_BASE + 64 * index``), is
issued to no engine, starts no abort, and its ring's consumer index passes
it; the next JOB_BEGIN starts its job normally.

Each case, at the default severities, submits the outside descriptors (each
with WAIT_EN on a semaphore that nothing signals, whose count is zero) and
behind them job 0x4A (JOB_BEGIN, NOP, JOB_END with a record and IRQ_EN):

* a DMA on channel 0, DIR 1, scratchpad 0x100 to memory, 64 bytes, JOB 0x49,
  on ring 0 of 64 entries right after reset and the zero sweep (no job has
  run yet), and the same on ring 1;
* two outside descriptors before the JOB_BEGIN (a DMA write and a DMA read
  on other channels, other semaphores);
* a CTRL command outside a job (a NOP, and a FENCE on ring 1);
* commands of other engine classes (a MATMUL, an IMP_CLEAR and a VEC CVT);
* a JOB_BEGIN with a static error (WAIT_EN on it), which starts no job,
  and a DMA with WAIT_EN behind it, on ring 1;
* a NOP fetched behind the JOB_END of a running copy job (the fetch is at a
  job boundary while that job still runs);
* a JOB_BEGIN (JOB 0x49) with a static error, each kind of reserved field
  in turn (header bits 28 and 31 of ``w0``, KL_SLOT, KL_EN and bits 7 and 31
  of ``w1``, IRQ_EN, WAIT_EN, SIG_EN, body words ``w3`` and ``w15``), on
  ring 0 and on ring 1: it starts no job and leaves the fetch at the job
  boundary, so the NOP and the DMA write behind it (each with WAIT_EN) and
  its JOB_END (without IRQ_EN) are outside a job too (descriptors, "Job
  selection"; command processor unit page, "Rings, fetch and wrap" and
  "Semaphores"); job 0x4A follows on the same ring;
* ring 1 left behind a failed JOB_BEGIN (JOB 0x4C, header bit 28) and a NOP
  (first without, then with WAIT_EN) with nothing more on ring 1: a copy
  job (JOB 0x4D, its write waiting on the read's signal) put on ring 0
  then runs, since the fetch is at the boundary and takes ring 0; after it
  ring 1 gets a DMA with WAIT_EN and the JOB_END (outside a job) and job
  0x4A.

Checks per case, against the model: RING_CONS and RING_STATE of both
rings (the ring passed every descriptor within RETIRE_LIMIT cycles and is
idle), STATUS,
the events at the fault manager's inputs (one DESC per outside descriptor
with its JOB field and descriptor address, nothing else), FLT_STATUS, the
DESC count, the first-error capture, the record of job 0x4A (status OK) and
its irq_done (and the copy job's record), the memory image (an outside
DMA wrote nothing, no record of a failed JOB_BEGIN's JOB_END), no engine
issue but those of the jobs' own commands, and abort_req never high.
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.nh_base_test import NhBaseTest, ring_reg
from env.nh_engine_monitor import NhEngineMonitor
from env.nh_fault_event_monitor import NhFaultEventMonitor
from model import nh_desc as D
from model import nh_vec

CONFIGS = ("smallcell", "macrocell")
SEED_WAIT_OUTSIDE_JOB = 0x0A49
OUTSIDE_JOB = 0x49
NEXT_JOB = 0x4A
COPY_JOB = 0x4B
RING1_JOB = 0x4C
RING0_JOB = 0x4D
SPAD_ADDR = 0x100
NBYTES = 64
# Semaphores that no command of the test signals (every JOB_BEGIN clears
# them, and the only outside descriptor with SIG_EN signals SEM_SIG).
SEM_A = 4
SEM_B = 11
SEM_C = 15
SEM_SIG = 9
# The semaphore of the ring 0 copy job (its read signals it, its write
# waits on it).
SEM_COPY = 6
# Each kind of static error of a JOB_BEGIN (command processor unit page,
# "CTRL commands and jobs"): (word, bit) set on a legal JOB_BEGIN, or a
# header flag that a JOB_BEGIN must not carry.
JB_RESERVED_BITS = {
    "w0 bit 28": (0, 28),
    "w0 bit 31": (0, 31),
    "w1 KL_SLOT": (1, 0),
    "w1 KL_EN": (1, 4),
    "w1 bit 7": (1, 7),
    "w1 bit 31": (1, 31),
    "w3 bit 0": (3, 0),
    "w15 bit 31": (15, 31),
}
JB_HEADER_FLAGS = {
    "IRQ_EN": {"irq": True},
    "WAIT_EN": {"wait": SEM_C},
    "SIG_EN": {"signal": SEM_SIG},
}
# Core cycles within which a case's ring must have retired everything it
# was given (a few CTRL commands and short DMAs).
RETIRE_LIMIT = 20_000


@pyuvm.test()
class TestWaitOutsideJob(NhBaseTest):
    """Outside descriptors with WAIT_EN complete with DESC_ERR at once."""

    SEED = SEED_WAIT_OUTSIDE_JOB
    CYCLE_LIMIT = 400_000
    RING_SIZES = (64, 64)

    async def body(self):
        self.flt = NhFaultEventMonitor(self.dut, self.env.clocks)
        self.flt.start()
        self.engines = NhEngineMonitor(self.dut, self.env.clocks).start()
        self.abort_cycles = []
        cocotb.start_soon(self.watch_abort())
        for name, ring, make in (
                ("the report's DMA, ring 0", 0, self.report_dma),
                ("the report's DMA, ring 1", 1, self.report_dma),
                ("two outside DMAs", 0, self.two_dmas),
                ("a NOP", 0, lambda: [D.nop(OUTSIDE_JOB, wait=SEM_B)]),
                ("a FENCE, ring 1", 1, lambda: [D.fence(OUTSIDE_JOB, wait=SEM_C)]),
                ("a MATMUL", 0, self.matmul),
                ("an IMP_CLEAR", 1, self.imp_clear),
                ("a VEC", 0, self.vec),
                ("a DMA behind a JOB_BEGIN with a static error", 1, self.behind_bad_begin),
        ):
            await self.run_case(name, ring, make(), [])
        copy, rec, _ = self.copy_job(COPY_JOB, NBYTES)
        await self.run_case("a NOP behind a running job's JOB_END", 0,
                            [D.nop(OUTSIDE_JOB, wait=SEM_A)], copy, copy_rec=rec)
        for ring in (0, 1):
            for kind in list(JB_RESERVED_BITS) + list(JB_HEADER_FLAGS):
                await self.run_case(f"a JOB_BEGIN with {kind}, ring {ring}", ring,
                                    self.failed_job_begin(kind), [])
        await self.ring1_behind_failed_job_begin(wait_first=False)
        await self.ring1_behind_failed_job_begin(wait_first=True)
        self.flt.running = False

    async def watch_abort(self):
        """Cycles in which abort_req rises (the command processor's abort to
        every engine, Unit interfaces, "Engine issue ports")."""
        top = self.dut.u_top
        while True:
            await RisingEdge(top.abort_req)
            if not self.env.clocks.in_reset:
                self.abort_cycles.append(self.cycle)

    # ------------------------------------------------------------ descriptors
    def report_dma(self):
        dst = self.builder.put(self.fill_random(NBYTES))
        return [D.dma(OUTSIDE_JOB, 0, "wr", dst, SPAD_ADDR, NBYTES, wait=SEM_A)]

    def two_dmas(self):
        dst = self.builder.put(self.fill_random(NBYTES), offset=3)
        src = self.builder.put(self.fill_random(NBYTES), offset=5)
        return [D.dma(OUTSIDE_JOB, 2, "wr", dst, SPAD_ADDR, NBYTES, wait=SEM_B),
                D.dma(OUTSIDE_JOB, 3, "rd", src, SPAD_ADDR + 0x200, NBYTES, wait=SEM_A)]

    def behind_bad_begin(self):
        """WAIT_EN on a JOB_BEGIN is a static error: it starts no job, so the
        DMA behind it is outside a job too."""
        dst = self.builder.put(self.fill_random(NBYTES), offset=1)
        return [D.job_begin(OUTSIDE_JOB, wait=SEM_B),
                D.dma(OUTSIDE_JOB, 1, "wr", dst, SPAD_ADDR, NBYTES, wait=SEM_A)]

    def matmul(self):
        m, n, k = self.cfg.array_rows, self.cfg.array_cols, 16
        return [D.matmul(OUTSIDE_JOB, 0x0, 0x400, 0x800, 0xC00, m, n, k, k, k, n,
                         wait=SEM_C)]

    def imp_clear(self):
        return [D.imp_clear(OUTSIDE_JOB, self.cfg.max_tokens, self.cfg.max_heads, wait=SEM_A)]

    def vec(self):
        return [nh_vec.vec(OUTSIDE_JOB, "cvt", 2, 8, 0x0, 8, 0x400, 32, a_fmt="int8",
                           a_signed=True, out_fmt="fp32", wait=SEM_B)]

    @staticmethod
    def bad_job_begin(kind, job):
        """A JOB_BEGIN of job ``job`` with the static error ``kind``."""
        if kind in JB_HEADER_FLAGS:
            return D.job_begin(job, **JB_HEADER_FLAGS[kind])
        word, bit = JB_RESERVED_BITS[kind]
        words = D.words_of(D.job_begin(job))
        words[word] |= 1 << bit
        return D.raw(words)

    def failed_job_begin(self, kind):
        """The JOB_BEGIN with the static error ``kind`` and behind it a NOP
        and a DMA write with WAIT_EN and its JOB_END (no IRQ_EN), all of JOB
        0x49 and all outside a job."""
        dst = self.builder.put(self.fill_random(NBYTES), offset=6)
        rec = self.builder.rec_alloc()
        return [self.bad_job_begin(kind, OUTSIDE_JOB),
                D.nop(OUTSIDE_JOB, wait=SEM_A),
                D.dma(OUTSIDE_JOB, 1, "wr", dst, SPAD_ADDR, NBYTES, wait=SEM_B),
                D.job_end(OUTSIDE_JOB, rec, irq=False)]

    # ------------------------------------------------------------ one case
    async def run_case(self, what, ring_no, outside, before, copy_rec=None):
        """``before`` (a whole job or nothing), then the ``outside``
        descriptors, then job 0x4A, on ring ``ring_no``."""
        ring = self.builder.rings[ring_no]
        mark = await self.start_case()
        first = ring.prod + len(before)
        outside_addrs = [ring.slot_addr(first + i) for i in range(len(outside))]
        job, rec = self.builder.job(NEXT_JOB, [D.nop(NEXT_JOB)], ring=ring_no)
        descs = list(before) + list(outside) + job
        self.logger.info(f"{what}: ring {ring_no}, outside descriptors at {outside_addrs}")
        await self.submit(ring_no, descs)
        cons, status = await self.settle(ring_no)
        rule = [(D.FLT_DESC, OUTSIDE_JOB, addr) for addr in outside_addrs]
        await self.check_case(what, mark, rule, cons, status, ring_no)
        records = [(rec, NEXT_JOB)] + ([(copy_rec, COPY_JOB)] if copy_rec is not None else [])
        self.check_records(what, records)
        await self.check_done(what)
        await self.check_issues(what, 2 if copy_rec is not None else 0,
                                "the copy job's DMAs only")

    async def ring1_behind_failed_job_begin(self, wait_first):
        """Ring 1 holds a failed JOB_BEGIN and a NOP (with WAIT_EN when
        ``wait_first``) and nothing more; a copy job on ring 0 then runs
        (the fetch is at the boundary, ring 0 first); after it ring 1 gets a
        DMA with WAIT_EN and the JOB_END, both outside a job, and job 0x4A."""
        what = (f"ring 1 behind a failed JOB_BEGIN (NOP {'with' if wait_first else 'without'} "
                "WAIT_EN), then ring 0")
        ring1 = self.builder.rings[1]
        mark = await self.start_case()
        addrs = [ring1.slot_addr(ring1.prod + i) for i in range(4)]
        rule = [(D.FLT_DESC, RING1_JOB, addr) for addr in addrs]
        nop = D.nop(RING1_JOB, wait=SEM_A) if wait_first else D.nop(RING1_JOB)
        await self.submit(1, [self.bad_job_begin("w0 bit 28", RING1_JOB), nop])
        cons, status = await self.settle(1)
        await self.check_case(f"{what}, step 1 (ring 1)", mark, rule[:2], cons, status, 1)
        await self.check_issues(f"{what}, step 1", 0, "none")

        mark = await self.start_case()
        src = self.builder.put(self.fill_random(NBYTES), offset=int(self.rng.integers(0, 8)))
        dst = self.builder.alloc(NBYTES + 16, offset=int(self.rng.integers(0, 8)))
        spad = SPAD_ADDR + 0x400
        body = [D.dma(RING0_JOB, 2, "rd", src, spad, NBYTES, signal=SEM_COPY),
                D.dma(RING0_JOB, 3, "wr", dst, spad, NBYTES, wait=SEM_COPY)]
        copy, copy_rec = self.builder.job(RING0_JOB, body, ring=0)
        await self.submit(0, copy)
        cons, status = await self.settle(0)
        await self.check_case(f"{what}, step 2 (ring 0)", mark, [], cons, status, 0)
        self.check_records(f"{what}, step 2", [(copy_rec, RING0_JOB)])
        self.sb.expect(self.mem.read_bytes(dst, NBYTES) == self.mem.read_bytes(src, NBYTES),
                       f"{what}: the ring 0 copy differs from its source")
        await self.check_done(f"{what}, step 2")
        await self.check_issues(f"{what}, step 2", 2, "the ring 0 copy job's DMAs")

        mark = await self.start_case()
        dma_dst = self.builder.put(self.fill_random(NBYTES), offset=7)
        rest = [D.dma(RING1_JOB, 0, "wr", dma_dst, SPAD_ADDR, NBYTES, wait=SEM_B),
                D.job_end(RING1_JOB, self.builder.rec_alloc(), irq=False)]
        job, rec = self.builder.job(NEXT_JOB, [D.nop(NEXT_JOB)], ring=1)
        await self.submit(1, rest + job)
        cons, status = await self.settle(1)
        await self.check_case(f"{what}, step 3 (ring 1)", mark, rule[2:], cons, status, 1)
        self.check_records(f"{what}, step 3", [(rec, NEXT_JOB)])
        await self.check_done(f"{what}, step 3")
        await self.check_issues(f"{what}, step 3", 0, "none")

    # ------------------------------------------------------------ checks
    async def start_case(self):
        """Clear the fault state, the interrupts and the monitors; returns
        the marks the checks count from (model events, DESC counts)."""
        await self.clear_faults()
        self.env.irq.clear()
        self.flt.clear()
        self.engines.clear()
        self.abort_cycles.clear()
        desc_before = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        return (len(self.model.faults.events), desc_before,
                self.model.faults.counts[D.FLT_DESC])

    async def settle(self, ring_no):
        """Wait (bounded) until ring ``ring_no`` has retired what it was given
        and STATUS is idle; returns (RING_CONS, STATUS)."""
        cons, _ = await self.wait_ring(ring_no, limit=RETIRE_LIMIT)
        status = await self.wait_status_idle(limit=RETIRE_LIMIT)
        await self.wait_quiet(16)
        self.model.run()
        return cons, status

    async def check_case(self, what, mark, rule, cons, status, ring_no):
        """The ring passed everything and is idle, both rings' registers and
        STATUS are the model's, and the events since ``mark`` are the
        model's and the rule's ``rule`` (DESC events of the outside
        descriptors), as are FLT_STATUS, the DESC count and the capture."""
        n_events, desc_before, model_desc_before = mark
        state = (await self.ring_state(ring_no))[1]
        exp_cons = self.builder.rings[ring_no].prod
        self.sb.expect(cons == exp_cons and state == D.RING_ST_IDLE,
                       f"{what}: RING_CONS {cons}, state {state}; expected {exp_cons}, idle")
        await self.check_ring_regs()
        exp_status = self.model.reg_read(D.REG_STATUS)
        self.sb.expect(status == exp_status,
                       f"{what}: STATUS {status:#x}, model {exp_status:#x}")

        # One DESC event per outside descriptor, the model's and the rule's.
        exp_events = [(e.src, e.job, e.info) for e in self.model.faults.events[n_events:]]
        self.sb.expect(exp_events == rule, f"{what}: model events {exp_events}, the rule "
                       f"{rule}")
        seen = [(e["src"], e["job"], e["info"]) for e in self.flt.events]
        self.sb.expect(seen == exp_events,
                       f"{what}: events at the fault manager {self.flt.events}, model "
                       f"{exp_events}")
        flt_status = await self.regs.rd(D.REG_FLT_STATUS)
        self.sb.expect(flt_status == self.model.faults.status,
                       f"{what}: FLT_STATUS {flt_status:#x}, model "
                       f"{self.model.faults.status:#x}")
        rise = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC) - desc_before
        exp_rise = self.model.faults.counts[D.FLT_DESC] - model_desc_before
        self.sb.expect(rise == exp_rise == len(rule),
                       f"{what}: DESC count rose by {rise}, model {exp_rise}")
        await self.check_fault_record(f"{what}: fault record")
        self.check_memory(f"{what}: memory")
        prod = await self.regs.rd(ring_reg(ring_no, D.RING_PROD))
        self.logger.info(f"{what}: RING{ring_no}_PROD {prod}, RING_CONS {cons}, STATUS "
                         f"{status:#x}, FLT_STATUS {flt_status:#x}")

    def check_records(self, what, records):
        """Each (record address, job) was written with status OK, the
        model's."""
        for addr, job_id in records:
            exp = next((r.status for r in self.model.records if r.addr == addr), None)
            self.sb.expect(exp == D.ST_OK, f"{what}: model status of job {job_id:#x}: {exp}")
            self.check_record(addr, job_id, D.ST_OK)

    async def check_done(self, what):
        done = self.env.irq.rises("irq_done")
        self.sb.expect(done, f"{what}: irq_done did not rise")
        await self.clear_irq()

    async def check_issues(self, what, expected, which):
        """Nothing issued the outside descriptors (``expected`` engine issues
        in all, ``which``), nothing aborted."""
        issued = [(e, op) for e in range(self.engines.ports)
                  for _, op in self.engines.issues[e]]
        self.sb.expect(len(issued) == expected,
                       f"{what}: engine issues (engine, opcode) {issued}, expected "
                       f"{expected} ({which})")
        self.sb.expect(not self.abort_cycles,
                       f"{what}: abort_req rose at cycles {self.abort_cycles}")
