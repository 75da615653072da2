"""VEC commands of every class beside a streaming floating-point drain.

The vector unit page ("Lane datapath, reduction tree and operation
classes", "Order hazard", "Sources and credits", "VEC stream engine"): the
drain's floating-point post-processing and the VEC items share the lane's
FP32 datapath and its ten registers, each item carrying its own
configuration, the drain first and the VEC items in the remaining cycles.
The results of both must be those of the reference model bit for bit,
whatever the interleaving.

Jobs (each one job, checked on its own):

* mix jobs: three MATMULs on the floating-point drain path in random order
  (two BF16 MATMULs with FP32, BF16 or INT8 output and an INT8 MATMUL with
  FP_PATH and INT8 or INT32 output), K drawn from 1 to 8 per MATMUL so that
  the gaps between the tiles' drains vary, and VEC commands on their own
  scratchpad data submitted in four batches while the drain streams, each
  batch at a share of the job's drain vectors plus 0 to 15 core cycles.
  Half the classes per job, alternating, so that every class runs in jobs
  with and without back-pressure: elementwise (CVT, ADD, MUL, AFFINE,
  REQUANT), EXP/RECIP/RSQRT, SILU, SOFTMAX; GELU, LAYERNORM, RMAX/RSUM and
  the attention operations (ATT_P1 with ATT_INIT, ATT_FLAG, ATT_P2, ATT_IMP
  after an IMP_CLEAR, chained by semaphores). The second half of the jobs
  runs with back-pressure: DMA writes on three channels that read a MATMUL
  operand again and again all through the drain, with SPAD_PRIO giving the
  DMA the highest and the vector unit the lowest priority, so the vector
  unit's writes and reads wait and its output credits hold the drain.
* cost jobs (no back-pressure): a BF16 MATMUL with K = 1 (a drain that
  streams) alone, then with one AFFINE (FP32 to BF16) started at a share of
  its drain plus an offset of 0, 3 or 7 cycles.

Checks: every record, the whole memory image (every VEC output, the
attention state and P buffer, the importance-table image, every MATMUL
result) and the fault record against the model; every VEC completes with
the model's status, which must be OK; the drain delivers every vector of
the three MATMULs; at least one VEC of every class was accepted while the
drain still had vectors to deliver. Interleavings: the entry cycle of every
item of a VEC on the lane's floating-point path (its ``progress`` pulse
less one; the vector unit page, "Sources and credits") is compared with the
drain vectors' entry cycles (``dr_valid`` and ``dr_ready``), and the test
requires items that entered 1 to 8 cycles after a drain vector and items
that entered 1 to 8 cycles before one, at every distance of 1 to 8 in at
least one of the two orders (an item and a drain vector never enter in the
same cycle; the start offsets of 0 cover distance 0 of the stimulus); the
histogram of both orders is printed. Cost ("Order hazard": an MA item beside
a streaming floating-point drain takes three drain cycles instead of one):
in the cost jobs, the cycles from the AFFINE's acceptance to its completion
in which the drain was held (``dr_valid`` without ``dr_ready``) are at most,
per item entered in that window, 3 plus the scratchpad beats of its
operand read and output write (each takes a lane's request register from
the drain's writes: "VEC stream engine", read port), plus per command the
reserved cycle, the 2 * NB32 write cycles behind the lead reads ("Sources
and credits", cost to the drain) and the 4 repeats of the first item's
reserved cycle beside a floating-point drain, plus the held cycles of the
drain alone over as many cycles.
"""

import math

import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

from env.nh_att_ext_test import f32_bits
from env.nh_fp_array_case import NhFpArrayCase
from env.nh_mem_config import NhMemConfig
from env.nh_vec_port_monitor import NhVecPortMonitor
from env.nh_vec_test import NhVecTest
from model import nh_desc as D
from model import nh_vec as V
from model import nh_vec_att as VA

