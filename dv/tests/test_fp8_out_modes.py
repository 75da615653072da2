"""FP8-output MATMULs with a keep list and head masks (KL_TOKENS, HM_N,
HM_K), also transposed.

Descriptors, jobs and numerics, "FP8 outputs": an FP8 output has the column
masks and the transposed stores of INT8 output, and every other rule of the
command is unchanged: with KL_TOKENS the output rows are the slot's COUNT,
with HM_N the output columns of pruned heads are neither computed nor
written, with HM_K the terms of pruned heads' K ranges are left out. Each
case writes a keep-list slot (COUNT and HEAD_MASK) by DMA, loads A, B and
the records, fills both output regions (the FP8 one and that of the FP32
twin) with random bytes, and runs the MATMUL with its FP32 twin, both with
the same keep list and masks (``NhFp8OutTest``). Cases: COUNT below M (FP8
E4M3 input, E4M3 output); HM_N with two of four heads kept (INT8 input,
E5M2 output); HM_K over five K ranges (E5M2 input, E4M3 output, special
codes); a keep list with HM_N and C_TRANS (BF16 input, E5M2 output).
Checks: every record OK, the memory image against the model bit for bit
(the results that must not be written keep the fills), the written FP8
results against the table conversion of the FP32 twin, and, except with
HM_K, within the float64 and onnxruntime bounds. The macrocell runs the
HM_N case and the transposed one.
"""

import numpy as np
import pyuvm

from env.nh_fp8_array_case import NhFp8ArrayCase
from env.nh_fp8_out_test import NhFp8OutTest
from env.nh_fp_array_case import NhFpArrayCase
from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_OUT_MODES = 0xF83E


@pyuvm.test()
class TestFp8OutModes(NhFp8OutTest, NhSelectTest):
    """Keep list, HM_N, HM_K and C_TRANS with FP8 outputs."""

    SEED = SEED_FP8_OUT_MODES
    CYCLE_LIMIT = 900_000
    INIT_LIMIT = 40_000

    def spad_top(self):
        return self.data_top

    def fill_descriptors(self, case, job):
        """The case's keep-list slot, then the fills of the output regions."""
        slot = D.keep_slot(range(case.count), case.mask)
        return ([self.bytes_in(job, 0, slot, self.slot_addr(case.slot))]
                + super().fill_descriptors(case, job))

    def make_case(self, i, in_name, fmt, m, n, k, count=None, mask=None, hm_n=False,
                  hm_k=False, c_trans=False, specials=0):
        cols = self.cfg.array_cols
        fields = dict(m=m, n=n, k=k, out_fmt=fmt, clip=None, a_kmajor=False, b_kmajor=False)
        limits = {"m": m, "n": n, "k": k}
        if in_name in ("int8", "bf16"):
            p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, in_fmt=in_name,
                                        limits=limits, **fields)
            case = NhFpArrayCase("matmul", self.rng, p)
        else:
            p = NhFp8ArrayCase.fp8_params("matmul", self.rng, self.cfg, in_name, limits=limits,
                                          specials=specials, **fields)
            case = NhFp8ArrayCase("matmul", self.rng, p)
        head_n = cols if hm_n else 0
        case.slot = i % self.SLOTS_USED
        case.count = m if count is None else count
        case.mask = 0 if mask is None else mask
        case.hdr = dict(kl=case.slot, kl_tokens=count is not None, kl_heads=mask is not None,
                        hm_n=hm_n, hm_k=hm_k, head_n=head_n, head_k=8 if hm_k else 0)
        case.p["c_trans"] = c_trans
        case.p["f64"] = not hm_k
        kept = [c for c in range(n) if not hm_n or case.mask >> (c // head_n) & 1]
        written = np.zeros((m, n), bool)
        written[:case.count, kept] = True
        case.written = written
        return case

    async def body(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        specs = [
            ("e4m3", "e4m3", 2 * rows + 3, 2 * cols + 1, 20, dict(count=rows + 2)),
            ("int8", "e5m2", rows + 1, 4 * cols, 16, dict(mask=0b0101, hm_n=True)),
            ("e5m2", "e4m3", rows, 2 * cols + 3, 40, dict(mask=0b10110, hm_k=True,
                                                           specials=2)),
            ("bf16", "e5m2", 2 * rows, 3 * cols, 24, dict(count=rows + 1, mask=0b011,
                                                           hm_n=True, c_trans=True)),
        ]
        if self.cfg.name == "macrocell":
            specs = [specs[1], specs[3]]
        cases = [self.make_case(i, *spec[:5], **spec[5]) for i, spec in enumerate(specs)]
        classes = await self.run_twin_cases(cases, first_job=0x60)
        written = sum(int(c.written.sum()) for c in cases)
        skipped = sum(int((~c.written).sum()) for c in cases)
        self.logger.info(f"{len(cases)} FP8-output MATMULs with keep lists and head masks: "
                         f"{written} results written, {skipped} not written; {classes}")
        self.sb.expect(skipped > 0 and written > 0, "no result left unwritten")
