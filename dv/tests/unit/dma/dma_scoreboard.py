"""Scoreboard of the DMA unit: expected results of every descriptor from the
reference model (model.nh_dma_model.transfer on the model's memory and
scratchpad images), checked against the completions per channel in order,
the fault events, the memory image, the scratchpad image and the AXI bursts
issued (the burst split rule)."""

from collections import Counter, deque

import numpy as np
import pyuvm

from model import nh_checks as C
from model import nh_desc as D
from model import nh_dma_model as M

NCH = 4


class DmaScoreboard(pyuvm.uvm_component):
    """``submit`` runs the model at submission time, so descriptors on
    different channels must not depend on each other's data."""

    def __init__(self, name, parent, params, mem_cfg, mem_size):
        super().__init__(name, parent)
        self.p = params
        self.mem_cfg = mem_cfg
        self.mem = np.zeros(mem_size, dtype=np.uint8)
        self.mem_undet = np.zeros(mem_size, dtype=bool)
        self.spad = np.zeros(params.spad_bytes, dtype=np.uint8)
        self.spad_undet = np.zeros(params.spad_bytes, dtype=bool)
        self.errors = []
        self.expect = [deque() for _ in range(NCH)]
        self.faults_expected = []
        self.faults_seen = []
        self.rd_required = Counter()
        self.rd_optional = Counter()
        self.wr_required = Counter()
        self.wr_optional = Counter()
        self.spad_regions = []
        self.completed_count = 0
        self.statuses = []
        # Error regions the memory agent does not know (a test injects those
        # responses itself): (lo, hi, kind, side).
        self.extra_errors = []

    def error(self, msg):
        if len(self.errors) < 50:
            self.logger.error(msg)
        self.errors.append(msg)

    # ----------------------------------------------------------- the model
    def _error_of(self, lo, hi, is_write):
        if hi > self.mem.size:
            return "decerr"
        side = "write" if is_write else "read"
        kind = self.mem_cfg.error_of(lo, hi, side)
        for e_lo, e_hi, e_kind, e_side in self.extra_errors:
            if kind is None and e_side in (side, "both") and lo < e_hi and e_lo < hi:
                kind = e_kind
        return "timeout" if kind == "drop" else kind

    def submit(self, desc, poison_word=None):
        """Model one descriptor; returns the expected DmaResult.

        ``poison_word``: a scratchpad word with a double-bit error in the
        source of a one-row scratchpad-to-memory transfer. The model has no
        ECC; the specification's consequence is applied on top of it: the
        descriptor completes with POISON and one POISON fault event (info: the
        AXI burst address the word was bound for), the W beat carrying the word's bytes has
        WSTRB zero (memory keeps its old bytes there), and the bytes of the
        bursts after it are not determined."""
        f = D.decode(desc)
        if C.check_dma(f, f["words"]) != D.ST_OK:
            # Illegal descriptor: moves nothing, completes with DESC_ERR and
            # one DESC event whose info is the descriptor's MEM field, in the
            # 40-bit info width (Fault sources: an engine does not see the
            # descriptor's own address).
            res = M.DmaResult(status=D.ST_DESC_ERR, fault_src=D.FLT_DESC,
                              info=f["mem"] & ((1 << 40) - 1))
            self.expect[f["chan"]].append((f, res))
            self.faults_expected.append((res.fault_src, f["job"], res.info))
            return res
        old = self.mem.copy() if poison_word is not None else None
        res = M.transfer(f, self.mem, self.mem_undet, self.spad, self.spad_undet,
                         self.p.beat, self._error_of, self.p.max_burst_beats)
        if poison_word is not None:
            res = self._poison(f, res, poison_word, old)
        self.expect[f["chan"]].append((f, res))
        if res.status != D.ST_OK:
            self.faults_expected.append((res.fault_src, f["job"], res.info))
        self._expect_bursts(f, res)
        if f["dir"] != D.DIR_WR:
            for addr, width in M.footprint(f, self.p.spad_bytes)[0]:
                self.spad_regions.append((addr, addr + width))
        return res

    def _poison(self, f, res, word, old):
        assert f["dir"] == D.DIR_WR and f["rows"] == 1 and f["planes"] == 1
        beat = self.p.beat
        lo = max(word * 8, f["spad"]) - f["spad"] + f["mem"]
        beat_lo = lo - lo % beat
        beat_hi = beat_lo + beat
        self.mem[beat_lo:beat_hi] = old[beat_lo:beat_hi]
        self.mem_undet[beat_lo:beat_hi] = False
        end = f["mem"] + f["row_bytes"]
        bursts = M.split_row(f["mem"], f["row_bytes"], beat, f["max_len"],
                             self.p.max_burst_beats)
        burst = [b for b in bursts if b.axaddr <= beat_lo < b.axaddr + b.beats * beat][0]
        after = burst.axaddr + burst.beats * beat
        if after < end:
            self.mem_undet[after:end] = True
        self.poison_beat = beat_lo
        # Fault sources: a POISON event of the DMA names the AXI burst address
        # the poisoned word was bound for.
        out = M.DmaResult(status=D.ST_POISON, fault_src=D.FLT_POISON, info=burst.axaddr)
        out.poison_burst = burst.axaddr
        return out

    def _expect_bursts(self, f, res):
        if f["dir"] == D.DIR_S2S:
            return
        req, opt = (self.rd_required, self.rd_optional) if f["dir"] == D.DIR_RD else \
            (self.wr_required, self.wr_optional)
        failed = False
        for z in range(f["planes"]):
            for y in range(f["rows"]):
                addr = f["mem"] + z * f["mem_ps"] + y * f["mem_rs"]
                for b in M.split_row(addr, f["row_bytes"], self.p.beat, f["max_len"],
                                        self.p.max_burst_beats):
                    key = (b.axaddr, b.beats)
                    (opt if failed else req)[key] += 1
                    fail_at = getattr(res, "poison_burst", res.info)
                    if res.status != D.ST_OK and not failed and b.axaddr == fail_at:
                        failed = True

    def abort_all(self):
        """Abort: every descriptor not yet completed may or may not have run;
        its destination bytes are not determined, its bursts optional, and
        its completion and fault are not expected."""
        for ch in range(NCH):
            for f, res in self.expect[ch]:
                spad_ranges, mem_ranges = M.footprint(f, self.p.spad_bytes)
                for addr, width in spad_ranges:
                    self.spad_undet[(addr + np.arange(width)) % self.spad.size] = True
                for addr, width in mem_ranges:
                    self.mem_undet[addr:addr + width] = True
                if res.status != D.ST_OK:
                    self.faults_expected.remove((res.fault_src, f["job"], res.info))
            self.expect[ch].clear()
        self.rd_optional += self.rd_required
        self.wr_optional += self.wr_required
        self.rd_required = Counter()
        self.wr_required = Counter()

    # ------------------------------------------------------------- monitors
    def accepted(self, ch, meta, cycle):
        pass

    def completed(self, ch, status, cycle):
        if not self.expect[ch]:
            self.error(f"channel {ch}: completion with status {status} and nothing expected")
            return
        f, res = self.expect[ch].popleft()
        self.completed_count += 1
        self.statuses.append((ch, status))
        if status != res.status:
            self.error(f"channel {ch}: status {D.STATUS_NAMES.get(status, status)}, expected "
                       f"{D.STATUS_NAMES.get(res.status, res.status)} for a DMA dir {f['dir']} "
                       f"mem {f['mem']:#x} spad {f['spad']:#x} row_bytes {f['row_bytes']} "
                       f"(cycle {cycle})")

    def fault(self, cycle, src, job, info):
        self.faults_seen.append((src, job, info))

    # --------------------------------------------------------------- checks
    def check_completions(self):
        for ch in range(NCH):
            for f, res in self.expect[ch]:
                self.error(f"channel {ch}: no completion for DMA mem {f['mem']:#x} spad "
                           f"{f['spad']:#x} (expected {D.STATUS_NAMES[res.status]})")
        exp = Counter(self.faults_expected)
        seen = Counter(self.faults_seen)
        # An info given as ("any",) or ("word", w) matches any address or any
        # byte address inside word w; a DESC event's info is not checked.
        for key in list(exp):
            if not isinstance(key[2], tuple):
                continue
            while exp[key] > 0:
                hit = [s for s in seen if s[:2] == key[:2]
                       and (key[2][0] == "any" or s[2] // 8 == key[2][1])]
                if not hit:
                    break
                seen[hit[0]] -= 1
                seen = +seen
                exp[key] -= 1
            exp = +exp
        for key in exp - seen:
            info = f"{key[2]:#x}" if isinstance(key[2], int) else key[2]
            self.error(f"missing fault event src {D.FAULT_NAMES.get(key[0], key[0])} job "
                       f"{key[1]:#x} info {info}")
        for key in seen - exp:
            self.error(f"unexpected fault event src {D.FAULT_NAMES.get(key[0], key[0])} job "
                       f"{key[1]:#x} info {key[2]:#x}")

    def check_bursts(self, ar, aw):
        """ar, aw: (cycle, since, id, addr, beats) of the channels' bursts."""
        for name, obs, req, opt in (("AR", ar, self.rd_required, self.rd_optional),
                                    ("AW", aw, self.wr_required, self.wr_optional)):
            got = Counter((a[3], a[4]) for a in obs)
            missing = req - got
            extra = got - req - opt
            for (addr, beats), n in list(missing.items())[:8]:
                self.error(f"{name}: burst {addr:#x} x{beats} beats missing ({n})")
            for (addr, beats), n in list(extra.items())[:8]:
                self.error(f"{name}: burst {addr:#x} x{beats} beats not in the split rule ({n})")

    def check_mem(self, actual):
        diff = np.nonzero((actual[: self.mem.size] != self.mem) & ~self.mem_undet)[0]
        if diff.size:
            a = int(diff[0])
            self.error(f"memory: {diff.size} bytes differ, first at {a:#x}: "
                       f"{int(actual[a]):#04x}, expected {int(self.mem[a]):#04x}")

    def merged_regions(self, guard=16):
        spans = sorted((max(0, lo - guard), hi + guard) for lo, hi in self.spad_regions)
        out = []
        for lo, hi in spans:
            if out and lo <= out[-1][1]:
                out[-1][1] = max(out[-1][1], hi)
            else:
                out.append([lo, hi])
        return out

    def check_spad_region(self, lo, data, poison):
        idx = (lo + np.arange(len(data))) % self.spad.size
        exp = self.spad[idx]
        und = self.spad_undet[idx]
        bad = np.nonzero(((data != exp) | poison) & ~und)[0]
        if bad.size:
            a = int(bad[0])
            self.error(f"scratchpad: {bad.size} bytes differ in [{lo:#x}, "
                       f"{lo + len(data):#x}), first at {(lo + a) % self.spad.size:#x}: "
                       f"{int(data[a]):#04x}{' poisoned' if poison[a] else ''}, "
                       f"expected {int(exp[a]):#04x}")
