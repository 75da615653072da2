"""Base test of the SELECT engine unit testbench (nh_select with its
importance tables and top-k selector, the scratchpad lane and the issue
port driven by the bench).

Expected keep lists come from ``ref_select``, written here from the
specification (stable sort by score descending then index ascending, the
first k, indices ascending; every candidate in warm-up or when k is at
least the candidate count), never from the design; table contents after
IMP_ADD from the reference model's FP32 addition. Stimulus classes are
counted (``cover``) and a test names the classes it must hit.
"""

import struct
from collections import Counter

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from model import nh_desc as D
from model import nh_imp_model
from sel_clock import SelClock
from sel_params import SelParams
from sel_port import SelPort
from sel_spad import SelSpad


def ref_select(scores, cand, k, warmup=False):
    """Kept indices, ascending (independent of the model's ``top_k``)."""
    idx = [i for i in range(len(cand)) if cand[i]]
    if warmup or k >= len(idx):
        return idx
    order = sorted(idx, key=lambda i: (-int(scores[i]), i))
    return sorted(order[:k])


def classify(scores, cand, k):
    """Stimulus classes of one select: ties straddling the k-th score, all
    candidates equal, two distinct values, sorted, reverse sorted, k = 1,
    k = c, k above c, pruned entries mixed in."""
    idx = [i for i in range(len(cand)) if cand[i]]
    vals = [int(scores[i]) for i in idx]
    out = set()
    if not idx:
        return out
    c = len(idx)
    if k == 1:
        out.add("k_one")
    if k == c:
        out.add("k_eq_c")
    if k > c:
        out.add("k_above_c")
    if c < len(cand):
        out.add("pruned_mixed")
    distinct = len(set(vals))
    if distinct == 1:
        out.add("all_equal")
    if distinct == 2:
        out.add("two_values")
    if vals == sorted(vals) and distinct > 2:
        out.add("sorted")
    if vals == sorted(vals, reverse=True) and distinct > 2:
        out.add("reverse_sorted")
    if k < c:
        kth = sorted(vals, reverse=True)[k - 1]
        above = sum(v > kth for v in vals)
        equal = sum(v == kth for v in vals)
        if above < k < above + equal:
            out.add("ties_straddle")
    return out


