"""SELECT-class commands of Nuthatch-NPU: importance tables and top-k
selection (Descriptors, jobs and numerics, sections "SELECT-class
commands", "Keep-list slots" and "Floating-point conventions").

``ImpTables`` holds the state of the importance tables; ``execute`` runs
one SELECT, IMP_CLEAR, IMP_STORE, IMP_LOAD or IMP_ADD descriptor against it
and a scratchpad image and returns the command status.  ``fp32_add`` is the
block's FP32 addition (round to nearest even, inputs with a zero exponent
field taken as zero, results below 2^-126 flushed to zero, canonical NaN).
``top_k`` is the selection rule, written as a stable sort so that it does
not share an algorithm with the selector's quick-select.  ``mass_select``
is the probability-mass selection (MASS set): key, mass, bins, ``S``,
``T``, ``b*`` and ``n*`` as the specification defines them, written with
NumPy histograms over exact integers; its kept set is the first
``min(n*, K)`` candidates of the same order, taken by ``top_k``.
"""

import struct
from dataclasses import dataclass

import numpy as np

from . import nh_desc as d

CANON_NAN = 0x7FC00000
_EXP_MASK = 0x7F800000
_SIGN = 0x80000000
_MIN_NORMAL_BITS = 0x00800000
SELECT_OPS = (d.OP_SELECT, d.OP_IMP_CLEAR, d.OP_IMP_STORE, d.OP_IMP_LOAD, d.OP_IMP_ADD)

# Image layout (Descriptors, jobs and numerics, "SELECT-class commands").
IMG_HDR = 16


def _daz(bits):
    """Inputs with a zero exponent field become zero of their sign."""
    bits = np.asarray(bits, dtype=np.uint32)
    return np.where((bits & _EXP_MASK) == 0, bits & _SIGN, bits).astype(np.uint32)


def fp32_add(a_bits, b_bits):
    """fl(a + b) of FP32 bit patterns (uint32 arrays or scalars) under the
    block's conventions; returns uint32 bit patterns.

    NumPy's float32 addition is IEEE 754 binary32 with round to nearest
    even.  A sum of two FP32 values below 2^-126 in magnitude is exact (both
    are multiples of 2^-149), so flushing the IEEE result is the same as
    flushing the rounded exact result.
    """
    a = _daz(a_bits)
    b = _daz(b_bits)
    with np.errstate(all="ignore"):
        s = (a.view(np.float32) + b.view(np.float32)).astype(np.float32)
    bits = s.view(np.uint32).copy()
    nan = np.isnan(s)
    tiny = ((bits & _EXP_MASK) == 0) & ~nan
    bits = np.where(tiny, bits & _SIGN, bits)
    bits = np.where(nan, CANON_NAN, bits)
    return bits.astype(np.uint32)


def f32_bits(values):
    """FP32 bit patterns of Python or NumPy floats."""
    return np.asarray(values, dtype=np.float32).view(np.uint32).copy()


def top_k(scores, candidates, k):
    """Indices kept by a select, ascending.

    ``scores``: uint32 bit patterns; ``candidates``: boolean mask.  Scores
    compare as unsigned 32-bit integers; the first ``k`` candidates in the
    order (score descending, index ascending) are kept, every candidate when
    ``k`` is at least their number.
    """
    idx = np.flatnonzero(candidates)
    if k >= idx.size:
        return idx
    # Stable sort of the negated key keeps ascending indices among ties.
    key = -np.asarray(scores, dtype=np.int64)[idx]
    order = np.argsort(key, kind="stable")
    return np.sort(idx[order[:k]])


def is_special(bits):
    """Scores without mass in a probability-mass selection: sign bit set
    (negative values, -0) or exponent field 255 (infinities, NaN)."""
    bits = np.asarray(bits, dtype=np.uint32)
    return ((bits & _SIGN) != 0) | ((bits & _EXP_MASK) == _EXP_MASK)


def mass_key(bits):
    """Key of a finite non-negative score: bits 30:21 (the exponent and the
    top two fraction bits)."""
    hi, lo = d.MASS_KEY
    return (np.asarray(bits, dtype=np.uint32).astype(np.int64) >> lo) & ((1 << (hi - lo + 1)) - 1)


