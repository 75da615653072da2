"""Cycles of each VEC operation class from issue to completion against the
specification's rate, with every result against the model.

The specification's rates (Architecture, "Compute path"; Descriptors, jobs
and numerics, "VECTOR commands", "Rates"; the vector unit page): the lanes
take one vector of ``VEC_LANES`` elements per cycle for every elementwise
and function operation (GELU and SILU included), for every pass of SOFTMAX
and LAYERNORM (three passes, the next row's first pass overlapping the
current row's later passes) and for the attention operations; the
scratchpad port moves ``VEC_SP_LANES`` words per cycle, reads and writes
together; a transposed store writes whole words. A vector whose passes
take ``p`` lane cycles and whose reads and writes take ``w`` words
therefore takes ``max(p, w / VEC_SP_LANES)`` cycles, and a command of
``V`` vectors at most ``V * max(p, w / VEC_SP_LANES) + latency`` cycles
from its issue (the handshake on the VECTOR engine port) to its
completion (the engine's ``cpl_valid``). Words per vector (``N`` =
``VEC_LANES``, ``s`` element bytes): ``N * s / 8`` per tensor read or
written; SOFTMAX reads A three times and LAYERNORM also its ``gamma`` and
``beta`` pairs (``N`` words); a transposed store writes the same bytes in
whole words; ATT_P1 reads A, ATT_P2 reads A and writes a u8 row, ATT_IMP
reads A (the token beats go to the importance tables).

Latency allowances: those of the vector unit page, "Lane datapath,
reduction tree and operation classes", "Rates" (the bounds that a test can
check; ``Q = 8 + NH_FNU_LAT`` = 19 a loop's latency, ``T = 18 + 4 log2 N``
the reduction tree's SUM latency, ``J`` the operation's loops through the
function evaluation unit, no drain vector here): ``29 + J Q`` for the
elementwise (``J`` = 0) and function operations (EXP, RECIP and RSQRT one
loop, SILU two, GELU five), ``2 (T + Q) + 2 Q + 29`` for SOFTMAX and
LAYERNORM (the next row's first pass overlapping this row's later passes,
so the scalar waits count once), ``2 T + 2 Q + 29 + S`` for ATT_P1 and
``3 Q + 29 + S + R`` for ATT_P2 and ATT_IMP, with the start ``S`` (a cycle
per row for the row bases and, unless ATT_INIT, the state reads: ``ROWS +
NH_SPAD_RD_LAT + 4``), the recips ``R = 12 ROWS`` and, for ATT_IMP, the last
group's token beats (``8 N`` positions in aligned pairs, one beat per
cycle). The transposed store, for which the page states no latency of its
own, takes the elementwise figure (whole words add no register to the
page's ten). The per-vector rate is not taken from that table's lane
cycles: it is the specification's target, one vector per cycle per pass;
an operation whose specified rounding needs more dependent multiplies per
element than the lane's one multiplier gives misses it by the page's
reason, and is listed as a known failure with its measured figure.

Cases (macrocell, ``N`` = 32, ``VEC_SP_LANES`` = 4), INT8 operands, so that
the lanes' rate is what the scratchpad allows most tightly: CVT, ADD, MUL
(B row broadcast) and AFFINE over 16 rows of ``8 N`` elements; EXP, SILU
and GELU to INT8, RECIP and RSQRT to BF16, over the same shape; SOFTMAX
and LAYERNORM to BF16 over 16 rows of ``4 N``; a transposed CVT over 32
rows of ``4 N``; ATT_P1 with ATT_INIT, then ATT_P2 and ATT_IMP from the
state it stored, over MAX_HEADS = 16 rows of ``8 N`` positions.
Each VEC is fenced, so it runs alone; its inputs are loaded and its
output copied to memory in the same job, and the memory image (and the
token table after ATT_IMP) must match the model bit for bit. The test
prints, per case, the measured cycles, the bound and the cycles per
vector; a case above its bound fails the test.
"""

import math
from dataclasses import dataclass

import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, f32_bits, round8
from env.nh_matmul_mode_test import NhMatmulModeTest
from model import nh_desc as D
from model import nh_vec as V
from model import nh_vec_att as VA

