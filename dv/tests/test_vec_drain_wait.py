"""Worst-case wait of a VECTOR command behind a streaming drain.

The vector unit page ("Sources and credits", VECTOR window) bounds the wait
of a held VECTOR command: it enters the pipeline in one of its first 16
held cycles after its acceptance, whatever the drain does (a reserved
cycle in 16 has no drain vector). A token (here an FTAB_LOAD with REGIONS
zero, a descriptor error) completes six cycles after entry, so its entry is
its completion less six. CVT is one of the VEC operations of this release
(the vector unit page, "VECTOR commands" and "VEC stream engine"): the CVT
is held while the stream engine runs it, and it enters the pipeline with
its item, whose entry the engine's ``progress`` pulse marks ("progress
pulses with each completion and with each VEC item entering the pipeline");
its entry is the first such pulse after its acceptance that is not a
completion's (the cycle of an earlier VECTOR completion or the next one).
The model runs with the release's built operations (``VEC_OPS_BUILT``) and
gives every expected status and memory value.

Changed since the vector unit ran no VEC operation (the CVT then completed
as a token with NO_ENGINE): the CVT's wait is measured to its item's entry
instead of its completion less six, its status is the model's (OK), and it
reads and writes a private scratch region above the MATMUL's operands and
output (its input loaded before the fenced MATMUL), whose results are
stored to memory at the end of the job and checked against the model.

Jobs: an INT8 MATMUL of 64 x 64 x 2 (256 tiles of the smallcell, 32 of the
macrocell, each shorter than its drain, so drain vectors stream nearly back
to back) and a BF16 MATMUL of 32 x 32 x 4 with FP32 output (the
floating-point drain path). While each drains, batches of VEC and FTAB_LOAD
descriptors are submitted at fixed shares of its drain vectors. Checks:
every VECTOR command is accepted, completes with the model's status and
enters the pipeline 1 to 16 cycles after its acceptance; at least one
command of the INT8 job was held behind drain vectors in every cycle before
its entry for more than one cycle (the wait the window bounds was
exercised); the longest wait is printed (a drain with no gap for 16 cycles,
which the window alone ends, is not guaranteed by these jobs: the printed
figure says whether it occurred); the drain delivered every vector and the
results (the MATMUL's and the CVTs') match the model bit for bit (and
onnxruntime for the INT8 job); the job records and the fault record match
the model.
"""

import dataclasses

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_array_case import NhArrayCase
from env.nh_fp_array_case import NhFpArrayCase
from env.nh_fp_test import NhFpTest
from model import nh_desc as D
from model import nh_vec as V

CONFIGS = ("smallcell", "macrocell")
SEED_VEC_DRAIN_WAIT = 0x7E16
VEC_WIN = 16  # the vector unit page's bound on the held cycles
TOKEN_LATENCY = 6  # entry to completion of a VECTOR token
SHARES = (0.1, 0.25, 0.4, 0.55, 0.7, 0.85)
CVT_COLS = 4  # each CVT: one row of four FP32 elements
CVT_OUT = 64  # offset of the CVT outputs in the private region


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


class VectorPortMonitor:
    """Drain vectors accepted, VECTOR commands accepted and completed (with
    status), the VECTOR engine's progress pulses and the vector unit's
    granted scratchpad reads (cycle, word address), sampled once per core
    cycle. Drives nothing."""

    def __init__(self, top, clk, clocks):
        self.top = top
        self.clk = clk
        self.clocks = clocks
        self.drain = []
        self.accept = []
        self.cpl = []
        self.progress = []
        self.reads = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()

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
                self.accept.append(cycle)
            if _int(top.eng_cpl_valid) >> eng & 1:
                status = _int(top.eng_cpl_status) >> (eng * st_w) & ((1 << st_w) - 1)
                self.cpl.append((cycle, status))
            if _int(top.eng_progress) >> eng & 1:
                self.progress.append(cycle)
            granted = (_int(top.vec_req_valid) & _int(top.vec_req_ready)
                       & ~_int(top.vec_req_write))
            if granted:
                addrs = _int(top.vec_req_addr)
                for lane in range(lanes):
                    if granted >> lane & 1:
                        self.reads.append((cycle, addrs >> (lane * waddr_w) & mask))