CONFIGS = ("smallcell", "macrocell")
SEED_VEC_FP_DRAIN_MIX = 0x7EF5
TIMEOUT_S = 3600

ROWS = 3
SIZE = {"fp32": 4, "bf16": 2, "int8": 1, "int32": 4}
HALVES = (("elementwise", "function", "silu", "softmax"),
          ("gelu", "layernorm", "reduce", "attention"))
MIX_JOBS = {"smallcell": 8, "macrocell": 4}
SHARES = (0.02, 0.15, 0.3, 0.45)
MAX_OFFSET = 15
DISTANCES = range(1, 9)
# Cost of an MA item beside a streaming floating-point drain in drain
# cycles, and the repeats of the first item's reserved cycle there.
MA_COST = 3
FIRST_REPEATS = 4
# Cost to the drain per VEC command besides its items ("Sources and
# credits"): one reserved cycle, and 2 * NB32 cycles of each lane's output
# writes behind the lead reads.
CMD_RESERVED = 1
COST_OFFSETS = (0, 3, 7)
COST_SHARE = 0.25
# SPAD_PRIO: DMA 3, OPA 2, OPB 2, VEC 0, SEL 1 (client c at bits 2c+1:2c).
SPAD_PRIO_DMA_FIRST = 3 | 2 << 2 | 2 << 4 | 0 << 6 | 1 << 8
SPAD_PRIO_RESET = 0x1BE
# Semaphores of the attention chain.
SEM_ATT = (6, 7, 8)
ATT_STRIDE = 0x80  # bytes between score rows (32 positions)
ATT_COLS = 27