CONFIG = "macrocell"
SEED_VEC_RATE = 0x7E8A
SIZE = {"int8": 1, "bf16": 2, "int32": 4, "fp32": 4}
SPAD_RD_LAT = 5  # NH_SPAD_RD_LAT, the scratchpad read latency
FNU_LAT = 11  # NH_FNU_LAT, the function evaluation unit's lane latency
LOOP = 8 + FNU_LAT  # Q: one loop from register 8 through the evaluation unit
LAT_VEC = 29  # first item entry, the ten registers, the store and the completion
RECIP_CYCLES = 12  # one row-path recip request at a time, at most 12 cycles each
ATT_SCALE = 1.0 / 2500.0


@dataclass
class RateCase:
    name: str
    desc: bytes
    vectors: int
    passes: int  # lane cycles per vector
    words: float  # scratchpad words per vector, reads and writes
    latency: int
    cycles: int = None

    def bound(self, sp_lanes):
        return math.ceil(self.vectors * max(self.passes, self.words / sp_lanes)) + self.latency


@pyuvm.test()
class TestVecRate(NhAttExtTest):
    """Issue-to-completion cycles of each VEC operation class against the
    specification's rate; results against the model."""

    SEED = SEED_VEC_RATE
    CYCLE_LIMIT = 400_000
    TABLE_REGIONS = 0xF

    def build_phase(self):
        # All four regions of the function table (2 KiB) sit at the top of
        # the data area. The test's own tensors lie below the table image
        # (``alloc`` checks it); the attention regions that NhAttExtTest
        # checks against the table are not used.
        NhMatmulModeTest.build_phase(self)
        self.table_sp = (self.data_top - 8 * D.FTAB_WORDS) // 64 * 64

    # ------------------------------------------------------------ layout
    def alloc(self, nbytes):
        addr = self._next
        self._next = (addr + int(nbytes) + 63) // 64 * 64
        if self._next > self.table_sp:
            raise ValueError("the test's tensors do not fit below the table image")
        return addr

    def tree_lat(self):
        """T: the reduction tree's SUM latency."""
        return 18 + 4 * int(math.log2(self.cfg.vec_lanes))

    def vwords(self, fmt):
        """Scratchpad words of one vector of ``fmt`` elements."""
        return self.cfg.vec_lanes * SIZE[fmt] / 8

    def tensor(self, rows, cols, fmt, lo=-128, hi=128):
        """Random INT8 (values in [lo, hi)) or INT32 tensor: (bytes, stride)."""
        stride = round8(cols * SIZE[fmt])
        img = np.zeros((rows, stride), dtype=np.uint8)
        if fmt == "int8":
            vals = self.rng.integers(lo, hi, (rows, cols)).astype(np.int8).view(np.uint8)
        else:
            vals = self.rng.integers(lo, hi, (rows, cols)).astype("<i4").view(np.uint8)
        img[:, :vals.shape[1]] = vals
        return img.tobytes(), stride

    def new_input(self, rows, cols, fmt, **kw):
        data, stride = self.tensor(rows, cols, fmt, **kw)
        addr = self.alloc(len(data))
        self.inputs.append((addr, data))
        return addr, stride

    def new_output(self, rows, cols, fmt, transpose=False):
        if transpose:
            rows, cols = cols, rows
        stride = round8(cols * SIZE[fmt])
        addr = self.alloc(rows * stride)
        self.outputs.append((addr, rows * stride))
        return addr, stride

    # ------------------------------------------------------------ cases
    def elementwise(self, job):
        n = self.cfg.vec_lanes
        rows, cols = 16, 8 * n
        vecs = rows * cols // n
        a, a_st = self.new_input(rows, cols, "int8")
        b, b_st = self.new_input(rows, cols, "int8")
        brow, _ = self.new_input(1, cols, "int8")
        w8 = self.vwords("int8")
        w16 = self.vwords("bf16")
        cases = []
        c, c_st = self.new_output(rows, cols, "int8")
        cases.append(RateCase("CVT int8 -> int8", V.vec(
            job, "cvt", rows, cols, a, a_st, c, c_st, a_fmt="int8", out_fmt="int8",
            a_signed=True, out_signed=True, fence=True), vecs, 1, 2 * w8, LAT_VEC))
        c, c_st = self.new_output(rows, cols, "int8")
        cases.append(RateCase("ADD int8 + int8 -> int8", V.vec(
            job, "add", rows, cols, a, a_st, c, c_st, a_fmt="int8", out_fmt="int8",
            b=b, b_stride=b_st, b_fmt="int8", b_mode="tensor", a_signed=True, b_signed=True,
            out_signed=True, fence=True), vecs, 1, 3 * w8, LAT_VEC))
        c, c_st = self.new_output(rows, cols, "bf16")
        cases.append(RateCase("MUL int8 * int8 row -> bf16", V.vec(
            job, "mul", rows, cols, a, a_st, c, c_st, a_fmt="int8", out_fmt="bf16",
            b=brow, b_fmt="int8", b_mode="row", a_signed=True, b_signed=True, fence=True),
            vecs, 1, 2 * w8 + w16, LAT_VEC))
        c, c_st = self.new_output(rows, cols, "int8")
        cases.append(RateCase("AFFINE int8 -> int8", V.vec(
            job, "affine", rows, cols, a, a_st, c, c_st, a_fmt="int8", out_fmt="int8",
            a_signed=True, out_signed=False, out_zp=128, scale=0.75, bias=-3.5, fence=True),
            vecs, 1, 2 * w8, LAT_VEC))
        return cases

    def functions(self, job):
        n = self.cfg.vec_lanes
        rows, cols = 16, 8 * n
        vecs = rows * cols // n
        a, a_st = self.new_input(rows, cols, "int8", lo=-3, hi=5)
        g, g_st = self.new_input(rows, cols, "int8", lo=-20, hi=21)
        pos, p_st = self.new_input(rows, cols, "int8", lo=1, hi=100)
        w8 = self.vwords("int8")
        cases = []
        for op, src, out_fmt, loops in (("exp", (a, a_st), "int8", 1),
                                        ("recip", (a, a_st), "bf16", 1),
                                        ("rsqrt", (pos, p_st), "bf16", 1),
                                        ("silu", (g, g_st), "int8", 2),
                                        ("gelu", (g, g_st), "int8", 5)):
            c, c_st = self.new_output(rows, cols, out_fmt)
            out_signed = op != "exp"
            cases.append(RateCase(f"{op.upper()} int8 -> {out_fmt}", V.vec(
                job, op, rows, cols, src[0], src[1], c, c_st, a_fmt="int8", out_fmt=out_fmt,
                a_signed=True, out_signed=out_signed, fence=True), vecs, 1,
                w8 + self.vwords(out_fmt), LAT_VEC + loops * LOOP))
        return cases

    def row_ops(self, job):
        n = self.cfg.vec_lanes
        rows, cols = 16, 4 * n
        vecs = rows * cols // n
        a, a_st = self.new_input(rows, cols, "int8", lo=-40, hi=40)
        gb = self.fp32_pairs(cols)
        pairs = self.alloc(len(gb))
        self.inputs.append((pairs, gb))
        w8 = self.vwords("int8")
        w16 = self.vwords("bf16")
        lat = 2 * (self.tree_lat() + LOOP) + 2 * LOOP + LAT_VEC
        cases = []
        c, c_st = self.new_output(rows, cols, "bf16")
        cases.append(RateCase("SOFTMAX int8 -> bf16", V.vec(
            job, "softmax", rows, cols, a, a_st, c, c_st, a_fmt="int8", out_fmt="bf16",
            a_signed=True, scale=0.125, fence=True), vecs, 3, 3 * w8 + w16,
            lat))
        c, c_st = self.new_output(rows, cols, "bf16")
        cases.append(RateCase("LAYERNORM int8 -> bf16", V.vec(
            job, "layernorm", rows, cols, a, a_st, c, c_st, a_fmt="int8", out_fmt="bf16",
            a_signed=True, p=pairs, scale=float(np.float32(1.0 / cols)), bias=1e-5,
            fence=True), vecs, 3, 3 * w8 + w16 + n, lat))
        return cases

    def fp32_pairs(self, cols):
        vals = self.rng.normal(size=(cols, 2)) * 0.5 + np.array([1.0, 0.0])
        return vals.astype("<f4").tobytes()

    def transposed(self, job):
        n = self.cfg.vec_lanes
        rows, cols = 32, 4 * n
        vecs = rows * cols // n
        a, a_st = self.new_input(rows, cols, "int8")
        c, c_st = self.new_output(rows, cols, "int8", transpose=True)
        w8 = self.vwords("int8")
        return [RateCase("CVT int8 -> int8 transposed", V.vec(
            job, "cvt", rows, cols, a, a_st, c, c_st, a_fmt="int8", out_fmt="int8",
            a_signed=True, out_signed=True, transpose=True, fence=True), vecs, 1, 2 * w8,
            LAT_VEC)]

    def attention(self, job):
        cfg = self.cfg
        n = cfg.vec_lanes
        rows, cols = cfg.max_heads, 8 * n
        vecs = rows * cols // n
        a, a_st = self.new_input(rows, cols, "int32", lo=-12000, hi=12000)
        state = self.alloc(8 * rows)
        self.inputs.append((state, bytes(self.fill_random(8 * rows))))
        self.outputs.append((state, 8 * rows))
        c, c_st = self.new_output(rows, cols, "int8")
        w32 = self.vwords("int32")
        w8 = self.vwords("int8")
        scale = f32_bits(ATT_SCALE)
        t = self.tree_lat()
        start = rows + rows + SPAD_RD_LAT + 4  # row bases, state reads
        recips = RECIP_CYCLES * rows
        return [
            RateCase("ATT_P1 (ATT_INIT)", VA.att_vec(
                job, "att_p1", rows, cols, a=a, a_stride=a_st, p=state, scale=scale,
                row_mask=0xFFFF, init=True, fence=True), vecs, 1, w32,
                2 * t + 2 * LOOP + LAT_VEC + rows),
            RateCase("ATT_P2", VA.att_vec(
                job, "att_p2", rows, cols, a=a, a_stride=a_st, p=state, scale=scale,
                row_mask=0xFFFF, c=c, c_stride=c_st, fence=True), vecs, 1, w32 + w8,
                3 * LOOP + LAT_VEC + start + recips),
            RateCase("ATT_IMP", VA.att_vec(
                job, "att_imp", rows, cols, a=a, a_stride=a_st, p=state, scale=scale,
                row_mask=0xFFFF, fence=True), vecs, 1, w32,
                3 * LOOP + LAT_VEC + start + recips + 8 * n // 2),
        ]

    # ------------------------------------------------------------ run
    async def run_class(self, job, name, make, image=False):
        self.inputs, self.outputs = [], []
        self._next = 0
        cases = make(job)
        clear = (self.cfg.max_tokens, self.cfg.max_heads) if image else None
        self.engines.clear()
        _, _, status = await self.run_body(job, name, self.inputs, [c.desc for c in cases],
                                           self.outputs, image=image, clear=clear)
        self.sb.expect(status == D.ST_OK, f"{name}: model status {status}, expected OK")
        spans = [s for s in self.engines.spans(D.ENG_VECTOR) if s[2] == D.OP_VEC]
        self.sb.expect(len(spans) == len(cases),
                       f"{name}: {len(spans)} VEC completions seen, {len(cases)} issued")
        sp_lanes = max(1, self.cfg.vec_lanes // 8)
        for case, (issue, cpl, _, st) in zip(cases, spans):
            case.cycles = cpl - issue
            bound = case.bound(sp_lanes)
            self.sb.expect(st == D.ST_OK, f"{case.name}: status {st}")
            self.logger.info(
                f"rate {case.name}: {case.vectors} vectors in {case.cycles} cycles "
                f"({case.cycles / case.vectors:.2f} per vector), bound {bound} "
                f"({max(case.passes, case.words / sp_lanes):g} per vector + {case.latency})"
                f"{'' if case.cycles <= bound else ' ABOVE THE BOUND'}")
            self.sb.expect(case.cycles <= bound, f"{case.name}: {case.cycles} cycles from issue "
                           f"to completion, above the specification's bound {bound}")
        return cases

    async def body(self):
        job = 0x71
        rec, state = await self.run_job(job, self.table_descs(job))
        self.sb.expect(state != D.RING_ST_HALTED, "the table load halted ring 0")
        self.check_all("memory after the table load")
        results = []
        for name, make, image in (("elementwise", self.elementwise, False),
                                  ("function", self.functions, False),
                                  ("row operations", self.row_ops, False),
                                  ("transposed store", self.transposed, False),
                                  ("attention", self.attention, True)):
            job += 1
            results += await self.run_class(job, name, make, image)
        sp_lanes = max(1, self.cfg.vec_lanes // 8)
        for c in results:
            self.logger.info(f"figure {c.name}: {c.cycles} cycles, bound {c.bound(sp_lanes)}")
