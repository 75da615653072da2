"""Descriptor errors of FP8 ARRAY commands, and the commands after them.

Descriptors, jobs and numerics, ARRAY "Element size", with the FP8 rules:
FP8 E4M3 and FP8 E5M2 operands are checked as BF16 operands are (check bit
4 of the operand sequencer's DESC info): a nonzero A_ZP, A_SIGNED or
B_SIGNED is a descriptor error found before any access; a parameter record
with a nonzero B zero point (byte 9) fails the command at its column block
(the earlier blocks' columns are written, that block's and the later ones'
are not); K (MATMUL) or C (CONV, DWCONV) above 32767 is a descriptor error.
IN_FMT 5..15 stay descriptor errors (check bit 4) and SPARSE stays reserved
(check bit 5). What BF16 refuses FP8 refuses: GROUPED with an FP8 input is
a descriptor error (a mode-word check whose info bit the model leaves open).

Part one runs DESC at log severity. Each case is one job: DMAs of A, B (FP8
codes), the records (bias 0, scale 1.0) and random fills of two output
regions; FENCE; the failing command; a legal FP8 MATMUL of the same
operands into the second region (FENCE); both regions copied back. Each
case checks the job's record (DESC_ERR), the first-error capture (source
DESC, the job, the info where the specification fixes it, FLT_STATUS) and
the DESC count (one event), the first region's fill where the failing
command must not write, and the memory image against the model, which
holds the legal MATMUL's result: so the command after the error runs and
computes. Part two: the default (abort) severity, an FP8 MATMUL with
A_SIGNED set aborts its job and halts ring 0 (fault record and ring
registers against the model); after a restart a job with an FP8 MATMUL of
each format completes OK with the model's result.
"""

import numpy as np
import pyuvm

from env.nh_fp8_array_case import fp8_finite_codes
from env.nh_head_mask_test import align
from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_DESC = 0xF8DE
SEV_LOG = 0
CHK_IN_FMT = 1 << 4
CHK_SPARSE = 1 << 5
ONE_F32 = 0x3F800000
FMT_NAMES = {D.FMT_FP8E4M3: "e4m3", D.FMT_FP8E5M2: "e5m2"}


