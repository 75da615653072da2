"""One job of a small encoder-style transformer with cascade token and head
pruning, against the model.

IMP_CLEAR (T tokens, H heads, the warm-up count), then per layer: X (layer
0: the input tensor; later layers: a gather of the kept rows of the layer's
input tensor), the Q, K and V projection matmuls, K and V written to the
layer's token-major tensors in memory (a scatter of the kept rows in pruned
layers), a MANY ATTN with IMP_EN over the layer's K and V with one query
row per kept token, O copied out, the output projection, the first
feed-forward matmul, GELU (VEC), the second feed-forward matmul, its output
Y copied out and written (scattered) to the next layer's input tensor.
After the warm-up layer and after every later layer but the last: a head
SELECT and a token SELECT (cascade: each keeps a subset of the previous
one). Pruned layers run every projection and feed-forward matmul on the
kept rows only (keep list, M = COUNT; HM_N and HM_K skip the pruned heads'
columns and K ranges) and the ATTN takes the slot with KL_TOKENS and
KL_HEADS. At the end the table image is copied out.

Checks: every record OK; the memory image (every layer's Q, O and Y
copies, the K and V tensors, the scattered inputs, both slots after every
SELECT, the table image) against the model bit for bit; the AXI read record:
after each SELECT no byte of a pruned token's row (layer inputs, K, V) or
of a pruned head's block of a K or V row of a later layer is read. Prints
the keep lists' sizes and the job's cycles and read bytes.
"""

import pyuvm

from env.nh_attn_cascade_test import CascadeShape, NhAttnCascadeTest
from env.nh_attn_many_test import ManyCase
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_ATTN_CASCADE = 0xCA5C


@pyuvm.test()
class TestAttnCascadeJob(NhAttnCascadeTest):
    """Encoder layers with MANY ATTN, SELECT and pruned later layers."""

    SEED = SEED_ATTN_CASCADE
    CYCLE_LIMIT = 2_000_000
    # Every layer's ATTN is MANY with IMP_EN: the model runs it as the
    # attention sequencer page specifies it.
    ATTN_MANY = True
    SHAPES = {
        "smallcell": CascadeShape(t=24, h=2, dim=16, dm=16, f=32, layers=3, warmup=1,
                                  keep_t=(16, 10), keep_h=(1, 1)),
        # Heads of 32 bytes: one AXI beat each, so that a pruned head's block
        # can be skipped without reading a byte of it.
        "macrocell": CascadeShape(t=64, h=4, dim=32, dm=32, f=64, layers=3, warmup=1,
                                  keep_t=(40, 24), keep_h=(3, 2)),
    }

    def attn_case(self, layer, nq, kept):
        s, sp = self.shape, self.sp
        c = ManyCase(s.h, s.dim, s.t, None, None, None, nq=nq, imp=True,
                     scale=float(1.0 / (s.dim ** 0.5 * 1500.0)), out_scale=1.0 / 255)
        if kept:
            c.tokens, c.head_mask = [], 0  # from the SELECT's slot (sizes the work area)
        c.k_mem, c.v_mem, c.k_ts = self.k_mem[layer], self.v_mem[layer], s.e
        c.q_sp, c.o_sp, c.o_stride, c.par_sp, c.work = (sp["q"], sp["o"], s.e, sp["par"],
                                                          sp["work"])
        return c

    def layer_body(self, job, layer):
        s, sp = self.shape, self.sp
        pruned = layer >= s.warmup
        step = layer - s.warmup  # pruning steps done before this layer: step + 1
        rows = s.keep_t[step] if pruned else s.t
        kl = dict(kl=0, kl_tokens=True) if pruned else None
        body = [D.fence(job)]
        if pruned:
            body.append(D.dma(job, 0, "rd", self.x_mem[layer], sp["x"], s.dm, rows=s.t,
                              mem_rs=self.ROW_ALIGN, spad_rs=s.dm, gather=True, **kl))
        else:
            body.append(D.dma(job, 0, "rd", self.x_mem[layer], sp["x"], s.dm, rows=s.t,
                              mem_rs=self.ROW_ALIGN, spad_rs=s.dm))
        for name in ("q", "k", "v"):
            body += self.matmul_step(job, layer, name, sp["x"], sp[name], s.t, s.dm, s.e, kl,
                                     "n" if pruned else None)
        body.append(D.fence(job))
        for name, mem in (("k", self.k_mem[layer]), ("v", self.v_mem[layer])):
            body.append(D.dma(job, 2, "wr", mem, sp[name], s.e, rows=s.t, mem_rs=s.e,
                              spad_rs=s.e, scatter=pruned, **(kl or {})))
        c = self.attn_case(layer, rows, pruned)
        par = D.attn_params(c.scale, c.l_thr, c.out_scale)
        body += [self.bytes_in(job, 1, par, sp["par"]), D.fence(job)]
        hdr = dict(kl=0, kl_tokens=True, kl_heads=True) if pruned else {}
        body.append(D.attn(job, s.h, s.dim, s.t, sp["q"], sp["o"], s.e, c.k_mem, c.v_mem,
                           sp["work"], sp["par"], nq=rows, many=True, imp=True, k_chan=0,
                           v_chan=1, k_tstride=s.e, v_tstride=s.e, **hdr))
        body.append(D.fence(job))
        for buf in ("q", "o"):
            body.append(self.copy_out(job, 3, sp[buf], rows * s.e,
                                      f"layer {layer} {buf.upper()}"))
        body += self.ffn_steps(job, layer, rows, s.t, kl)
        body.append(self.copy_out(job, 3, sp["x"], rows * s.dm, f"layer {layer} output"))
        body.append(D.dma(job, 2, "wr", self.x_mem[layer + 1], sp["x"], s.dm, rows=s.t,
                          mem_rs=self.ROW_ALIGN, spad_rs=s.dm, scatter=pruned, **(kl or {})))
        if s.warmup - 1 <= layer < s.layers - 1:
            body += self.prune_step(job, layer - s.warmup + 1)
        return body

    async def body(self):
        s = self.shape
        self.make_weights()
        self.layout()
        self.tensors()
        if not self.check_work_area(self.attn_case(0, s.t, False)):
            return
        await self.load_table()
        job = 0x51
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
        ok = await self.run_attn_job(job, body, "the cascade job")
        bursts = self.mem.rd_log[first_rd:]
        nbytes = sum(b["beats"] for b in bursts) * self.cfg.beat_bytes
        attn_ok = [st for _, _, op, st in self.engines.spans(D.ENG_ATTN) if op == D.OP_ATTN]
        self.sb.expect(attn_ok == [D.ST_OK] * s.layers, f"ATTN completions {attn_ok}")
        if not ok:
            return
        self.check_determined()

        def tensors_of(layer):
            return [(self.x_mem[layer], self.ROW_ALIGN, s.dm, False),
                    (self.k_mem[layer], s.e, s.e, True), (self.v_mem[layer], s.e, s.e, True)]

        bad = self.check_pruned_reads(bursts, tensors_of)
        sets = self.pruned_sets()
        print(f"CASCADE JOB ({self.cfg.name}): {s.layers} layers, T {s.t}, H {s.h}, D {s.dim}; "
              f"kept tokens {[len(sets[n][0]) for n in sorted(sets)]}, head masks "
              f"{[hex(sets[n][1]) for n in sorted(sets)]}; {nbytes} bytes read; {bad} reads of "
              "pruned rows or heads after their SELECT")
