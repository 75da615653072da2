"""Probability-mass SELECT (MASS set) of tokens and heads on random scores
against the model.

Each job clears the tables (random T and H, no warm-up), adds a random
token and head score vector of one kind (uniform, exponential, heavy ties,
many zeros, a few special values: negative, +inf, -inf and NaN, random bit
patterns of every sign, values within a few bins of one another) with
IMP_ADD, then runs a MASS select of the tokens into slot 0 and of the heads
into slot 1 with random P (1, 65536 or any value between) and random cap K
(1, 65535, below and above the candidate count), and a second select among
the kept tokens into slot 2 (MASS or top-k, in turn), stores the table
image and copies the slots and the image to memory. Two jobs load an image
built here instead (IMP_LOAD): subnormal, -0 and NaN scores, random
not-pruned bits, one of them in warm-up (L < W). The smallcell runs every
kind twice, the macrocell four kinds. Then four jobs (two in the
macrocell) with every token valid in long runs of a few values (the same
bin in every lane on back-to-back cycles) take P and K at the edges of the
model's figures: P the largest fraction whose T is at most the cumulative
mass through a random bin, so that one unit of mass lost in those bins
moves b*, and K = n* - 1 or K = n*. Checks: every slot (COUNT,
indices, HEAD_MASK) against the model's probability-mass rule over the
scores the tables hold, the not-pruned bits of the stored image against
the kept set of the last token select and the head select, every record
OK and the memory image against the model; no irq_fault; the selects hit
a cap below n*, a value threshold below the candidate count and special
scores (counted from the model's figures).
"""

import struct
from collections import Counter

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest, rank_select
from model import nh_desc as D
from model import nh_imp_model

CONFIGS = ("smallcell", "macrocell")
SEED_SEL_MASS_RANDOM = 0x3A55
KINDS = ("uniform", "exponential", "ties", "zeros", "special", "bits", "narrow")
SPECIALS = (0xBF800000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xC2000000)
P_ONE = 0x10000


