"""Standalone VECTOR commands issued while a long MATMUL drains.

The vector unit takes the drain stream first and a standalone VECTOR command
in the remaining cycles (Architecture, section "Compute path"). CVT is one
of the VEC operations of this release (the vector unit page, "VECTOR
commands"), so the legal CVT of each batch runs and writes its result; the
model runs with the release's built operations (``VEC_OPS_BUILT``) and
gives every expected status and memory value. Each CVT reads and writes a
private scratch region above the MATMUL's operands and output (loaded before
the MATMUL, which is fenced), so a CVT accepted during the drain has no
data in common with it. An FTAB_LOAD with REGIONS zero is a descriptor
error, completed as a token with a DESC event whose info holds the opcode in
bits 7:0 (Faults, DESC of the vector unit). DESC is set to log severity
here, so the job goes on.

Changed since the vector unit ran no VEC operation: the CVTs complete OK
(the model's status) instead of NO_ENGINE and have their own input and
output region, stored to memory at the end of the job and checked there;
the six-cycle token timing is checked on the tokens (the FTAB_LOADs), since
a CVT is no longer a token; the vector unit's writes may lie in the
MATMUL's output rows or in the CVTs' output words and nowhere else, and
every CVT output word is written; the first DESC event is the first command
the model completes with a DESC event (the first FTAB_LOAD).

Three jobs: a 64 x 64 x 16 INT8 MATMUL (256 tiles of the smallcell), a
32 x 32 x 40 INT32 MATMUL (the drain held to one vector per INT32 beat
count by the output credits) and a 64 x 64 x 2 INT8 MATMUL, whose tiles are
shorter than their drain. The macrocell runs one job, a 256 x 256 x 16 INT8
MATMUL (128 tiles of the 32 x 16 array). Each job is
written in parts: its loads and the MATMUL first; then, each time the drain
has passed a further share of the command's vectors, a batch of VEC and
FTAB_LOAD descriptors (one VEC signalling a semaphore that a NOP waits on);
then the DMA-out of the result and JOB_END. Checks per job: every VECTOR
command is accepted and completes while drain vectors are still being
accepted, with the model's status (OK for the CVT, DESC_ERR for the
FTAB_LOAD) at the engine's completion port; each token (FTAB_LOAD)
completes six cycles after the first cycle after its acceptance in which no
drain vector entered (the vector unit's page, "VECTOR commands"); the
completion record's status against the model; the MATMUL result and the
CVT results against the model (whole memory image) and the MATMUL result
against onnxruntime; every scratchpad write of the vector unit lies inside
the MATMUL's output rows or the CVTs' output words, and each CVT output
word is written; the fault capture, FLT_STATUS,
IRQ_STATUS, the DESC event count and the ring registers against the model,
and the first DESC event's opcode field. A last job copies the whole
scratchpad to memory, which is compared with the model's scratchpad: nothing
else was written.
"""

import dataclasses

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from model import nh_desc as D
from model import nh_vec as V

CONFIGS = ("smallcell", "macrocell")
SEED_VECTOR_DRAIN = 0x7EC5
# Shares of a command's drain vectors after which a batch is submitted.
BATCH_AT = (0.1, 0.3, 0.5, 0.7)
VEC_SEM = 3
CVT_COLS = 4  # each CVT: one row of four FP32 elements
CVT_OUT = 64  # offset of the CVT outputs in the private region


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