def _round8(n):
    return -(-int(n) // 8) * 8


class FpPathCase(NhFpArrayCase):
    """An INT8 MATMUL on the floating-point output path by its FP_PATH bit
    (MATMUL mode word): INT8 or INT32 output, FP32 scale records."""

    def array_descriptor(self, job, **hdr):
        words = D.words_of(super().array_descriptor(job, **hdr))
        D.set_field(words, D.AR_MODE_WORD, D.AR_FP_PATH, 1)
        return D.raw(words)

    def describe(self):
        return "FP_PATH " + super().describe()


class VecPlan:
    """The VEC commands of one job with their data: ``loads`` (address,
    bytes) to bring in first, ``cmds`` [(class, op, lane FP path, desc)]
    in ring order, and the scratchpad range [lo, hi) they use."""

    def __init__(self, test, job, lo, hi):
        self.t = test
        self.job = job
        self.lo = lo
        self.next = lo
        self.hi = hi
        self.loads = []
        self.cmds = []
        self.inputs = {}

    def alloc(self, nbytes):
        addr = -(-self.next // 64) * 64
        self.next = addr + int(nbytes)
        if self.next > self.hi:
            raise ValueError("the VEC data does not fit its scratchpad region")
        return addr

    def tensor(self, name, fmt, cols, signed=True, positive=False):
        rng = self.t.rng
        stride = _round8(cols * SIZE[fmt])
        if fmt in ("fp32", "bf16"):
            vals = self.t.fp32_values((ROWS, cols))
            if positive:
                vals = np.abs(vals)
            raw = vals.view(np.uint8) if fmt == "fp32" else (
                (vals.view(np.uint32) >> 16).astype("<u2").view(np.uint8))
        elif fmt == "int8":
            lo, hi = (-128, 128) if signed else (0, 256)
            raw = (rng.integers(lo, hi, size=(ROWS, cols)) & 0xFF).astype(np.uint8)
        else:
            raw = rng.integers(-(1 << 31), 1 << 31, size=(ROWS, cols),
                               dtype=np.int64).astype("<i4").view(np.uint8)
        img = np.zeros((ROWS, stride), dtype=np.uint8)
        img[:, :raw.shape[1]] = raw.reshape(ROWS, -1)
        addr = self.alloc(img.size)
        self.loads.append((addr, img.tobytes()))
        self.inputs[name] = (addr, stride, fmt)

    def add(self, cls, op, ma, desc):
        self.cmds.append((cls, op, ma, desc))

    def vec(self, cls, op, a, out_fmt, ma=True, red=False, transpose=False, **kw):
        a_addr, a_stride, a_fmt = self.inputs[a]
        ncols = 1 if red else self.cols
        if transpose:
            c_stride = _round8(ROWS * SIZE[out_fmt])
            c_addr = self.alloc(ncols * c_stride)
        else:
            c_stride = _round8(ncols * SIZE[out_fmt])
            c_addr = self.alloc(ROWS * c_stride)
        kw.setdefault("a_signed", a != "u8")
        self.add(cls, op, ma, V.vec(self.job, op, ROWS, self.cols, a_addr, a_stride, c_addr,
                                    c_stride, a_fmt=a_fmt, out_fmt=out_fmt,
                                    transpose=transpose, **kw))

    def build(self, classes):
        t, rng, cfg = self.t, self.t.rng, self.t.cfg
        self.cols = cols = 2 * cfg.vec_lanes + 1
        for name, fmt, kw in (("f", "fp32", {}), ("h", "bf16", {}), ("i8", "int8", {}),
                              ("u8", "int8", {"signed": False}), ("i32", "int32", {}),
                              ("g", "fp32", {}), ("pos", "fp32", {"positive": True})):
            self.tensor(name, fmt, cols, **kw)
        pairs = t.fp32_values((cols, 2), spread=1)
        p_pairs = self.alloc(8 * cols)
        self.loads.append((p_pairs, pairs.tobytes()))
        recs = D.param_records(rng.integers(-1000, 1000, size=cols).tolist(),
                               rng.integers(1 << 29, (1 << 31) - 1, size=cols).tolist(),
                               rng.integers(20, 32, size=cols).tolist(), 0)
        p_recs = self.alloc(len(recs))
        self.loads.append((p_recs, recs))
        pick = lambda items: items[int(rng.integers(0, len(items)))]  # noqa: E731
        if "elementwise" in classes:
            a = pick(("f", "h", "i8", "i32"))
            out = pick(("fp32", "bf16", "int8", "int32"))
            # A CVT of FP32 to FP32 without CLIP_EN takes the integer path.
            self.vec("elementwise", "cvt", a, out, ma=not (a == "f" and out == "fp32"),
                     out_signed=out == "int8", out_zp=5)
            b_addr, b_stride, b_fmt = self.inputs["h"]
            self.vec("elementwise", "add", "f", pick(("bf16", "int8")), b=b_addr,
                     b_stride=b_stride, b_fmt=b_fmt, b_mode="tensor", out_zp=0x80,
                     out_signed=False)
            b_addr, b_stride, b_fmt = self.inputs["g"]
            self.vec("elementwise", "mul", "h", "fp32", b=b_addr, b_stride=b_stride,
                     b_fmt=b_fmt, b_mode="row")
            if rng.integers(0, 2):
                self.vec("elementwise", "affine", "f", "bf16", scale=0.75, bias=-0.5,
                         clip=(-2.0, 3.0))
            else:
                self.vec("elementwise", "affine", "h", "fp32", pcol=True, p=p_pairs)
            self.vec("elementwise", "requant", "i32", "int8", ma=False, p=p_recs,
                     out_signed=True, out_zp=-3, qclip=(-100, 90))
        if "function" in classes:
            self.vec("function", "exp", "f", pick(("fp32", "bf16")))
            self.vec("function", "recip", "f", "fp32")
            self.vec("function", "rsqrt", "pos", "bf16")
        if "silu" in classes:
            self.vec("silu", "silu", "f", "bf16")
        if "gelu" in classes:
            self.vec("gelu", "gelu", "h", "fp32")
        if "softmax" in classes:
            if rng.integers(0, 2):
                self.vec("softmax", "softmax", "f", "fp32", scale=0.5)
            else:
                self.vec("softmax", "softmax", "h", "bf16", scale=1.0)
        if "layernorm" in classes:
            self.vec("layernorm", "layernorm", "g", pick(("fp32", "bf16")), p=p_pairs,
                     scale=float(np.float32(1.0 / cols)), bias=1e-5)
        if "reduce" in classes:
            self.vec("reduce", "rmax", "f", "fp32", ma=False, red=True)
            self.vec("reduce", "rsum", "g", "fp32", ma=False, red=True)
        if "attention" in classes:
            self.attention()

    def attention(self):
        """ATT_P1 (ATT_INIT), ATT_FLAG, ATT_P2 and ATT_IMP over one set of
        INT32 score rows, chained by semaphores (their own datapath in this
        release, so not counted as lane items)."""
        rng, cfg, job = self.t.rng, self.t.cfg, self.job
        rows = cfg.max_heads
        scores = self.alloc(rows * ATT_STRIDE)
        si = rng.integers(-12000, 12000, (rows, ATT_STRIDE // 4))
        self.loads.append((scores, si.astype("<i4").tobytes()))
        state = self.alloc(8 * rows)
        self.loads.append((state, bytes(8 * rows)))
        pbuf = self.alloc(32 * rows)
        self.loads.append((pbuf, bytes(self.t.fill_random(32 * rows))))
        mask = int(rng.integers(1, 1 << rows)) | 1
        scale = f32_bits(1.0 / 2500.0)
        s1, s2, s3 = SEM_ATT
        self.add("attention", "att_p1", False, VA.att_vec(
            job, "att_p1", rows, ATT_COLS, a=scores, a_stride=ATT_STRIDE, p=state, scale=scale,
            row_mask=mask, init=True, signal=s1))
        self.add("attention", "att_flag", False, VA.att_vec(
            job, "att_flag", rows, 1, p=state, scale=f32_bits(1.5), row_mask=mask, wait=s1,
            signal=s2))
        self.add("attention", "att_p2", False, VA.att_vec(
            job, "att_p2", rows, ATT_COLS, a=scores, a_stride=ATT_STRIDE, p=state, scale=scale,
            row_mask=mask, c=pbuf, c_stride=32, wait=s2, signal=s3))
        self.add("attention", "att_imp", False, VA.att_vec(
            job, "att_imp", rows, ATT_COLS, a=scores, a_stride=ATT_STRIDE, p=state,
            scale=scale, row_mask=mask, wait=s3))
        self.attn = True

    def ordered(self):
        """The commands in a random order that keeps the attention chain's
        order (its waits would otherwise block the VECTOR engine)."""
        rng = self.t.rng
        chain = [c for c in self.cmds if c[0] == "attention"]
        rest = [c for c in self.cmds if c[0] != "attention"]
        order = [rest[i] for i in rng.permutation(len(rest))]
        for cmd in chain:
            pos = int(rng.integers(0, len(order) + 1))
            order.insert(pos, cmd)
        # Reinsertion may have reordered the chain: put it back in order.
        slots = [i for i, c in enumerate(order) if c[0] == "attention"]
        for i, cmd in zip(slots, chain):
            order[i] = cmd
        return order


@pyuvm.test()
class TestVecFpDrainMix(NhVecTest):
    """Every VEC class interleaved with floating-point drains, bit for bit."""

    SEED = SEED_VEC_FP_DRAIN_MIX
    CYCLE_LIMIT = 4_000_000
    INIT_LIMIT = 40_000
    CLOCK_RATIO = 1.5
    RING_SIZES = (128, 16)
    VECTOR_OPS = True

    def mem_config(self):
        # Fixed latencies: the descriptor fetch after a doorbell takes the
        # same time in every job, so the start offsets keep their cycles.
        return NhMemConfig(rd_lat=(6, 6), wr_lat=(4, 4), reorder=False, interleave=False)

    # ------------------------------------------------------------ layout
    def layout(self):
        cfg = self.cfg
        self.mm_hi = cfg.spad_bytes // 2
        img = D.image_bytes(cfg.max_tokens, cfg.max_heads)
        self.img_addr = cfg.spad_bytes - -(-img // 64) * 64
        self.img_bytes = img
        self.junk_bytes = 32 * cfg.beat_bytes
        self.vec_lo = self.mm_hi
        self.vec_hi = self.img_addr

    def shapes(self):
        if self.cfg.name == "macrocell":
            return dict(m=128, n=32), dict(m=256, n=64)
        return dict(m=32, n=16), dict(m=128, n=16)

    def fp_case(self, kind, k, out_fmt=None):
        mix, _ = self.shapes()
        if kind == "bf16":
            out = out_fmt or str(self.rng.choice(("fp32", "bf16", "int8")))
            p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, in_fmt="bf16", k=k,
                                        out_fmt=out, a_kmajor=False, b_kmajor=False, **mix)
            return NhFpArrayCase("matmul", self.rng, p)
        out = str(self.rng.choice(("int8", "int32")))
        p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, in_fmt="int8", k=k,
                                    out_fmt=out, a_kmajor=False, b_kmajor=False, **mix)
        if out != "int8":
            p["clip"] = None
        return FpPathCase("matmul", self.rng, p)

    def beats(self, size):
        """Scratchpad beats of one vector of ``size``-byte elements (the
        vector unit page: INT8 vectors are one beat of L words, FP32 vectors
        NB32 beats: four in the macrocell, two in the smallcell)."""
        words = max(1, self.cfg.vec_lanes // 8)
        return -(-self.cfg.vec_lanes * size // (8 * words))

    def vectors_of(self, case):
        rpv = self.cfg.vec_lanes // self.cfg.array_cols
        rows = -(-case.m_rows // self.cfg.array_rows)
        cols = -(-case.p["n"] // self.cfg.array_cols)
        return rows * cols * (self.cfg.array_rows // rpv)

    # ------------------------------------------------------------ body
    async def body(self):
        self.layout()
        self.mon = NhVecPortMonitor(self.dut, self.env.clocks).start()
        self.hist = {"after": {d: 0 for d in DISTANCES}, "before": {d: 0 for d in DISTANCES}}
        self.overlap = {}
        job = 0x20
        await self.run_job(job, self.table_load(job, self.vec_lo), "memory after the table load")
        job += 1
        h0 = await self.cost_job(job, None)
        for off in COST_OFFSETS:
            job += 1
            await self.cost_job(job, off, h0)
        n = MIX_JOBS[self.cfg.name]
        for i in range(n):
            job += 1
            await self.mix_job(job, HALVES[i % 2], back_pressure=i >= n // 2)
        self.mon.stop()
        print(f"VEC FP DRAIN MIX: {self.cfg.name}: lane items entering d cycles after a drain "
              f"vector {self.hist['after']}, d cycles before one {self.hist['before']}")
        missing = [d for d in DISTANCES
                   if not self.hist["after"][d] and not self.hist["before"][d]]
        self.sb.expect(not missing, f"no lane item entered at distance {missing} from a drain "
                       "vector in either order: the interleavings did not cover them")
        for side in ("after", "before"):
            self.sb.expect(any(self.hist[side].values()),
                           f"no lane item entered 1 to 8 cycles {side} a drain vector")
        for cls in HALVES[0] + HALVES[1]:
            self.sb.expect(self.overlap.get(cls, 0) > 0,
                           f"no VEC of class {cls} was accepted while the drain streamed")
        self.logger.info(f"VECs accepted during a drain, per class: {self.overlap}")

    # ------------------------------------------------------------ helpers
    async def wait_drain(self, count, what):
        self.env.watchdog.waiting_for = f"{what}: {count} drain vectors"
        while len(self.mon.drain) < count:
            await RisingEdge(self.dut.clk)

    def entries(self, ev, lo, hi):
        """Item entry cycles in [lo, hi]: ``progress`` pulses less one,
        without the pulses of completions."""
        cpl = {c + d for c, _ in ev["cpl"] for d in (0, 1)}
        return [p - 1 for p in ev["progress"] if lo < p <= hi and p not in cpl]

    def count_distances(self, items, drain):
        drain = sorted(drain)
        for e in items:
            i = np.searchsorted(drain, e)
            if i > 0 and e - drain[i - 1] in self.hist["after"]:
                self.hist["after"][e - drain[i - 1]] += 1
            if i < len(drain) and drain[i] - e in self.hist["before"]:
                self.hist["before"][drain[i] - e] += 1

    def check_vec_statuses(self, what, ev, count):
        self.sb.expect(len(ev["accept"]) == count and len(ev["cpl"]) == count,
                       f"{what}: {len(ev['accept'])} VECs accepted and {len(ev['cpl'])} "
                       f"completed, {count} issued")
        log = [e.status for e in self.model.log if e.op == "VEC"][-count:]
        self.sb.expect(log == [D.ST_OK] * count, f"{what}: model VEC statuses {log}")
        got = [s for _, s in ev["cpl"]]
        self.sb.expect(got == log, f"{what}: VEC completion statuses {got}, model {log}")

    async def finish(self, what, rec):
        cons, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
        self.model.run()
        exp = next((r.status for r in self.model.records if r.addr == rec), D.ST_OK)
        self.sb.expect(exp == D.ST_OK, f"{what}: model record status {exp}")
        self.check_record(rec, self.job_of(rec), exp)
        self.check_memory(f"memory after {what}")
        await self.check_fault_record(f"{what}: fault record")
        await self.check_ring_regs()

    def job_of(self, rec):
        return next(j for r, j, _ in self.builder.records if r == rec)

    def store_all(self, job, lo, hi, chan=1):
        desc, _ = self.store(job, lo, hi - lo, chan=chan, fence=True)
        return desc

    # ------------------------------------------------------------ cost jobs
    async def cost_job(self, job, off, h0=None):
        """A streaming BF16 drain alone (``off`` None: returns its held
        cycles per drain cycle) or with one AFFINE started ``off`` cycles
        after COST_SHARE of its vectors."""
        _, shape = self.shapes()
        p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, in_fmt="bf16", k=1,
                                    out_fmt="bf16", a_kmajor=False, b_kmajor=False, **shape)
        case = NhFpArrayCase("matmul", self.rng, p)
        case.place(self.builder, 0, self.mm_hi)
        descs_mm = case.descriptors(job)
        head = descs_mm[:len(case.loads)]
        array, out = descs_mm[len(case.loads)], descs_mm[-1]
        plan = VecPlan(self, job, self.vec_lo, self.vec_hi)
        lanes = self.cfg.vec_lanes
        vec_rows, vec_cols = 4, 4 * lanes
        items = vec_rows * (vec_cols // lanes)
        if off is not None:
            vals = self.fp32_values((vec_rows, vec_cols))
            a = plan.alloc(vals.nbytes)
            plan.loads.append((a, vals.tobytes()))
            c = plan.alloc(vec_rows * 2 * vec_cols)
            vec = V.vec(job, "affine", vec_rows, vec_cols, a, 4 * vec_cols, c, 2 * vec_cols,
                        out_fmt="bf16", scale=0.625, bias=0.25)
        head = head + [self.load(job, data, addr, chan=2) for addr, data in plan.loads]
        first = head + [D.fence(job), array]
        tail = [out]
        if off is not None:
            tail.append(self.store_all(job, plan.lo, plan.next))
        descs, rec = self.builder.job(job, first + ([vec] if off is not None else []) + tail)
        what = f"cost job {job:#x}" + ("" if off is None else f" (offset {off})")
        total = self.vectors_of(case)
        marks = self.mon.marks()
        drain0 = marks["drain"]
        n_first = 1 + len(first)
        await self.submit(0, descs[:n_first])
        pos = n_first
        if off is not None:
            await self.wait_drain(drain0 + int(COST_SHARE * total), what)
            await self.cycles(off)
            await self.submit(0, descs[pos:pos + 1])
            pos += 1
        await self.submit(0, descs[pos:])
        await self.finish(what, rec)
        ev = self.mon.since(marks)
        self.sb.expect(len(ev["drain"]) == total,
                       f"{what}: {len(ev['drain'])} drain vectors, expected {total}")
        if not ev["drain"]:
            return 0.0
        d_lo, d_hi = ev["drain"][0], ev["drain"][-1]
        held = [c for c in ev["held"] if d_lo <= c <= d_hi]
        if off is None:
            rate = len(held) / (d_hi - d_lo + 1)
            print(f"VEC FP DRAIN COST: {self.cfg.name}: drain alone, {total} vectors in "
                  f"{d_hi - d_lo + 1} cycles, {len(held)} held")
            return rate
        self.check_vec_statuses(what, ev, 1)
        if not ev["accept"] or not ev["cpl"]:
            return None
        a, c = ev["accept"][0], ev["cpl"][0][0]
        inside = d_lo < a and c < d_hi
        self.sb.expect(inside, f"{what}: the AFFINE (accepted {a}, completed {c}) did not run "
                       f"inside the drain ({d_lo}..{d_hi}): the stimulus missed the case")
        ents = self.entries(ev, a, c)
        self.count_distances(ents, ev["drain"])
        self.sb.expect(len(ents) == items, f"{what}: {len(ents)} item entries (progress), "
                       f"{items} items")
        w_held = sum(1 for h in held if a <= h <= c)
        base = math.ceil(h0 * (c - a + 1))
        # Each beat of an item's operand reads and output writes takes a
        # lane request register cycle from the drain's writes ("VEC stream
        # engine", read port: reads and writes alternate); a delayed write
        # reaches the drain port as dr_ready low ("Sources and credits").
        nb32, nb16 = self.beats(4), self.beats(2)
        per_item = MA_COST + nb32 + nb16
        per_cmd = CMD_RESERVED + 2 * nb32 + FIRST_REPEATS
        bound = per_item * len(ents) + per_cmd + base
        print(f"VEC FP DRAIN COST: {self.cfg.name}: offset {off}: AFFINE of {items} items "
              f"accepted {a}, completed {c}: drain held {w_held} cycles in it, bound {bound} "
              f"(({MA_COST} + {nb32} + {nb16} beats) x {len(ents)} entries + {per_cmd} per "
              f"command + {base} of the drain alone)")
        if inside:
            self.sb.expect(w_held <= bound, f"{what}: the drain was held {w_held} cycles "
                           f"beside {len(ents)} AFFINE items, bound {bound}")
            self.overlap["cost"] = self.overlap.get("cost", 0) + 1
        return None

    # ------------------------------------------------------------ mix jobs
    async def mix_job(self, job, classes, back_pressure):
        what = f"mix job {job:#x} ({'back-pressure' if back_pressure else 'no back-pressure'}"
        what += f", {'/'.join(classes)})"
        kinds = ["bf16", "bf16", "fp_path"]
        kinds = [kinds[i] for i in self.rng.permutation(3)]
        cases = []
        spad = 0
        for kind in kinds:
            case = self.fp_case(kind, int(self.rng.integers(1, 9)))
            spad = case.place(self.builder, spad, self.mm_hi)
            cases.append(case)
        self.logger.info(f"{what}: " + "; ".join(c.describe() for c in cases))
        plan = VecPlan(self, job, self.vec_lo, self.vec_hi)
        plan.attn = False
        plan.build(classes)
        head = []
        outs = []
        arrays = []
        for i, case in enumerate(cases):
            descs = case.descriptors(job, chans=(i % 3, (i + 1) % 3, (i + 2) % 3))
            head += descs[:len(case.loads)]
            arrays.append(case.array_descriptor(job))
            outs.append(descs[-1])
        head += [self.load(job, data, addr, chan=3) for addr, data in plan.loads]
        if plan.attn:
            head.append(D.imp_clear(job, self.cfg.max_tokens, self.cfg.max_heads))
        first = head + [D.fence(job)] + arrays
        if back_pressure:
            await self.reg_wr(D.REG_SPAD_PRIO, SPAD_PRIO_DMA_FIRST)
            first += self.contention(job, cases)
        order = plan.ordered()
        cuts = sorted(int(x) for x in self.rng.integers(0, len(order) + 1, size=len(SHARES) - 1))
        batches = np.split(np.arange(len(order)), cuts)
        tail = [D.fence(job)] + outs + [self.store_all(job, plan.lo, plan.next)]
        if plan.attn:
            tail += [D.imp_store(job, self.img_addr, fence=True),
                     self.store_all(job, self.img_addr, self.img_addr + self.img_bytes, 2)]
        body = first + [order[i][3] for i in range(len(order))] + tail
        descs, rec = self.builder.job(job, body)
        total = sum(self.vectors_of(c) for c in cases)
        marks = self.mon.marks()
        drain0 = marks["drain"]
        n_first = 1 + len(first)
        await self.submit(0, descs[:n_first])
        pos = n_first
        for share, batch in zip(SHARES, batches):
            if not len(batch):
                continue
            await self.wait_drain(drain0 + int(share * total), what)
            await self.cycles(int(self.rng.integers(0, MAX_OFFSET + 1)))
            await self.submit(0, descs[pos:pos + len(batch)])
            pos += len(batch)
        await self.submit(0, descs[pos:])
        await self.finish(what, rec)
        if back_pressure:
            await self.reg_wr(D.REG_SPAD_PRIO, SPAD_PRIO_RESET)
        ev = self.mon.since(marks)
        self.sb.expect(len(ev["drain"]) == total,
                       f"{what}: {len(ev['drain'])} drain vectors, expected {total}")
        self.check_vec_statuses(what, ev, len(order))
        if not ev["drain"] or len(ev["accept"]) != len(order) or len(ev["cpl"]) != len(order):
            return
        last = ev["drain"][-1]
        during = 0
        for (cls, op, ma, _), a, (c, _) in zip(order, ev["accept"], ev["cpl"]):
            if a < last:
                self.overlap[cls] = self.overlap.get(cls, 0) + 1
                during += 1
            if ma:
                self.count_distances(self.entries(ev, a, c), ev["drain"])
        print(f"VEC FP DRAIN MIX: {self.cfg.name}: {what}: {total} drain vectors in cycles "
              f"{ev['drain'][0]}..{last}, {len(ev['held'])} held cycles; {during} of "
              f"{len(order)} VECs accepted before the last drain vector")

    def contention(self, job, cases):
        """DMA writes on channels 0 to 2 that read the first MATMUL's A
        operand again and again (row stride 0 on the scratchpad side, the
        rows to fresh memory), enough rows to last through the job's drain:
        scratchpad reads at the highest priority beside the vector unit's
        accesses, and AXI write traffic. A is not written during the job,
        so every row stored is A's bytes (checked in the memory image)."""
        load = cases[0].loads[0]
        nbytes = min(self.junk_bytes, load["row_bytes"] * load["rows"])
        rows = max(4, sum(self.vectors_of(c) for c in cases) // 24)
        body = []
        for ch in range(3):
            dst = self.builder.alloc(rows * nbytes)
            body.append(D.dma(job, ch, "wr", dst, cases[0].a_spad, nbytes, rows=rows,
                              mem_rs=nbytes, spad_rs=0, max_len=3))
        return body
