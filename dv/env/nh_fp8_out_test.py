"""Base class of the FP8-output ARRAY tests (OUT_F8: FP8 E4M3 and E5M2).

Each case is an ``NhFpArrayCase`` (INT8 or BF16 inputs) or an
``NhFp8ArrayCase`` (FP8 inputs) whose OUT_FMT is 'e4m3' or 'e5m2', run as
one job with its FP32 twin: the loads, the command with the FP8 output, the
same command with OUT_FMT FP32 into a second region (the same ``v``,
Descriptors, jobs and numerics, "FP8 outputs"), and both regions copied
back whole (the spare bytes of each C stride too, which the commands must
not write). A case with ``p["c_trans"]`` (MATMUL) stores both outputs
transposed;
one with ``p["ignored_clip"]`` = (lo, hi) sets CLIP_EN and the clip bounds
in the FP8 command, which an FP8 output ignores (as it ignores OUT_ZP and
OUT_SIGNED, which the random cases set); a MATMUL with ``p["fp_path"]``
sets FP_PATH in the FP8 command (allowed, no effect). A case may carry
``case.hdr`` (header and mode fields of both commands: keep list, head
masks) and ``case.written`` (the boolean [M, N] of the results the commands
write): both output regions are then filled with random bytes first, and
only the written results are compared with the conversion and the bounds
(``p["f64"]`` False leaves the bounds out, for head masks over K). Checks of
every case:

* the completion record and the whole memory image against the model, bit
  for bit (both outputs);
* the FP8 output against the table conversion of the model's self-tests
  applied to the FP32 twin that the device stored (an evaluation of the
  conversion rules that is not the model's);
* the FP8 output within the float64 reference's bound through the FP8
  rounding and saturation, and onnxruntime's (``check_fp_case``), and the
  FP32 twin within its own bound.

The boundary classes of the twin's values (saturated, ties, subnormal
results, results that round to zero, NaN, -0) are counted over all cases,
so that a test can require that its stimulus reached them.

``directed_job`` runs the boundary values of ``nh_fp8_out.fp8_targets``
through a K = 2 MATMUL of an input format (INT8, INT4 weights, BF16, FP8
E4M3 or E5M2): row 0 of A is zero, B is one
and the records hold bias 1 and the targets as scales, so that ``v`` of
row 0 is each target itself; the other rows (signed zeros, one, NaN,
infinity or the largest value, small values) move the targets by exact
factors or give specials. Every stored FP32 and FP8 value is compared with
an evaluation of the rules on exact fractions (the self-tests' scalar
reference of the BF16 accumulation, the table conversion).
"""

import copy

import numpy as np

from env import nh_fp8_out
from env.nh_array_case import _round_up
from env.nh_fp_test import NhFpTest
from model import nh_desc as D
from model import nh_fp as fp
from model.test_fp import ref_binary
from model.test_fp8_model import bf16_of, decode_fp8

IN_CODES = {"int8": D.FMT_INT8, "int4": D.FMT_INT4, "bf16": D.FMT_BF16, "e4m3": D.FMT_FP8E4M3,
            "e5m2": D.FMT_FP8E5M2}
ONE_F32 = 0x3F800000
# Rows of the directed job per input format, as float pairs (A's K = 2
# elements); INT8 pairs are integers.
DIRECTED_ROWS = {
    "fp": [(0.0, 0.0), (-0.0, -0.0), (1.0, 0.0), (-1.0, 0.0), (np.nan, 1.0), ("big", 1.0),
           (0.5, 0.25), ("tiny", "tiny")],
    "int8": [(0, 0), (1, 0), (-1, 0), (127, 127), (-128, 5), (3, -2)],
}


def _fp_operand_bits(value, in_name):
    """Element bits of one operand value (BF16 bits or an FP8 code) and
    the FP32 bits of its widened value."""
    if in_name == "bf16":
        big, tiny = 3.0e38, 2.0**-126
        val = {"big": big, "tiny": tiny}.get(value, value)
        b16 = int(fp.fp32_to_bf16(np.array([val], np.float32).view(np.uint32))[0])
        if value == "big":
            b16 = 0x7F80  # +inf
        return b16, b16 << 16
    in_fmt = IN_CODES[in_name]
    big = 0x7C if in_name == "e5m2" else 0x7E  # +inf, or the largest E4M3 value
    tiny = 0x01  # the smallest subnormal
    if value == "big":
        code = big
    elif value == "tiny":
        code = tiny
    elif isinstance(value, float) and np.isnan(value):
        code = 0x7F
    else:
        code = int(np.array([value], np.float32).astype(nh_fp8_out.FP8_DTYPES[in_name]).view(
            np.uint8)[0])
    return code, bf16_of(*decode_fp8(code, in_fmt)) << 16