@pyuvm.test()
class TestFp8DescErrors(NhSelectTest):
    """FP8 descriptor errors: status, fault event, and the next command."""

    SEED = SEED_FP8_DESC
    CYCLE_LIMIT = 900_000
    INIT_LIMIT = 40_000

    def layout(self, m, n, k):
        """Scratchpad addresses and strides of one case."""
        a_st = b_st = align(k, 8)
        c_st = align(4 * n, 8)
        lay = {"a": 0}
        lay["b"] = align(lay["a"] + m * a_st)
        lay["p"] = align(lay["b"] + n * b_st)
        lay["p_ok"] = align(lay["p"] + 16 * n)
        lay["c"] = align(lay["p_ok"] + 16 * n)
        lay["c_ok"] = align(lay["c"] + m * c_st)
        if lay["c_ok"] + m * c_st > self.data_top:
            raise ValueError("the operands do not fit below the keep-list slots")
        return lay, a_st, b_st, c_st

    def operands(self, in_fmt, m, n, k):
        fmt = FMT_NAMES[in_fmt]
        a = fp8_finite_codes(self.rng, (m, k), fmt, spread=3)
        b = fp8_finite_codes(self.rng, (n, k), fmt, spread=3)  # [N][K]
        return a, b

    async def run_case(self, job, name, in_fmt, bad, info, zb_col=None, first_bad=None):
        """One job of part one. ``bad``: a function (layout, strides) ->
        failing descriptor; ``info``: the DESC info it must raise (None: not
        fixed by the specification); ``zb_col``: a record whose byte 9 is
        nonzero (the failing command reads the records at ``p``);
        ``first_bad``: first column the failing command must not write
        (0: none is written)."""
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        m, n, k = rows, 2 * cols, 16
        lay, a_st, b_st, c_st = self.layout(m, n, k)
        a, b = self.operands(in_fmt, m, n, k)
        ok_recs = bytes(D.param_records([0] * n, [ONE_F32] * n, 0, 0))
        recs = bytearray(ok_recs)
        zb = 0
        if zb_col is not None:
            zb = int(self.rng.integers(1, 256))
            recs[16 * zb_col + 9] = zb
        fill = self.fill_random(m * c_st)
        fill_ok = self.fill_random(m * c_st)
        body = [self.bytes_in(job, 0, np.pad(a, ((0, 0), (0, a_st - k))).tobytes(), lay["a"]),
                self.bytes_in(job, 1, np.pad(b, ((0, 0), (0, b_st - k))).tobytes(), lay["b"]),
                self.bytes_in(job, 2, bytes(recs), lay["p"]),
                self.bytes_in(job, 3, ok_recs, lay["p_ok"]),
                self.bytes_in(job, 0, fill, lay["c"]),
                self.bytes_in(job, 1, fill_ok, lay["c_ok"]),
                D.fence(job),
                bad(job, lay, (m, n, k, a_st, b_st, c_st)),
                D.matmul(job, lay["a"], lay["b"], lay["c_ok"], lay["p_ok"], m, n, k, a_st, b_st,
                         c_st, a_signed=False, b_signed=False, in_fmt=in_fmt, out_fmt="fp32",
                         bias=False, fence=True)]
        out, c_mem = self.spad_out(job, 2, lay["c"], m * c_st, fence=True)
        out_ok, c_ok_mem = self.spad_out(job, 3, lay["c_ok"], m * c_st, fence=True)
        body += [out, out_ok]
        what = f"{name} ({FMT_NAMES.get(in_fmt, in_fmt)})"
        if zb_col is not None:
            what += f", record {zb_col} byte 9 = {zb:#04x}"
        self.logger.info(f"job {job:#x}: {what}")
        await self.clear_faults()
        desc0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: the job halted its ring")
        self.model.run()
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp == D.ST_DESC_ERR, f"{what}: model status {exp}, the test expects "
                       "DESC_ERR")
        self.check_record(rec, job, D.ST_DESC_ERR)
        got = await self.fault_record()
        want = {"valid": 1, "src": D.FLT_DESC, "job": job, "status": 1 << D.FLT_DESC}
        if info is not None:
            want["info"] = info
        else:
            self.logger.info(f"{what}: DESC info {got['info']:#x} (not fixed by the model)")
        fields = {key: got[key] for key in want}
        self.sb.expect(fields == want, f"{what}: fault record {fields}, expected {want}")
        await self.check_fault_record(f"{what}: fault record against the model")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC) - desc0
        self.sb.expect(count == 1, f"{what}: the DESC count rose by {count}")
        # The failing command's region: columns from first_bad on keep the fill.
        raw = np.frombuffer(self.mem.read_bytes(c_mem, m * c_st), np.uint8).reshape(m, c_st)
        lo = 4 * (first_bad or 0)
        changed = int((raw[:, lo:] != fill.reshape(m, c_st)[:, lo:]).sum())
        self.sb.expect(changed == 0, f"{what}: {changed} bytes that the failing command must "
                       "not write changed")
        if first_bad:
            same = int((raw[:, :lo] == fill.reshape(m, c_st)[:, :lo]).all(axis=1).sum())
            self.sb.expect(same == 0, f"{what}: {same} rows of the earlier column blocks were "
                           "not written")
        raw_ok = np.frombuffer(self.mem.read_bytes(c_ok_mem, m * c_st), np.uint8)
        self.sb.expect(not np.array_equal(raw_ok, fill_ok),
                       f"{what}: the MATMUL after the error wrote nothing")
        self.check_all(f"memory after {what}")

    def matmul_bad(self, in_fmt, **fields):
        """A failing MATMUL over the case's operands and records."""

        def build(job, lay, dims):
            m, n, k, a_st, b_st, c_st = dims
            args = dict(a_signed=False, b_signed=False, in_fmt=in_fmt, out_fmt="fp32",
                        bias=False)
            args.update(fields)
            kk = args.pop("k", k)
            return D.matmul(job, lay["a"], lay["b"], lay["c"], lay["p"], m, n, kk, a_st, b_st,
                            c_st, **args)

        return build

    def conv_bad(self, in_fmt, opcode, **fields):
        """A failing CONV or DWCONV reading A as one 1x1 pixel row per output
        row (C = K channels at a pitch of the A stride)."""

        def build(job, lay, dims):
            m, n, k, a_st, b_st, c_st = dims
            args = dict(a_signed=False, b_signed=False, in_fmt=in_fmt, out_fmt="fp32",
                        bias=False, batch=1, oh=m, ow=1, kh=1, kw=1, a_stride=a_st,
                        img_stride=m * a_st, c_pitch=a_st, c_stride=c_st)
            args.update(fields)
            if opcode == D.OP_CONV:
                return D.conv(job, lay["a"], lay["b"], lay["c"], lay["p"], n=n, cin=k,
                              b_stride=b_st, **args)
            return D.dwconv(job, lay["a"], lay["b"], lay["c"], lay["p"], ch=k, b_stride=b_st,
                            **args)

        return build

    async def body(self):
        cols = self.cfg.array_cols
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC)) |
                          (SEV_LOG << (2 * D.FLT_DESC)))
        job = 0x10
        for in_fmt in (D.FMT_FP8E4M3, D.FMT_FP8E5M2):
            cases = [
                ("A_ZP nonzero", self.matmul_bad(in_fmt, a_zp=int(self.rng.integers(1, 256))),
                 CHK_IN_FMT),
                ("A_SIGNED", self.matmul_bad(in_fmt, a_signed=True), CHK_IN_FMT),
                ("B_SIGNED", self.matmul_bad(in_fmt, b_signed=True), CHK_IN_FMT),
                ("SPARSE", self.matmul_bad(in_fmt, sparse=True), CHK_SPARSE),
                ("K above 32767", self.matmul_bad(in_fmt, k=32768), CHK_IN_FMT),
                ("CONV with A_ZP", self.conv_bad(in_fmt, D.OP_CONV, a_zp=1), CHK_IN_FMT),
                ("DWCONV with B_SIGNED", self.conv_bad(in_fmt, D.OP_DWCONV, b_signed=True),
                 CHK_IN_FMT),
                # K = N*GROUP_K: legal as an INT8 grouped MATMUL.
                ("GROUPED", self.matmul_bad(in_fmt, grouped=True, group_k=1, k=2 * cols), None),
            ]
            for name, bad, info in cases:
                await self.run_case(job, name, in_fmt, bad, info)
                job += 1
            # A record of the second column block with a nonzero B zero point.
            col = cols + int(self.rng.integers(0, cols))
            await self.run_case(job, "record B zero point", in_fmt, self.matmul_bad(in_fmt),
                                CHK_IN_FMT, zb_col=col, first_bad=cols)
            job += 1
        for code in range(5, 16):
            await self.run_case(job, f"IN_FMT {code}", D.FMT_FP8E4M3,
                                self.matmul_bad(code), CHK_IN_FMT)
            job += 1
        await self.abort_part(job)

    async def abort_part(self, job):
        """Part two (module text)."""
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clear_faults()
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        m, n, k = rows, cols, 8
        lay, a_st, b_st, c_st = self.layout(m, n, k)
        a, b = self.operands(D.FMT_FP8E4M3, m, n, k)
        recs = bytes(D.param_records([0] * n, [ONE_F32] * n, 0, 0))
        loads = [self.bytes_in(job, 0, np.pad(a, ((0, 0), (0, a_st - k))).tobytes(), lay["a"]),
                 self.bytes_in(job, 1, np.pad(b, ((0, 0), (0, b_st - k))).tobytes(), lay["b"]),
                 self.bytes_in(job, 2, recs, lay["p"]), D.fence(job)]
        bad = D.matmul(job, lay["a"], lay["b"], lay["c"], lay["p"], m, n, k, a_st, b_st, c_st,
                       a_signed=True, b_signed=False, in_fmt=D.FMT_FP8E4M3, out_fmt="fp32")
        descs, rec = self.builder.job(job, loads + [bad])
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the aborting "
                       "FP8 descriptor error")
        got = await self.check_fault_record("fault record of the aborting FP8 descriptor error")
        self.sb.expect(got["src"] == D.FLT_DESC and got["info"] == CHK_IN_FMT,
                       f"fault record {got}: expected DESC with check bit 4")
        await self.check_ring_regs()
        self.check_memory("memory after the aborted job")
        await self.clear_faults()
        await self.restart_ring(0)
        job += 1
        body = []
        outs = []
        for i, in_fmt in enumerate((D.FMT_FP8E4M3, D.FMT_FP8E5M2)):
            a, b = self.operands(in_fmt, m, n, k)
            body += [D.fence(job),
                     self.bytes_in(job, 0, np.pad(a, ((0, 0), (0, a_st - k))).tobytes(),
                                   lay["a"]),
                     self.bytes_in(job, 1, np.pad(b, ((0, 0), (0, b_st - k))).tobytes(),
                                   lay["b"]),
                     self.bytes_in(job, 2, recs, lay["p"]),
                     D.matmul(job, lay["a"], lay["b"], lay[("c", "c_ok")[i]], lay["p"], m, n, k,
                              a_st, b_st, c_st, a_signed=False, b_signed=False, in_fmt=in_fmt,
                              out_fmt="fp32", bias=False, fence=True)]
            out, _ = self.spad_out(job, 3, lay[("c", "c_ok")[i]], m * c_st, fence=True)
            outs.append(out)
        rec, state = await self.run_job(job, body + outs)
        self.sb.expect(state != D.RING_ST_HALTED, "the job after the restart halted its ring")
        self.check_record(rec, job, D.ST_OK)
        self.check_all("memory after the FP8 job that follows the abort")
        await self.check_ring_regs()
