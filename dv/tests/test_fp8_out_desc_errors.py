"""Descriptor errors of the FP8 output encoding, and the commands after them.

Descriptors, jobs and numerics, "FP8 outputs": OUT_F8 (header w1 bit 7)
with OUT_FMT 2 or 3 is a descriptor error of the operand sequencer for
MATMUL, CONV and DWCONV (check bit 6, OUT_FMT, of its DESC info; the
command writes nothing) and of the vector unit for VEC (DESC event, the
opcode in info bits 7:0), and so is OUT_F8 on REQUANT (whose C is INT8); on
every opcode but MATMUL, CONV, DWCONV and VEC, OUT_F8 is a reserved header
bit, a static descriptor error of the command processor (the fault's info
the descriptor's address).

Part one runs DESC at log severity. Each case is one job: the operands, a
random fill of the failing command's output region and of a second
region, FENCE, the failing descriptor, then a legal command of the same
kind with an FP8 output (or, for the static cases, a legal FP8-output CVT)
into the second region, FENCE, both regions copied back. Cases: MATMUL with
OUT_FMT 2 and 3 (INT8 and BF16 inputs), CONV with 2 (FP8 E4M3 input),
DWCONV with 3 (FP8 E5M2 input), VEC CVT with 2 and 3, VEC REQUANT and the
attention operation ATT_P2 with OUT_F8, and OUT_F8 on NOP, DMA (a copy that must not happen), IMP_CLEAR,
FTAB_LOAD and ATTN. Each case checks the job's record (DESC_ERR), the
first-error capture against the model and its source, job and (where the
specification fixes it) info, the DESC count (one event), that the failing
command's region keeps its fill, that the legal command wrote its region,
and the memory image against the model. Part two, at the default (abort)
severity: a VEC with OUT_F8 and OUT_FMT 3 aborts its job and halts ring 0
(fault record and ring registers against the model); after a restart a
job with an FP8-output MATMUL and VEC completes OK with the model's
result. The macrocell runs the first case of each group of part one and
part two.
"""

import numpy as np
import pyuvm

from env.nh_vec_test import NhVecTest
from model import nh_desc as D
from model import nh_vec as V
from model import nh_vec_att as att

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_OUT_DESC = 0xF8D0
SEV_LOG = 0
CHK_OUT_FMT = 1 << 6
ONE_F32 = 0x3F800000
F8 = D.OUT_F8_FLAG
# Scratchpad layout of every case (bytes).
SP_A, SP_B, SP_P, SP_C, SP_OK, SP_SRC = 0x000, 0x200, 0x400, 0x600, 0x800, 0xA00
M, N, K = 4, 6, 8


