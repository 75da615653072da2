"""DMA 3-D transfers of Nuthatch-NPU (Descriptors, jobs and numerics, section
DMA): row and plane walks, halo padding, scratchpad wrap, the burst split
rule, error responses per burst, gather and scatter over a token keep list
and planes skipped by a head mask.

``transfer`` runs one legal DMA descriptor against a memory image and a
scratchpad image (uint8 NumPy arrays) with their not-determined masks, and
returns its status and the failing burst's AxADDR.  A descriptor that reads
a keep-list slot carries it in ``f["keep"]`` (``nh_imp_model.KeepList``).
"""

from dataclasses import dataclass, field

import numpy as np

from . import nh_desc as d
from .nh_checks import NotModelled

PAGE_BYTES = 4096


@dataclass
class Burst:
    """One AXI burst of a memory row: beat-aligned AxADDR, beats, and the
    row bytes [lo, hi) it carries."""

    axaddr: int
    beats: int
    lo: int
    hi: int

    def span(self, beat_bytes):
        """Address range [AxADDR, AxADDR + beats * beat) of the burst."""
        return self.axaddr, self.axaddr + self.beats * beat_bytes


def split_row(addr, nbytes, beat_bytes, max_len, max_beats=256):
    """Bursts of one memory row under the burst split rule.

    The first burst starts at the row's first byte rounded down to a beat;
    each burst ends at the first of the row end, min(MAX_LEN + 1, the
    configuration's maximum burst length ``max_beats``) beats, or a 4 KiB
    boundary; the next starts at the next beat.
    """
    end = addr + nbytes
    cur = addr - addr % beat_bytes
    bursts = []
    while True:
        page_end = (cur // PAGE_BYTES + 1) * PAGE_BYTES
        limit = min(end, cur + min(max_len + 1, max_beats) * beat_bytes, page_end)
        beats = -(-(limit - cur) // beat_bytes)
        bursts.append(Burst(cur, beats, max(cur, addr), limit))
        if limit >= end:
            return bursts
        cur = limit


@dataclass
class DmaResult:
    """Outcome of one DMA descriptor."""

    status: int = d.ST_OK
    fault_src: int = None
    info: int = 0
    # Poisoned scratchpad words read (one entry per read, in read order).
    dbe_words: list = field(default_factory=list)


_ERR_STATUS = {
    "slverr": (d.ST_AXI_SLVERR, None),
    "decerr": (d.ST_AXI_DECERR, None),
    "timeout": (d.ST_AXI_TIMEOUT, d.FLT_DMA_TIMEOUT),
}


def planes_of(f):
    """Planes a descriptor moves: every plane, or with a head mask the
    planes whose HEAD_MASK bit is set."""
    keep = f.get("keep")
    if keep is None or keep.head_mask is None:
        return list(range(f["planes"]))
    return [z for z in range(f["planes"]) if keep.head_kept(z)]


def window_of(f, count):
    """List entries [lo, hi) that a gather or scatter moves: every entry, or
    with WINDOW the entries FIRST <= j < min(FIRST + NUM, COUNT) (empty when
    FIRST >= COUNT)."""
    if not f.get("window"):
        return 0, count
    lo = f["win_first"]
    return lo, max(lo, min(lo + f["win_num"], count))


def rows_of(f):
    """(memory row index, scratchpad row index) of every row of a plane, in
    descriptor order: (y, y) for a 3-D walk; (i_j, j) over the keep list for
    gather and scatter (rows packed densely in the scratchpad); with WINDOW
    (i_j, j - FIRST) over the window's entries."""
    keep = f.get("keep")
    if (f["gather"] or f["scatter"]) and keep is not None and keep.indices is not None:
        lo, hi = window_of(f, len(keep.indices))
        return [(int(keep.indices[j]), j - lo) for j in range(lo, hi)]
    return [(y, y) for y in range(f["rows"])]


def spad_rows(f):
    """(address, length) of every scratchpad row a DMA descriptor touches, in
    descriptor order, and for DIR 0 the data offset within each row.

    Returns a list of (address, length, data_row) where data_row is the data
    row index y or None for a pad row.
    """
    pt, pb, pl, pr = f["pad"] if f["dir"] == d.DIR_RD else (0, 0, 0, 0)
    width = pl + f["row_bytes"] + pr
    out = []
    rows = rows_of(f)
    for z in planes_of(f):
        for r in range(pt + len(rows) + pb):
            y = r - pt
            addr = f["spad"] + z * f["spad_ps"] + r * f["spad_rs"]
            out.append((addr, width, rows[y][0] if 0 <= y < len(rows) else None, z))
    return out


def footprint(f, spad_bytes):
    """Bytes a legal DMA descriptor may write: (spad ranges, mem ranges)."""
    if f["dir"] == d.DIR_WR:
        mem = [
            (f["mem"] + z * f["mem_ps"] + y * f["mem_rs"], f["row_bytes"])
            for z in planes_of(f)
            for y, _ in rows_of(f)
        ]
        return [], mem
    if f["dir"] == d.DIR_S2S:
        return [(f["spad"] + z * f["spad_ps"] + y * f["spad_rs"], f["row_bytes"])
                for z in planes_of(f) for y, _ in rows_of(f)], []
    return [(addr, width) for addr, width, _, _ in spad_rows(f)], []


class _Spad:
    """Scratchpad image and its not-determined mask; byte addresses wrap
    modulo the scratchpad size."""

    def __init__(self, array, undet, poison=None):
        self.array = array
        self.undet = undet
        self.size = array.size
        self.poison = poison

    def _index(self, addr, length):
        return (addr + np.arange(length, dtype=np.int64)) % self.size

    def read(self, addr, length):
        index = self._index(addr, length)
        return self.array[index], self.undet[index]

    def write(self, addr, data, undet):
        index = self._index(addr, len(data))
        self.array[index] = data
        self.undet[index] = undet
        if self.poison is not None:
            self.poison.write(index)

    def mark(self, addr, length):
        index = self._index(addr, length)
        if self.poison is not None and self.poison.touches(index):
            raise NotModelled("a write the model does not perform (after a failed burst) "
                              "touches an armed or poisoned scratchpad word")
        self.undet[index] = True


def direction_is_s2s(f):
    return f["dir"] == d.DIR_S2S


def store_beats(burst, dst, src, data, undet, mem, mem_undet, beat_bytes, sp, result):
    """The beats of one DIR 1 burst with poisoned words in the scratchpad: a
    beat that takes a byte of a poisoned word leaves memory as it is, the
    others are written; every poisoned word a beat reads is appended to
    ``result.dbe_words``. Returns True when a beat was poisoned."""
    poisoned = False
    for beat_lo in range(burst.axaddr, burst.axaddr + burst.beats * beat_bytes, beat_bytes):
        lo = max(beat_lo, burst.lo)
        hi = min(beat_lo + beat_bytes, burst.hi)
        if hi <= lo:
            continue
        hit = sp.poison.hits(sp._index(src + lo - dst, hi - lo))
        if hit:
            poisoned = True
            for word in hit:
                sp.poison.read(word)
                result.dbe_words.append(word)
            continue
        mem[lo:hi] = data[lo - dst:hi - dst]
        mem_undet[lo:hi] = undet[lo - dst:hi - dst]
    return poisoned


def transfer(f, mem, mem_undet, spad, spad_undet, beat_bytes, error_of, max_beats=256,
             poison=None):
    """Run one legal DMA descriptor ``f`` (decoded fields).

    ``mem``, ``spad``: uint8 NumPy arrays, changed in place; ``mem_undet``,
    ``spad_undet``: boolean arrays of the same sizes marking bytes whose
    content is not determined, updated as data moves (a copied byte carries
    its mark, a pad byte is determined).  ``error_of(lo, hi, is_write)``
    returns None or the error kind ('slverr', 'decerr', 'timeout') of a
    burst spanning [lo, hi).  A failing read burst writes none of its data.
    Bursts after the first failing one are not performed by the model: their
    destination bytes, and every pad byte of the descriptor, are marked not
    determined, and so are the bytes of a failing write burst.

    ``poison`` (``nh_ecc.SpadPoison`` or None): scratchpad writes apply the
    armed injection; a DIR 1 beat that takes a byte of a poisoned word is
    sent with WSTRB zero (memory keeps its bytes), each poisoned word it
    reads is one entry of ``dbe_words``, and the first failing burst in
    burst order, poisoned or with an error response, gives the status
    (POISON) and info (its AxADDR); the bursts after a poisoned one are
    performed.
    """
    result = DmaResult()
    sp = _Spad(spad, spad_undet, poison)
    if poison is not None and poison.active and direction_is_s2s(f):
        raise NotModelled("a scratchpad-to-scratchpad DMA with an armed injection or a "
                          "poisoned word")
    direction = f["dir"]
    failed = False

    def fail(burst, kind, is_write):
        status, src = _ERR_STATUS[kind]
        result.status = status
        result.fault_src = src if src is not None else (d.FLT_DMA_WR if is_write else d.FLT_DMA_RD)
        result.info = burst.axaddr

    if direction == d.DIR_S2S:
        for z in planes_of(f):
            for y, _ in rows_of(f):
                src = f["mem"] + z * f["mem_ps"] + y * f["mem_rs"]
                dst = f["spad"] + z * f["spad_ps"] + y * f["spad_rs"]
                sp.write(dst, *sp.read(src, f["row_bytes"]))
        return result

    if direction == d.DIR_WR:
        for z in planes_of(f):
            for y, j in rows_of(f):
                src = f["spad"] + z * f["spad_ps"] + j * f["spad_rs"]
                dst = f["mem"] + z * f["mem_ps"] + y * f["mem_rs"]
                data, undet = sp.read(src, f["row_bytes"])
                for burst in split_row(dst, f["row_bytes"], beat_bytes, f["max_len"], max_beats):
                    if failed:
                        if poison is not None and poison.hits(
                                sp._index(src + burst.lo - dst, burst.hi - burst.lo)):
                            raise NotModelled("a poisoned word in a DMA store after a burst "
                                              "with an error response")
                        mem_undet[burst.lo:burst.hi] = True
                        continue
                    kind = error_of(*burst.span(beat_bytes), True)
                    if kind is not None and poison is not None and poison.hits(
                            sp._index(src + burst.lo - dst, burst.hi - burst.lo)):
                        raise NotModelled("a poisoned word in a DMA store burst with an "
                                          "error response")
                    if kind is not None:
                        # A write answered with an error may or may not have
                        # updated memory.
                        fail(burst, kind, True)
                        failed = True
                        mem_undet[burst.lo:burst.hi] = True
                        continue
                    off = burst.lo - dst
                    length = burst.hi - burst.lo
                    if poison is None or not poison.poisoned:
                        mem[burst.lo:burst.hi] = data[off:off + length]
                        mem_undet[burst.lo:burst.hi] = undet[off:off + length]
                        continue
                    poisoned = store_beats(burst, dst, src, data, undet, mem, mem_undet,
                                           beat_bytes, sp, result)
                    if poisoned and result.status == d.ST_OK:
                        result.status = d.ST_POISON
                        result.fault_src = d.FLT_POISON
                        result.info = burst.axaddr
        return result

    # DIR_RD: memory to scratchpad with halo padding.
    pt, pb, pl, pr = f["pad"]
    pad_byte = f["pad_byte"]
    rows = spad_rows(f)

    def pad(addr, length):
        sp.write(addr, np.full(length, pad_byte, dtype=np.uint8), False)

    for addr, width, y, z in rows:
        if y is None:
            pad(addr, width)
            continue
        if pl:
            pad(addr, pl)
        if pr:
            pad(addr + pl + f["row_bytes"], pr)
        src = f["mem"] + z * f["mem_ps"] + y * f["mem_rs"]
        dst = addr + pl
        for burst in split_row(src, f["row_bytes"], beat_bytes, f["max_len"], max_beats):
            off = burst.lo - src
            length = burst.hi - burst.lo
            if failed:
                sp.mark(dst + off, length)
                continue
            kind = error_of(*burst.span(beat_bytes), False)
            if kind is not None:
                fail(burst, kind, False)
                failed = True
                continue
            sp.write(dst + off, mem[burst.lo:burst.hi], mem_undet[burst.lo:burst.hi])
    if failed and (pt or pb or pl or pr):
        # The order of pad writes relative to the bursts is not specified.
        for addr, width, y, _ in rows:
            if y is None:
                sp.mark(addr, width)
            else:
                if pl:
                    sp.mark(addr, pl)
                if pr:
                    sp.mark(addr + pl + f["row_bytes"], pr)
    return result
