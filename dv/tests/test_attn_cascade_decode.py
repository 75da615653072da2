"""One job of decode steps of a small transformer over a K/V cache with
cascade token and head pruning, against the model.

IMP_CLEAR (T tokens, H heads, the warm-up count), then per layer: the new
token's input row x (layer 0: from memory; later layers: the previous
layer's output), its Q, K and V projection matmuls (M = 1), its K and V rows
written into row T-1 of the layer's cache tensors in memory (rows 0..T-2
hold the cached tokens), a single-query ATTN with IMP_EN over the cache, O
copied out, the output projection, the first feed-forward matmul, GELU
(VEC) and the second feed-forward matmul, whose output row is the next
layer's x (copied out). After the warm-up layer and after every later layer
but the last: a head SELECT and a token SELECT (cascade). In pruned layers
the projections skip the pruned heads' columns (HM_N) and the output
projection their K ranges (HM_K), and the ATTN takes the slot with
KL_TOKENS and KL_HEADS: it gathers only the kept cache rows and skips
pruned heads. At the end the table image is copied out.

Checks: every record OK; the memory image (every layer's Q, O and output
copies, the cache rows written, both slots after every SELECT, the table
image) against the model bit for bit; the AXI read record: after each
SELECT no byte of a pruned token's cache row or of a pruned head's block of
a kept row of a later layer's cache is read.
"""

import pyuvm

from env.nh_attn_cascade_test import CascadeShape, NhAttnCascadeTest
from env.nh_attn_many_test import ManyCase
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_ATTN_CASCADE_DECODE = 0xCA5D


@pyuvm.test()
class TestAttnCascadeDecode(NhAttnCascadeTest):
    """Decode layers over a K/V cache with SELECT and pruned later layers."""

    SEED = SEED_ATTN_CASCADE_DECODE
    CYCLE_LIMIT = 1_500_000
    SHAPES = {
        "smallcell": CascadeShape(t=40, h=4, dim=16, dm=16, f=32, layers=4, warmup=2,
                                  keep_t=(28, 16), keep_h=(3, 2)),
    }

    def attn_case(self, layer, kept):
        s, sp = self.shape, self.sp
        c = ManyCase(s.h, s.dim, s.t, None, None, None, nq=1, many=False, imp=True,
                     scale=float(1.0 / (s.dim ** 0.5 * 1500.0)), out_scale=1.0 / 255)
        if kept:
            c.tokens, c.head_mask = [], 0
        c.work = sp["work"]
        return c

    def layer_body(self, job, layer):
        s, sp = self.shape, self.sp
        pruned = layer >= s.warmup
        heads = "n" if pruned else None
        body = [D.fence(job)]
        if layer == 0:
            body.append(self.bytes_in(job, 0, self.x0[s.t - 1].tobytes(), sp["x"]))
        for name in ("q", "k", "v"):
            body += self.matmul_step(job, layer, name, sp["x"], sp[name], 1, s.dm, s.e, None,
                                     heads)
        body.append(D.fence(job))
        last = s.t - 1
        for name, mem in (("k", self.k_mem[layer]), ("v", self.v_mem[layer])):
            body.append(D.dma(job, 2, "wr", mem + last * s.e, sp[name], s.e))
        par = D.attn_params(float(1.0 / (s.dim ** 0.5 * 1500.0)), 0x7F800000, 1.0 / 255)
        body += [self.bytes_in(job, 1, par, sp["par"]), D.fence(job)]
        hdr = dict(kl=0, kl_tokens=True, kl_heads=True) if pruned else {}
        body.append(D.attn(job, s.h, s.dim, s.t, sp["q"], sp["o"], s.e, self.k_mem[layer],
                           self.v_mem[layer], sp["work"], sp["par"], imp=True, k_chan=0,
                           v_chan=1, k_tstride=s.e, v_tstride=s.e, **hdr))
        body.append(D.fence(job))
        for buf in ("q", "o"):
            body.append(self.copy_out(job, 3, sp[buf], s.e, f"layer {layer} {buf.upper()}"))
        body += self.ffn_steps(job, layer, 1, 1, None, heads_k=pruned)
        body.append(self.copy_out(job, 3, sp["x"], s.dm, f"layer {layer} output"))
        if s.warmup - 1 <= layer < s.layers - 1:
            body += self.prune_step(job, layer - s.warmup + 1)
        return body

    async def body(self):
        s = self.shape
        self.make_weights()
        self.layout(rows=1)
        self.tensors()
        if not self.check_work_area(self.attn_case(0, False)):
            return
        await self.load_table()
        job = 0x58
        self.slot_copies = []
        self.copies = []
        body = [D.imp_clear(job, s.t, s.h, s.warmup)]
        for layer in range(s.layers):
            body += self.layer_body(job, layer)
        img, dst = self.image_out(job, 1, fence=True)
        self.copies.append((dst, self.image_bytes, "the table image"))
        body += [D.fence(job), D.imp_store(job, self.img_addr, fence=True), img]
        first_rd = len(self.mem.rd_log)
        self.engines.clear()
        ok = await self.run_attn_job(job, body, "the cascade decode job")
        bursts = self.mem.rd_log[first_rd:]
        attn_st = [st for _, _, op, st in self.engines.spans(D.ENG_ATTN) if op == D.OP_ATTN]
        self.sb.expect(attn_st == [D.ST_OK] * s.layers, f"ATTN completions {attn_st}")
        if not ok:
            return
        self.check_determined()

        def tensors_of(layer):
            return [(self.k_mem[layer], s.e, s.e, True), (self.v_mem[layer], s.e, s.e, True)]

        bad = self.check_pruned_reads(bursts, tensors_of)
        sets = self.pruned_sets()
        nbytes = sum(b["beats"] for b in bursts) * self.cfg.beat_bytes
        print(f"CASCADE DECODE ({self.cfg.name}): {s.layers} layers, T {s.t}, H {s.h}, D "
              f"{s.dim}; kept tokens {[len(sets[n][0]) for n in sorted(sets)]}, head masks "
              f"{[hex(sets[n][1]) for n in sorted(sets)]}; {nbytes} bytes read; {bad} reads "
              "of pruned rows or heads after their SELECT")
