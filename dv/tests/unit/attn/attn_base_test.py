"""Base test of the attention sequencer unit testbench (nh_attn alone, its
owned engine ports served by the stubs of ``attn_engine``, its scratchpad
lane by ``attn_spad``).

Expected sub-commands, their order rules and the record writes come from
``attn_seq_model.AttnPlan``, written from the attention sequencer page,
never from the design. A test sets SEED and CYCLE_LIMIT and writes
``body``; ``run_attn`` issues one ATTN the way the command processor does
and checks everything the page fixes about it.
"""

import struct
from collections import Counter

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

import attn_checks as chk
from attn_bench import AttnBench
from attn_params import AttnParams
from attn_seq_model import make_plan
from model import nh_desc as D

FTAB_NEEDED = 0b0011  # EXP2 and RECIP
ABORT_HOLD = 24  # cycles abort_req stays high


def _up8(x):
    return (x + 7) // 8 * 8


class AttnBaseTest(pyuvm.uvm_test):
    """A test sets SEED, CYCLE_LIMIT, READY_PROB, SPAD_READY and ``body``."""

    SEED = 1
    CYCLE_LIMIT = 300_000
    READY_PROB = 0.7
    SPAD_READY = 0.7
    NEED_COVER = ()

    def build_phase(self):
        self.dut = cocotb.top
        self.p = AttnParams.from_env()
        self.rng = np.random.default_rng(self.SEED)
        self.bench = AttnBench(self.dut, self.p, self.rng, self.READY_PROB, self.SPAD_READY)
        slot_bytes = D.KL_HDR_BYTES + 2 * self.p.max_tokens
        self.kl_shift = max(D.KL_SHIFT_MIN, (slot_bytes - 1).bit_length())
        self.kl_base = self.p.spad_bytes - (2 << self.kl_shift)
        self.bench.kl_base = self.kl_base
        self.bench.kl_shift = self.kl_shift
        self.errors = []
        self.checks = 0
        self.cover = Counter()
        self.commands = 0

    def expect(self, cond, text):
        self.checks += 1
        if not cond:
            self.errors.append(text)
            self.logger.error(text)
        return bool(cond)

    def expect_none(self, errs, what):
        self.checks += 1
        for e in errs[:6]:
            self.errors.append(f"{what}: {e}")
            self.logger.error(f"{what}: {e}")
        return not errs

    async def run_phase(self):
        self.raise_objection()
        self.bench.start()
        await self.bench.reset()
        await ClockCycles(self.dut.clk, 4)
        limit = cocotb.start_soon(self.watchdog())
        await self.body()
        limit.cancel()
        missing = [c for c in self.NEED_COVER if not self.cover[c]]
        self.expect(not missing, f"stimulus classes not hit: {missing}")
        self.expect_none(self.bench.protocol_errors, "protocol")
        self.logger.info(f"{self.commands} commands; cover {dict(self.cover)}; "
                         f"{self.checks} checks; matched by an accepted alternative: "
                         f"{dict(self.bench.alt_taken)}")
        assert self.checks > 0, "the test made no check"
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        self.drop_objection()

    async def watchdog(self):
        await ClockCycles(self.dut.clk, self.CYCLE_LIMIT)
        raise AssertionError(f"cycle limit {self.CYCLE_LIMIT} reached")

    async def body(self):
        raise NotImplementedError

    # ------------------------------------------------------------ stimulus
    def slot_addr(self, slot):
        return self.kl_base + (slot << self.kl_shift)

    def layout(self, h, d, out_fmt="int8"):
        """(PARAM, Q, O, WORK) of a command: parameter record, Q, O and the
        work area packed from the bottom of the scratchpad."""
        param = 0x40
        q = 0x80
        o = q + (h * d + 63) // 64 * 64
        size = 2 if out_fmt == "bf16" else 1
        work = o + (h * d * size + 63) // 64 * 64
        return param, q, o, work

    def attn_desc(self, h, d, t, job=1, nibble=False, imp=False, slot=None, kl_tokens=False,
                  kl_heads=False, out_fmt="int8", out_signed=True, k_chan=0, v_chan=1,
                  k=0x12_3456_7000, v=0x03_0000_4000, k_lo=0x07_8000_0100, **extra):
        param, q, o, work = self.layout(h, d, out_fmt)
        kw = dict(k_lo=k_lo if nibble else extra.pop("k_lo_plain", 0))
        kw.update(extra)
        hdr = {}
        if slot is not None:
            hdr = dict(kl=slot, kl_tokens=kl_tokens, kl_heads=kl_heads)
        return D.attn(job, h, d, t, q=q, o=o, o_stride=(h * d * 2 + 7) // 8 * 8, k=k, v=v,
                      work=work, param=param, nibble=nibble, imp=imp, out_fmt=out_fmt,
                      out_signed=out_signed, k_chan=k_chan, v_chan=v_chan, **hdr, **kw)

    def many_desc(self, h, d, t, nq, job=1, q_pos0=0, causal=False, nibble=False, imp=False,
                  slot=None, kl_tokens=False, kl_heads=False, out_fmt="int8", out_signed=True,
                  k_chan=0, v_chan=1, k=0x12_3456_7000, v=0x03_0000_4000, k_lo=0x07_8000_0100,
                  o_pad=0, **extra):
        """A MANY ATTN: Q (``nq`` rows of ``h*d`` bytes), O (rows ``O_STRIDE``
        apart, ``o_pad`` bytes past a row) and the work area packed from the
        bottom of the scratchpad after the parameter record."""
        size = 2 if out_fmt == "bf16" else 1
        param = 0x40
        q = 0x80
        o_stride = _up8(h * d * size + o_pad)
        o = q + (nq * h * d + 63) // 64 * 64
        work = o + ((nq - 1) * o_stride + h * d * size + 63) // 64 * 64
        hdr = {}
        if slot is not None:
            hdr = dict(kl=slot, kl_tokens=kl_tokens, kl_heads=kl_heads)
        kw = dict(k_lo=k_lo if nibble else 0)
        kw.update(extra)
        return D.attn(job, h, d, t, q=q, o=o, o_stride=o_stride, k=k, v=v, work=work,
                      param=param, nq=nq, q_pos0=q_pos0, many=True, causal=causal,
                      nibble=nibble, imp=imp, out_fmt=out_fmt, out_signed=out_signed,
                      k_chan=k_chan, v_chan=v_chan, **hdr, **kw)

    def param_record(self, q_zp=0, k_zp=0, v_zp=0, out_zp=0, scale=0.125, l_thr=3.5,
                     out_scale=0.01):
        return D.attn_params(scale, l_thr, out_scale, q_zp=q_zp, k_zp=k_zp, v_zp=v_zp,
                             out_zp=out_zp)

    def random_param(self, nibble):
        r = self.rng
        return self.param_record(q_zp=int(r.integers(-128, 128)),
                                 k_zp=0 if nibble else int(r.integers(-128, 128)),
                                 v_zp=int(r.integers(-128, 128)),
                                 out_zp=int(r.integers(-128, 128)),
                                 scale=float(r.random()), l_thr=float(r.random() * 8),
                                 out_scale=float(r.random()))

    def random_keep(self, t, count):
        return sorted(self.rng.choice(t, size=count, replace=False).tolist())

    def stub_regime(self):
        """Random stub behavior for one command: ready probabilities and
        latency ranges per engine, the scratchpad grant rate and, on one
        command in four, engines that drop a raised ready."""
        r = self.rng
        drops = r.random() < 0.25
        self.cover["ready_drops"] += int(drops)
        for stub in self.bench.stubs:
            stub.drop_prob = 0.3 if drops else 0.0
            stub.ready_prob = float(r.choice((0.3, 0.7, 1.0)))
            lo = int(r.integers(1, 6))
            stub.latency = (lo, lo + int(r.choice((3, 20, 80))))
        self.bench.spad.ready_prob = float(r.choice((0.3, 0.7, 1.0)))

    # ------------------------------------------------------------ one command
    async def run_attn(self, desc, param=None, slot_count=0, slot_mask=0xFFFF, indices=None,
                       flags=0, errors=None, latency=None, tag=None, expect=None,
                       expect_event=None, poison=(), what="ATTN", timeout=200_000,
                       ftab=0xF, imp_cleared=1, check=True, flag_lead=None):
        """Issue one ATTN and check it against the plan. ``expect`` is the
        expected status for a command that fails before any sub-command
        (DESC_ERR, FTAB, POISON) with ``expect_event`` its (source, info);
        otherwise the status follows from ``errors`` ({key: status} of the
        stubs); ``flag_lead`` ({key: cycles}) moves an ATT_FLAG's flag pulse
        that many cycles ahead of its completion. Returns (plan, start
        cycle, completion cycle, status)."""
        b = self.bench
        tag = int(self.rng.integers(0, 16)) if tag is None else tag
        param = self.param_record() if param is None else param
        w = D.words_of(desc)
        words_slot = D.get_field(w, 1, D.HDR_KL_SLOT)
        idx = list(range(slot_count)) if indices is None else list(indices)
        b.spad.write_bytes(self.slot_addr(words_slot), D.keep_slot(idx, slot_mask)
                           if idx or slot_count == 0 else D.keep_slot([], slot_mask))
        if indices is None and slot_count:
            b.spad.write_bytes(self.slot_addr(words_slot), struct.pack("<HH", slot_count,
                                                                       slot_mask))
        b.spad.write_bytes(w[D.ATTN_PARAM_WORD], param)
        b.spad.poisoned = set(poison)
        b.ftab_loaded = ftab
        b.imp_cleared = imp_cleared
        plan = None
        if expect in (None, "abort"):
            plan = make_plan(self.p, desc, slot_count=len(idx) if indices is not None
                            else slot_count, slot_mask=slot_mask, param=param, flags=flags,
                            kl_base=self.kl_base, kl_shift=self.kl_shift)
            if plan.work_end > self.kl_base:
                raise ValueError(f"{what}: work area ends at {plan.work_end:#x}, past the "
                                 "bench's free scratchpad")
        errors = errors or {}
        latency = latency or {}
        flag_lead = flag_lead or {}
        for stub in b.stubs:
            stub.status_of = lambda key, e=errors: e.get(key, 0)
            stub.latency_of = lambda key, lt=latency: lt.get(key)
            stub.flags_of = lambda key, p=plan: p.flag_reply(key) if p else 0
            stub.flag_lead_of = lambda key, fl=flag_lead: fl.get(key)
        b.clear_logs()
        b.plan = plan
        b.pending_tag = tag
        start = b.cycle
        b.issue(desc, tag)
        self.commands += 1
        if not check and expect == "abort":
            return plan, start, None, None
        while not b.cpls:
            await FallingEdge(self.dut.clk)
            if b.cycle - start > timeout:
                self.expect(False, f"{what}: no completion in {timeout} cycles "
                            f"({len(b.issues)} sub-commands issued)")
                return plan, start, None, None
        end, status = b.cpls[0]
        await ClockCycles(self.dut.clk, 4)
        self.expect(not int(self.dut.busy.value), f"{what}: busy after the completion")
        accepted = b.accepts[0] if b.accepts else start
        if check:
            self.check_command(plan, start, accepted, end, status, expect, expect_event,
                               errors, tag, what, w)
        return plan, start, end, status

    def check_command(self, plan, start, accepted, end, status, expect, expect_event, errors,
                      tag, what, w):
        n_err = len(self.errors)
        self._check_command(plan, start, accepted, end, status, expect, expect_event, errors,
                            tag, what, w)
        if len(self.errors) > n_err:
            self.log_issues(what)

    def log_issues(self, what):
        """The issued sub-commands of a command that failed a check (for
        the diagnosis): cycle, engine, key and the address words."""
        for cyc, eng, key, words in self.bench.issues:
            rec = self.bench.subs.get(key, {})
            self.logger.info(f"{what}: {cyc} cpl {rec.get('cpl')} eng {eng} {key} "
                             + " ".join(f"{x:x}" for x in words[1:16]))

    def _check_command(self, plan, start, accepted, end, status, expect, expect_event, errors,
                       tag, what, w):
        b = self.bench
        job = D.get_field(w, 0, D.HDR_JOB)
        events = [(s, j, i) for c, s, j, i in b.faults if c >= start]
        if expect is not None:
            self.expect(status == expect, f"{what}: status {D.STATUS_NAMES.get(status, status)}"
                        f", expected {D.STATUS_NAMES.get(expect, expect)}")
            self.expect(not b.issues and b.cur_offer is None,
                        f"{what}: {len(b.issues)} sub-commands issued by a command that fails "
                        "before any sub-command")
            self.expect(not [x for x in b.spad.writes if x[0] >= start],
                        f"{what}: scratchpad writes by a failing command")
            src, info = expect_event
            self.expect(events == [(src, job, info)],
                        f"{what}: fault events {[(D.FAULT_NAMES.get(s), j, hex(i)) for s, j, i in events]}, "
                        f"expected {[(D.FAULT_NAMES.get(src), job, hex(info))]}")
            ev_cyc = [c for c, *_ in b.faults if c >= start]
            self.expect(not ev_cyc or ev_cyc[0] == end,
                        f"{what}: event at {ev_cyc[:1]}, completion at {end}")
            self.expect(not [c for c in b.layer_done if c >= start],
                        f"{what}: imp_layer_done of a failing command")
            return
        fail = [(c, k, s) for c, e, k, s in b.sub_cpls if s and c >= start]
        first_offer = min((r["offer"] for r in b.subs.values()), default=None)
        self.expect_none(chk.check_fields(plan, b, complete=not fail), what)
        self.expect_none(chk.check_rules(plan, b), what)
        self.expect_none(chk.check_buffers(plan, b), what)
        self.expect_none(chk.check_spad(plan, b, start, first_offer), what)
        self.expect_none(chk.check_own(plan, b, accepted, end), what)
        self.expect_none(chk.check_busy_progress(b, accepted, end), what)
        self.expect_none(chk.check_outstanding(b), what)
        self.expect(not b.offers_in_abort, f"{what}: offers while abort_req was high")
        if not fail:
            self.expect_none(chk.check_completion(plan, b, start, D.ST_OK), what)
            self.expect(not events, f"{what}: fault events {events} of a command that passed")
            return
        fcyc, fkey, fstatus = fail[0]
        self.expect_none(chk.check_completion(plan, b, start, fstatus), what)
        self.expect_none(chk.check_failure(b, fcyc), what)
        if fkey[0] == "KL":
            info = plan.refetch_info(fkey)
            want = [(D.FLT_REFETCH, job, info)]
        else:
            want = []
        self.expect(events == want,
                    f"{what}: fault events {[(D.FAULT_NAMES.get(s), j, hex(i)) for s, j, i in events]}"
                    f" after {fkey} failed, expected "
                    f"{[(D.FAULT_NAMES.get(s), j, hex(i)) for s, j, i in want]}")
        if want:
            ev_cyc = [c for c, s, *_ in b.faults if c >= start and s == D.FLT_REFETCH]
            self.expect(ev_cyc and ev_cyc[0] >= fcyc,
                        f"{what}: REFETCH event at {ev_cyc[:1]} before the failing completion "
                        f"at {fcyc}")

    async def abort_when(self, desc, cond, what, **kw):
        """Issue ``desc``, raise ``abort_req`` in the first cycle in which
        ``cond(bench)`` holds (within 20,000 cycles), hold it ABORT_HOLD
        cycles and check what the page fixes about an abort: no offer from
        the rise and none taken, no scratchpad access, ``att_own`` low from
        the next cycle, ``quiesced`` in time and only after an outstanding
        header read was answered, low after the fall, no completion, no
        fault event, not busy."""
        b = self.bench
        plan, start, _, _ = await self.run_attn(desc, what=what, check=False, expect="abort",
                                                **kw)
        for _ in range(20_000):
            await FallingEdge(self.dut.clk)
            if cond(b):
                break
        else:
            self.expect(False, f"{what}: the abort point was never reached")
        b.abort = 1
        while b.abort_rise is None or b.abort_rise < start:
            await FallingEdge(self.dut.clk)
        rise = b.abort_rise
        await ClockCycles(self.dut.clk, ABORT_HOLD)
        b.abort = 0
        await ClockCycles(self.dut.clk, 6)
        fall = b.abort_fall
        self.cover[what] += 1
        late = [(c, k) for c, e, k, w in b.issues if c >= rise]
        self.expect(not late, f"{what}: sub-commands taken after abort_req rose at {rise}: "
                    f"{late[:3]}")
        self.expect(not b.offers_in_abort, f"{what}: offers while abort_req was high at "
                    f"{b.offers_in_abort[:3]}")
        spad = [c for c, *_ in b.spad.writes if c >= rise] + [c for c, _ in b.spad.reads
                                                                if c >= rise]
        self.expect(not spad, f"{what}: scratchpad accesses after abort_req rose: {spad[:3]}")
        own = [o for c, o in b.own if c <= rise + 1]
        self.expect(own and own[-1] == 0, f"{what}: att_own {own[-1:]} the cycle after "
                    "abort_req rose")
        q = [c for c in b.quiesced if c >= rise]
        # abort_req driven in cycle ``rise`` is seen at the edge that ends it;
        # quiesced, a register, is seen one cycle after the edge that sets it.
        self.expect(q and q[0] <= rise + 1 + D.SPAD_RD_LAT + 1,
                    f"{what}: quiesced first at {q[:1]}, abort_req rose at {rise}")
        reads = [c for c, _ in b.spad.reads if c < rise]
        if reads and q:
            # A read granted in cycle g is answered in cycle g + NH_SPAD_RD_LAT;
            # quiesced may rise only after that.
            self.expect(q[0] >= reads[-1] + D.SPAD_RD_LAT + 1,
                        f"{what}: quiesced at {q[0]} before the read granted at {reads[-1]} "
                        "was answered")
            self.cover["abort with a read outstanding"] += reads[-1] + D.SPAD_RD_LAT >= rise
        self.expect(not [c for c in b.quiesced if c > fall],
                    f"{what}: quiesced after abort_req fell at {fall}")
        self.expect(not b.cpls, f"{what}: completion {b.cpls} of an aborted command")
        self.expect(not b.faults, f"{what}: fault events {b.faults} of an aborted command")
        self.expect(not int(self.dut.busy.value), f"{what}: busy after the abort")
        self.logger.info(f"{what}: abort at {rise - start} cycles, {len(b.issues)} issued")

    async def run_ok(self, desc, what, **kw):
        plan, start, end, status = await self.run_attn(desc, what=what, **kw)
        b = self.bench
        first = min((r["offer"] for r in b.subs.values()), default=None)
        lead = first - b.accepts[0] if first is not None and b.accepts else None
        self.logger.info(f"{what}: {len(b.issues)} sub-commands, status {status}, "
                         f"{(end or 0) - start} cycles, first offer {lead} cycles after the "
                         "acceptance")
        return plan, start, end, status