def mass_of(bits, k_max):
    """Mass of finite non-negative scores relative to the largest key
    ``k_max``: the significand (implicit one when the exponent is nonzero)
    shifted right by ``max(E_max, 1) - max(e, 1)``."""
    bits = np.asarray(bits, dtype=np.uint32).astype(np.int64)
    e = (bits >> 23) & 0xFF
    f = bits & 0x7FFFFF
    sig_w = d.MASS_SIG_W
    m = np.where(e > 0, f | (1 << (sig_w - 1)), f)
    shift = max(int(k_max) >> (d.MASS_KEY_W - 8), 1) - np.maximum(e, 1)
    if np.any(shift < 0):
        raise ValueError("a score above the largest key")
    return np.where(shift >= sig_w, 0, m >> np.minimum(shift, 62))


@dataclass
class MassTrace:
    """The quantities of one probability-mass selection (for tests and
    logs): specials, largest key, bin counts and masses, S, T, b*, n*."""

    n_sp: int
    k_max: int
    counts: object
    masses: object
    s: int
    t: int
    b_star: int
    n_star: int
    kept: int


def mass_trace(scores, candidates, k, p, nb=None):
    """Probability-mass selection over ``scores`` (uint32 bit patterns) and
    the boolean ``candidates``, cap ``k`` (1..65535) and fraction ``p``
    (1..65536): returns the MassTrace (warm-up is the caller's)."""
    nb = d.MASS_BINS if nb is None else nb
    x = np.asarray(scores, dtype=np.uint32)[np.flatnonzero(candidates)]
    special = is_special(x)
    n_sp = int(special.sum())
    fin = x[~special]
    keys = mass_key(fin)
    k_max = int(keys.max()) if fin.size else 0
    bins = np.minimum(k_max - keys, nb - 1)
    masses = mass_of(fin, k_max)
    counts = np.bincount(bins, minlength=nb).astype(np.int64)
    # Exact integer sums: Python ints, no float accumulation.
    bin_mass = [0] * nb
    for b, m in zip(bins.tolist(), masses.tolist()):
        bin_mass[b] += int(m)
    s = sum(bin_mass)
    t = -((-int(p) * s) >> 16)  # ceil(P * S / 65536)
    cum = 0
    b_star = 0
    if s > 0:
        for b in range(nb):
            cum += bin_mass[b]
            if cum >= t:
                b_star = b
                break
    n_star = n_sp + int(counts[:b_star + 1].sum())
    return MassTrace(n_sp, k_max, counts, bin_mass, s, t, b_star, n_star, min(n_star, int(k)))


def mass_select(scores, candidates, k, p, nb=None):
    """Indices kept by a probability-mass selection (ascending): the first
    ``min(n*, k)`` candidates in the order (score descending as unsigned
    bit patterns, index ascending)."""
    trace = mass_trace(scores, candidates, k, p, nb)
    return top_k(scores, candidates, trace.kept)


@dataclass
class SelectResult:
    """Outcome of a SELECT-class command: status, and for a DESC_ERR the
    fault source (the SELECT engine's DESC event, whose info the
    specification leaves open)."""

    status: int = d.ST_OK


