"""Base class of the top-level tests of MATMUL head masks (HM_N, HM_K) with
masks that name heads without output columns or K terms.

``run_case`` runs one job: DMAs of the keep-list slot, A, B, the parameter
records and a random fill of the output region into the scratchpad, a
FENCE, one INT8 MATMUL with KL_HEADS (HEAD_N = ARRAY_COLS with HM_N,
HEAD_K = 8 with HM_K, KL_TOKENS when a COUNT is given), and a DMA of the
output region back to memory. Optionally the scratchpad's ECC injection
flips two bits of one word while the loads write it (a B row word or a
parameter record word), so that a read of that word by the MATMUL would
raise SPAD_DBE and end the command with POISON. B and the records are
loaded from aligned memory, so that the DMA writes every word of them whole,
and each case's operands and output take scratchpad bytes no earlier case
of the test used: a partial write onto the poisoned word would itself raise
SPAD_DBE.

Checks per case: the completion record's status; INT32 or INT8 results of
the computed rows and kept heads' columns against an independent NumPy
evaluation (the INT8 requantization formula of Descriptors, jobs and
numerics, "Numerics", evaluated on Python integers); every other output
byte keeps its fill; the memory image against the model; and, with an
injection, that it happened (INJ_CTRL.arm cleared) and that no word of the
scratchpad was read poisoned (ECC_DBE_COUNT unchanged, FLT_STATUS zero).
"""

import numpy as np

from env.nh_base_test import with_sev
from env.nh_select_test import NhSelectTest
from model import nh_desc as D

SEV_LOG = 0
HEAD_K = 8


