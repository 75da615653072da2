"""MANY (prefill) with NIBBLE and IMP_EN: every sub-command of the command
(K, V, QK, P1, FLAG, P2, PV, the per-row refetch KL, LA, R1, P2R, PVR,
IMP(j) with INIT_FROM and TS) against the MANY model, word for word, and
the page's issue rules as checks on the order the stubs see, for these
flag patterns: no row, one row, every row, several pairs (three or more,
the first pair's row among them) with the flags pulsed long before their
ATT_FLAG completes, and one kept head (the head-order rule); with CAUSAL,
Q_POS0, keep lists, head masks and BF16 output. Then a refetch held for
thousands of cycles while the main stream goes on (the other pair's QK^T,
passes and PV, the held pair's own PV), failing refetch sub-commands (the
low-plane fetch: REFETCH event, nothing more issued, the DMA's status; a
row's LA, R1 and PVR: their status, no event of the sequencer), and an
abort with a low-plane fetch outstanding; a clean MANY command after each
failure and abort. Every wait is bounded (run_attn's timeout, the abort
point's 20,000 cycles, the test's cycle limit)."""

import pyuvm

from attn_base_test import AttnBaseTest
from model import nh_desc as D

SEED_ATTN_SEQ_MANY_NIBBLE_IMP = 0xA858
HOLD = 3000
TIMEOUT = 60_000


