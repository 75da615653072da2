"""Cycle driver and monitor of the attention sequencer unit testbench.

One coroutine serves every port of ``nh_attn`` in a fixed order each
cycle: after the falling edge it drives the inputs of the handshakes of the
next rising edge (the command port as the command processor drives it,
``abort_req``, the six engine stubs, the scratchpad lane, the flag port,
``ftab_loaded``, ``imp_cleared``), then, once the outputs have settled, it
records what the sequencer did in that cycle: sub-command offers (first
cycle, handshake cycle, descriptor, engine), completions of the stubs,
scratchpad accesses, the command's completion, fault events, ``quiesced``,
``busy``, ``att_own`` and ``imp_layer_done``. Protocol faults seen on the
way (an offer changed or withdrawn before it was taken, two offers at once,
an offer or a scratchpad request while ``abort_req`` is high, a wrong
``att_cmd_tag``) are collected in ``protocol_errors``.
"""

from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from attn_engine import EngineStub
from attn_spad import AttnSpad
from model import nh_desc as D

PERIOD_PS = 2500
N_ENG = 6
ENG_NAMES = ("DMA0", "DMA1", "DMA2", "DMA3", "ARRAY", "VECTOR")


class AttnBench:
    """Drives and observes one ``nh_attn`` instance (see the module text)."""

    def __init__(self, dut, params, rng, ready_prob=0.7, spad_ready=0.7):
        self.dut = dut
        self.p = params
        self.rng = rng
        self.in_reset = True
        self.stubs = [EngineStub(e, rng, ready_prob) for e in range(N_ENG)]
        self.spad = AttnSpad(params.spad_bytes, rng, spad_ready)
        self.abort = 0
        self.ftab_loaded = 0xF
        self.imp_cleared = 1
        self.kl_base = 0
        self.kl_shift = 6
        self.pending = []
        self.plan = None
        self.alt_taken = Counter()  # sub-command type -> matches by an accepted alternative
        self.clear_logs()

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // PERIOD_PS

    def clear_logs(self):
        self.issues = []  # (cycle, engine, key, words)
        self.subs = {}  # key -> dict(offer, issue, cpl, status, eng)
        self.unmatched = []  # (cycle, engine, words)
        self.field_errors = []  # (cycle, engine, key, words, expected words)
        self.cpls = []  # (cycle, status) of the ATTN port
        self.accepts = []  # cycles of the ATTN port's handshakes
        self.faults = []  # (cycle, src, job, info)
        self.quiesced = []
        self.own = []  # (cycle, att_own) at every change
        self.layer_done = []
        self.progress = []
        self.busy = []  # (cycle, busy) at every change
        self.offers_in_abort = []
        self.sub_cpls = []  # (cycle, engine, key, status)
        self.flag_pulses = []
        self.protocol_errors = []
        self.spad.writes = []
        self.spad.reads = []
        self.cur_offer = None
        self.consumed = set()
        self.last_own = None

    # ------------------------------------------------------------ setup
    def start(self):
        d = self.dut
        d.rst.value = 1
        d.cmd_valid.value = 0
        d.cmd_desc.value = 0
        d.cmd_tag.value = 0
        d.abort_req.value = 0
        d.att_cmd_ready.value = 0
        d.att_cpl_valid.value = 0
        d.att_cpl_status.value = 0
        d.att_req_ready.value = 0
        d.att_rsp_valid.value = 0
        d.att_rsp_rdata.value = 0
        d.att_rsp_poison.value = 0
        d.att_flag_valid.value = 0
        d.att_flag.value = 0
        d.ftab_loaded.value = 0
        d.imp_cleared.value = 0
        d.kl_base.value = 0
        d.kl_shift.value = 0
        cocotb.start_soon(Clock(d.clk, PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._run())

    async def reset(self, cycles=8):
        self.in_reset = True
        self.pending = []
        self.spad.rsp.clear()
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 1
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.in_reset = False

    def issue(self, desc, tag):
        self.pending.append((int.from_bytes(bytes(desc), "little"), tag))

    # ------------------------------------------------------------ matching
    def match(self, eng, words):
        """Key of the first expected, not yet issued sub-command with these
        words on this engine, or None."""
        if self.plan is None:
            return None
        alt = self.plan.alternatives
        for key, e, w in self.plan.subs:
            if key not in self.consumed and e == eng and (w == words or words in alt.get(key,
                                                                                         [])):
                self.consumed.add(key)
                if w != words:
                    self.alt_taken[(key[0], alt[key].index(words))] += 1
                return key
        # Not exact: the nearest expected one of the same opcode (and VEC
        # operation) on this engine that differs in at most three words
        # takes the key, and the differing fields are an error of their own,
        # so that one wrong field does not hide the order checks.
        best = None
        for key, e, w in self.plan.subs:
            if key in self.consumed or e != eng or w[0] != words[0]:
                continue
            if (words[0] & 0xFF) == D.OP_VEC and (w[2] & 0xFF) != (words[2] & 0xFF):
                continue
            n = sum(a != b for a, b in zip(w, words))
            if n <= 3 and (best is None or n < best[0]):
                best = (n, key, w)
        if best is None:
            return None
        self.consumed.add(best[1])
        self.field_errors.append((self.cycle, eng, best[1], words, best[2]))
        return best[1]

    # ------------------------------------------------------------ the loop
    async def _run(self):
        d = self.dut
        lane_mask = (1 << 8) - 1
        while True:
            await FallingEdge(d.clk)
            now = self.cycle
            abort = self.abort
            d.abort_req.value = abort
            if abort and not self.abort_prev:
                self.abort_rise = now
            if not abort and self.abort_prev:
                self.abort_fall = now
            self.abort_prev = abort
            d.ftab_loaded.value = self.ftab_loaded
            d.imp_cleared.value = self.imp_cleared
            d.kl_base.value = self.kl_base
            d.kl_shift.value = self.kl_shift
            # The command processor loads an offer only for an engine that
            # shows cmd_ready, then holds it until taken (or abort_req).
            if self.pending and not abort and (self.cmd_offered or self.cmd_ready_seen):
                self.cmd_offered = 1
                offer = self.pending[0]
            else:
                self.cmd_offered = 0
                offer = None
            d.cmd_valid.value = int(offer is not None)
            if offer is not None:
                d.cmd_desc.value = offer[0]
                d.cmd_tag.value = offer[1]
            ready_vec = cpl_vec = status_vec = 0
            flag_valid = flag_bits = 0
            for stub in self.stubs:
                ready, job, fv, fl = stub.drive(now, abort or self.in_reset)
                ready_vec |= ready << stub.index
                if job is not None:
                    cpl_vec |= 1 << stub.index
                    status_vec |= (job.status & lane_mask) << (8 * stub.index)
                    self.sub_cpls.append((now, stub.index, job.key, job.status))
                    if job.key in self.subs:
                        self.subs[job.key]["cpl"] = now
                        self.subs[job.key]["status"] = job.status
                if fv:
                    flag_valid, flag_bits = 1, fl
                    self.flag_pulses.append(now)
                    if stub.flag_key in self.subs:
                        self.subs[stub.flag_key]["flag"] = now
            d.att_cmd_ready.value = ready_vec
            d.att_cpl_valid.value = cpl_vec
            d.att_cpl_status.value = status_vec
            d.att_flag_valid.value = flag_valid
            d.att_flag.value = flag_bits
            sp_ready, rsp_valid, rsp_data, rsp_poison = self.spad.drive(now)
            d.att_req_ready.value = sp_ready
            d.att_rsp_valid.value = rsp_valid
            d.att_rsp_rdata.value = rsp_data
            d.att_rsp_poison.value = rsp_poison
            await ReadOnly()
            if self.in_reset:
                continue
            self._sample(now, abort, offer, ready_vec, sp_ready)

    def _sample(self, now, abort, offer, ready_vec, sp_ready):
        d = self.dut
        self.cmd_ready_seen = int(d.cmd_ready.value)
        if offer is not None and self.cmd_ready_seen:
            self.pending.pop(0)
            self.accepts.append(now)
            self.cmd_offered = 0
        if int(d.cpl_valid.value):
            self.cpls.append((now, int(d.cpl_status.value)))
        if int(d.flt_valid.value):
            self.faults.append((now, int(d.flt_src.value), int(d.flt_job.value),
                                int(d.flt_info.value)))
        if int(d.quiesced.value):
            self.quiesced.append(now)
        if int(d.imp_layer_done.value):
            self.layer_done.append(now)
        if int(d.progress.value):
            self.progress.append(now)
        busy = int(d.busy.value)
        if not self.busy or self.busy[-1][1] != busy:
            self.busy.append((now, busy))
        own = int(d.att_own.value)
        if own != self.last_own:
            self.own.append((now, own))
            self.last_own = own
        v = int(d.att_cmd_valid.value)
        if v and abort:
            self.offers_in_abort.append(now)
        if v:
            eng = v.bit_length() - 1
            if v & (v - 1):
                self.protocol_errors.append(f"cycle {now}: offers to two engines {v:#x}")
            desc = int(d.att_cmd_desc.value)
            cur = self.cur_offer
            if cur is not None and (cur["eng"] != eng or cur["desc"] != desc) and not abort:
                self.protocol_errors.append(f"cycle {now}: offer to {ENG_NAMES[cur['eng']]} "
                                            "changed before it was taken")
                cur = None
            if cur is None or cur["eng"] != eng or cur["desc"] != desc:
                cur = self.cur_offer = {"eng": eng, "desc": desc, "first": now}
                tag = int(d.att_cmd_tag.value)
                if self.pending_tag is not None and tag != self.pending_tag:
                    self.protocol_errors.append(f"cycle {now}: att_cmd_tag {tag}, expected "
                                                f"{self.pending_tag}")
            if ready_vec >> eng & 1:
                words = [(desc >> (32 * i)) & 0xFFFFFFFF for i in range(16)]
                key = self.match(eng, words)
                is_flag = (eng == 5 and (words[0] & 0xFF) == D.OP_VEC
                           and (words[2] & 0xFF) == D.VOP_ATT_FLAG)
                if key is None:
                    key = ("?", len(self.unmatched))
                    self.unmatched.append((now, eng, words))
                self.subs[key] = {"offer": cur["first"], "issue": now, "cpl": None,
                                  "status": None, "eng": eng}
                self.issues.append((now, eng, key, words))
                self.stubs[eng].accept(now, key, is_flag)
                self.cur_offer = None
        else:
            if self.cur_offer is not None and not abort:
                self.protocol_errors.append(f"cycle {now}: offer to "
                                            f"{ENG_NAMES[self.cur_offer['eng']]} withdrawn")
            self.cur_offer = None
        if int(d.att_req_valid.value) and sp_ready:
            if abort:
                self.protocol_errors.append(f"cycle {now}: scratchpad request during abort")
            self.spad.request(now, int(d.att_req_write.value), int(d.att_req_addr.value),
                              int(d.att_req_wdata.value), int(d.att_req_wmask.value))

    pending_tag = None
    cmd_offered = 0
    cmd_ready_seen = 0
    abort_prev = 0
    abort_rise = None
    abort_fall = None