class DrainVectorMonitor:
    """Samples the drain port of the vector unit, the VECTOR engine's issue
    and completion ports and the vector unit's granted scratchpad writes
    once per core cycle. Drives nothing."""

    def __init__(self, top, clk, clocks):
        self.top = top
        self.clk = clk
        self.clocks = clocks
        self.drain = []
        self.vec_accept = []
        # (cycle, status) of each VECTOR completion.
        self.vec_cpl = []
        # Word addresses of granted vector-unit writes.
        self.vec_writes = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    async def _run(self):
        top = self.top
        eng = D.ENG_VECTOR
        st_w = D.ST_W
        lanes = len(top.vec_req_valid)
        waddr_w = len(top.vec_req_addr) // lanes
        mask = (1 << waddr_w) - 1
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            cycle = self.clocks.cycle
            if _int(top.dr_valid) and _int(top.dr_ready):
                self.drain.append(cycle)
            if _int(top.eng_cmd_valid) >> eng & 1 and _int(top.eng_cmd_ready) >> eng & 1:
                self.vec_accept.append(cycle)
            if _int(top.eng_cpl_valid) >> eng & 1:
                status = _int(top.eng_cpl_status) >> (eng * st_w) & ((1 << st_w) - 1)
                self.vec_cpl.append((cycle, status))
            granted = (_int(top.vec_req_valid) & _int(top.vec_req_ready)
                       & _int(top.vec_req_write))
            if granted:
                addrs = _int(top.vec_req_addr)
                for lane in range(lanes):
                    if granted >> lane & 1:
                        self.vec_writes.append(addrs >> (lane * waddr_w) & mask)