def fraction_v(a_bits, b_bits, bias_word, scale_word, int_in):
    """FP32 ``v`` of one output of a K = 2 MATMUL by the rules on exact
    fractions: INT8 inputs ``fl(wrap32(acc + bias)) * scale``; BF16 and
    widened FP8 inputs E = +0 + p(0), O = +0 + p(1), fl(E + O) + bias, then
    times scale, each step ``fl`` (``ref_binary``)."""
    if int_in:
        acc = sum(int(x) * int(y) for x, y in zip(a_bits, b_bits)) + int(bias_word)
        acc = (acc + (1 << 31)) % (1 << 32) - (1 << 31)
        f_val = fp.fl_fraction(acc)
    else:
        e = ref_binary("add", 0, ref_binary("mul", a_bits[0], b_bits[0]))
        o = ref_binary("add", 0, ref_binary("mul", a_bits[1], b_bits[1]))
        f_val = ref_binary("add", ref_binary("add", e, o), bias_word)
    return ref_binary("mul", f_val, scale_word)


def place_twin(builder, spad_bytes, case):
    """Place the case and the output regions of its FP8 result and of its
    FP32 twin (``case.twin``); C_TRANS cases get transposed regions."""
    p = case.p
    end = case.place(builder, 0, spad_bytes)
    trans = bool(p.get("c_trans"))
    rows, cols = (p["n"], case.m_rows) if trans else (case.m_rows, p["n"])
    nxt = [_round_up(end, 64)]

    def region(size):
        stride = _round_up(cols * size, 8)
        addr = nxt[0]
        nxt[0] = _round_up(addr + rows * stride, 64)
        if nxt[0] > spad_bytes:
            raise ValueError("case does not fit the scratchpad")
        return addr, stride, builder.alloc(rows * stride)

    # Both outputs in regions of their own, copied back whole (the spare
    # bytes of each stride too, which the command must not write).
    case.c_spad, case.c_stride, case.c_mem = region(1)
    case.out_rows, case.out_cols = rows, cols
    twin = copy.copy(case)
    twin.p = dict(p, out_fmt="fp32", clip=None)
    twin.c_spad, twin.c_stride, twin.c_mem = region(4)
    case.twin = twin


def _out_dma(job, case, chan):
    return D.dma(job, chan, "wr", case.c_mem, case.c_spad, case.c_stride, rows=case.out_rows,
                 mem_rs=case.c_stride, spad_rs=case.c_stride, fence=True)


def twin_descriptors(case, job, fills=()):
    """The loads, the FP8-output command, its FP32 twin and both copies;
    ``fills``: DMA descriptors to run after the loads (random fills of the
    output regions); ``case.hdr`` (optional): header and mode fields of both
    commands (keep list, head masks)."""
    descs = case.descriptors(job)[:len(case.loads)] + list(fills)
    hdr = dict(getattr(case, "hdr", {}))
    for c in (case, case.twin):
        words = D.words_of(c.array_descriptor(job, fence=True, **hdr))
        if c.p.get("c_trans"):
            D.set_field(words, D.AR_MODE_WORD, D.AR_C_TRANS, 1)
        if c is case and c.p.get("fp_path"):
            # FP_PATH: allowed with an FP8 output, which changes nothing.
            D.set_field(words, D.AR_MODE_WORD, D.AR_FP_PATH, 1)
        if c is case and c.p.get("ignored_clip") is not None:
            # CLIP_EN and bounds, which an FP8 output ignores.
            lo, hi = c.p["ignored_clip"]
            D.set_field(words, D.AR_FLAGS_WORD, D.AR_CLIP_EN, 1)
            D.set_field(words, D.AR_CLIP_WORD, D.AR_CLIP_LO, lo & 0xFF)
            D.set_field(words, D.AR_CLIP_WORD, D.AR_CLIP_HI, hi & 0xFF)
        descs.append(D.raw(words))
    descs.append(_out_dma(job, case, 3))
    descs.append(_out_dma(job, case.twin, 2))
    return descs


