"""Software abort and deadline expiry during each class of VEC operation,
against the model and the specification (Architecture, "Commands, ordering
and jobs", Abort: the compute engines drop work in flight and write nothing
more; the vector unit page, "Abort, busy and quiesce": no request is
presented from the cycle ``abort_req`` rises, so no write is granted after
it, at every stage of every operation).

Classes, each one long VEC (A read with stride 0, so that a short operand
gives many rows) between its operand loads and the fenced copy of its
output to memory:

* elementwise: ADD of an FP32 A and a row-broadcast FP32 B to FP32;
* function: GELU of FP32 to BF16;
* row operation: SOFTMAX and LAYERNORM of FP32 to FP32;
* transposed store: CVT of FP32 to INT8 with TRANSPOSE;
* attention operation: ATT_P2 from a stored state to u8.

Per class a reference job runs the operation unaborted (the model's
result, bit for bit, and the VEC's span measured); then a job is aborted by
CTRL.abort once the VEC has had its first scratchpad writes granted, and a
job with the JOB_BEGIN deadline set to the middle of the reference span is
aborted by its expiry; after each abort the class's job runs again and
must match the model bit for bit (the next job is correct on a vector unit
left clean, with the function table loaded before the aborts).

Checks for each abort: ``abort_req`` rose while the VEC ran (issued, not
completed); no write of the vector unit's scratchpad port (the top level's
write monitor) is granted from the cycle ``abort_req`` rises; no AXI write
of the aborted job lands after it; STATUS goes idle and ring 0 halts with
the model's ring registers; the fault record is the model's (SW_ABORT or
DEADLINE with the job's id); irq_fault rises; no completion record.
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge

from env.nh_att_ext_test import NhAttExtTest, f32_bits
from env.nh_matmul_mode_test import NhMatmulModeTest
from env.nh_spad_write_monitor import NhSpadWriteMonitor
from model import nh_desc as D
from model import nh_vec as V
from model import nh_vec_att as VA

CONFIGS = ("smallcell",)
SEED_VEC_ABORT_CLASSES = 0x7EAC
A_ADDR = 0x0000
B_ADDR = 0x0800
P_ADDR = 0x0C00
C_ADDR = 0x1000
COLS = 64
ATT_COLS = 512


@pyuvm.test()
class TestVecAbortClasses(NhAttExtTest):
    """Software abort and deadline during each VEC operation class."""

    SEED = SEED_VEC_ABORT_CLASSES
    CYCLE_LIMIT = 900_000
    RING_SIZES = (32, 16)
    TABLE_REGIONS = 0xF

    def build_phase(self):
        # All four regions of the function table (2 KiB) sit at the top of
        # the data area. The test's own tensors lie below the table image; the
        # attention regions that NhAttExtTest checks against the table are
        # not used.
        NhMatmulModeTest.build_phase(self)
        self.table_sp = (self.data_top - 8 * D.FTAB_WORDS) // 64 * 64
        if self.table_sp < C_ADDR + 0x800:
            raise ValueError("the test's scratchpad regions overlap the table image")

    # ------------------------------------------------------------ jobs
    def fp32(self, shape, spread=3):
        vals = self.rng.normal(size=shape) * np.exp2(self.rng.integers(-spread, spread + 1,
                                                                       size=shape))
        return vals.astype("<f4")

    def class_body(self, job, name):
        """(body, output (lo, hi) in the scratchpad) of one class's job."""
        cfg = self.cfg
        a_row = self.fp32((1, COLS))
        inputs = [(A_ADDR, a_row.tobytes())]
        if name == "elementwise":
            inputs.append((B_ADDR, self.fp32((1, COLS)).tobytes()))
            out = (C_ADDR, 4 * COLS)
            cmd = V.vec(job, "add", 24, COLS, A_ADDR, 0, C_ADDR, 0, b=B_ADDR, b_mode="row",
                        fence=True)
        elif name == "function":
            out = (C_ADDR, 2 * COLS)
            cmd = V.vec(job, "gelu", 16, COLS, A_ADDR, 0, C_ADDR, 0, out_fmt="bf16",
                        fence=True)
        elif name == "softmax":
            out = (C_ADDR, 4 * COLS)
            cmd = V.vec(job, "softmax", 12, COLS, A_ADDR, 0, C_ADDR, 0, scale=0.5, fence=True)
        elif name == "layernorm":
            pairs = (self.rng.normal(size=(COLS, 2)) * 0.5 + [1.0, 0.0]).astype("<f4")
            inputs.append((P_ADDR, pairs.tobytes()))
            out = (C_ADDR, 4 * COLS)
            cmd = V.vec(job, "layernorm", 12, COLS, A_ADDR, 0, C_ADDR, 0, p=P_ADDR,
                        scale=float(np.float32(1.0 / COLS)), bias=1e-5, fence=True)
        elif name == "transposed":
            rows = 32
            out = (C_ADDR, COLS * rows)
            cmd = V.vec(job, "cvt", rows, COLS, A_ADDR, 0, C_ADDR, rows, out_fmt="int8",
                        out_signed=True, out_zp=3, transpose=True, fence=True)
        else:
            rows = cfg.max_heads
            si = self.rng.integers(-12000, 12000, (1, ATT_COLS)).astype("<i4")
            st = np.zeros((rows, 2), dtype="<u4")
            st[:, 0] = f32_bits(float(si.max()) / 2500.0)
            st[:, 1] = f32_bits(float(ATT_COLS) / 4)
            inputs = [(A_ADDR, si.tobytes()), (P_ADDR, st.tobytes())]
            out = (C_ADDR, ATT_COLS)
            cmd = VA.att_vec(job, "att_p2", rows, ATT_COLS, a=A_ADDR, a_stride=0, p=P_ADDR,
                             scale=f32_bits(1.0 / 2500.0), row_mask=0xFFFF, c=C_ADDR,
                             c_stride=0, fence=True)
        inputs.append((out[0], bytes(self.fill_random(out[1]))))
        body = [self.bytes_in(job, i % 3, data, addr) for i, (addr, data) in enumerate(inputs)]
        body += [D.fence(job), cmd]
        return body, out

    def vec_spans(self):
        return [s for s in self.engines.spans(D.ENG_VECTOR) if s[2] == D.OP_VEC]

    async def clean_job(self, job, name):
        """The class's job unaborted, against the model: the VEC's (issue,
        completion) cycles and the job's start cycle, or None."""
        body, (lo, n) = self.class_body(job, name)
        desc, _ = self.spad_out(job, 3, lo, n, fence=True)
        body.append(desc)
        self.engines.clear()
        rec, state = await self.run_job(job, body)
        self.model.run()
        what = f"{name}: clean job {job:#x}"
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
        if state == D.RING_ST_HALTED:
            await self.restart_ring(0)
            return None
        exp = next((x.status for x in self.model.records if x.addr == rec), None)
        self.sb.expect(exp == D.ST_OK, f"{what}: model status {exp}, expected OK")
        self.check_record(rec, job, D.ST_OK)
        self.check_all(f"{what}: memory")
        spans = self.vec_spans()
        self.sb.expect(len(spans) == 1 and spans[0][3] == D.ST_OK,
                       f"{what}: VEC completions {spans}")
        count = int.from_bytes(self.mem.read_bytes(rec + 8, 8), "little")
        aw = self.record_write_cycle(rec)
        if not spans or aw is None:
            return None
        self.logger.info(f"{what}: VEC issue {spans[0][0]}, completion {spans[0][1]}, "
                         f"job start {aw - count}")
        return spans[0][0], spans[0][1], aw - count

    async def watch_abort(self):
        edge = FallingEdge(self.dut.clk)
        while self.abort_rise is None:
            await edge
            if int(self.dut.u_top.abort_req.value):
                self.abort_rise = self.env.clocks.cycle - 1

    async def aborted_job(self, job, name, deadline=0):
        kind = "deadline" if deadline else "software abort"
        what = f"{name}: {kind} (job {job:#x})"
        body, (lo, n) = self.class_body(job, name)
        desc, mem = self.spad_out(job, 3, lo, n, fence=True)
        body.append(desc)
        descs, rec = self.builder.job(job, body, deadline=deadline)
        self.model.abort_job(job, src=D.FLT_DEADLINE if deadline else D.FLT_SW_ABORT)
        spad_mon = NhSpadWriteMonitor(self.dut, self.env.clocks, ("vec", )).start()
        self.engines.clear()
        self.env.irq.clear()
        self.abort_rise = None
        watcher = cocotb.start_soon(self.watch_abort())
        await self.submit(0, descs)
        if not deadline:
            for _ in range(200_000):
                if len(spad_mon.writes["vec"]) >= 4 or self.vec_spans():
                    break
                await self.cycles(1)
            await self.regs.wr(D.REG_CTRL, 0x3)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        watcher.cancel()
        spad_mon.stop()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}")
        issues = [i for i in self.engines.issues[D.ENG_VECTOR] if i[1] == D.OP_VEC]
        self.sb.expect(len(issues) == 1 and not self.vec_spans(),
                       f"{what}: the abort did not come while the VEC ran (issues {issues}, "
                       f"completions {self.vec_spans()})")
        self.sb.expect(self.abort_rise is not None, f"{what}: abort_req never rose")
        if self.abort_rise is not None:
            if issues:
                self.sb.expect(issues[0][0] < self.abort_rise,
                               f"{what}: abort_req rose at {self.abort_rise}, before the VEC's "
                               f"issue at {issues[0][0]}")
            before = [c for c in spad_mon.writes["vec"] if c < self.abort_rise]
            late = spad_mon.after(self.abort_rise - 1)["vec"]
            self.logger.info(f"{what}: abort_req at {self.abort_rise}, {len(before)} vector "
                             f"writes before it, {len(late)} from it")
            self.sb.expect(not late, f"{what}: {len(late)} vector-unit writes granted from the "
                           f"cycle abort_req rose ({self.abort_rise}), first at {late[:1]}")
            self.check_no_write_after(self.abort_rise, what, [(mem, mem + n), (rec, rec + 16)])
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote its completion record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{what}: irq_fault not raised")
        await self.check_fault_record(f"{what}: fault record")
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory")
        await self.clear_faults()
        self.env.irq.clear()
        await self.restart_ring(0)
        self.model.run()

    async def body(self):
        job = 0x21
        rec, state = await self.run_job(job, self.table_descs(job))
        self.sb.expect(state != D.RING_ST_HALTED, "the table load halted ring 0")
        self.check_all("memory after the table load")
        for name in ("elementwise", "function", "softmax", "layernorm", "transposed",
                     "attention"):
            job += 1
            ref = await self.clean_job(job, name)
            if ref is None:
                continue
            issue, cpl, start = ref
            job += 1
            await self.aborted_job(job, name)
            job += 1
            await self.clean_job(job, name)
            job += 1
            await self.aborted_job(job, name, deadline=issue - start + (cpl - issue) // 2)
            job += 1
            await self.clean_job(job, name)