@pyuvm.test()
class TestVectorDuringDrain(NhBaseTest):
    """VEC and FTAB_LOAD commands interleaved with the drain of MATMULs."""

    SEED = SEED_VECTOR_DRAIN
    CYCLE_LIMIT = 400_000
    INIT_LIMIT = 40_000
    RING_SIZES = (64, 16)

    def make_model(self):
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, vector_ops=V.VEC_OPS_BUILT)
        return model

    async def body(self):
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC)) | (D.SEV_LOG << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        mon = DrainVectorMonitor(self.dut.u_top, self.dut.clk, self.env.clocks).start()
        if self.cfg.name == "macrocell":
            # One job: 8 x 16 tiles of the 32 x 16 array.
            specs = [dict(m=256, n=256, k=16, out_fmt="int8", clip=(-100, 100))]
        else:
            specs = [
                dict(m=64, n=64, k=16, out_fmt="int8", clip=(-100, 100)),
                dict(m=32, n=32, k=40, out_fmt="int32"),
                dict(m=64, n=64, k=2, out_fmt="int8", clip=None),
            ]
        for i, fields in enumerate(specs):
            p = NhArrayCase.params("matmul", self.rng, self.cfg, **fields)
            case = NhArrayCase("matmul", self.rng, p)
            await self.run_job(0x40 + i, case, mon)
        mon.stop()
        await self.dump_scratchpad(0x4F)

    def vector_batch(self, job, index, region, first_cvt):
        """Two or three VECTOR-class descriptors; the last batch's first one
        signals VEC_SEM. The CVTs read the private region's input and write
        output ``first_cvt``, ``first_cvt + 1``... of it."""
        ops = [D.OP_VEC, D.OP_FTAB_LOAD] if index % 2 == 0 else [D.OP_FTAB_LOAD, D.OP_VEC,
                                                                   D.OP_VEC]
        descs = []
        cvt = first_cvt
        for j, op in enumerate(ops):
            hdr = {"signal": VEC_SEM} if index == len(BATCH_AT) - 1 and j == 0 else {}
            if op == D.OP_VEC:
                # A legal CVT of one row, on the private region.
                descs.append(V.vec(job, "cvt", 1, CVT_COLS, region, 8,
                                   region + CVT_OUT + 4 * CVT_COLS * cvt, 8, **hdr))
                cvt += 1
            else:
                descs.append(D.opcode_only(op, job, **hdr))  # REGIONS zero
        return descs, ops

    def vectors_of(self, case):
        rpv = self.cfg.vec_lanes // self.cfg.array_cols
        rows = -(-case.m_rows // self.cfg.array_rows)
        cols = -(-case.p["n"] // self.cfg.array_cols)
        return rows * cols * (self.cfg.array_rows // rpv)

    async def run_job(self, job, case, mon):
        ring = 0
        free = case.place(self.builder, 0, self.cfg.spad_bytes)
        region = -(-free // 64) * 64
        loads_mm_out = case.descriptors(job)
        head, out = loads_mm_out[:-1], loads_mm_out[-1]
        # The CVTs' input, loaded before the (fenced) MATMUL; its own
        # generator, so the MATMUL cases are those of the test's seed.
        cvt_in = np.random.default_rng(SEED_VECTOR_DRAIN + job).normal(size=CVT_COLS)
        cvt_in = cvt_in.astype(np.float32).tobytes()
        head = [D.dma(job, 0, "rd", self.builder.put(cvt_in), region, len(cvt_in))] + list(head)
        batches = []
        cvts = 0
        for i in range(len(BATCH_AT)):
            batches.append(self.vector_batch(job, i, region, cvts))
            cvts += batches[-1][1].count(D.OP_VEC)
        body = list(head)
        opcodes = []
        for descs, ops in batches:
            body += descs
            opcodes += ops
        cvt_bytes = 4 * CVT_COLS * cvts
        cvt_mem = self.builder.alloc(cvt_bytes)
        body += [D.nop(job, wait=VEC_SEM), out,
                 D.dma(job, 1, "wr", cvt_mem, region + CVT_OUT, cvt_bytes, fence=True)]
        descs, rec = self.builder.job(job, body)
        first = len(head) + 1  # JOB_BEGIN, loads, MATMUL
        total = self.vectors_of(case)
        drain0 = len(mon.drain)
        accept0 = len(mon.vec_accept)
        cpl0 = len(mon.vec_cpl)
        writes0 = len(mon.vec_writes)
        await self.submit(ring, descs[:first])
        pos = first
        for share, (batch, _) in zip(BATCH_AT, batches):
            await self.wait_drain(mon, drain0 + int(share * total), job)
            await self.submit(ring, descs[pos:pos + len(batch)])
            pos += len(batch)
        await self.submit(ring, descs[pos:])
        cons, state = await self.wait_ring(ring)
        await self.wait_quiet()
        what = f"job {job} ({case.describe()})"
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring {ring} halted")
        drain = mon.drain[drain0:]
        accepts = mon.vec_accept[accept0:]
        cpls = mon.vec_cpl[cpl0:]
        self.sb.expect(len(drain) == total,
                       f"{what}: {len(drain)} drain vectors accepted, expected {total}")
        self.sb.expect(len(accepts) == len(opcodes) and len(cpls) == len(opcodes),
                       f"{what}: {len(accepts)} VECTOR commands accepted and {len(cpls)} "
                       f"completed, {len(opcodes)} issued")
        expect = self.model_statuses(job, len(opcodes))
        spec = [D.ST_OK if op == D.OP_VEC else D.ST_DESC_ERR for op in opcodes]
        self.sb.expect(expect == spec, f"{what}: model VECTOR statuses {expect}, expected "
                       f"OK (built CVT) and DESC_ERR (FTAB_LOAD) {spec}")
        bad = [(c, s, e) for (c, s), e in zip(cpls, expect) if s != e]
        self.sb.expect(not bad, f"{what}: VECTOR completions with another status than the "
                       f"model's (cycle, status, expected): {bad[:4]}")
        if drain:
            inside = [c for c, _ in cpls if drain[0] < c < drain[-1]]
            self.sb.expect(len(inside) == len(cpls),
                           f"{what}: {len(inside)} of {len(cpls)} VECTOR completions between "
                           f"the first and last drain vector (cycles {drain[0]}..{drain[-1]}; "
                           f"completions {[c for c, _ in cpls]})")
            print(f"VECTOR DURING DRAIN: {self.cfg.name} job {job}: {len(drain)} drain vectors "
                  f"in cycles {drain[0]}..{drain[-1]}, {len(cpls)} VECTOR commands completed "
                  f"at {[c for c, _ in cpls]}, {len(inside)} of them inside the drain")
        tokens = [(a, c) for a, c, op in zip(accepts, cpls, opcodes) if op != D.OP_VEC]
        self.check_token_timing(drain, [a for a, _ in tokens], [c for _, c in tokens], what)
        cvt_words = set(range((region + CVT_OUT) >> 3, (region + CVT_OUT + cvt_bytes) >> 3))
        self.check_writes(case, mon.vec_writes[writes0:], what, cvt_words)
        exp_rec = next(r for r in self.model.records if r.addr == rec)
        self.check_record(rec, job, exp_rec.status)
        self.check_memory(f"memory after {what}")
        self.check_case_onnx(job, case)
        first_event = next(op for op, st in zip(opcodes, expect) if st != D.ST_OK)
        await self.check_faults(job, first_event, what)
        await self.check_ring_regs()
        await self.clear_faults()

    async def wait_drain(self, mon, count, job):
        self.env.watchdog.waiting_for = f"job {job}: {count} drain vectors"
        while len(mon.drain) < count:
            await RisingEdge(self.dut.clk)

    def model_statuses(self, job, count):
        """The model's statuses of the job's last ``count`` VECTOR commands."""
        log = [e.status for e in self.model.log if e.op in ("VEC", "FTAB_LOAD")]
        return log[-count:]

    def check_token_timing(self, drain, accepts, cpls, what):
        """The vector unit's page: a held VECTOR command enters the pipeline
        in the first cycle after its acceptance in which no drain vector
        (and no ARRAY token: none here) enters, and completes six cycles
        after entry."""
        busy = set(drain)
        late = []
        held = 0
        for accept, (cpl, _) in zip(accepts, cpls):
            entry = accept + 1
            while entry in busy:
                entry += 1
            held += entry - accept - 1
            if cpl != entry + 6:
                late.append((accept, entry, cpl))
        print(f"VECTOR DURING DRAIN: {self.cfg.name}: {what}: VECTOR tokens held "
              f"{held} cycles in all by drain vectors")
        self.sb.expect(not late, f"{what}: VECTOR completions not six cycles after the first "
                       f"cycle without a drain vector (accepted, expected entry, completion): "
                       f"{late[:4]}")

    def check_writes(self, case, writes, what, cvt_words):
        """Every granted vector-unit write lies in a word of the output rows
        or of the CVTs' outputs; every CVT output word is written."""
        words = set(cvt_words)
        for m in range(case.m_rows):
            lo = case.c_spad + m * case.c_stride
            hi = lo + case.out_width()
            words.update(range(lo >> 3, (hi + 7) >> 3))
        outside = sorted(set(w for w in writes if w not in words))
        self.sb.expect(bool(writes) and not outside,
                       f"{what}: {len(writes)} vector-unit writes, {len(outside)} words outside "
                       f"the output rows and the CVT outputs (first "
                       f"{[hex(w << 3) for w in outside[:4]]})")
        missed = sorted(cvt_words - set(writes))
        self.sb.expect(not missed, f"{what}: CVT output words not written by the vector unit: "
                       f"{[hex(w << 3) for w in missed[:4]]}")

    async def check_faults(self, job, first_op, what):
        got = await self.check_fault_record(f"{what}: fault record")
        self.sb.expect(got["src"] == D.FLT_DESC and got["info"] & 0xFF == first_op,
                       f"{what}: first fault source {got['src']} info {got['info']:#x}, "
                       f"expected DESC with opcode {first_op:#x} in bits 7:0")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        exp = self.model.faults.counts[D.FLT_DESC]
        self.sb.expect(count & 0xFFFF == exp,
                       f"{what}: DESC event count {count & 0xFFFF}, expected {exp}")
        irq = await self.regs.rd(D.REG_IRQ_STATUS)
        self.sb.expect(irq == self.model.irq_status,
                       f"{what}: IRQ_STATUS {irq:#x}, expected {self.model.irq_status:#x}")

    async def dump_scratchpad(self, job):
        """Copy the whole scratchpad to memory and compare it with the model."""
        row = 4096
        rows = self.cfg.spad_bytes // row
        dst = self.builder.alloc(self.cfg.spad_bytes)
        body = [D.dma(job, 0, "wr", dst, 0, row, rows=rows, mem_rs=row, spad_rs=row)]
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory("memory after the scratchpad copy")
        self.sb.expect(np.array_equal(self.model.mem_np[dst:dst + self.cfg.spad_bytes],
                                      self.model.spad_np),
                       "model: the scratchpad copy differs from the model's scratchpad")