class ImpTables:
    """Importance tables: FP32 token and head scores (bit patterns),
    not-pruned bits, counts T and H, warm-up W, layers L, and whether an
    IMP_CLEAR or IMP_LOAD of the running job has completed."""

    def __init__(self, max_tokens, max_heads):
        self.max_tokens = max_tokens
        self.max_heads = max_heads
        self.tok = np.zeros(max_tokens, dtype=np.uint32)
        self.head = np.zeros(max_heads, dtype=np.uint32)
        self.tok_np = np.zeros(max_tokens, dtype=bool)
        self.head_np = np.zeros(max_heads, dtype=bool)
        self.t = 0
        self.h = 0
        self.w = 0
        self.l = 0  # noqa: E741 - the specification's name
        self.cleared = False

    @property
    def image_bytes(self):
        return IMG_HDR + self.max_tokens // 8 + 4 * self.max_heads + 4 * self.max_tokens

    def job_begin(self):
        """JOB_BEGIN marks the tables not cleared; their contents stay."""
        self.cleared = False

    def clear(self, t, h, w):
        self.tok[:] = 0
        self.head[:] = 0
        self.tok_np[:] = np.arange(self.max_tokens) < t
        self.head_np[:] = np.arange(self.max_heads) < h
        self.t, self.h, self.w, self.l = t, h, w, 0
        self.cleared = True

    def head_bits(self):
        return int(sum(1 << i for i in np.flatnonzero(self.head_np)))

    def image(self):
        """The table image as IMP_STORE writes it."""
        out = bytearray(struct.pack("<HBBB3x", self.t, self.h, self.w, self.l))
        out += struct.pack("<H6x", self.head_bits())
        out += np.packbits(self.tok_np, bitorder="little").tobytes()
        out += self.head.astype("<u4").tobytes()
        out += self.tok.astype("<u4").tobytes()
        return bytes(out)

    def load(self, data):
        """IMP_LOAD of an image; False (tables unchanged) for a bad count."""
        t, h, w, l_count = struct.unpack_from("<HBBB", data, 0)
        if not (1 <= t <= self.max_tokens and 1 <= h <= self.max_heads):
            return False
        head_bits = struct.unpack_from("<H", data, 8)[0]
        off = IMG_HDR
        tok_bits = np.frombuffer(data, dtype=np.uint8, count=self.max_tokens // 8, offset=off)
        off += self.max_tokens // 8
        head = np.frombuffer(data, dtype="<u4", count=self.max_heads, offset=off)
        off += 4 * self.max_heads
        tok = np.frombuffer(data, dtype="<u4", count=self.max_tokens, offset=off)
        self.t, self.h, self.w, self.l = t, h, w, l_count
        # Not-pruned bits at or above the counts load as zero: a candidate
        # has an index below the count (importance tables page).
        self.head_np[:] = [(head_bits >> i) & 1 == 1 and i < h for i in range(self.max_heads)]
        self.tok_np[:] = (np.unpackbits(tok_bits, bitorder="little").astype(bool)
                          & (np.arange(self.max_tokens) < t))
        self.head[:] = head
        self.tok[:] = tok
        self.cleared = True
        return True

    def add(self, src, first, values):
        """Updates s[first + j] = fl(s[first + j] + values[j])."""
        table = self.head if src else self.tok
        sl = slice(first, first + len(values))
        table[sl] = fp32_add(table[sl], values)

    def select(self, src, k, p=None):
        """A select (top-k, or probability-mass with fraction ``p`` and cap
        ``k`` when ``p`` is given): returns the kept indices (ascending) and
        updates the not-pruned bits."""
        if src:
            scores, np_bits, valid = self.head, self.head_np, self.h
        else:
            scores, np_bits, valid = self.tok, self.tok_np, self.t
        cand = np_bits & (np.arange(np_bits.size) < valid)  # the bits imply it
        if self.l < self.w:
            return np.flatnonzero(cand)
        kept = top_k(scores, cand, k) if p is None else mass_select(scores, cand, k, p)
        new = np.zeros_like(np_bits)
        new[kept] = True
        np_bits[:] = new
        return kept


# ---------------------------------------------------------------- commands
def _field(words, rng, word):
    return d.get_field(words, word, rng)


def _mask(rng):
    lo, width = d.field_bits(rng)
    return ((1 << width) - 1) << lo


def _reserved_ok(words, used):
    """``used``: {word: mask of defined bits}; every other body bit (w2..w15)
    and the KL_TOKENS / KL_HEADS bits must be zero."""
    for word in range(2, d.DESC_WORDS):
        if words[word] & ~used.get(word, 0) & 0xFFFFFFFF:
            return False
    return True


def slot_addr(kl_base, kl_shift, slot):
    return kl_base + (slot << kl_shift)


def write_slot(spad_write, addr, indices, head_mask):
    """SELECT's slot image: COUNT, HEAD_MASK, 4 zero bytes, the indices."""
    idx = np.asarray(indices, dtype="<u2")
    data = struct.pack("<HH4x", idx.size, head_mask & 0xFFFF) + idx.tobytes()
    spad_write(addr, data)


def execute(tables, opcode, words, spad_read, spad_write, kl_base, kl_shift):
    """Run one SELECT-class descriptor (its header already checked by the
    command processor).  ``spad_read(addr, n)`` and ``spad_write(addr,
    data)`` access the scratchpad (addresses wrap).  Returns the status."""
    kl_en = d.get_field(words, 1, d.HDR_KL_EN)
    kl_tok = d.get_field(words, 1, d.HDR_KL_TOKENS)
    kl_heads = d.get_field(words, 1, d.HDR_KL_HEADS)
    if kl_tok or kl_heads:
        return d.ST_DESC_ERR  # the SELECT engine reads no slot
    if kl_en and opcode != d.OP_SELECT:
        return d.ST_DESC_ERR  # the table commands name no slot (top-k selector page)
    if opcode == d.OP_IMP_CLEAR:
        used = {d.IMPC_WORD: _mask(d.IMPC_TOKENS) | _mask(d.IMPC_HEADS) | _mask(d.IMPC_WARMUP)}
        t = _field(words, d.IMPC_TOKENS, d.IMPC_WORD)
        h = _field(words, d.IMPC_HEADS, d.IMPC_WORD)
        w = _field(words, d.IMPC_WARMUP, d.IMPC_WORD)
        if not _reserved_ok(words, used):
            return d.ST_DESC_ERR
        if not (1 <= t <= tables.max_tokens and 1 <= h <= tables.max_heads):
            return d.ST_DESC_ERR
        tables.clear(t, h, w)
        return d.ST_OK
    if opcode in (d.OP_IMP_STORE, d.OP_IMP_LOAD):
        addr = words[d.IMP_ADDR_WORD]
        if not _reserved_ok(words, {d.IMP_ADDR_WORD: 0xFFFFFFFF}) or addr % 8:
            return d.ST_DESC_ERR
        if opcode == d.OP_IMP_STORE:
            if not tables.cleared:
                return d.ST_DESC_ERR
            spad_write(addr, tables.image())
            return d.ST_OK
        if not tables.load(spad_read(addr, tables.image_bytes)):
            return d.ST_DESC_ERR
        return d.ST_OK
    if opcode == d.OP_IMP_ADD:
        used = {d.SEL_WORD: _mask(d.SEL_SRC), d.IMP_ADDR_WORD: 0xFFFFFFFF,
                d.IMPA_WORD: _mask(d.IMPA_FIRST) | _mask(d.IMPA_COUNT)}
        src = _field(words, d.SEL_SRC, d.SEL_WORD)
        addr = words[d.IMP_ADDR_WORD]
        first = _field(words, d.IMPA_FIRST, d.IMPA_WORD)
        count = _field(words, d.IMPA_COUNT, d.IMPA_WORD)
        size = tables.max_heads if src else tables.max_tokens
        if not _reserved_ok(words, used) or addr % 4 or count == 0 or first + count > size:
            return d.ST_DESC_ERR
        if not tables.cleared:
            return d.ST_DESC_ERR
        values = np.frombuffer(spad_read(addr, 4 * count), dtype="<u4").astype(np.uint32)
        tables.add(src, first, values)
        return d.ST_OK
    if opcode == d.OP_SELECT:
        used = {d.SEL_WORD: _mask(d.SEL_K) | _mask(d.SEL_SRC) | _mask(d.SEL_MASS)}
        k = _field(words, d.SEL_K, d.SEL_WORD)
        src = _field(words, d.SEL_SRC, d.SEL_WORD)
        mass = _field(words, d.SEL_MASS, d.SEL_WORD)
        p = None
        if mass:
            # w3: P in bits 16:0, 1..65536; bits 31:17 are reserved (and
            # with MASS clear the whole word is).
            used[d.SEL_P_WORD] = _mask(d.SEL_P)
            p = _field(words, d.SEL_P, d.SEL_P_WORD)
            if not 1 <= p <= d.SEL_P_ONE:
                return d.ST_DESC_ERR
        if not _reserved_ok(words, used) or k == 0 or not kl_en:
            return d.ST_DESC_ERR
        if not tables.cleared:
            return d.ST_DESC_ERR
        kept = tables.select(src, k, p)
        slot = d.get_field(words, 1, d.HDR_KL_SLOT)
        write_slot(spad_write, slot_addr(kl_base, kl_shift, slot), kept, tables.head_bits())
        return d.ST_OK
    raise ValueError(f"opcode {opcode:#x} is not a SELECT-class opcode")


# ---------------------------------------------------------------- slot readers
@dataclass
class KeepList:
    """What a reader takes from a keep-list slot: the token indices (None
    without KL_TOKENS) and the head mask (None without KL_HEADS)."""

    indices: object = None
    head_mask: object = None

    def head_kept(self, h):
        return self.head_mask is None or h >= 16 or bool(self.head_mask >> h & 1)


def read_slot(spad_read, addr, bound, tokens, heads):
    """Read a slot for a reader: (status, KeepList).  The token list is
    checked (COUNT at most ``bound``, indices strictly ascending); a bad
    list is DESC_ERR."""
    count, head_mask = struct.unpack("<HH", spad_read(addr, 4))
    keep = KeepList()
    if heads:
        keep.head_mask = head_mask
    if tokens:
        if count > bound:
            return d.ST_DESC_ERR, keep
        idx = np.frombuffer(spad_read(addr + d.KL_HDR_BYTES, 2 * count), dtype="<u2")
        idx = idx.astype(np.int64)
        if idx.size > 1 and not np.all(np.diff(idx) > 0):
            return d.ST_DESC_ERR, keep
        keep.indices = idx
    return d.ST_OK, keep
