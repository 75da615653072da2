"""Random MANY commands: H, D, T, NQ, Q_POS0, CAUSAL, keep lists (keys and
query positions), head masks, NIBBLE with random flags per pair (none,
some, every row of a pair), IMP_EN, output format and signedness, the K
and V channels and strides, the stubs' ready probabilities and latencies,
the scratchpad lane's grants, on one command in four engines that drop a
raised ready, and on about three in ten commands with a low-plane fetch
(one in ten without) an error completion of a random sub-command (a
low-plane fetch on three in five of those). Every command is
checked against the MANY model as the directed tests check it."""

import pyuvm

from attn_base_test import AttnBaseTest
from attn_seq_model import make_plan
from model import nh_desc as D

SEED_ATTN_SEQ_MANY_RANDOM = 0xA869
COMMANDS = 80
DIMS = (16, 32, 64)
DMA_ERRORS = (D.ST_AXI_SLVERR, D.ST_AXI_DECERR, D.ST_AXI_TIMEOUT)
OTHER_ERRORS = (D.ST_DESC_ERR, D.ST_POISON)


@pyuvm.test()
class TestAttnSeqManyRandom(AttnBaseTest):
    """Random MANY commands."""

    SEED = SEED_ATTN_SEQ_MANY_RANDOM
    CYCLE_LIMIT = 1_500_000
    NEED_COVER = ("keep", "heads_pruned", "causal", "partial_block", "nibble_none",
                  "nibble_some", "nibble_every_row", "imp", "nibble_imp", "bf16", "ready_drops",
                  "refetch_error", "other_error", "one_kept_head_flagged", "two_groups")

    def pick(self):
        """One random MANY command that fits the bench's scratchpad."""
        p, r = self.p, self.rng
        rows = p.array_rows
        rc = max(rows, 8)
        while True:
            h = int(r.integers(1, min(p.max_heads, 6) + 1))
            d = int(r.choice(DIMS))
            t = int(r.integers(1, 5 * rc + 1))
            nq = int(r.integers(1, 3 * rows + 1))
            nibble = bool(r.random() < 0.5)
            kl_tokens = bool(r.random() < 0.4)
            kl_heads = bool(r.random() < 0.3) and h > 1
            causal = bool(r.random() < 0.5)
            k_chan, v_chan = (int(x) for x in r.choice(4, size=2, replace=False))
            idx = None
            if kl_tokens:
                count = int(r.integers(1, t + 1))
                if count < nq:
                    nq = count
                idx = self.random_keep(t, count)
                q_pos0 = int(r.integers(0, count - nq + 1))
            else:
                q_pos0 = int(r.integers(0, t + 4))
            kw = dict(h=h, d=d, t=t, nq=nq, q_pos0=q_pos0, causal=causal, nibble=nibble,
                      imp=bool(r.random() < 0.5), out_fmt="bf16" if r.random() < 0.3 else "int8",
                      out_signed=bool(r.random() < 0.5), k_chan=k_chan, v_chan=v_chan,
                      job=int(r.integers(1, 256)), k=int(r.integers(0, 1 << 40)) & ~0xF,
                      v=int(r.integers(0, 1 << 40)), k_lo=int(r.integers(1, 1 << 40)),
                      k_tstride=(h * d // 2 if nibble else h * d) + 8 * int(r.integers(0, 3)),
                      v_tstride=h * d + 8 * int(r.integers(0, 3)),
                      o_pad=8 * int(r.integers(0, 3)))
            if kl_tokens or kl_heads:
                kw.update(slot=int(r.integers(0, 2)), kl_tokens=kl_tokens, kl_heads=kl_heads)
            full = (1 << h) - 1
            mask = full
            if kl_heads:
                while mask in (0, full):
                    mask = int(r.integers(0, full + 1))
            desc = self.many_desc(**kw)
            param = self.random_param(nibble)
            flags = {}
            plan = make_plan(p, desc, slot_count=len(idx) if idx else 0, slot_mask=mask,
                             param=param, flags=flags, kl_base=self.kl_base,
                             kl_shift=self.kl_shift)
            if nibble:
                style = r.random()
                for pr in plan.pairs:
                    every = (1 << pr["qb"]) - 1
                    if style < 0.2:
                        continue
                    if style < 0.35 or r.random() < 0.15:
                        flags[pr["j"]] = every
                    elif r.random() < 0.5:
                        flags[pr["j"]] = int(r.integers(0, every + 1))
                plan = make_plan(p, desc, slot_count=len(idx) if idx else 0, slot_mask=mask,
                                 param=param, flags=flags, kl_base=self.kl_base,
                                 kl_shift=self.kl_shift)
            if plan.work_end <= self.kl_base and len(plan.subs) <= 400:
                return desc, param, idx, mask, flags, plan

    async def body(self):
        r = self.rng
        if self.p.array_rows <= min(self.p.max_heads, 16):
            # One row group per block (VR = ARRAY_ROWS): not reachable.
            self.NEED_COVER = tuple(c for c in self.NEED_COVER if c != "two_groups")
        for n in range(COMMANDS):
            desc, param, idx, mask, flags, plan = self.pick()
            self.stub_regime()
            errors = {}
            keys = [k for k, _, _ in plan.subs if k not in plan.optional]
            kls = [k for k in keys if k[0] == "KL"]
            if r.random() < (0.3 if kls else 0.1):
                key = kls[int(r.integers(0, len(kls)))] if kls and r.random() < 0.6 else \
                    keys[int(r.integers(0, len(keys)))]
                eng = [e for k, e, _ in plan.subs if k == key][0]
                pool = DMA_ERRORS if eng < 4 else OTHER_ERRORS
                errors[key] = int(pool[int(r.integers(0, len(pool)))])
                self.cover["refetch_error" if key[0] == "KL" else "other_error"] += 1
            self.classify(plan)
            await self.run_attn(desc, param=param, indices=idx, slot_mask=mask, flags=flags,
                                errors=errors, what=f"random MANY {n}", timeout=100_000)
        self.logger.info(f"{COMMANDS} random MANY commands")

    def classify(self, plan):
        c = self.cover
        c["keep"] += bool(plan.kl_tokens)
        c["heads_pruned"] += bool(plan.pruned)
        c["causal"] += bool(plan.causal)
        c["partial_block"] += any(pr["qb"] < plan.qb for pr in plan.pairs)
        c["two_groups"] += any(len(pr["groups"]) > 1 for pr in plan.pairs)
        flagged = [pr for pr in plan.pairs if pr["flags"]]
        if plan.nibble:
            c["nibble_none" if not flagged else "nibble_some"] += 1
            c["nibble_every_row"] += any(pr["flags"] == (1 << pr["qb"]) - 1 for pr in flagged)
            c["one_kept_head_flagged"] += len(plan.heads) == 1 and len(flagged) >= 2
            c["nibble_imp"] += bool(plan.imp_en and flagged)
        c["imp"] += bool(plan.imp_en)
        c["bf16"] += plan.size == 2
