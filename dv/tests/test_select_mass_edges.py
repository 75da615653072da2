"""Probability-mass SELECT (MASS set) on directed score sets.

Each case loads a table image built here (IMP_LOAD, so that any bit
pattern can be a score) and runs one token MASS select and one head MASS
select into two slots, which are copied to memory. Cases: the worked
example of Descriptors, jobs and numerics (P = 0.75, K = 5 and K = 1), all
scores zero (K = 65,535 and K = 3), all equal, only special scores
(negative, -0, +inf, NaN), a cap below the special count, no candidate at
all (every not-pruned bit clear: COUNT 0), P = 65536 with zero-mass
candidates that are dropped, a candidate of bin 63 with mass so that
b* = 63 and the zeros of that bin are kept, K_max below 63 (the zeros in
bin K_max, with a subnormal of mass in that bin so that they are kept),
scores exactly 61, 62 and 63 keys below the largest with b* = 62, subnormal
scores only, one candidate, n* equal to K and one above, T met exactly by
a bin's cumulative mass (P = 32768) and missed by one (P = 32769), P * S
just above a multiple of 65536 so that the rounding up of T moves b*, a
subnormal whose mass is 1 only with ``E' - e'`` (not ``E_max - e``) under
the smallest normal score, pruned
entries with the best scores. Checks: every slot (COUNT, indices,
HEAD_MASK) against the model's probability-mass rule, the table image's
not-pruned bits after both selects (IMP_STORE), every record OK and the
memory image against the model.
"""

import struct

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest
from model import nh_desc as D
from model import nh_imp_model

CONFIGS = ("smallcell",)
SEED_SEL_MASS_EDGES = 0xED6E
P_ONE = 0x10000


def f32(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32).tolist()


ONE = 0x3F800000
# (name, token scores, token K, token P, pruned token indices, head scores,
# head K, head P)
CASES = [
    ("specification example, K = 5", f32([4.0, 3.0, 1.0, 0.5, 0.0]), 5, 49152, (),
     f32([4.0, 3.0, 1.0, 0.5]), 1, 49152),
    ("all zero", [0] * 40, 65535, 1, (), [0, 0, 0, 0], 3, P_ONE),
    ("all equal", f32([0.3] * 50), 7, 40000, (3, 9), f32([0.3] * 4), 65535, 1),
    ("only special scores", [0x80000000, 0x7F800000, 0xBF800000, 0x7FC00000, 0xFF800000], 65535,
     20000, (), [0x80000000, 0x80000000, 0x7F800000, 0], 2, P_ONE),
    ("no candidate", f32([1.0, 2.0, 3.0]), 65535, 30000, (0, 1, 2), f32([1.0, 0.5]), 65535,
     30000),
    ("P = 1 with zero-mass tail", f32([1.0, 2.0 ** -30, 0.0, 0.5, 0.0]), 65535, P_ONE, (),
     f32([1.0, 2.0 ** -30, 0.0, 0.5]), 65535, P_ONE),
    ("b* = 63 keeps the zeros", f32([1.0, 2.0 ** -23, 0.0, 0.0]), 65535, P_ONE, (),
     f32([1.0, 2.0 ** -23, 0.0]), 65535, P_ONE),
    ("K_max below 63", [7 << 23, 0, 0, 5 << 23, 0x00000100], 65535, P_ONE, (),
     [7 << 23, 0, 0, 0], 65535, 1),
    ("62 and 63 keys below", [ONE, ONE - (62 << 21), ONE - (63 << 21), ONE - (70 << 21),
                              ONE - (61 << 21)], 65535, 65534, (),
     [ONE, ONE - (62 << 21), ONE - (63 << 21), 0], 65535, 65535),
    ("subnormals only", [0x00400000, 0x00200000, 0x00000001, 0, 0x007FFFFF, 0x00600000], 65535,
     40000, (), [0x00000003, 0x00000002, 0x00000001, 0], 65535, 50000),
    ("one candidate", f32([0.5, 9.0, 3.0]), 65535, 1, (1, 2), f32([2.0, 1.0]), 1, P_ONE),
    ("n* = K", f32([2.0, 2.0, 2.0, 1.0, 1.0]), 3, 30000, (), f32([2.0, 2.0, 1.0, 1.0]), 2, 30000),
    ("n* = K + 1", f32([2.0, 2.0, 2.0, 1.0, 1.0]), 2, 30000, (), f32([2.0, 2.0, 2.0, 1.0]), 2,
     30000),
    ("T met exactly", f32([2.0, 1.0, 1.0]), 65535, 32768, (), f32([2.0, 1.0, 1.0]), 65535, 32768),
    ("T missed by one", f32([2.0, 1.0, 1.0]), 65535, 32769, (), f32([2.0, 1.0, 1.0]), 65535,
     32769),
    ("T rounded up decides b*", [ONE, 0x3F108DE7, 0], 65535, 41885, (),
     [ONE, 0x3E017334, 0, 0], 65535, 58181),
    ("subnormal of mass 1 under the smallest normal", [0x00800000, 0x00000001, 0, 0], 65535,
     P_ONE, (), [0x00800000, 0x00000001, 0], 65535, P_ONE),
    ("pruned best scores", f32([9.0, 8.0, 1.0, 0.9, 0.8, 0.1]), 65535, 60000, (0, 1),
     f32([5.0, 1.0, 0.9, 0.2]), 65535, 60000),
]


