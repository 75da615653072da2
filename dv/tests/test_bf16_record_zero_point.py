"""BF16 MATMUL whose parameter records carry a nonzero B zero point.

Descriptors, jobs and numerics, "Element size": BF16 operands have no zero
points; the records' B zero points (byte 9) must be zero, a descriptor
error otherwise. Operand sequencer, "BF16": the sequencer checks byte 9 of
every record it reads when it reads the records of a column block (before
that block's first k-step); a nonzero byte ends the command with DESC_ERR
and an operand-sequencer DESC event with check bit 4; output tiles of
earlier column blocks are written, no tile of that block or of a later one
is; records of pruned heads are not read and so not checked.

DESC runs at log severity, so the job goes on and its record carries the
command's status. Each case is one job: DMAs of A, B, the records (bias 0,
scale 1.0) and a random fill of the output region, FENCE, one BF16 MATMUL
with FP32 output, the output region copied back:

1. M = N = ARRAY_COLS, K = 16, byte 9 of the channel-0 record nonzero:
   DESC_ERR, nothing written;
2. M = ARRAY_ROWS, N = 3*ARRAY_COLS, K = 16, byte 9 nonzero in a record of
   the second column block: DESC_ERR, the first block's columns written
   (bit for bit as the model computes them), the others keep the fill;
3. as 2 with HM_N (HEAD_N = ARRAY_COLS, HEAD_MASK 0x0005) and the nonzero
   byte in a record of the pruned head 1: OK, heads 0 and 2 written;
4. M = 2*ARRAY_ROWS + 1 (three row tiles per block), N = 3*ARRAY_COLS,
   K = 24, the nonzero byte in the third block: DESC_ERR, every row tile of
   the first two blocks written;
5. HM_N with HEAD_MASK 0 (every head pruned), the nonzero byte in
   channel 0: no record is read, OK, nothing written;
6. KL_TOKENS with COUNT 0, the nonzero byte in channel 0: COUNT 0 writes
   nothing and completes OK.

Each case checks the record, FLT_STATUS (DESC alone, or nothing), the
first-error capture (source DESC, the job, info ``1 << 4``) and the DESC
count, the fill of every column that must not be written, and the memory
image against the model.
"""

import numpy as np
import pyuvm

from env.nh_base_test import with_sev
from env.nh_head_mask_test import align
from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_BF16_RECORD_ZP = 0xBF09
SEV_LOG = 0
CHECK_IN_FMT = 1 << 4  # operand sequencer DESC info: IN_FMT and BF16 zero points
ONE_F32 = 0x3F800000
SLOT = 2