def align(value, to=64):
    return -(-int(value) // to) * to


def requantize_ref(v, mult, shift, out_zp=0):
    """INT8 output bytes of int32 values ``v`` [M, N] with per-column Q31
    multipliers and shifts (signed output, no clip): ``q = (v*mult +
    2^(s-1)) >> s`` with ``s = 31 + shift``, plus OUT_ZP, saturated."""
    out = np.zeros(v.shape, dtype=np.uint8)
    for (r, c), val in np.ndenumerate(v):
        s = 31 + int(shift[c])
        q = (int(val) * int(mult[c]) + (1 << (s - 1))) >> s
        out[r, c] = min(max(q + out_zp, -128), 127) & 0xFF
    return out


class NhHeadMaskTest(NhSelectTest):
    """Head-mask MATMUL cases on one ring, DESC, SPAD_DBE and POISON at log
    severity (so that a failing case leaves the ring running and is seen
    in its record)."""

    SLOT = 3
    RING_SIZES = (64, 16)

    def build_phase(self):
        super().build_phase()
        # Each case takes fresh scratchpad bytes: a word poisoned by one
        # case's injection is never written again, so no later partial
        # write reads it.
        self.spad_next = 0

    def whole_words_in(self, job, chan, data, spad):
        """DMA from a 64-byte aligned memory source: every scratchpad word is
        written whole, so an armed injection poisons the word and no partial
        write of the same DMA merges into it afterwards (a partial write
        onto a poisoned word raises SPAD_DBE itself)."""
        return D.dma(job, chan, "rd", self.builder.put(bytes(data)), spad, len(data))

    async def log_severities(self):
        sev0 = D.SEV0_RESET
        for src in (D.FLT_DESC, D.FLT_SPAD_DBE, D.FLT_POISON):
            sev0 = with_sev(sev0, src, SEV_LOG)
        await self.reg_wr(D.REG_FLT_SEV0, sev0)

    async def run_case(self, job, name, m, n, k, mask, count=None, hm_n=True, hm_k=False,
                       out_fmt="int32", inject=None, slot_count=None):
        """One job (see the module text). ``count``: KL_TOKENS with COUNT
        rows; ``slot_count``: the slot's COUNT without KL_TOKENS; ``inject``:
        None, ("b", column, word) for word ``word`` of B row ``column``, or
        ("p", column, word) for word ``word`` of that column's record."""
        rng, cfg = self.rng, self.cfg
        a = rng.integers(0, 256, (m, k), dtype=np.uint8)
        b = rng.integers(-128, 128, (n, k)).astype(np.int8)
        bias = rng.integers(-1000, 1000, n)
        mult = rng.integers(1 << 28, 1 << 30, n)
        shift = rng.integers(0, 8, n)
        a_st = b_st = align(k, 8)
        elem = 4 if out_fmt == "int32" else 1
        c_st = align(elem * n, 8)
        sa = align(self.spad_next)
        sb = align(sa + m * a_st)
        sp = align(sb + n * b_st)
        sc = align(sp + 16 * n)
        if sc + m * c_st > self.data_top:
            raise ValueError(f"{name}: the operands do not fit below the keep-list slots")
        self.spad_next = sc + m * c_st
        head_n = cfg.array_cols if hm_n else 0
        head_k = HEAD_K if hm_k else 0
        fill = self.fill_random(m * c_st)
        slot_rows = range(count if count is not None else (slot_count or 0))
        body = [self.bytes_in(job, 0, D.keep_slot(slot_rows, mask), self.slot_addr(self.SLOT)),
                self.bytes_in(job, 1, np.pad(a, ((0, 0), (0, a_st - k))).tobytes(), sa),
                self.whole_words_in(job, 2, np.pad(b, ((0, 0), (0, b_st - k))).tobytes(), sb),
                self.whole_words_in(job, 3, D.param_records(bias, mult, shift, 0), sp),
                self.bytes_in(job, 0, fill, sc),
                D.fence(job),
                D.matmul(job, sa, sb, sc, sp, m, n, k, a_st, b_st, c_st, out_fmt=out_fmt,
                         bias=True, kl=self.SLOT, kl_tokens=count is not None, kl_heads=True,
                         hm_n=hm_n, hm_k=hm_k, head_n=head_n, head_k=head_k)]
        out, c_mem = self.spad_out(job, 1, sc, m * c_st, fence=True)
        body.append(out)

        dbe0 = await self.regs.rd(D.REG_ECC_DBE_COUNT)
        if inject is not None:
            kind, col, word = inject
            base = sb + col * b_st if kind == "b" else sp + 16 * col
            inj_word = (base >> 3) + word
            bits = [int(x) for x in rng.choice(72, size=2, replace=False)]
            await self.regs.wr(D.REG_INJ_ADDR, inj_word)
            await self.regs.wr(D.REG_INJ_CTRL, 0x5 | bits[0] << 8 | bits[1] << 16)
            name = f"{name} (word {inj_word:#x} poisoned)"
        self.logger.info(f"{name}: M={m} N={n} K={k} HEAD_MASK={mask:#06x} COUNT={count} "
                         f"HM_N={hm_n} HM_K={hm_k} {out_fmt} output")
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"{name}: the job halted its ring")
        self.model.run()
        self.check_record(rec, job, D.ST_OK)

        # Independent evaluation of the computed rows and kept columns.
        rows = m if count is None else count
        kept_n = [c for c in range(n) if not hm_n or c >= 16 * head_n
                  or mask >> (c // head_n) & 1]
        a64 = a.astype(np.int64)
        if hm_k:
            keep_k = np.array([kk >= 16 * head_k or mask >> (kk // head_k) & 1
                               for kk in range(k)], bool)
            a64 = a64 * keep_k[None, :]
        acc = a64 @ b.astype(np.int64).T + bias[None, :]
        acc = ((acc + (1 << 31)) % (1 << 32)) - (1 << 31)
        raw = np.frombuffer(self.mem.read_bytes(c_mem, m * c_st), np.uint8).reshape(m, c_st)
        if out_fmt == "int32":
            got = raw[:, :4 * n].copy().view("<i4")
            ref = acc
        else:
            got = raw[:, :n]
            ref = requantize_ref(acc, mult, shift)
        bad = int((got[:rows][:, kept_n] != ref[:rows][:, kept_n]).sum())
        self.sb.expect(bad == 0, f"{name}: {bad} {out_fmt.upper()} results of kept heads "
                       "differ from NumPy")
        written = np.zeros((m, c_st), bool)
        for c in kept_n:
            written[:rows, elem * c:elem * (c + 1)] = True
        fill2 = fill.reshape(m, c_st)
        changed = int((raw[~written] != fill2[~written]).sum())
        self.sb.expect(changed == 0, f"{name}: {changed} output bytes outside the computed rows "
                       "and kept heads' columns were written")
        if inject is not None:
            inj = await self.regs.rd(D.REG_INJ_CTRL)
            self.sb.expect(inj & 1 == 0, f"{name}: INJ_CTRL.arm still set: no injection")
            dbe = await self.regs.rd(D.REG_ECC_DBE_COUNT) - dbe0
            self.sb.expect(dbe == 0, f"{name}: ECC_DBE_COUNT rose by {dbe}: the poisoned word "
                           "was read")
        status = await self.regs.rd(D.REG_FLT_STATUS)
        self.sb.expect(status == 0, f"{name}: FLT_STATUS {status:#x}, expected no fault event")
        self.logger.info(f"{name}: {len(kept_n)} columns of {rows} rows checked, "
                         f"{int((~written).sum())} bytes kept their fill")
        self.check_all(f"memory after {name}")