@pyuvm.test()
class TestSelectMassEdges(NhSelectTest):
    """Directed MASS selects on loaded score sets."""

    SEED = SEED_SEL_MASS_EDGES
    CYCLE_LIMIT = 600_000

    def image(self, tok, tok_pruned, head):
        cfg = self.cfg
        t, h = len(tok), len(head)
        tok_np = np.arange(cfg.max_tokens) < t
        tok_np[list(tok_pruned)] = False
        head_np = np.arange(cfg.max_heads) < h
        tok_s = np.zeros(cfg.max_tokens, np.uint32)
        tok_s[:t] = tok
        # Scores past T are not candidates; give them a large value.
        tok_s[t:] = 0x7F000000
        head_s = np.zeros(cfg.max_heads, np.uint32)
        head_s[:h] = head
        img = bytearray(struct.pack("<HBBB3x", t, h, 0, 0))
        img += struct.pack("<H6x", sum(1 << i for i in range(h)))
        img += np.packbits(tok_np, bitorder="little").tobytes()
        img += head_s.astype("<u4").tobytes() + tok_s.astype("<u4").tobytes()
        return bytes(img), tok_s, tok_np, head_s, head_np

    async def body(self):
        cfg = self.cfg
        for n, (name, tok, k, p, pruned, head, kh, ph) in enumerate(CASES):
            job = 0x20 + n
            img_bytes, tok_s, tok_np, head_s, head_np = self.image(tok, pruned, head)
            body = [self.bytes_in(job, 0, img_bytes, self.img_addr, fence=True),
                    D.imp_load(job, self.img_addr, fence=True),
                    D.select_mass(job, 0, k, p),
                    D.select_mass(job, 1, kh, ph, src="heads"),
                    D.imp_store(job, self.img_addr)]
            d0, a0 = self.slot_out(job, 1, 0, fence=True)
            d1, a1 = self.slot_out(job, 2, 1, fence=True)
            d2, img = self.image_out(job, 3, fence=True)
            rec, state = await self.run_job(job, body + [d0, d1, d2])
            if state == D.RING_ST_HALTED:
                self.check_all(f"{name}: memory after the job, which halted its ring")
                raise AssertionError(f"{name}: the job halted its ring")
            kept = nh_imp_model.mass_select(tok_s, tok_np, k, p).tolist()
            kept_h = nh_imp_model.mass_select(head_s, head_np, kh, ph).tolist()
            tr = nh_imp_model.mass_trace(tok_s, tok_np, k, p)
            trh = nh_imp_model.mass_trace(head_s, head_np, kh, ph)
            self.logger.info(f"{name}: tokens n*={tr.n_star} b*={tr.b_star} S={tr.s} kept "
                             f"{kept}; heads n*={trh.n_star} b*={trh.b_star} kept {kept_h}")
            self.expect_slot(a0, kept, (1 << len(head)) - 1, f"{name}: token slot (K={k}, "
                             f"P={p})")
            mask_h = sum(1 << i for i in kept_h)
            self.expect_slot(a1, kept_h, mask_h, f"{name}: head slot (K={kh}, P={ph})")
            bits = np.unpackbits(np.frombuffer(self.mem.read_bytes(img + 16, cfg.max_tokens // 8),
                                               np.uint8), bitorder="little")
            self.sb.compare_fields(
                {"tokens": np.flatnonzero(bits).tolist(),
                 "heads": struct.unpack("<H", self.mem.read_bytes(img + 8, 2))[0]},
                {"tokens": kept, "heads": mask_h}, f"{name}: stored not-pruned bits")
            self.check_all(f"memory after {name}")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
