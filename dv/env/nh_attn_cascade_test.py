"""Base class of the cascade-pruning job tests: the layers of a small
transformer in one job, with the attention sequencer's importance streams,
SELECT after the warm-up layers and pruned later layers ("Cascade Token
Pruning in SpAtten", sections 2.1 and 3.3).

A layer is a sequence of ordinary commands on scratchpad buffers: the Q, K
and V projection matmuls of the layer input X, K and V written to the
layer's token-major tensors in memory, the ATTN, the output projection, the
first feed-forward matmul, GELU on the vector unit and the second
feed-forward matmul, whose output Y is the next layer's input. Each matmul
loads its weights ([N][K] INT8) and parameter records into one staging
buffer first. In a pruned layer every projection and feed-forward matmul
takes keep-list slot 0 (M = COUNT, the kept rows only), the Q, K and V
projections skip the columns of pruned heads (HM_N, HEAD_N = D) and the
output projection their K ranges (HM_K, HEAD_K = D), and the ATTN gathers
only the kept K and V rows and skips pruned heads. A pruning step is a head
SELECT into slot 1 and a token SELECT into slot 0, whose HEAD_MASK then
carries the new head mask. The test's memory image (every layer's outputs,
slots and tables copied out) is compared with the model; the AXI read
record is checked for reads of pruned rows and heads after each SELECT.
"""

import dataclasses

import numpy as np

from env.nh_attn_many_test import NhAttnManyTest
from model import nh_attn_model as am
from model import nh_desc as D
from model import nh_vec as V


@dataclasses.dataclass
class CascadeShape:
    """Sizes of the cascade job of one configuration."""

    t: int  # tokens
    h: int  # heads
    dim: int  # head dimension
    dm: int  # model width
    f: int  # feed-forward width
    layers: int
    warmup: int
    keep_t: tuple  # tokens kept by the SELECT after layer warmup-1, warmup, ...
    keep_h: tuple  # heads kept by the same SELECTs

    @property
    def e(self):
        return self.h * self.dim