@pyuvm.test()
class TestVecDrainWait(NhFpTest):
    """VECTOR commands behind a saturated drain: wait at most 16 cycles."""

    SEED = SEED_VEC_DRAIN_WAIT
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
        mon = VectorPortMonitor(self.dut.u_top, self.dut.clk, self.env.clocks).start()
        p = NhArrayCase.params("matmul", self.rng, self.cfg, m=64, n=64, k=2, out_fmt="int8",
                               a_kmajor=False, b_kmajor=False, clip=None)
        int8_case = NhArrayCase("matmul", self.rng, p)
        q = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, m=32, n=32, k=4,
                                    out_fmt="fp32", a_kmajor=False, b_kmajor=False)
        bf16_case = NhFpArrayCase("matmul", self.rng, q)
        waits = {}
        for job, case in ((0x51, int8_case), (0x52, bf16_case)):
            waits[job] = await self.run_job(job, case, mon)
        mon.stop()
        held_full = [w for w, full in waits[0x51] if full and w > 1]
        longest = max(w for ws in waits.values() for w, _ in ws)
        print(f"VECTOR WAIT: {self.cfg.name}: longest wait from acceptance to entry "
              f"{longest} cycles (bound {VEC_WIN}); INT8 job: {len(held_full)} commands held "
              f"behind drain vectors in every cycle for more than one cycle")
        self.sb.expect(held_full, "no VECTOR command waited behind a streaming drain")

    def vectors_of(self, case):
        rpv = self.cfg.vec_lanes // self.cfg.array_cols
        rows = -(-case.m_rows // self.cfg.array_rows)
        cols = -(-case.p["n"] // self.cfg.array_cols)
        return rows * cols * (self.cfg.array_rows // rpv)

    async def run_job(self, job, case, mon):
        free = case.place(self.builder, 0, self.cfg.spad_bytes)
        region = -(-free // 64) * 64
        descs_all = case.descriptors(job)
        head, out = descs_all[:-1], descs_all[-1]
        # The CVTs' input, loaded before the (fenced) MATMUL; its own
        # generator, so the MATMUL cases are those of the test's seed.
        cvt_in = np.random.default_rng(SEED_VEC_DRAIN_WAIT + job).normal(size=CVT_COLS)
        cvt_in = cvt_in.astype(np.float32).tobytes()
        head = [D.dma(job, 0, "rd", self.builder.put(cvt_in), region, len(cvt_in))] + list(head)
        batches = []
        cvts = 0
        for i in range(len(SHARES)):
            ops = [D.OP_VEC, D.OP_FTAB_LOAD, D.OP_VEC][:2 + i % 2]
            batch = []
            for op in ops:
                if op == D.OP_VEC:
                    batch.append(V.vec(job, "cvt", 1, CVT_COLS, region, 8,
                                       region + CVT_OUT + 4 * CVT_COLS * cvts, 8))
                    cvts += 1
                else:
                    batch.append(D.opcode_only(op, job))
            batches.append(batch)
        cvt_bytes = 4 * CVT_COLS * cvts
        cvt_mem = self.builder.alloc(cvt_bytes)
        body = list(head) + [d for b in batches for d in b] + [
            out, D.dma(job, 1, "wr", cvt_mem, region + CVT_OUT, cvt_bytes, fence=True)]
        descs, rec = self.builder.job(job, body)
        total = self.vectors_of(case)
        drain0, accept0, cpl0 = len(mon.drain), len(mon.accept), len(mon.cpl)
        progress0 = len(mon.progress)
        reads0 = len(mon.reads)
        first = len(head) + 1
        await self.submit(0, descs[:first])
        pos = first
        for share, batch in zip(SHARES, batches):
            self.env.watchdog.waiting_for = f"job {job}: drain share {share}"
            while len(mon.drain) < drain0 + int(share * total):
                await RisingEdge(self.dut.clk)
            await self.submit(0, descs[pos:pos + len(batch)])
            pos += len(batch)
        await self.submit(0, descs[pos:])
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        what = f"job {job} ({case.describe()})"
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
        drain = set(mon.drain[drain0:])
        accepts = mon.accept[accept0:]
        cpls = mon.cpl[cpl0:]
        count = sum(len(b) for b in batches)
        self.sb.expect(len(drain) == total, f"{what}: {len(drain)} drain vectors, expected "
                       f"{total}")
        self.sb.expect(len(accepts) == count and len(cpls) == count,
                       f"{what}: {len(accepts)} accepted, {len(cpls)} completed, {count} issued")
        waits = []
        opcodes = [D.words_of(desc)[0] & 0xFF for b in batches for desc in b]
        log = [e.status for e in self.model.log if e.op in ("VEC", "FTAB_LOAD")]
        model_sts = log[-count:]
        spec = [D.ST_OK if op == D.OP_VEC else D.ST_DESC_ERR for op in opcodes]
        self.sb.expect(model_sts == spec, f"{what}: model VECTOR statuses {model_sts}, "
                       f"expected OK (built CVT) and DESC_ERR (FTAB_LOAD) {spec}")
        cpl_cycles = {c + d for c, _ in cpls for d in (0, 1)}
        progress = [c for c in mon.progress[progress0:] if c not in cpl_cycles]
        # Grants of the CVTs' operand reads (their input words): printed only.
        a_words = set(range(region >> 3, (region + 4 * CVT_COLS + 7) >> 3))
        a_reads = [c for c, w in mon.reads[reads0:] if w in a_words]
        cvt_times = []
        for op, exp, accept, (cpl, status) in zip(opcodes, model_sts, accepts, cpls):
            if op == D.OP_VEC:
                # The CVT's item entry: its first progress pulse after acceptance.
                entry = next((c for c in progress if accept < c < cpl), cpl)
                read = next((c for c in a_reads if accept < c < cpl), None)
                cvt_times.append((accept, read, entry, cpl))
            else:
                entry = cpl - TOKEN_LATENCY
            wait = entry - accept
            full = all(c in drain for c in range(accept + 1, entry))
            waits.append((wait, full))
            self.sb.expect(status == exp, f"{what}: VECTOR status {status}, expected {exp}")
            self.sb.expect(1 <= wait <= VEC_WIN,
                           f"{what}: VECTOR command accepted at {accept} entered at {entry} "
                           f"(completion {cpl}): wait {wait}, bound {VEC_WIN}")
        self.logger.info(f"{what}: waits {waits}")
        print(f"VECTOR WAIT: {self.cfg.name}: {what}: CVT (acceptance, first operand read "
              f"grant, entry, completion): {cvt_times}")
        exp_rec = next(r for r in self.model.records if r.addr == rec)
        self.check_record(rec, job, exp_rec.status)
        self.check_memory(f"memory after {what}")
        if isinstance(case, NhFpArrayCase):
            self.check_fp_case(job, case)
        else:
            self.check_case_onnx(job, case)
        await self.check_fault_record(f"{what}: fault record")
        await self.clear_faults()
        return waits