def read_out(mem, case, size):
    """Stored output as [M, N*size] bytes (row-major whatever C_TRANS)."""
    raw = np.frombuffer(mem.read_bytes(case.c_mem, case.out_rows * case.c_stride),
                        np.uint8).reshape(case.out_rows, case.c_stride)
    raw = raw[:, :case.out_cols * size].reshape(case.out_rows, case.out_cols, size)
    if case.p.get("c_trans"):
        raw = raw.transpose(1, 0, 2)
    return np.ascontiguousarray(raw).reshape(raw.shape[0], -1)


class NhFp8OutTest(NhFpTest):
    """NhFpTest with the FP8-output runner (see the module text)."""

    # Highest scratchpad byte the cases may use (a test with keep-list
    # slots lowers it).
    def spad_top(self):
        return self.cfg.spad_bytes

    def read_out(self, case, size):
        return read_out(self.mem, case, size)

    def fill_descriptors(self, case, job):
        """DMAs of random bytes into both output regions (whole strides),
        for a case with ``case.written``: the results it must not write keep
        them, which the memory image against the model shows."""
        descs = []
        for c in (case, case.twin):
            data = self.fill_random(c.out_rows * c.c_stride).tobytes()
            descs.append(D.dma(job, 1, "rd", self.builder.put(data), c.c_spad, len(data),
                               fence=not descs))
        descs.append(D.fence(job))
        return descs

    async def run_twin_cases(self, cases, first_job=1, ring=0, onnx=True):
        """Run each case with its twin as its own job; check every record,
        the memory image, the table conversion of the twin and the float64
        and onnxruntime bounds. Returns the boundary-class counts."""
        totals = {}
        def prepare(case, job):
            place_twin(self.builder, self.spad_top(), case)
            written = getattr(case, "written", None)
            fills = self.fill_descriptors(case, job) if written is not None else ()
            return twin_descriptors(case, job, fills)

        jobs = await self.run_case_jobs(cases, first_job, ring, prepare)
        for job, rec, case in jobs:
            fmt = case.p["out_fmt"]
            codes = self.read_out(case, 1)
            v32 = self.read_out(case.twin, 4).view("<u4")
            want = nh_fp8_out.table_codes(v32, fmt)
            written = getattr(case, "written", None)
            if written is not None:
                # Only the written results (the others hold the fills).
                want = np.where(written, want, codes)
                v32 = v32[written]
            wrong = np.argwhere(codes != want)
            self.sb.expect(wrong.size == 0, f"job {job}: {len(wrong)} FP8 results differ from "
                           f"the conversion of the FP32 twin ({case.describe()})")
            for m, n in wrong[:8]:
                self.logger.error(f"job {job}: row {m} column {n}: FP32 {int(v32[m, n]):#010x}, "
                                  f"FP8 {int(codes[m, n]):#04x}, expected {int(want[m, n]):#04x}")
            if case.p.get("f64", True):
                self.check_fp_case(job, case, onnx, written)
                self.check_fp_case(job, case.twin, onnx, written)
            nh_fp8_out.add_classes(totals, nh_fp8_out.fp8_out_classes(v32, fmt))
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
        self.sb.expect(len(jobs) == len(cases), f"{len(jobs)} of {len(cases)} jobs ran")
        return totals

    def check_fp_case(self, job, case, onnx=True, mask=None):
        """The float64 and onnxruntime bounds of one stored output (FP8 or
        its FP32 twin), read through ``read_out``; ``mask``: the results to
        check (None: all)."""
        size = 1 if nh_fp8_out.is_fp8_out(case.p["out_fmt"]) else 4
        raw = self.read_out(case, size).tobytes()
        bad = case.check_output(raw, mask=mask)
        self.sb.expect(bad == 0, f"job {job}: {bad} {case.p['out_fmt']} results outside the "
                       f"float64 bound ({case.describe()})")
        if onnx:
            bad = case.check_output(raw, onnx=True, mask=mask)
            self.sb.expect(bad == 0, f"job {job}: {bad} {case.p['out_fmt']} results outside "
                           "the bound against onnxruntime")

    # ------------------------------------------------------------ directed job
    async def directed_job(self, job, in_name, fmt):
        """The boundary targets (module text) through a K = 2 MATMUL with
        input ``in_name`` and FP8 output ``fmt``, with its FP32 twin.
        Returns the boundary-class counts of the twin's values."""
        targets = nh_fp8_out.fp8_targets().view(np.uint32)
        n = len(targets)
        int_in = in_name in ("int8", "int4")
        rows = DIRECTED_ROWS["int8" if int_in else "fp"]
        m, k = len(rows), 2
        elem = 2 if in_name == "bf16" else 1
        a_st = b_st = 8
        dtype = "<u2" if elem == 2 else np.uint8
        a_img = np.zeros((m, a_st // elem), dtype)
        # INT4 weights: channels 2p and 2p+1 share the bytes of row p.
        b_rows = -(-n // 2) if in_name == "int4" else n
        b_img = np.zeros((b_rows, b_st // elem), dtype)
        a_f32 = []
        for i, pair in enumerate(rows):
            if int_in:
                a_img[i, :k] = np.array(pair, np.int64) & 0xFF
                a_f32.append(pair)
            else:
                bits = [_fp_operand_bits(x, in_name) for x in pair]
                a_img[i, :k] = [b for b, _ in bits]
                a_f32.append([w for _, w in bits])
        if int_in:
            b_img[:, :k] = 0x11 if in_name == "int4" else 1  # weight 1 in every channel
            b_f32, bias_word = (1, 1), 1
        else:
            one, one_f32 = _fp_operand_bits(1.0, in_name)
            b_img[:, :k] = one
            b_f32, bias_word = (one_f32, one_f32), ONE_F32
        to_i32 = lambda u: int(u) - (1 << 32) if int(u) >= (1 << 31) else int(u)
        recs = D.param_records([to_i32(bias_word)] * n, [to_i32(t) for t in targets], 0, 0)
        c8_st, c32_st = _round_up(n, 8), 4 * n
        sp = {"a": 0, "b": 64}
        sp["p"] = _round_up(sp["b"] + b_rows * b_st, 64)
        sp["c8"] = _round_up(sp["p"] + len(recs), 64)
        sp["c32"] = _round_up(sp["c8"] + m * c8_st, 64)
        loads = []
        for data, name in ((a_img.tobytes(), "a"), (b_img.tobytes(), "b"), (recs, "p")):
            loads.append(D.dma(job, len(loads), "rd", self.builder.put(data), sp[name],
                               len(data)))
        mm = dict(m=m, n=n, k=k, a_stride=a_st, b_stride=b_st, a_signed=int_in,
                  b_signed=int_in, in_fmt=IN_CODES[in_name], bias=True, fence=True)
        ops = [D.matmul(job, sp["a"], sp["b"], sp["c8"], sp["p"], c_stride=c8_st, out_fmt=fmt,
                        **mm),
               D.matmul(job, sp["a"], sp["b"], sp["c32"], sp["p"], c_stride=c32_st,
                        out_fmt="fp32", **mm)]
        c8_mem = self.builder.alloc(m * c8_st)
        c32_mem = self.builder.alloc(m * c32_st)
        outs = [D.dma(job, 1, "wr", c8_mem, sp["c8"], m * c8_st, fence=True),
                D.dma(job, 2, "wr", c32_mem, sp["c32"], m * c32_st, fence=True)]
        descs, rec = self.builder.job(job, loads + ops + outs)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec, job, D.ST_OK)
        what = f"directed {in_name} input, {fmt} output"
        self.check_memory(f"memory after the {what} job")
        got8 = np.frombuffer(self.mem.read_bytes(c8_mem, m * c8_st), np.uint8).reshape(m, c8_st)
        got32 = np.frombuffer(self.mem.read_bytes(c32_mem, m * c32_st), "<u4").reshape(m, n)
        bad = 0
        want32 = np.zeros((m, n), np.uint32)
        for i in range(m):
            for j in range(n):
                want32[i, j] = fraction_v(a_f32[i], b_f32, bias_word, int(targets[j]), int_in)
        want8 = nh_fp8_out.table_codes(want32, fmt)
        for i, j in np.argwhere((got32 != want32) | (got8[:, :n] != want8)):
            bad += 1
            if bad <= 8:
                self.logger.error(f"{what}: row {i} column {j} (scale {int(targets[j]):#010x}): "
                                  f"FP32 {int(got32[i, j]):#010x} FP8 {int(got8[i, j]):#04x}, "
                                  f"expected {int(want32[i, j]):#010x} {int(want8[i, j]):#04x}")
        self.sb.expect(bad == 0, f"{what}: {bad} of {m * n} results differ from the rules")
        self.logger.info(f"{what}: {m * n} results, {bad} wrong")
        return nh_fp8_out.fp8_out_classes(want32, fmt)
