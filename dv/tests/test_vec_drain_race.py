"""A VEC operation racing the drain of an ARRAY command, for each output
format of the drain, against the model.

The vector unit serves the drain stream first and a VEC in the remaining
cycles (Architecture, "Compute path"; the vector unit page, "Sources and
credits" and "VEC stream engine"): the drain's items and the VEC's items
share the pipeline, the output slots and the scratchpad lanes, each item
carrying its own configuration. Each job runs one MATMUL (INT8 operands,
per-column parameter records) and one VEC on disjoint scratchpad regions:

* INT8 output (requantized, clipped) against a SOFTMAX of FP32 rows;
* INT32 output against an ADD of FP32 A and a row-broadcast BF16 B;
* BF16 output (the floating-point output path) against a GELU of BF16 to
  FP32;
* FP32 output against a LAYERNORM of FP32 rows to BF16.

The job's loads (the MATMUL's operands and records and the VEC's operands)
and the fenced MATMUL are submitted first; once a tenth of the MATMUL's
drain vectors has been accepted, the VEC (not fenced: nothing orders it
after the MATMUL) and the fenced copies of both outputs to memory follow.
Checks: the VEC was issued before the drain's last vector and drain
vectors were accepted while it ran (the race took place; the count is
printed); both complete with the model's status (OK); the MATMUL's result
and the VEC's result match the model bit for bit (whole memory image), the
integer outputs also onnxruntime and the floating-point outputs the
float64 bound of the specified roundings; no fault is raised.
"""

import dataclasses

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge

from env.nh_array_case import NhArrayCase
from env.nh_engine_monitor import NhEngineMonitor
from env.nh_fp_array_case import NhFpArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_vec_test import image_words
from model import nh_desc as D
from model import nh_vec as V

CONFIGS = ("smallcell",)
SEED_VEC_DRAIN_RACE = 0x7ED7
SHARE = 0.1
VEC_ROWS = 16


class DrainMonitor:
    """Cycles of accepted drain vectors (``dr_valid`` and ``dr_ready`` of
    the vector unit at the top level), sampled on the falling edge."""

    def __init__(self, dut, clocks):
        self.dut = dut
        self.clocks = clocks
        self.drain = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()

    async def _run(self):
        top = self.dut.u_top
        edge = FallingEdge(self.dut.clk)
        while True:
            await edge
            if self.clocks.in_reset:
                continue
            if int(top.dr_valid.value) & int(top.dr_ready.value):
                self.drain.append(self.clocks.cycle - 1)