class SelBaseTest(pyuvm.uvm_test):
    """A test sets SEED, CYCLE_LIMIT, READY_PROB and writes ``body``."""

    SEED = 1
    CYCLE_LIMIT = 400_000
    READY_PROB = 0.7
    KL_SLOT_SHIFT = None  # log2 of the slot size; derived from MAX_TOKENS
    NEED_COVER = ()

    def build_phase(self):
        self.dut = cocotb.top
        self.p = SelParams.from_env()
        self.rng = np.random.default_rng(self.SEED)
        self.clocks = SelClock(self.dut)
        self.spad = SelSpad(self.dut, self.clocks, self.p.spad_bytes, self.rng,
                            self.READY_PROB)
        self.port = SelPort(self.dut, self.clocks)
        slot_bytes = D.KL_HDR_BYTES + 2 * self.p.max_tokens
        self.kl_shift = max(D.KL_SHIFT_MIN, (slot_bytes - 1).bit_length())
        self.kl_base = self.p.spad_bytes - (4 << self.kl_shift)
        self.img_bytes = D.image_bytes(self.p.max_tokens, self.p.max_heads)
        self.img_addr = 0x40
        self.vec_addr = (self.img_addr + self.img_bytes + 63) // 64 * 64
        self.errors = []
        self.checks = 0
        self.cover = Counter()
        self.job = 1
        self.tables = nh_imp_model.ImpTables(self.p.max_tokens, self.p.max_heads)

    def expect(self, cond, text):
        self.checks += 1
        if not cond:
            self.errors.append(text)
            self.logger.error(text)
        return bool(cond)

    async def run_phase(self):
        self.raise_objection()
        self.clocks.start()
        self.port.start(self.kl_base, self.kl_shift)
        self.spad.start()
        await self.clocks.reset()
        await ClockCycles(self.dut.clk, 4)
        limit = cocotb.start_soon(self.watchdog())
        await self.body()
        limit.cancel()
        missing = [c for c in self.NEED_COVER if not self.cover[c]]
        self.expect(not missing, f"stimulus classes not hit: {missing}")
        self.logger.info(f"cover: {dict(self.cover)}; {self.checks} checks")
        assert self.checks > 0, "the test made no check"
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        self.drop_objection()

    async def watchdog(self):
        await ClockCycles(self.dut.clk, self.CYCLE_LIMIT)
        raise AssertionError(f"cycle limit {self.CYCLE_LIMIT} reached")

    async def body(self):
        raise NotImplementedError

    # ------------------------------------------------------------ commands
    async def job_begin(self):
        """The command processor's JOB_BEGIN pulse: the tables are no longer
        cleared for the new job."""
        self.port.job_pulse = 1
        self.tables.job_begin()
        await ClockCycles(self.dut.clk, 3)

    async def command(self, desc, tag=None, timeout=200_000):
        """Issue one descriptor and wait for its completion; returns (status,
        issue cycle, completion cycle)."""
        tag = int(self.rng.integers(0, 16)) if tag is None else tag
        n_cpl = len(self.port.cpls)
        n_iss = len(self.port.issues)
        self.port.issue(desc, tag)
        start = self.clocks.cycle
        while len(self.port.cpls) == n_cpl:
            await FallingEdge(self.dut.clk)
            if self.clocks.cycle - start > timeout:
                raise AssertionError(f"no completion of {D.decode(desc)['op']} in {timeout} "
                                     "cycles")
        issued = self.port.issues[n_iss] if len(self.port.issues) > n_iss else None
        cycle, status = self.port.cpls[n_cpl]
        return status, issued, cycle

    async def expect_ok(self, desc, what):
        status, issued, done = await self.command(desc)
        self.expect(status == D.ST_OK, f"{what}: status {D.STATUS_NAMES.get(status, status)}")
        return done - issued if issued is not None else None

    def model_exec(self, desc):
        """The reference model's view of one table or select command (for
        the table contents and the not-pruned bits)."""
        words = D.words_of(desc)
        return nh_imp_model.execute(self.tables, words[0] & 0xFF, words, self.spad_model_read,
                                    self.spad_model_write, self.kl_base, self.kl_shift)

    def spad_model_read(self, addr, n):
        return self.spad.read_bytes(addr, n)

    def spad_model_write(self, addr, data):
        # The model's writes are not applied: the design's land in the
        # bench's scratchpad; the model keeps only the tables.
        pass

    async def clear(self, t, h, w=0):
        desc = D.imp_clear(self.job, t, h, w)
        self.model_exec(desc)
        await self.expect_ok(desc, f"IMP_CLEAR T={t} H={h} W={w}")

    async def add_scores(self, bits, first=0, src="tokens"):
        """Place FP32 bit patterns in the scratchpad and IMP_ADD them."""
        bits = np.asarray(bits, dtype=np.uint32)
        self.spad.write_bytes(self.vec_addr, bits.astype("<u4").tobytes())
        desc = D.imp_add(self.job, self.vec_addr, first, bits.size, src=src)
        self.model_exec(desc)
        await self.expect_ok(desc, f"IMP_ADD of {bits.size} {src}")

    async def load_image(self, image):
        self.spad.write_bytes(self.img_addr, image)
        desc = D.imp_load(self.job, self.img_addr)
        self.model_exec(desc)
        await self.expect_ok(desc, "IMP_LOAD")

    def slot_addr(self, slot):
        return self.kl_base + (slot << self.kl_shift)

    def read_slot(self, slot, count=None):
        addr = self.slot_addr(slot)
        n, mask = struct.unpack("<HH", self.spad.read_bytes(addr, 4))
        zero = self.spad.read_bytes(addr + 4, 4)
        n_read = n if count is None else count
        idx = list(struct.unpack(f"<{n_read}H", self.spad.read_bytes(addr + 8, 2 * n_read)))
        return n, mask, zero, idx

    async def select(self, k, slot=0, src="tokens", what="select"):
        """One SELECT against ``ref_select`` on the bench's view of the
        tables; returns the cycles from issue to completion."""
        tab = self.tables
        heads = src != "tokens"
        scores = tab.head if heads else tab.tok
        cand_bits = tab.head_np if heads else tab.tok_np
        valid = tab.h if heads else tab.t
        cand = [bool(cand_bits[i]) and i < valid for i in range(cand_bits.size)]
        warm = tab.l < tab.w
        expect = ref_select(scores, cand, k, warm)
        for c in classify(scores, cand, k):
            self.cover[c] += 1
        if warm:
            self.cover["warmup"] += 1
        # Fill the slot with a pattern so that a short or stale list shows.
        self.spad.write_bytes(self.slot_addr(slot), bytes([0xA5]) * (8 + 2 * len(cand)))
        desc = D.select(self.job, slot, k, src=src)
        self.model_exec(desc)
        cycles = await self.expect_ok(desc, f"{what} (k={k})")
        n, mask, zero, idx = self.read_slot(slot)
        exp_mask = tab.head_bits()
        self.expect((n, idx) == (len(expect), expect),
                    f"{what} (k={k}): {n} indices {idx[:12]}..., expected {len(expect)} "
                    f"{expect[:12]}...")
        self.expect(mask == exp_mask and zero == bytes(4),
                    f"{what}: HEAD_MASK {mask:#x} (expected {exp_mask:#x}), bytes 4..7 "
                    f"{zero.hex()}")
        tail = self.spad.read_bytes(self.slot_addr(slot) + 8 + 2 * n, 2)
        self.expect(tail == bytes([0xA5, 0xA5]) or n >= len(cand),
                    f"{what}: bytes past the list were written ({tail.hex()})")
        return cycles

    def random_scores(self, n, kind="uniform"):
        rng = self.rng
        if kind == "uniform":
            return rng.random(n).astype(np.float32).view(np.uint32).copy()
        if kind == "bits":
            return rng.integers(0, 0x7F800000, n).astype(np.uint32)
        if kind == "few":
            return np.array([0x3E800000, 0x3F000000, 0x3F400000, 0x3F800000],
                            np.uint32)[rng.integers(0, 4, n)]
        raise ValueError(kind)

    def image(self, t, h, w, layers, tok_np, head_np, tok, head):
        """Table image bytes (Descriptors, jobs and numerics)."""
        p = self.p
        img = bytearray(struct.pack("<HBBB3x", t, h, w, layers))
        img += struct.pack("<H6x", sum(1 << i for i in range(p.max_heads) if head_np[i]))
        img += np.packbits(np.asarray(tok_np, bool), bitorder="little").tobytes()
        img += np.asarray(head, np.uint32).astype("<u4").tobytes()
        img += np.asarray(tok, np.uint32).astype("<u4").tobytes()
        return bytes(img)