@pyuvm.test()
class TestBf16RecordZeroPoint(NhSelectTest):
    """Nonzero B zero point in a BF16 record: DESC_ERR at its column block."""

    SEED = SEED_BF16_RECORD_ZP
    CYCLE_LIMIT = 300_000

    def bf16(self, shape):
        """Random normal BF16 bit patterns with exponents around 1."""
        rng = self.rng
        sign = rng.integers(0, 2, size=shape).astype(np.uint16) << 15
        exp = (127 + rng.integers(-3, 4, size=shape)).astype(np.uint16) << 7
        return sign | exp | rng.integers(0, 128, size=shape).astype(np.uint16)

    async def run_case(self, job, name, m, n, k, zb_col, first_bad, mask=None, count=None):
        """One job (module text); ``first_bad``: first column of the failing
        block (None: the command completes OK); ``mask``: HM_N with this
        HEAD_MASK; ``count``: KL_TOKENS with this COUNT."""
        cols = self.cfg.array_cols
        a = self.bf16((m, k))
        b = self.bf16((n, k))
        a_st = b_st = align(2 * k, 8)
        c_st = align(4 * n, 8)
        sa = 0
        sb = align(sa + m * a_st)
        sp = align(sb + n * b_st)
        sc = align(sp + 16 * n)
        if sc + m * c_st > self.data_top:
            raise ValueError(f"{name}: the operands do not fit below the keep-list slots")
        recs = bytearray(D.param_records([0] * n, [ONE_F32] * n, 0, 0))
        zb = int(self.rng.integers(1, 256))
        recs[16 * zb_col + 9] = zb
        fill = self.fill_random(m * c_st)
        body = [self.bytes_in(job, 1, np.pad(a, ((0, 0), (0, a_st // 2 - k))).astype("<u2")
                              .tobytes(), sa),
                self.bytes_in(job, 2, np.pad(b, ((0, 0), (0, b_st // 2 - k))).astype("<u2")
                              .tobytes(), sb),
                self.bytes_in(job, 3, bytes(recs), sp),
                self.bytes_in(job, 0, fill, sc)]
        hm = {}
        if mask is not None or count is not None:
            slot = D.keep_slot(range(count or 0), mask or 0)
            body.insert(0, self.bytes_in(job, 0, slot, self.slot_addr(SLOT)))
            hm = dict(kl=SLOT, kl_tokens=count is not None, kl_heads=mask is not None,
                      hm_n=mask is not None, head_n=cols if mask is not None else 0)
        body += [D.fence(job),
                 D.matmul(job, sa, sb, sc, sp, m, n, k, a_st, b_st, c_st, a_signed=False,
                          b_signed=False, in_fmt="bf16", out_fmt="fp32", bias=False, **hm)]
        out, c_mem = self.spad_out(job, 1, sc, m * c_st, fence=True)
        body.append(out)
        name = f"{name} (record {zb_col} byte 9 = {zb:#04x})"
        self.logger.info(f"{name}: M={m} N={n} K={k} HEAD_MASK={mask} COUNT={count}")
        desc0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"{name}: the job halted its ring")
        self.model.run()
        status = D.ST_OK if first_bad is None else D.ST_DESC_ERR
        self.check_record(rec, job, status)

        got = await self.fault_record()
        desc_count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC) - desc0
        if first_bad is None:
            self.sb.expect(got["status"] == 0, f"{name}: FLT_STATUS {got['status']:#x}, "
                           "expected no fault event")
        else:
            fields = {key: got[key] for key in ("valid", "src", "job", "info", "status")}
            want = {"valid": 1, "src": D.FLT_DESC, "job": job, "info": CHECK_IN_FMT,
                    "status": 1 << D.FLT_DESC}
            self.sb.expect(fields == want, f"{name}: fault record {fields}, expected {want}")
            self.sb.expect(desc_count == 1, f"{name}: FLT_COUNT1 rose by {desc_count}")
        await self.check_fault_record(f"{name}: fault record against the model")

        # Bytes that must keep the fill: rows past COUNT, columns of pruned
        # heads, of the failing block and of every later block.
        rows = m if count is None else count
        limit = n if first_bad is None else first_bad
        written = [c < limit and (mask is None or mask >> (c // cols) & 1) for c in range(n)]
        raw = np.frombuffer(self.mem.read_bytes(c_mem, m * c_st), np.uint8).reshape(m, c_st)
        fill2 = fill.reshape(m, c_st)
        keep = np.ones((m, c_st), bool)
        for c in range(n):
            if written[c]:
                keep[:rows, 4 * c:4 * c + 4] = False
        changed = int((raw[keep] != fill2[keep]).sum())
        self.sb.expect(changed == 0, f"{name}: {changed} output bytes of columns that must not "
                       "be written changed")
        self.logger.info(f"{name}: {sum(written)} columns of {rows} rows written, "
                         f"{int(keep.sum())} bytes kept their fill")
        self.check_all(f"memory after {name}")
        await self.clear_faults()

    async def body(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.SEV0_RESET, D.FLT_DESC, SEV_LOG))
        await self.run_case(0xE1, "channel 0", cols, cols, 16, 0, 0)
        col = cols + int(self.rng.integers(0, cols))
        await self.run_case(0xE2, "second column block", rows, 3 * cols, 16, col, cols)
        col = cols + int(self.rng.integers(0, cols))
        await self.run_case(0xE3, "pruned head", rows, 3 * cols, 16, col, None, mask=0x0005)
        col = 2 * cols + int(self.rng.integers(0, cols))
        await self.run_case(0xE4, "third column block, three row tiles", 2 * rows + 1,
                            3 * cols, 24, col, 2 * cols)
        await self.run_case(0xE5, "every head pruned", rows, 2 * cols, 16, 0, None, mask=0x0000)
        await self.run_case(0xE6, "keep list COUNT 0", rows, cols, 16, 0, None, count=0)