@pyuvm.test()
class TestVecDrainRace(NhFpTest):
    """A VEC beside a draining MATMUL of each output format."""

    SEED = SEED_VEC_DRAIN_RACE
    CYCLE_LIMIT = 600_000
    RING_SIZES = (64, 16)

    def make_model(self):
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, vector_ops=True)
        return model

    def fp32(self, shape, spread=3):
        vals = self.rng.normal(size=shape) * np.exp2(self.rng.integers(-spread, spread + 1,
                                                                       size=shape))
        return vals.astype("<f4")

    def dma_in(self, job, chan, data, spad):
        return D.dma(job, chan, "rd", self.builder.put(bytes(data)), spad, len(data))

    def table_job(self, job, spad):
        packed = []
        for g in range(D.FTAB_REGIONS):
            packed += image_words()[g * D.FTAB_SEGS:(g + 1) * D.FTAB_SEGS]
        return [self.dma_in(job, 0, V.image_bytes(packed), spad),
                V.ftab_load(job, 0xF, spad, fence=True)]

    def vec_of(self, job, kind, region):
        """(operand loads, the VEC, output (spad, bytes)) on ``region``."""
        cols = 8 * self.cfg.vec_lanes + 3
        a, b, p = region, region + 0x200, region + 0x400
        c = region + 0x600
        row = self.fp32((1, cols))
        loads = [self.dma_in(job, 0, row.tobytes(), a)]
        if kind == "softmax":
            cmd = V.vec(job, "softmax", VEC_ROWS, cols, a, 0, c, 0, scale=0.5)
            out = (c, 4 * cols)
        elif kind == "add":
            brow = (self.fp32((1, cols)).view("<u4") >> 16).astype("<u2")
            loads.append(self.dma_in(job, 1, brow.tobytes(), b))
            cmd = V.vec(job, "add", 4 * VEC_ROWS, cols, a, 0, c, 0, b=b, b_fmt="bf16",
                        b_mode="row")
            out = (c, 4 * cols)
        elif kind == "gelu":
            hrow = (row.view("<u4") >> 16).astype("<u2")
            loads[0] = self.dma_in(job, 0, hrow.tobytes(), a)
            cmd = V.vec(job, "gelu", VEC_ROWS, cols, a, 0, c, 0, a_fmt="bf16")
            out = (c, 4 * cols)
        else:
            pairs = (self.rng.normal(size=(cols, 2)) * 0.5 + [1.0, 0.0]).astype("<f4")
            loads.append(self.dma_in(job, 1, pairs.tobytes(), p))
            cmd = V.vec(job, "layernorm", VEC_ROWS, cols, a, 0, c, 0, out_fmt="bf16", p=p,
                        scale=float(np.float32(1.0 / cols)), bias=1e-5)
            out = (c, 2 * cols)
        return loads, cmd, out

    def case_of(self, out_fmt):
        m, n, k = 32, 32, 16
        if out_fmt in ("int8", "int32"):
            p = NhArrayCase.params("matmul", self.rng, self.cfg, m=m, n=n, k=k, out_fmt=out_fmt,
                                   a_kmajor=False, b_kmajor=False)
            if out_fmt == "int8":
                p["clip"] = (-100, 100) if p["out_signed"] else (10, 240)
            return NhArrayCase("matmul", self.rng, p)
        p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, in_fmt="int8",
                                    out_fmt=out_fmt, m=m, n=n, k=k, a_kmajor=False,
                                    b_kmajor=False)
        return NhFpArrayCase("matmul", self.rng, p)

    def vectors_of(self, case):
        rpv = self.cfg.vec_lanes // self.cfg.array_cols
        rows = -(-case.m_rows // self.cfg.array_rows)
        cols = -(-case.p["n"] // self.cfg.array_cols)
        return rows * cols * (self.cfg.array_rows // rpv)

    async def race(self, job, out_fmt, vec_kind, table_sp):
        case = self.case_of(out_fmt)
        free = case.place(self.builder, 0, table_sp)
        region = -(-free // 64) * 64
        if region + 0x800 > table_sp:
            raise ValueError("the VEC region overlaps the table image")
        loads, cmd, (c_sp, c_n) = self.vec_of(job, vec_kind, region)
        descs = case.descriptors(job)
        head, out = descs[:-1], descs[-1]
        c_mem = self.builder.alloc(c_n + 8)
        body = loads + list(head)
        first = len(body) + 1  # JOB_BEGIN, the loads and the MATMUL
        body += [cmd, out, D.dma(job, 1, "wr", c_mem, c_sp, c_n, fence=True)]
        all_descs, rec = self.builder.job(job, body)
        what = f"job {job:#x}: {out_fmt} drain ({case.describe()}) against {vec_kind.upper()}"
        total = self.vectors_of(case)
        mon = DrainMonitor(self.dut, self.env.clocks).start()
        engines = NhEngineMonitor(self.dut, self.env.clocks).start()
        await self.submit(0, all_descs[:first])
        self.env.watchdog.waiting_for = f"{what}: {int(SHARE * total)} drain vectors"
        while len(mon.drain) < int(SHARE * total):
            await self.cycles(1)
        await self.submit(0, all_descs[first:])
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        mon.stop()
        engines.stop()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted, fault record "
                       f"{await self.fault_record()}")
        self.sb.expect(len(mon.drain) == total,
                       f"{what}: {len(mon.drain)} drain vectors, expected {total}")
        vec = [s for s in engines.spans(D.ENG_VECTOR) if s[2] == D.OP_VEC]
        arr = engines.spans(D.ENG_ARRAY)
        self.sb.expect(len(vec) == 1 and vec[0][3] == D.ST_OK, f"{what}: VEC spans {vec}")
        self.sb.expect(len(arr) == 1 and arr[0][3] == D.ST_OK, f"{what}: ARRAY spans {arr}")
        if vec and mon.drain:
            issue, cpl = vec[0][0], vec[0][1]
            during = [c for c in mon.drain if issue <= c <= cpl]
            print(f"VEC DRAIN RACE: {self.cfg.name} {what}: VEC cycles {issue}..{cpl}, drain "
                  f"{mon.drain[0]}..{mon.drain[-1]}, {len(during)} drain vectors while the "
                  "VEC ran")
            self.sb.expect(issue < mon.drain[-1] and during,
                           f"{what}: no drain vector while the VEC ran (VEC {issue}..{cpl}, "
                           f"drain {mon.drain[0]}..{mon.drain[-1]}): no race")
        status = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(status == D.ST_OK, f"{what}: model status {status}")
        self.check_record(rec, job, D.ST_OK)
        self.check_memory(f"memory after {what}")
        if out_fmt in ("int8", "int32"):
            self.check_case_onnx(job, case)
        else:
            self.check_fp_case(job, case)

    async def body(self):
        table_sp = self.cfg.spad_bytes - 8 * D.FTAB_WORDS
        job = 0x31
        descs, rec = self.builder.job(job, self.table_job(job, table_sp))
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory("memory after the table load")
        for out_fmt, kind in (("int8", "softmax"), ("int32", "add"), ("bf16", "gelu"),
                              ("fp32", "layernorm")):
            job += 1
            await self.race(job, out_fmt, kind, table_sp)
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
