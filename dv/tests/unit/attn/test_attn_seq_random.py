"""Random commands: H, D, T, keep lists, head masks, NIBBLE with random
flags, IMP_EN, output format, the K and V channels, the stubs' ready
probabilities and latencies (per engine and per command), the scratchpad
lane's grants, on one command in four engines that drop a raised ready
without taking a command (offers wait), and on about one command in eight an error completion of a
random sub-command (a refetch error among them). Every command is checked
as the directed tests check it; a few hundred commands run within the
cycle budget."""

import pyuvm

from attn_base_test import AttnBaseTest
from attn_seq_model import AttnPlan
from model import nh_desc as D

SEED_ATTN_SEQ_RANDOM = 0xA836
COMMANDS = 240
DIMS = (16, 32, 64, 128)
DMA_ERRORS = (D.ST_AXI_SLVERR, D.ST_AXI_DECERR, D.ST_AXI_TIMEOUT)
OTHER_ERRORS = (D.ST_DESC_ERR, D.ST_POISON)


@pyuvm.test()
class TestAttnSeqRandom(AttnBaseTest):
    """Random single-query commands."""

    SEED = SEED_ATTN_SEQ_RANDOM
    CYCLE_LIMIT = 900_000
    NEED_COVER = ("keep", "heads_pruned", "nibble_none", "nibble_some", "nibble_all", "imp",
                  "bf16", "ready_drops", "refetch_error", "other_error", "odd_chunks_refetch", "one_chunk")

    def pick(self):
        """One random command that fits the bench's scratchpad."""
        p, r = self.p, self.rng
        rc = max(p.array_rows, 8)
        while True:
            h = int(r.integers(1, p.max_heads + 1))
            d = int(r.choice(DIMS))
            t = int(r.integers(1, 8 * rc + 1)) if r.random() < 0.8 else int(
                r.integers(1, p.max_tokens + 1))
            nibble = bool(r.random() < 0.4)
            kl_tokens = bool(r.random() < 0.4)
            kl_heads = bool(r.random() < 0.3) and h > 1
            k_chan, v_chan = (int(x) for x in r.choice(4, size=2, replace=False))
            kw = dict(h=h, d=d, t=t, nibble=nibble, imp=bool(r.random() < 0.3),
                      out_fmt="bf16" if r.random() < 0.3 else "int8",
                      out_signed=bool(r.random() < 0.5), k_chan=k_chan, v_chan=v_chan,
                      job=int(r.integers(1, 256)), k=int(r.integers(0, 1 << 40)) & ~0xF,
                      v=int(r.integers(0, 1 << 40)), k_lo=int(r.integers(1, 1 << 40)),
                      k_tstride=(h * d // 2 if nibble else h * d) + 8 * int(r.integers(0, 3)),
                      v_tstride=h * d + 8 * int(r.integers(0, 3)))
            if kl_tokens or kl_heads:
                kw.update(slot=int(r.integers(0, 2)), kl_tokens=kl_tokens, kl_heads=kl_heads)
            idx = self.random_keep(t, int(r.integers(1, t + 1))) if kl_tokens else None
            full = (1 << h) - 1
            mask = full
            if kl_heads:
                while mask in (0, full):
                    mask = int(r.integers(0, full + 1))
            flags = int(r.integers(0, full + 1)) if nibble else 0
            if nibble and r.random() < 0.2:
                flags = full if r.random() < 0.5 else 0
            desc = self.attn_desc(**kw)
            param = self.random_param(nibble)
            plan = AttnPlan(self.p, desc, slot_count=len(idx) if idx else 0, slot_mask=mask,
                            param=param, flags=flags, kl_base=self.kl_base,
                            kl_shift=self.kl_shift)
            if plan.work_end <= self.kl_base:
                return desc, param, idx, mask, flags, plan

    async def body(self):
        r = self.rng
        for n in range(COMMANDS):
            desc, param, idx, mask, flags, plan = self.pick()
            self.stub_regime()
            errors = {}
            if r.random() < 0.125:
                keys = [k for k, _, _ in plan.subs if k not in plan.optional]
                kls = [k for k in keys if k[0] == "KL"]
                key = kls[int(r.integers(0, len(kls)))] if kls and r.random() < 0.5 else \
                    keys[int(r.integers(0, len(keys)))]
                eng = [e for k, e, _ in plan.subs if k == key][0]
                pool = DMA_ERRORS if eng < 4 else OTHER_ERRORS
                errors[key] = int(pool[int(r.integers(0, len(pool)))])
                self.cover["refetch_error" if key[0] == "KL" else "other_error"] += 1
            self.classify(plan)
            await self.run_attn(desc, param=param, indices=idx, slot_mask=mask, flags=flags,
                                errors=errors, what=f"random {n}")
        self.logger.info(f"{COMMANDS} random commands")

    def classify(self, plan):
        c = self.cover
        if plan.kl_tokens:
            c["keep"] += 1
        if plan.pruned:
            c["heads_pruned"] += 1
        if plan.nibble:
            c["nibble_none" if not plan.flags else "nibble_all" if not plan.u
              else "nibble_some"] += 1
            if plan.flags and plan.nc % 2 and plan.nc > 1:
                c["odd_chunks_refetch"] += 1
        if plan.imp_en:
            c["imp"] += 1
        if plan.size == 2:
            c["bf16"] += 1
        if plan.nc == 1:
            c["one_chunk"] += 1