@pyuvm.test()
class TestSelectMassRandom(NhSelectTest):
    """Random MASS selects of tokens and heads, a second select among the
    kept tokens."""

    SEED = SEED_SEL_MASS_RANDOM
    CYCLE_LIMIT = 2_000_000

    # ------------------------------------------------------------ stimulus
    def score_vector(self, kind, n):
        """FP32 bit patterns of one kind (added to +0 by IMP_ADD)."""
        rng = self.rng
        if kind == "uniform":
            v = rng.random(n).astype(np.float32)
        elif kind == "exponential":
            v = (rng.exponential(1.0, n) ** 4).astype(np.float32)
        elif kind == "ties":
            v = rng.choice(np.array([0.25, 0.5, 0.75, 1.0, 3.0], np.float32), n)
        elif kind == "zeros":
            v = np.where(rng.random(n) < 0.75, 0.0, rng.random(n)).astype(np.float32)
        elif kind == "narrow":
            v = (1.0 + rng.random(n) * 0.1).astype(np.float32)
        elif kind == "special":
            bits = rng.random(n).astype(np.float32).view(np.uint32).copy()
            pos = rng.choice(n, max(1, n // 40), replace=False)
            bits[pos] = rng.choice(np.array(SPECIALS, np.uint32), pos.size)
            return bits
        else:  # "bits": any pattern; IMP_ADD flushes subnormals, keeps the rest
            return rng.integers(0, 1 << 32, n, dtype=np.uint64).astype(np.uint32)
        return v.view(np.uint32).copy()

    def draw_p(self):
        rng = self.rng
        return int(rng.choice([1, P_ONE, int(rng.integers(1, P_ONE + 1)),
                               int(rng.integers(P_ONE // 2, P_ONE))]))

    def draw_k(self, c):
        rng = self.rng
        return int(rng.choice([1, 65535, int(rng.integers(1, max(2, c + 1))),
                               min(65535, c + int(rng.integers(0, 4)))]))

    # ------------------------------------------------------------ one job
    async def run_checked(self, job, body, tables, selects):
        """Run ``body`` (ending with the selects' slots and the image copied
        out) and check every slot and the image's not-pruned bits against
        the model's rule applied to ``tables`` in select order."""
        rec, state = await self.run_job(job, body)
        if state == D.RING_ST_HALTED:
            self.check_all(f"memory after job {job}, which halted its ring")
            raise AssertionError(f"job {job} halted its ring: the later jobs cannot run")
        for name, src, k, p, addr in selects:
            scores, cand = tables[src]
            if tables["warm"]:
                kept = list(np.flatnonzero(cand))
            elif p is None:
                kept = rank_select(scores, cand, k)
            else:
                kept = nh_imp_model.mass_select(scores, cand, k, p).tolist()
                tr = nh_imp_model.mass_trace(scores, cand, k, p)
                c = int(cand.sum())
                self.classes[("cap below n*" if tr.n_star > k else
                              "value threshold" if tr.n_star < c else "every candidate")] += 1
                if tr.n_sp:
                    self.classes["special scores"] += 1
                if tr.s == 0:
                    self.classes["S = 0"] += 1
                if tr.b_star >= 8:
                    self.classes["b* of 8 or more"] += 1
                self.logger.info(f"job {job} {name}: K={k} P={p} c={int(cand.sum())} "
                                 f"n_sp={tr.n_sp} K_max={tr.k_max} S={tr.s} T={tr.t} "
                                 f"b*={tr.b_star} n*={tr.n_star} kept {len(kept)}")
            new = np.zeros_like(cand)
            new[kept] = True
            tables[src] = (scores, new)
            head_mask = sum(1 << int(i) for i in np.flatnonzero(tables[1][1]))
            self.expect_slot(addr, kept, head_mask, f"job {job} {name} (K={k}, P={p})")
        img = tables["img_out"]
        hdr = self.mem.read_bytes(img + 8, 2)
        tok_bits = self.mem.read_bytes(img + 16, self.cfg.max_tokens // 8)
        got_tok = np.unpackbits(np.frombuffer(tok_bits, np.uint8), bitorder="little")
        want_tok = np.zeros(self.cfg.max_tokens, bool)
        want_tok[:tables[0][1].size] = tables[0][1]
        self.sb.compare_fields(
            {"head_bits": struct.unpack("<H", hdr)[0],
             "token_bits": np.flatnonzero(got_tok).tolist()},
            {"head_bits": sum(1 << int(i) for i in np.flatnonzero(tables[1][1])),
             "token_bits": np.flatnonzero(want_tok).tolist()},
            f"job {job}: not-pruned bits of the stored image")
        self.check_all(f"memory after job {job}")

    def select_tail(self, job, tok_p, tok_k, head_p, head_k, second):
        """The three selects, IMP_STORE and the copies: (descriptors,
        [(name, src, k, p, slot copy address)], image copy address)."""
        body = [D.select_mass(job, 0, tok_k, tok_p),
                D.select_mass(job, 1, head_k, head_p, src="heads")]
        k2, p2 = second
        body.append(D.select_mass(job, 2, k2, p2) if p2 is not None else D.select(job, 2, k2))
        body.append(D.imp_store(job, self.img_addr))
        outs = []
        for slot in range(3):
            desc, addr = self.slot_out(job, slot, slot, fence=True)
            body.append(desc)
            outs.append(addr)
        desc, img = self.image_out(job, 3, fence=True)
        body.append(desc)
        selects = [("token MASS select", 0, tok_k, tok_p, outs[0]),
                   ("head MASS select", 1, head_k, head_p, outs[1]),
                   ("second token select", 0, k2, p2, outs[2])]
        return body, selects, img

    async def add_job(self, job, kind, second_mass):
        cfg, rng = self.cfg, self.rng
        t = int(rng.integers(2, cfg.max_tokens + 1))
        h = int(rng.integers(1, cfg.max_heads + 1))
        tok = self.score_vector(kind, t)
        head = self.score_vector(kind, h)
        tok_k, head_k = self.draw_k(t), self.draw_k(h)
        second = (self.draw_k(t // 2 + 1), self.draw_p() if second_mass else None)
        tail, selects, img = self.select_tail(job, self.draw_p(), tok_k, self.draw_p(), head_k,
                                              second)
        body = [D.imp_clear(job, t, h, 0),
                self.f32_in(job, 0, tok, 0x000, fence=True),
                self.f32_in(job, 1, head, 4 * cfg.max_tokens, fence=True),
                D.imp_add(job, 0x000, 0, t, fence=True),
                D.imp_add(job, 4 * cfg.max_tokens, 0, h, src="heads")] + tail
        # What the tables hold: fl(+0 + v) of the block's FP32 addition.
        tok_s = nh_imp_model.fp32_add(np.zeros(t, np.uint32), tok)
        head_s = nh_imp_model.fp32_add(np.zeros(h, np.uint32), head)
        tables = {0: (tok_s, np.ones(t, bool)), 1: (head_s, np.ones(h, bool)),
                  "warm": False, "img_out": img}
        self.logger.info(f"job {job}: kind {kind}, T={t} H={h}")
        await self.run_checked(job, body, tables, selects)

    def boundary_pk(self, scores, cand, cut):
        """P and K at the edges of the model's figures: P the largest value
        whose T is at most the cumulative mass through a random bin ``b``
        that holds mass (so one unit of mass less in bins 0..b moves b*),
        and K = n* - 1 (``cut``: the top-k path, one entry short of n*) or
        K = n* (the value threshold, no entry to spare)."""
        tr = nh_imp_model.mass_trace(scores, cand, 65535, P_ONE)
        if tr.s == 0:
            return P_ONE, 65535
        bins = [b for b in range(len(tr.masses)) if tr.masses[b]]
        b = int(self.rng.choice(bins))
        p = max(1, sum(tr.masses[:b + 1]) * P_ONE // tr.s)
        n_star = nh_imp_model.mass_trace(scores, cand, 65535, p).n_star
        return p, max(1, min(65535, n_star - 1 if cut else n_star))

    async def boundary_job(self, job, cut):
        """Every token, long runs of a few values (back-to-back updates of
        one bin in every lane) and some random ones; P and K from
        ``boundary_pk``."""
        cfg, rng = self.cfg, self.rng
        t, h = cfg.max_tokens, cfg.max_heads
        levels = (rng.random(6) * 2.0 ** rng.integers(-8, 1, 6)).astype(np.float32)
        tok = levels[rng.integers(0, 6, t)]
        runs = rng.random(t) < 0.2
        tok[runs] = rng.random(int(runs.sum())).astype(np.float32)
        tok = np.sort(tok) if rng.random() < 0.5 else tok
        tok = tok.view(np.uint32).copy()
        head = rng.random(h).astype(np.float32).view(np.uint32).copy()
        tok_s = nh_imp_model.fp32_add(np.zeros(t, np.uint32), tok)
        head_s = nh_imp_model.fp32_add(np.zeros(h, np.uint32), head)
        tok_p, tok_k = self.boundary_pk(tok_s, np.ones(t, bool), cut)
        head_p, head_k = self.boundary_pk(head_s, np.ones(h, bool), not cut)
        tail, selects, img = self.select_tail(job, tok_p, tok_k, head_p, head_k,
                                              (self.draw_k(t // 2 + 1), None))
        body = [D.imp_clear(job, t, h, 0),
                self.f32_in(job, 0, tok, 0x000, fence=True),
                self.f32_in(job, 1, head, 4 * cfg.max_tokens, fence=True),
                D.imp_add(job, 0x000, 0, t, fence=True),
                D.imp_add(job, 4 * cfg.max_tokens, 0, h, src="heads")] + tail
        tables = {0: (tok_s, np.ones(t, bool)), 1: (head_s, np.ones(h, bool)),
                  "warm": False, "img_out": img}
        self.logger.info(f"job {job}: boundary P and K (cut {cut}), T={t} H={h}")
        await self.run_checked(job, body, tables, selects)

    def make_image(self, warm):
        """A table image with subnormal, -0, NaN and ordinary scores."""
        cfg, rng = self.cfg, self.rng
        t = int(rng.integers(cfg.max_tokens // 2, cfg.max_tokens + 1))
        h = int(rng.integers(2, cfg.max_heads + 1))
        w = int(rng.integers(1, 4))
        layers = w - 1 if warm else w + int(rng.integers(0, 3))
        tok_np = (rng.random(cfg.max_tokens) < 0.8) & (np.arange(cfg.max_tokens) < t)
        head_np = (rng.random(cfg.max_heads) < 0.8) & (np.arange(cfg.max_heads) < h)
        head_np[0] = True
        tok = rng.integers(0, 0x01000000, cfg.max_tokens).astype(np.uint32)  # subnormal, tiny
        big = rng.random(cfg.max_tokens) < 0.3
        tok[big] = (rng.random(int(big.sum())) * 2.0 ** -120).astype(np.float32).view(np.uint32)
        pos = rng.choice(t, 5, replace=False)
        tok[pos] = [0x80000000, 0x7FC00000, 0x80000001, 0, 0x00000001]
        head = rng.integers(0, 0x00800000, cfg.max_heads).astype(np.uint32)
        img = bytearray(struct.pack("<HBBB3x", t, h, w, layers))
        img += struct.pack("<H6x", sum(1 << int(i) for i in np.flatnonzero(head_np)))
        img += np.packbits(tok_np, bitorder="little").tobytes()
        img += head.astype("<u4").tobytes() + tok.astype("<u4").tobytes()
        return t, h, tok, tok_np, head, head_np, bytes(img)

    async def load_job(self, job, warm):
        t, h, tok, tok_np, head, head_np, img_bytes = self.make_image(warm)
        c = int(tok_np.sum())
        tail, selects, img = self.select_tail(job, self.draw_p(), self.draw_k(c), self.draw_p(),
                                              self.draw_k(int(head_np.sum())),
                                              (self.draw_k(c // 2 + 1), self.draw_p()))
        body = [self.bytes_in(job, 0, img_bytes, self.img_addr, fence=True),
                D.imp_load(job, self.img_addr, fence=True)] + tail
        tables = {0: (tok, tok_np.copy()), 1: (head, head_np.copy()), "warm": warm,
                  "img_out": img}
        self.logger.info(f"job {job}: loaded image, T={t} H={h} warm-up {warm}")
        await self.run_checked(job, body, tables, selects)

    async def body(self):
        self.classes = Counter()
        macro = self.cfg.name == "macrocell"
        kinds = ("uniform", "special", "ties", "zeros") if macro else KINDS + KINDS
        for n, kind in enumerate(kinds):
            await self.add_job(0x20 + n, kind, second_mass=n % 2 == 0)
        await self.load_job(0x40, warm=False)
        if not macro:
            await self.load_job(0x41, warm=True)
        for n in range(2 if macro else 4):
            await self.boundary_job(0x50 + n, cut=n % 2 == 0)
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
        self.logger.info(f"MASS select classes: {dict(self.classes)}")
        missing = [c for c in ("cap below n*", "value threshold", "special scores")
                   if not self.classes[c]]
        self.sb.expect(not missing, f"stimulus classes not hit: {missing}")
        spans = self.select_spans()
        self.logger.info(f"{len(spans)} SELECT-engine commands, cycles issue to completion: "
                         f"{[c - i for i, c, op, _ in spans if op == D.OP_SELECT]}")