@pyuvm.test()
class TestAttnSeqManyNibbleImp(AttnBaseTest):
    """MANY with NIBBLE and IMP_EN: fields, rules, flags, failures, abort."""

    SEED = SEED_ATTN_SEQ_MANY_NIBBLE_IMP
    CYCLE_LIMIT = 900_000
    NEED_COVER = ("flags none", "one row", "every row", "several pairs", "one kept head",
                  "early flag pulse", "refetch error", "abort with a refetch outstanding")

    async def many(self, what, flags=0, indices=None, slot_mask=0xFFFF, errors=None,
                   latency=None, flag_lead=None, **kw):
        desc = self.many_desc(**kw)
        nibble = kw.get("nibble", False)
        return await self.run_ok(desc, what, param=self.random_param(nibble), flags=flags,
                                 indices=indices, slot_mask=slot_mask, errors=errors,
                                 latency=latency, flag_lead=flag_lead, timeout=TIMEOUT)

    async def clean(self, n):
        rows = self.p.array_rows
        rc = max(rows, 8)
        await self.many(f"clean MANY command {n}", flags={0: 1, 1: 1 << (rows - 1)}, h=2, d=16,
                        t=rc + 3, nq=rows + 1, job=0x70 + n, nibble=True, imp=True)

    def flagged_rows(self, plan):
        return sum(bin(pr["flags"]).count("1") for pr in plan.pairs)

    async def body(self):
        p = self.p
        rows = p.array_rows
        rc = max(rows, 8)
        hmax = min(4, p.max_heads)
        every = (1 << rows) - 1
        await self.patterns(rows, rc, hmax, every)
        await self.held_refetch(rows, rc)
        await self.failures(rows, rc)
        await self.aborts(rows, rc)

    # ------------------------------------------------------------ patterns
    async def patterns(self, rows, rc, hmax, every):
        base = dict(h=2, d=16, t=3 * rc - 1, nq=2 * rows + 1, nibble=True, imp=True)
        plan, *_ = await self.many("flags none", flags=0, job=1, **base)
        self.expect(not [k for k, _, _ in plan.subs if k[0] in ("KL", "LA", "R1")],
                    "flags none: the model expects refetch sub-commands")
        self.cover["flags none"] += 1
        plan, *_ = await self.many("one row flagged", flags={1: 1 << (rows - 1)}, job=2, **base)
        self.cover["one row"] += self.flagged_rows(plan) == 1
        plan, *_ = await self.many("every row flagged", flags=every, job=3, h=2, d=32, t=2 * rc,
                                   nq=rows + 2, nibble=True, imp=True)
        self.cover["every row"] += self.flagged_rows(plan) == sum(pr["qb"] for pr in plan.pairs)
        # Several pairs flagged, the first pair's first row among them, with
        # every flag pulse 200 cycles ahead of its ATT_FLAG's completion: the
        # page lets KL follow the pulse, and the slot rule then holds pair
        # j + 2 for pair j's refetch rows; it must not deadlock.
        flags = {0: 0b1, 1: 0b10 | 1 << (rows - 1), 2: every, 4: 0b101}
        kw = dict(h=3, d=16, t=2 * rc + 3, nq=2 * rows, nibble=True, imp=True, causal=True,
                  q_pos0=1, job=4)
        plan = self.plan_of(kw, flags)
        lead = {k: 200 for k, _, _ in plan.subs if k[0] == "FLAG"}
        lat = {k: 220 for k in lead}
        plan, *_ = await self.many("several pairs, early flag pulses", flags=flags,
                                   flag_lead=lead, latency=lat, **kw)
        self.cover["several pairs"] += sum(1 for pr in plan.pairs if pr["flags"]) >= 3
        subs = self.bench.subs
        early = []
        for k in subs:
            if k[0] != "KL":
                continue
            done = [subs.get(("FLAG", k[1], g), {}).get("cpl") for g, _, _ in
                    plan.pairs[k[1]]["groups"]]
            if None not in done and subs[k]["offer"] < max(done):
                early.append(k)
        pulses = [subs[k].get("flag") for k in lead if k in subs]
        self.cover["early flag pulse"] += all(x is not None and x + 200 <= subs[k]["cpl"]
                                              for x, k in zip(pulses, lead))
        self.logger.info(f"early flag pulses: {len(early)} low-plane fetches offered before "
                         "their pair's last ATT_FLAG completed")
        # One kept head: consecutive pairs are blocks of the same head, so
        # PV(j) waits for the PVRs of pair j - 1 to be issued.
        await self.many("one kept head", flags={0: 1, 1: 0b11, 2: 1 << (rows - 1)}, slot=0,
                        kl_heads=True, slot_mask=0b10, h=2, d=16, t=2 * rc, nq=3 * rows,
                        nibble=True, imp=True, job=5)
        self.cover["one kept head"] += 1
        # Keep list (keys and query positions), CAUSAL, head mask, BF16.
        t = 4 * rc
        count = 3 * rc + 1
        idx = self.random_keep(t, count)
        nq = rows + 1
        await self.many("keep list, causal, head mask, bf16", flags={0: 0b10, 2: 1}, indices=idx,
                        slot_mask=0b1101 & ((1 << hmax) - 1), slot=1, kl_tokens=True,
                        kl_heads=True, h=hmax, d=16, t=t, nq=nq, q_pos0=count - nq - 2,
                        causal=True, nibble=True, imp=True, out_fmt="bf16", job=6)
        # No kept head: no pair, nothing fetched, OK (imp_layer_done with
        # IMP_EN); with IMP_EN only the TS of the +0 updates.
        for imp in (False, True):
            plan, *_ = await self.many(f"no kept head, IMP_EN {int(imp)}", slot=0, kl_heads=True,
                                       slot_mask=0, h=2, d=16, t=rc, nq=rows, nibble=True,
                                       imp=imp, job=9)
            want = [("TS",)] if imp else []
            got = [k for _, _, k, _ in self.bench.issues]
            self.expect(got == want, f"no kept head, IMP_EN {int(imp)}: issued {got}, "
                        f"expected {want}")
            self.logger.info(f"no kept head, IMP_EN {int(imp)}: {len(self.bench.spad.writes)} "
                             "record words written")
        # Each of the two alone, with a keep list.
        await self.many("NIBBLE alone, keep list", flags={1: 1}, indices=idx[:2 * rc],
                        slot=0, kl_tokens=True, h=2, d=32, t=t, nq=rows + 3, nibble=True,
                        job=7)
        await self.many("IMP_EN alone, keep list, causal", indices=idx, slot=1, kl_tokens=True,
                        h=hmax, d=16, t=t, nq=2 * rows, q_pos0=2, causal=True, imp=True,
                        out_signed=False, job=8)

    def plan_of(self, kw, flags, indices=None, slot_mask=0xFFFF):
        from attn_seq_model import make_plan
        return make_plan(self.p, self.many_desc(**kw),
                         slot_count=len(indices) if indices is not None else 0,
                         slot_mask=slot_mask, param=self.param_record(), flags=flags,
                         kl_base=self.kl_base, kl_shift=self.kl_shift)

    # ------------------------------------------------------------ held refetch
    async def held_refetch(self, rows, rc):
        """Row 0 of pair 0 flagged, its low-plane fetch held HOLD cycles: the
        other rows and pairs go on (pair 1's QK^T, passes and PV, pair 0's
        PV); pair 2 waits for it through slot 0."""
        key = ("KL", 0, 0)
        plan, *_ = await self.many("held refetch", flags={0: 1}, latency={key: HOLD}, h=2,
                                   d=16, t=2 * rc, nq=2 * rows, nibble=True, job=0x30)
        subs = self.bench.subs
        kl = subs.get(key)
        if not self.expect(kl is not None and kl["cpl"] is not None,
                           f"held refetch: {key} not issued or not completed"):
            return
        meanwhile = [("PV", 0), ("QK", 1), ("PV", 1)]
        meanwhile += [(n, 1, g) for n in ("P1", "FLAG", "P2") for g, _, _ in
                      plan.pairs[1]["groups"]]
        for k in meanwhile:
            rec = subs.get(k)
            self.expect(rec is not None and rec["issue"] < kl["cpl"],
                        f"held refetch: {k} issued at {rec and rec['issue']}, not before the "
                        f"held {key} completed at {kl['cpl']}")
        qk2 = subs.get(("QK", 2))
        self.expect(qk2 is not None and qk2["offer"] > kl["cpl"],
                    f"held refetch: QK(2) offered at {qk2 and qk2['offer']}, before pair 0's "
                    f"refetch ({key} completed at {kl['cpl']})")

    # ------------------------------------------------------------ failures
    async def failures(self, rows, rc):
        base = dict(h=2, d=16, t=2 * rc + 3, nq=2 * rows, nibble=True, imp=True)
        flags = {0: 1, 1: 0b11, 2: 1 << (rows - 1)}
        cases = [
            (("KL", 0, 0), D.ST_AXI_SLVERR),
            (("KL", 1, 1), D.ST_AXI_DECERR),
            (("KL", 2, 0), D.ST_AXI_TIMEOUT),
            (("LA", 1, 1), D.ST_POISON),
            (("R1", 0, 0), D.ST_POISON),
            (("PVR", 1, 0), D.ST_DESC_ERR),
        ]
        for n, (key, status) in enumerate(cases):
            kw = dict(base, job=0x40 + n, k_lo=0x06_0000_0080 + 0x200 * n)
            plan = self.plan_of(kw, flags)
            self.expect(key in plan.rules, f"failure case {key}: not in the model's plan")
            await self.many(f"failing {key} {D.STATUS_NAMES[status]}", flags=flags,
                            errors={key: status}, **kw)
            self.expect(key in self.bench.subs, f"failing {key}: never issued")
            self.cover["refetch error"] += key[0] == "KL"
            await self.clean(n)

    # ------------------------------------------------------------ abort
    async def aborts(self, rows, rc):
        key = ("KL", 1, 0)
        desc = self.many_desc(h=2, d=16, t=2 * rc, nq=2 * rows, nibble=True, imp=True,
                              job=0x50)

        def outstanding(b):
            rec = b.subs.get(key)
            return rec is not None and b.cycle > rec["issue"] + 50

        await self.abort_when(desc, outstanding, "abort with a refetch outstanding",
                              param=self.random_param(True), flags={1: 0b1},
                              latency={key: 5000})
        await self.clean(10)