class NhAttnCascadeTest(NhAttnManyTest):
    """Layer building blocks of the cascade jobs and the read-record check."""

    SHAPES = {}
    ROW_ALIGN = 64
    # One job holds every layer: about 50 descriptors per layer.
    RING_SIZES = (256, 16)

    def build_phase(self):
        super().build_phase()
        self.shape = self.SHAPES[self.cfg.name]

    def make_model(self):
        """The model with every VEC operation (GELU runs in the layers)."""
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, vector_ops=True)
        return model

    # ------------------------------------------------------------ data
    # Typical magnitude (standard deviation) of each matmul's INT8 input:
    # the layer input (uniform in layer 0, requantized later), O (a
    # probability-weighted mean of V), the output projection and GELU's
    # output (about half of it zero).
    INPUT_STD = {"q": 40, "k": 40, "v": 40, "o": 12, "w1": 40, "w2": 25}
    OUTPUT_STD = 40

    def make_weights(self):
        """Per layer: weights [N][K] and parameter records of the Q, K, V
        and output projections and the two feed-forward matmuls. The
        requantization (multiplier 0.5, a shift per matmul) brings the
        accumulator, of standard deviation about sqrt(K) * input * 74 with
        uniform weights, to about ``OUTPUT_STD``, so that no layer's
        tensors collapse to zero or saturate."""
        rng, s = self.rng, self.shape
        dims = {"q": (s.e, s.dm), "k": (s.e, s.dm), "v": (s.e, s.dm), "o": (s.dm, s.e),
                "w1": (s.f, s.dm), "w2": (s.dm, s.f)}
        self.weights = []
        for layer in range(s.layers):
            entry = {}
            for name, (n, k) in dims.items():
                std_in = 74 if layer == 0 and name in ("q", "k", "v") else self.INPUT_STD[name]
                acc = np.sqrt(k) * std_in * 74
                shift = int(np.clip(np.round(np.log2(acc / (2 * self.OUTPUT_STD))), 0, 31))
                w = rng.integers(-128, 128, (n, k)).astype(np.int8)
                p = D.param_records(rng.integers(-500, 500, n), 1 << 30, shift, 0)
                entry[name] = (w, p, n, k)
            self.weights.append(entry)

    def layout(self, rows=None):
        """Scratchpad buffers from 0 up for ``rows`` token rows (default T):
        X, the weight staging buffer, Q, K, V, O, the ATTN parameter record;
        the ATTN work area above them. The
        feed-forward path reuses buffers that are dead by then: the output
        projection writes the K buffer, the first feed-forward matmul the V
        buffer, GELU the Q buffer and the second feed-forward matmul X."""
        s = self.shape
        rows = s.t if rows is None else rows

        def r64(x):
            return -(-x // 64) * 64

        lay = {}
        off = 0
        stage = max(n * k + 16 * n for w in self.weights for (_, _, n, k) in w.values())
        for name, size in (("x", rows * s.dm), ("w", stage), ("q", rows * s.e),
                           ("k", rows * max(s.e, s.dm)), ("v", rows * max(s.e, s.f)),
                           ("o", rows * s.e), ("par", 16)):
            lay[name] = off
            off = r64(off + size)
        lay["work"] = off
        self.sp = lay

    def tensors(self):
        """Memory tensors per layer: the input X[l] (rows ``ROW_ALIGN``
        bytes apart, layer 0's filled with the job's input and the others
        starting as copies of it), K[l] and V[l] (rows of E bytes)."""
        s = self.shape
        self.x0 = self.rng.integers(-128, 128, (s.t, s.dm)).astype(np.int8)
        rows = np.zeros((s.t, self.ROW_ALIGN), np.uint8)
        rows[:, :s.dm] = self.x0.view(np.uint8)
        self.x_mem = [self.builder.put(rows.tobytes(), align=4096) for _ in range(s.layers + 1)]
        self.k_mem = [self.builder.put(self.fill_random(s.t * s.e), align=4096)
                      for _ in range(s.layers)]
        self.v_mem = [self.builder.put(self.fill_random(s.t * s.e), align=4096)
                      for _ in range(s.layers)]

    # ------------------------------------------------------------ commands
    def matmul_step(self, job, layer, name, a, c, m, a_stride, c_stride, kl=None,
                    heads=None):
        """Weights and records of ``name`` into the staging buffer (fenced),
        then the matmul C = A W^T requantized to INT8. ``kl``: the keep-list
        header keywords (M = COUNT); ``heads``: 'n' or 'k' (HM_N or HM_K
        with HEAD = D, the head mask of slot 0)."""
        w, p, n, k = self.weights[layer][name]
        wsp = self.sp["w"]
        body = [D.fence(job), self.bytes_in(job, 0, w.tobytes(), wsp),
                self.bytes_in(job, 1, p, wsp + n * k), D.fence(job)]
        extra = dict(kl or {})
        if heads is not None:
            extra.setdefault("kl", 0)
        if heads == "n":
            extra.update(hm_n=True, head_n=self.shape.dim, kl_heads=True)
        elif heads == "k":
            extra.update(hm_k=True, head_k=self.shape.dim, kl_heads=True)
        body.append(D.matmul(job, a, wsp, c, wsp + n * k, m, n, k, a_stride, k, c_stride,
                             a_signed=True, **extra))
        return body

    def gelu(self, job, a, c, rows, cols, a_stride, c_stride):
        return V.vec(job, "gelu", rows, cols, a, a_stride, c, c_stride, a_fmt="int8",
                     out_fmt="int8", a_signed=True, out_signed=True)

    def ffn_steps(self, job, layer, rows, m, kl, heads_k=None):
        """Output projection (HM_K with ``heads_k``, by default in a layer
        with a keep list), first feed-forward matmul, GELU on ``rows`` rows,
        second feed-forward matmul (into X), each fenced after the previous
        one."""
        s, sp = self.shape, self.sp
        heads_k = bool(kl) if heads_k is None else heads_k
        body = self.matmul_step(job, layer, "o", sp["o"], sp["k"], m, s.e, s.dm, kl,
                                "k" if heads_k else None)
        body += self.matmul_step(job, layer, "w1", sp["k"], sp["v"], m, s.dm, s.f, kl)
        body += [D.fence(job), self.gelu(job, sp["v"], sp["q"], rows, s.f, s.f, s.f)]
        body += self.matmul_step(job, layer, "w2", sp["q"], sp["x"], m, s.f, s.dm, kl)
        return body + [D.fence(job)]

    def prune_step(self, job, n):
        """Head SELECT into slot 1, then token SELECT into slot 0 (its
        HEAD_MASK is then the new head mask), both slots copied out."""
        s = self.shape
        body = [D.fence(job), D.select(job, 1, s.keep_h[n], src="heads"),
                D.select(job, 0, s.keep_t[n]), D.fence(job)]
        for slot, chan in ((0, 2), (1, 3)):
            desc, dst = self.slot_out(job, chan, slot, count=s.t)
            body.append(desc)
            self.slot_copies.append((n, slot, dst))
            self.copies.append((dst, D.KL_HDR_BYTES + 2 * s.keep_t[n], f"slot {slot} after "
                                f"pruning step {n}"))
        return body

    def check_work_area(self, c):
        """The ATTN work area of the largest layer (dense) fits below the
        table staging area."""
        need = self.sp["work"] + am.work_bytes(c.fields(), self.model.cfg, c.t, c.h)
        self.sb.expect(need <= self.attn_top, f"the work area ends at {need:#x}, above the "
                       f"table staging area at {self.attn_top:#x}")
        return need <= self.attn_top

    def copy_out(self, job, chan, spad, nbytes, what):
        """A copy of scratchpad bytes to fresh memory, remembered so that
        ``check_determined`` can require the model to determine it."""
        desc, dst = self.spad_out(job, chan, spad, nbytes)
        self.copies.append((dst, nbytes, what))
        return desc

    def check_determined(self):
        """Every copied output is determined by the model, so that the
        memory comparison covers it byte for byte (an undetermined byte is
        not compared)."""
        for dst, nbytes, what in self.copies:
            care = self.model.mem_care(dst, dst + nbytes)
            self.sb.expect(bool(care.all()), f"{what}: {int((~care).sum())} of {nbytes} "
                           "copied bytes not determined by the model")

    # ------------------------------------------------------------ read record
    def pruned_sets(self):
        """(tokens kept, head mask) after each pruning step, read from the
        slot copies in memory (compared with the model's image first)."""
        out = {}
        for n, slot, dst in self.slot_copies:
            if slot == 0:
                count, mask, _, idx = self.read_slot_mem(dst)
                out[n] = (set(idx), mask)
        return out

    def check_pruned_reads(self, bursts, tensors_of):
        """No AXI read after a pruning step touches a pruned token's row or
        a pruned head's block of a tensor that a later layer reads.
        ``tensors_of(l)``: (base, row stride, row bytes, headed) of the
        memory tensors layer ``l`` reads (headed: rows hold H blocks of D
        bytes)."""
        s = self.shape
        beat = self.cfg.beat_bytes
        selects = [c for _, c, op, _ in self.engines.spans(D.ENG_SELECT) if op == D.OP_SELECT]
        steps = self.pruned_sets()
        self.sb.expect(len(selects) == 2 * len(steps), f"{len(selects)} SELECT completions, "
                       f"{2 * len(steps)} issued")
        bad = []
        checked = 0
        for n, (kept, mask) in sorted(steps.items()):
            if 2 * n + 1 >= len(selects):
                break
            after = selects[2 * n + 1]
            later = [b for b in bursts if b["ar_cycle"] > after]
            spans = []
            for layer in range(s.warmup + n, s.layers):
                for base, stride, width, headed in tensors_of(layer):
                    for tok in range(s.t):
                        row = base + tok * stride
                        if tok not in kept:
                            spans.append((row, row + width, f"token {tok}"))
                        elif headed:
                            for hh in range(s.h):
                                if not mask >> hh & 1:
                                    lo = row + hh * s.dim
                                    spans.append((lo, lo + s.dim, f"head {hh} of token {tok}"))
            tensors = [t for layer in range(s.warmup + n, s.layers) for t in tensors_of(layer)]
            for b in later:
                lo = b["addr"] - b["addr"] % beat
                hi = lo + b["beats"] * beat
                if any(base <= lo < base + s.t * stride for base, stride, _, _ in tensors):
                    checked += 1
                for r_lo, r_hi, what in spans:
                    if lo < r_hi and r_lo < hi:
                        bad.append((b["ar_cycle"], hex(b["addr"]), what))
        # The later layers' gathers read the kept rows: a check that saw no
        # read of those tensors would pass for nothing.
        self.sb.expect(checked > 0, "no read of a later layer's tensors after a SELECT")
        self.logger.info(f"{checked} reads of later layers' tensors after their SELECT checked")
        self.sb.expect(not bad, f"{len(bad)} reads of pruned rows or heads after their SELECT, "
                       f"first {bad[:3]}")
        return len(bad)
