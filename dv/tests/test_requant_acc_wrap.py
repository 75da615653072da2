"""INT32 accumulators that wrap modulo 2^32, against the model and
onnxruntime.

An accumulator leaves the int32 range only past about 33,000 k-steps of the
largest products (255 x 255), and the smallcell's scratchpad holds far less
than one such row. The operand sequencer takes scratchpad addresses modulo
the scratchpad size (its unit page, "Parameters", as the DMA does), so a
MATMUL with K = 36,000 walks the whole smallcell scratchpad more than twice
per row of A and of B. The scratchpad is first filled with one image of
bytes near the end of the operand range (244..255 unsigned, or -128..-117
signed with zero points of 127), so that every product is about +62,000 and
every accumulator passes 2^31 and wraps; the parameter records and the
output rows lie in the same image and are read as operands too. Each job
has one tile (4 x 4), whose reads all precede its output writes.

Job 1: unsigned operands, INT32 output with a bias at the int32 ends. Job 2:
signed operands, INT8 output with negative and positive multipliers. The
result is compared with the model (whole memory image) and with onnxruntime's
MatMulInteger on the operand matrices gathered from the image by the
specification's addressing (a(m,k) = A[m*A_stride + k], b(k,n) = B[n*B_stride
+ k], modulo the scratchpad size), plus bias, bit for bit, and for INT8
through the specification's requantization formula. The macrocell runs job 1
only, with the operands in 144 KiB of its scratchpad without a wrap (the
rows of B are those of A shifted by 8 bytes).
"""

import numpy as np
import pyuvm

from env.nh_base_test import NhBaseTest
from model import nh_desc as D
from model import nh_onnx_ref

CONFIGS = ("smallcell", "macrocell")
SEED_ACC_WRAP = 0xACC3
K = 36_000
M = 4
N = 4
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1


def wrap32(values):
    values = np.asarray(values, dtype=object)
    return np.array([((int(v) + (1 << 31)) % (1 << 32)) - (1 << 31) for v in values.flat],
                    dtype=np.int64).reshape(values.shape)


@pyuvm.test()
class TestRequantAccWrap(NhBaseTest):
    """MATMULs with K = 45,000 over a wrapping scratchpad: INT32 and INT8."""

    SEED = SEED_ACC_WRAP
    CYCLE_LIMIT = 400_000
    INIT_LIMIT = 40_000

    async def body(self):
        await self.run_job(0x61, signed=False, out_fmt="int32")
        if self.cfg.name != "macrocell":
            await self.run_job(0x62, signed=True, out_fmt="int8")

    def layout(self):
        """Scratchpad addresses and the bytes of the image loaded at 0."""
        size = self.cfg.spad_bytes
        if size >= 8 * K:
            # The macrocell holds the operands without wrapping: B's rows are
            # A's shifted by 8 bytes, and only this region is loaded.
            stride = -(-K // 8) * 8
            p = -(-(8 + (N - 1) * (stride + 8) + K) // 64) * 64
            return dict(a=0, a_stride=stride, b=8, b_stride=stride + 8, p=p, c=p + 256,
                        image=-(-(p + 384) // 4096) * 4096)
        return dict(a=0, a_stride=size // 2 + 8 * 37, b=size // 4 + 8 * 5,
                    b_stride=size // 8 + 8 * 11, p=size - 256, c=size - 128, image=size)

    async def run_job(self, job, signed, out_fmt):
        rng = self.rng
        size = self.cfg.spad_bytes
        lay = self.layout()
        nbytes = lay["image"]
        if signed:
            image = rng.integers(-128, -116, size=nbytes).astype(np.int8).view(np.uint8)
            zp = 127
        else:
            image = rng.integers(244, 256, size=nbytes).astype(np.uint8)
            zp = 0
        b_zp = np.full(N, zp, dtype=np.int64)
        bias = np.array([INT32_MAX, INT32_MIN, int(rng.integers(-1000, 1000)), 0],
                        dtype=np.int64)
        mult = np.array([-(1 << 30), 1 << 30, INT32_MIN, int(rng.integers(1 << 20, 1 << 30))],
                        dtype=np.int64)
        shift = np.array([24, 23, 24, 20], dtype=np.int64)
        recs = np.frombuffer(D.param_records(bias.tolist(), mult.tolist(), shift.tolist(),
                                             b_zp.tolist()), dtype=np.uint8)
        image = image.copy()
        image[lay["p"]:lay["p"] + recs.size] = recs
        mem = self.builder.put(image.tobytes())
        int32 = out_fmt == "int32"
        width = 4 * N if int32 else N
        c_stride = 16 if int32 else 8
        c_mem = self.builder.alloc(M * width)
        row = 4096
        body = [
            D.dma(job, 0, "rd", mem, 0, row, rows=nbytes // row, mem_rs=row, spad_rs=row),
            D.matmul(job, lay["a"], lay["b"], lay["c"], lay["p"], M, N, K, lay["a_stride"],
                     lay["b_stride"], c_stride, a_signed=signed, b_signed=signed,
                     out_fmt=out_fmt, out_signed=True, bias=True, a_zp=zp, out_zp=-3,
                     fence=True),
            D.dma(job, 1, "wr", c_mem, lay["c"], width, rows=M, mem_rs=width, spad_rs=c_stride,
                  fence=True),
        ]
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        cons, state = await self.wait_ring(0)
        await self.wait_quiet()
        what = f"job {job} ({'signed' if signed else 'unsigned'} operands, {out_fmt})"
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
        self.check_record(rec, job, D.ST_OK)
        self.check_memory(f"memory after {what}")

        # Independent reference: operands gathered by the specification's
        # addressing, onnxruntime's MatMulInteger, bias modulo 2^32.
        k_idx = np.arange(K, dtype=np.int64)
        a_idx = (lay["a"] + np.arange(M)[:, None] * lay["a_stride"] + k_idx[None, :]) % size
        b_idx = (lay["b"] + np.arange(N)[None, :] * lay["b_stride"] + k_idx[:, None]) % size
        dtype = np.int8 if signed else np.uint8
        a = image[a_idx].view(dtype)
        b = image[b_idx].view(dtype)
        exact = (a.astype(np.int64) - zp) @ (b.astype(np.int64) - zp)
        self.sb.expect(bool(np.all(exact > INT32_MAX)),
                       f"{what}: stimulus: exact accumulators {exact.min()}..{exact.max()} do "
                       "not all pass 2^31")
        acc = nh_onnx_ref.matmul_integer(a, b, zp, b_zp).astype(np.int64)
        v = wrap32(acc + bias[None, :])
        raw = self.mem.read_bytes(c_mem, M * width)
        if int32:
            got = np.frombuffer(bytes(raw), dtype="<i4").reshape(M, N).astype(np.int64)
            ref = v
        else:
            got = np.frombuffer(bytes(raw), dtype=np.int8).reshape(M, N).astype(np.int64)
            ref = np.zeros((M, N), dtype=np.int64)
            for n in range(N):
                s = 31 + int(shift[n])
                for m in range(M):
                    q = (int(v[m, n]) * int(mult[n]) + (1 << (s - 1))) >> s
                    ref[m, n] = min(max(q - 3, -128), 127)
        bad = int((got != ref).sum())
        self.sb.expect(bad == 0, f"{what}: {bad} results differ from onnxruntime (got "
                       f"{got.tolist()}, expected {ref.tolist()})")
        print(f"ACC WRAP: {self.cfg.name} {what}: exact accumulators {exact.min()}.."
              f"{exact.max()}, onnxruntime {acc.min()}..{acc.max()}, {bad} mismatches")
