"""VEC commands with FP8 and other outputs beside a streaming FP8-output
drain.

The vector unit page ("Lane datapath", "FP8 output of the floating-point
path"): the drain's floating-point post-processing and the VEC items share
the lanes and their one output conversion, each item carrying its own
output format (FP8 E4M3 or E5M2, or FP32, BF16, INT8), so a drain tile of
one FP8 format and a VEC item of another may follow each other through the
conversion in any order. Each round is one job: a MATMUL with an FP8
output (BF16 or INT8 inputs, K of 1 to 4 so that the drain streams, E4M3
and E5M2 in turn) is issued, and right after it, without a fence, six VEC
CVTs from FP32 on their own data (wide exponents, NaN, infinities, zeros,
rounding ties) with the outputs E5M2, E4M3, FP32, BF16, INT8 and E5M2
transposed, in an order that changes per round; then the MATMUL's FP32
twin (``NhFp8OutTest``) and the copies of every output. Checks: the
record and the whole memory image against the model bit for bit, the FP8
MATMUL result against the table conversion of its twin, every FP8 CVT
output against the table conversion of its FP32 input, and at least one
VEC issued while the FP8 MATMUL was still running in every round (the
engine ports' issue and completion cycles). The macrocell runs two rounds.
"""

import numpy as np
import pyuvm

from env import nh_fp8_out
from env.nh_engine_monitor import NhEngineMonitor
from env.nh_fp8_out_test import NhFp8OutTest, place_twin, twin_descriptors
from env.nh_fp_array_case import NhFpArrayCase
from env.nh_vec_test import NhVecTest
from model import nh_desc as D
from model import nh_vec as V

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_OUT_DRAIN_MIX = 0xF8D8
ROUNDS = 4
ROWS, COLS = 2, 40
VEC_OUTS = (("e5m2", False), ("e4m3", False), ("fp32", False), ("bf16", False),
            ("int8", False), ("e5m2", True))
SIZE = {"e4m3": 1, "e5m2": 1, "fp32": 4, "bf16": 2, "int8": 1}
EDGE = [np.nan, np.inf, -np.inf, 0.0, -0.0, 1 + 2**-4, 1 + 2**-3, 464.0, 61440.0, 2.0**-10,
        2.0**-17, 1e20, -3e-8]


def _round64(n):
    return -(-int(n) // 64) * 64


@pyuvm.test()
class TestFp8OutDrainMix(NhFp8OutTest, NhVecTest):
    """FP8-output drain and VEC items of other formats through the lanes."""

    SEED = SEED_FP8_OUT_DRAIN_MIX
    CYCLE_LIMIT = 1_500_000
    INIT_LIMIT = 40_000
    RING_SIZES = (32, 16)

    async def body(self):
        mon = NhEngineMonitor(self.dut, self.env.clocks).start()
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        rounds = 2 if self.cfg.name == "macrocell" else ROUNDS
        overlapped = 0
        for rnd in range(rounds):
            job = 0x70 + rnd
            in_fmt = ("bf16", "int8")[rnd % 2]
            fmt = nh_fp8_out.FP8_OUTS[rnd % 2]
            p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, in_fmt=in_fmt,
                                        m=6 * rows + 1, n=3 * cols, k=int(self.rng.integers(1, 5)),
                                        out_fmt=fmt, clip=None, a_kmajor=False, b_kmajor=False)
            case = NhFpArrayCase("matmul", self.rng, p)
            place_twin(self.builder, self.cfg.spad_bytes // 2, case)
            # VEC sources and outputs in the upper half of the scratchpad.
            base = self.cfg.spad_bytes // 2
            src = (self.rng.normal(size=(ROWS, COLS))
                   * np.exp2(self.rng.integers(-24, 20, size=(ROWS, COLS)))).astype(np.float32)
            src[0, :len(EDGE)] = np.array(EDGE, np.float32)
            src_sp = base
            nxt = _round64(base + src.nbytes)
            fills = [self.load(job, src.tobytes(), src_sp, chan=2), D.fence(job)]
            vecs, outs = [], []
            order = self.rng.permutation(len(VEC_OUTS))
            for idx in order:
                out_fmt, trans = VEC_OUTS[idx]
                size = SIZE[out_fmt]
                lines, width = (COLS, ROWS) if trans else (ROWS, COLS)
                stride = -(-width * size // 8) * 8
                c_sp, nxt = nxt, _round64(nxt + lines * stride)
                vecs.append(V.vec(job, "cvt", ROWS, COLS, src_sp, 4 * COLS, c_sp, stride,
                                  a_fmt="fp32", out_fmt=out_fmt, transpose=trans,
                                  out_signed=True))
                outs.append((out_fmt, trans, c_sp, lines, stride))
            self.sb.expect(nxt <= self.cfg.spad_bytes, "the VEC data do not fit")
            descs = twin_descriptors(case, job, fills)
            at = len(case.loads) + len(fills) + 1  # right after the FP8 MATMUL
            descs[at:at] = vecs
            stores = []
            for out_fmt, trans, c_sp, lines, stride in outs:
                st, mem = self.store(job, c_sp, lines * stride, chan=1, fence=True)
                stores.append((st, mem))
            descs += [st for st, _ in stores]
            mon.clear()
            self.logger.info(f"round {rnd} (job {job:#x}): {case.describe()}; VEC outputs "
                             f"{[VEC_OUTS[i] for i in order]}")
            await self.run_job(job, descs, f"memory after round {rnd}")
            # The FP8 MATMUL against the table conversion of its twin.
            codes = self.read_out(case, 1)
            v32 = self.read_out(case.twin, 4).view("<u4")
            bad = int((codes != nh_fp8_out.table_codes(v32, fmt)).sum())
            self.sb.expect(bad == 0, f"round {rnd}: {bad} FP8 MATMUL results differ from the "
                           "conversion of the FP32 twin")
            # Each FP8 CVT against the table conversion of its input.
            for (out_fmt, trans, c_sp, lines, stride), (_, mem) in zip(outs, stores):
                if not nh_fp8_out.is_fp8_out(out_fmt):
                    continue
                raw = np.frombuffer(self.mem.read_bytes(mem, lines * stride), np.uint8)
                got = raw.reshape(lines, stride)[:, :(ROWS if trans else COLS)]
                got = got.T if trans else got
                want = nh_fp8_out.table_codes(src.view(np.uint32), out_fmt)
                wrong = int((got != want).sum())
                self.sb.expect(wrong == 0, f"round {rnd}: CVT to {out_fmt}"
                               f"{' transposed' if trans else ''}: {wrong} codes differ from "
                               "the conversion of the input")
            arr = mon.spans(D.ENG_ARRAY)
            vec = mon.spans(D.ENG_VECTOR)
            if arr and vec:
                mm_end = arr[0][1]
                inside = sum(1 for issue, _, _, _ in vec if issue < mm_end)
                overlapped += inside > 0
                self.logger.info(f"round {rnd}: FP8 MATMUL issued at {arr[0][0]}, completed at "
                                 f"{mm_end}; VEC issues {[s[0] for s in vec]}, {inside} before "
                                 "its completion")
            self.sb.expect(len(vec) == len(VEC_OUTS) and len(arr) == 2,
                           f"round {rnd}: {len(arr)} ARRAY and {len(vec)} VEC spans")
        mon.stop()
        self.sb.expect(overlapped == rounds, f"VECs issued during the FP8 MATMUL in "
                       f"{overlapped} of {rounds} rounds")