@pyuvm.test()
class TestFp8OutDescErrors(NhVecTest):
    """Reserved FP8 output encodings: status, fault event, the next command."""

    SEED = SEED_FP8_OUT_DESC
    CYCLE_LIMIT = 600_000
    INIT_LIMIT = 40_000
    RING_SIZES = (32, 16)

    def operands(self, in_fmt):
        """A [M][K] and B [N][K] images of one input format (8-byte rows,
        16 for BF16) and records (bias 0, scale 1.0)."""
        if in_fmt == D.FMT_BF16:
            vals = self.fp32_values((M + N, K), spread=3)
            img = (vals.view(np.uint32) >> 16).astype("<u2").view(np.uint8)
        elif in_fmt == D.FMT_INT8:
            img = self.rng.integers(0, 256, size=(M + N, K)).astype(np.uint8)
        else:
            img = self.rng.integers(0, 0x70, size=(M + N, K)).astype(np.uint8)
        recs = D.param_records([0] * N, [ONE_F32] * N, 0, 0)
        return img[:M].tobytes(), img[M:].tobytes(), recs, img.shape[1]

    def array_cmd(self, job, kind, in_fmt, out_fmt, c, stride, **hdr):
        signed = in_fmt == D.FMT_INT8
        common = dict(a_signed=signed, b_signed=signed, in_fmt=in_fmt, out_fmt=out_fmt,
                      bias=False, **hdr)
        if kind == "matmul":
            return D.matmul(job, SP_A, SP_B, c, SP_P, M, N, K, stride, stride, 8, **common)
        conv = dict(batch=1, oh=M, ow=1, kh=1, kw=1, a_stride=stride, img_stride=M * stride,
                    c_pitch=stride, c_stride=8, **common)
        if kind == "conv":
            return D.conv(job, SP_A, SP_B, c, SP_P, n=N, cin=K, b_stride=stride, **conv)
        return D.dwconv(job, SP_A, SP_B, c, SP_P, ch=K, b_stride=stride, **conv)

    def cvt(self, job, out_fmt, c, op="cvt", a_fmt="fp32", **kw):
        """A VEC of 2 rows of 8 elements from SP_SRC into ``c``."""
        return V.vec(job, op, 2, 8, SP_SRC, 32, c, 8, a_fmt=a_fmt, out_fmt=out_fmt, **kw)

    async def run_case(self, job, name, bad, good, in_fmt=D.FMT_INT8, info=None):
        """One job of part one. ``bad`` and ``good``: functions (job) ->
        descriptor; ``info``: the DESC info the failure must raise (None: not
        fixed by the specification, or the descriptor address of a static
        error: compared through the model)."""
        a, b, recs, stride = self.operands(in_fmt)
        src = self.fp32_values((2, 8), spread=12)
        fill = self.fill_random(0x200)
        fill_ok = self.fill_random(0x200)
        body = [self.load(job, a, SP_A, chan=0), self.load(job, b, SP_B, chan=1),
                self.load(job, recs, SP_P, chan=2), self.load(job, src.tobytes(), SP_SRC),
                self.load(job, fill.tobytes(), SP_C, chan=1),
                self.load(job, fill_ok.tobytes(), SP_OK, chan=2), D.fence(job), bad(job),
                good(job)]
        out, c_mem = self.store(job, SP_C, 0x200, chan=3, fence=True)
        out_ok, ok_mem = self.store(job, SP_OK, 0x200, chan=1, fence=True)
        body += [out, out_ok]
        self.logger.info(f"job {job:#x}: {name}")
        await self.clear_faults()
        desc0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        rec = await self.run_job(job, body, f"memory after {name}")
        self.model.run()
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp == D.ST_DESC_ERR, f"{name}: model status {exp}, the test expects "
                       "DESC_ERR")
        got = await self.check_fault_record(f"{name}: fault record against the model")
        want = {"valid": 1, "src": D.FLT_DESC, "job": job}
        if info is not None:
            want["info"] = info
        fields = {key: got[key] for key in want}
        self.sb.expect(fields == want, f"{name}: fault record {fields}, expected {want}")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC) - desc0
        self.sb.expect(count == 1, f"{name}: the DESC count rose by {count}")
        raw = np.frombuffer(self.mem.read_bytes(c_mem, 0x200), np.uint8)
        self.sb.expect(np.array_equal(raw, fill), f"{name}: the failing command wrote "
                       f"{int((raw != fill).sum())} bytes")
        raw_ok = np.frombuffer(self.mem.read_bytes(ok_mem, 0x200), np.uint8)
        self.sb.expect(not np.array_equal(raw_ok, fill_ok),
                       f"{name}: the command after the error wrote nothing")

    async def body(self):
        # The macrocell runs the first case of each group and part two.
        self.macro = self.cfg.name == "macrocell"
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC)) |
                          (SEV_LOG << (2 * D.FLT_DESC)))
        job = 0x10
        arr = [("matmul", D.FMT_INT8, 2, "e4m3"), ("matmul", D.FMT_BF16, 3, "e5m2"),
               ("conv", D.FMT_FP8E4M3, 2, "e5m2"), ("dwconv", D.FMT_FP8E5M2, 3, "e4m3")]
        for kind, in_fmt, code, ok_fmt in arr[:1] if self.macro else arr:
            await self.run_case(
                job, f"{kind.upper()} OUT_F8 with OUT_FMT {code}",
                lambda j, k=kind, f=in_fmt, c=code: self.array_cmd(j, k, f, F8 | c, SP_C, 8 * (
                    2 if f == D.FMT_BF16 else 1)),
                lambda j, k=kind, f=in_fmt, o=ok_fmt: self.array_cmd(
                    j, k, f, o, SP_OK, 8 * (2 if f == D.FMT_BF16 else 1), fence=True),
                in_fmt, CHK_OUT_FMT)
            job += 1
        vec_bad = [("VEC CVT OUT_F8 with OUT_FMT 2", lambda j: self.cvt(j, F8 | 2, SP_C)),
                   ("VEC CVT OUT_F8 with OUT_FMT 3", lambda j: self.cvt(j, F8 | 3, SP_C)),
                   ("VEC REQUANT with OUT_F8",
                    lambda j: self.cvt(j, "int8", SP_C, op="requant", a_fmt="int32", p=SP_P,
                                       out_f8=True)),
                   ("VEC ATT_P2 with OUT_F8",
                    lambda j: att.att_vec(j, "att_p2", 2, 8, a=SP_SRC, a_stride=32, c=SP_C,
                                          c_stride=8, out_f8=True))]
        for name, bad in vec_bad[:1] if self.macro else vec_bad:
            # The vector unit's DESC info holds the opcode in bits 7:0 (and
            # the queue slot, which the model does not fix).
            await self.run_case(job, name, bad,
                                lambda j: self.cvt(j, "e5m2", SP_OK, fence=True))
            got = await self.fault_record()
            self.sb.expect(got["info"] & 0xFF == D.OP_VEC,
                           f"{name}: DESC info {got['info']:#x}, opcode bits not VEC")
            job += 1
        static = [
            ("NOP with OUT_F8", lambda j: D.nop(j, out_f8=True)),
            ("DMA with OUT_F8",
             lambda j: D.dma(j, 0, "rd", self.builder.put(bytes(64)), SP_C, 64, out_f8=True)),
            ("IMP_CLEAR with OUT_F8", lambda j: D.imp_clear(j, 1, 1, out_f8=True)),
            ("FTAB_LOAD with OUT_F8", lambda j: V.ftab_load(j, 0x1, SP_SRC, out_f8=True)),
            ("ATTN with OUT_F8",
             lambda j: D.attn(j, h=1, dim=8, t=8, q=SP_A, o=SP_C, o_stride=8, k=SP_B, v=SP_B,
                              work=0x1000, param=SP_P, out_f8=True)),
        ]
        for name, bad in static[:1] if self.macro else static:
            await self.run_case(job, name, bad, lambda j: self.cvt(j, "e4m3", SP_OK,
                                                                   fence=True))
            job += 1
        await self.abort_part(job)

    async def abort_part(self, job):
        """Part two (module text)."""
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clear_faults()
        src = self.fp32_values((2, 8), spread=12)
        body = [self.load(job, src.tobytes(), SP_SRC), D.fence(job),
                self.cvt(job, F8 | 3, SP_C)]
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the aborting "
                       "VEC descriptor error")
        got = await self.check_fault_record("fault record of the aborting VEC error")
        self.sb.expect(got["src"] == D.FLT_DESC, f"fault record {got}: expected DESC")
        await self.check_ring_regs()
        self.check_memory("memory after the aborted job")
        await self.clear_faults()
        await self.restart_ring(0)
        job += 1
        a, b, recs, stride = self.operands(D.FMT_FP8E4M3)
        body = [self.load(job, a, SP_A, chan=0), self.load(job, b, SP_B, chan=1),
                self.load(job, recs, SP_P, chan=2), D.fence(job),
                self.array_cmd(job, "matmul", D.FMT_FP8E4M3, "e5m2", SP_OK, stride),
                self.cvt(job, "e4m3", SP_C)]
        out, _ = self.store(job, SP_C, 0x400, chan=3, fence=True)
        await self.run_job(job, body + [out], "memory after the job that follows the abort")
        await self.check_ring_regs()
