"""Self-tests of the model's probability-mass SELECT (MASS set) (pytest).

The reference here is a second formulation of the definitions of
Descriptors, jobs and numerics ("SELECT-class commands"), written with
exact rationals and plain Python: a score's value as a Fraction, its key
as the quarter-octave that holds the value, its mass as the value in units
of ``2^(E' - 150)`` truncated, the candidates sorted in the order and the
bins' masses summed cumulatively; the kept set is a prefix of the sorted
candidates. The model's own functions (``mass_trace``, ``mass_select``)
are not used to compute any expectation. The worked example of the
specification is checked with its stated figures.
"""

import math
import struct
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import nh_desc as d  # noqa: E402
from model import nh_imp_model as imp  # noqa: E402
from model import nh_model  # noqa: E402

RING_BASE = 0x0010_0000
REC_BASE = 0x0020_0000
KL_BASE = 0x3000
KL_SHIFT = 9
IMG = 0x1000
NB = 64
ONE = 65536

# ---------------------------------------------------------------------------
# Reference: the definitions over exact rationals
# ---------------------------------------------------------------------------


def _special(bits):
    return bits >> 31 == 1 or (bits >> 23) & 0xFF == 0xFF


def _value(bits):
    """Exact value of a finite non-negative FP32 pattern."""
    e = (bits >> 23) & 0xFF
    f = bits & 0x7FFFFF
    if e == 0:
        return Fraction(f, 1 << 149)
    return Fraction((1 << 23) + f) * Fraction(2) ** (e - 150)


def _key(v):
    """Key of a value: 4 * (exponent field) + the quarter of the octave,
    found from the value itself (the exponent field is the octave
    ``2^(e-127) <= v < 2^(e-126)`` of a normal value, 0 below ``2^-126``,
    where the quarters are steps of ``2^-128``)."""
    if v < Fraction(1, 1 << 126):
        return math.floor(v * (1 << 128))
    e = 1
    while Fraction(2) ** (e - 126) <= v:
        e += 1
    base = Fraction(2) ** (e - 127)
    return 4 * e + math.floor(4 * (v / base - 1))


def ref_mass(scores, cand, k, p, nb=NB):
    """(kept indices ascending, dict of S, T, b*, n*) of a mass select."""
    idx = [i for i in range(len(scores)) if cand[i]]
    order = sorted(idx, key=lambda i: (-int(scores[i]), i))
    specials = [i for i in order if _special(int(scores[i]))]
    finite = [i for i in order if not _special(int(scores[i]))]
    values = {i: _value(int(scores[i])) for i in finite}
    keys = {i: _key(values[i]) for i in finite}
    k_max = max(keys.values(), default=0)
    e_top = max(k_max // 4, 1)
    unit = Fraction(2) ** (e_top - 150)
    mass = {i: math.floor(values[i] / unit) for i in finite}
    binof = {i: min(k_max - keys[i], nb - 1) for i in finite}
    s = sum(mass.values())
    t = math.ceil(Fraction(p * s, ONE))
    b_star = 0
    if s:
        b_star = min(b for b in range(nb)
                     if sum(mass[i] for i in finite if binof[i] <= b) >= t)
    n_star = len(specials) + sum(1 for i in finite if binof[i] <= b_star)
    kept = sorted(order[:min(n_star, k)])
    if n_star <= k:
        # The kept set is the value threshold: every special candidate and
        # every finite one of a bin at or above b*.
        assert kept == sorted(specials + [i for i in finite if binof[i] <= b_star])
    return kept, dict(s=s, t=t, b_star=b_star, n_star=n_star)


def u32(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32).copy()


def check(scores, cand, k, p):
    scores = np.asarray(scores, dtype=np.uint32)
    cand = np.asarray(cand, dtype=bool)
    want, fig = ref_mass(scores.tolist(), cand.tolist(), k, p)
    tr = imp.mass_trace(scores, cand, k, p)
    got = imp.mass_select(scores, cand, k, p).tolist()
    assert (tr.s, tr.t, tr.b_star, tr.n_star) == (fig["s"], fig["t"], fig["b_star"],
                                                  fig["n_star"])
    assert got == want
    return got, fig


# ---------------------------------------------------------------------------
# Reference self-checks and hand-worked cases
# ---------------------------------------------------------------------------


def test_reference_key_matches_bit_fields():
    """The value-based key equals bits 30:21 of the pattern (the reference
    rests on it), over edges and random patterns."""
    rng = np.random.default_rng(5)
    pats = [0, 1, 0x1FFFFF, 0x200000, 0x7FFFFF, 0x800000, 0x3F800000, 0x3FDFFFFF, 0x3FE00000,
            0x7F7FFFFF] + rng.integers(0, 0x7F800000, 300).tolist()
    for x in pats:
        assert _key(_value(x)) == x >> 21, hex(x)


def test_specification_example():
    """Descriptors, jobs and numerics, the MASS example: P = 0.75, K = 5."""
    scores = [0x40800000, 0x40400000, 0x3F800000, 0x3F000000, 0]
    cand = [True] * 5
    tr = imp.mass_trace(np.array(scores, np.uint32), np.array(cand), 5, 49152)
    assert tr.k_max == 516
    assert imp.mass_key(np.array(scores, np.uint32)).tolist() == [516, 514, 508, 504, 0]
    assert imp.mass_of(np.array(scores, np.uint32), 516).tolist() == [
        8388608, 6291456, 2097152, 1048576, 0]
    assert (tr.s, tr.t, tr.b_star, tr.n_star) == (17825792, 13369344, 2, 2)
    assert [b for b in range(NB) if tr.counts[b]] == [0, 2, 8, 12, 63]
    got, fig = check(scores, cand, 5, 49152)
    assert got == [0, 1] and fig["n_star"] == 2
    got, _ = check(scores, cand, 1, 49152)
    assert got == [0]


def test_hand_worked_small():
    """Scores 2.0, 1.0, 1.0, 0.25 (indices 0..3) plus a zero, P = 1/2:
    E_max 128, masses 2^23, 2^22, 2^22, 2^20, S = 2^24 + 2^20, T = 2^23 +
    2^19: bin 0 (2.0) holds 2^23 < T, bin 4 (the two 1.0) brings 2^24 >= T,
    so b* = 4, n* = 3, kept 0, 1, 2."""
    scores = u32([2.0, 1.0, 1.0, 0.25, 0.0])
    got, fig = check(scores, [True] * 5, 100, 32768)
    assert fig["s"] == (1 << 24) + (1 << 20) and fig["t"] == (1 << 23) + (1 << 19)
    assert (fig["b_star"], fig["n_star"]) == (4, 3)
    assert got == [0, 1, 2]
    # The cap cuts the tied pair: the lower index wins.
    assert check(scores, [True] * 5, 2, 32768)[0] == [0, 1]


def test_all_zero_scores():
    """S = 0, T = 0, b* = 0 and every zero is in bin 0: all kept, capped."""
    z = np.zeros(20, np.uint32)
    got, fig = check(z, [True] * 20, 65535, 1)
    assert got == list(range(20)) and (fig["s"], fig["t"], fig["b_star"]) == (0, 0, 0)
    assert check(z, [True] * 20, 7, ONE)[0] == list(range(7))
    cand = [i % 3 != 0 for i in range(20)]
    assert check(z, cand, 5, 30000)[0] == [1, 2, 4, 5, 7]


def test_all_equal_scores():
    v = u32(np.full(33, 0.7))
    for p in (1, 12345, ONE):
        assert check(v, [True] * 33, 65535, p)[0] == list(range(33))
        assert check(v, [True] * 33, 10, p)[0] == list(range(10))


def test_special_scores():
    """Negative values, -0, infinities and NaN rank first, have no mass and
    are always counted as kept; the cap takes them in the order."""
    pats = [0x3F800000, 0xBF800000, 0x7F800000, 0x40000000, 0x7FC00000, 0x80000000,
            0x00000000, 0xFF800000, 0x3E800000]
    # Finite: 1.0, 2.0, 0, 0.25; P small: only bin 0 (2.0) among them.
    got, fig = check(pats, [True] * 9, 65535, 1)
    assert fig["n_star"] == 5 + 1 and got == [1, 2, 3, 4, 5, 7]
    # Cap below the special count: the first three in the order are
    # 0xFF800000 (-inf), 0xBF800000 (-1.0), 0x80000000 (-0).
    assert check(pats, [True] * 9, 3, ONE)[0] == [1, 5, 7]
    # Only specials: S = 0, n* = their number.
    only = [0x80000000, 0x7F800000, 0xC0000000]
    got, fig = check(only, [True] * 3, 65535, 40000)
    assert got == [0, 1, 2] and fig["n_star"] == 3


def test_p_one_drops_zero_mass():
    """P = 65536: T = S, so b* is the last bin with mass; candidates of
    later bins whose mass truncates to zero (a zero, 2^-30 against 1.0, both
    in bin 63 when no score of bin 63 has mass) are dropped."""
    scores = u32([1.0, 2.0 ** -30, 0.0, 0.5])
    got, fig = check(scores, [True] * 4, 65535, ONE)
    assert got == [0, 3] and fig["t"] == fig["s"]
    # 2^-14 (bin 56, mass 2^9) is kept, the zero (bin 63) is not.
    scores = u32([1.0, 2.0 ** -14, 0.0])
    got, fig = check(scores, [True] * 3, 65535, ONE)
    assert got == [0, 1] and fig["s"] == (1 << 23) + (1 << 9)
    # 2^-23 of 1.0 has a mass of 1 but is 88 keys below: in bin 63 with the
    # zero, so both are kept (b* = 63).
    scores = u32([1.0, 2.0 ** -23, 0.0])
    got, fig = check(scores, [True] * 3, 65535, ONE)
    assert got == [0, 1, 2] and fig["s"] == (1 << 23) + 1 and fig["b_star"] == 63


def test_cap_below_n_star():
    rng = np.random.default_rng(7)
    scores = u32(np.where(rng.random(200) < 0.5, 1.0, 3.0))
    n3 = int((scores == u32([3.0])[0]).sum())
    got, fig = check(scores, [True] * 200, 65535, ONE)
    assert len(got) == 200 and fig["n_star"] == 200
    got, fig = check(scores, [True] * 200, n3 + 5, ONE)
    assert len(got) == n3 + 5 and fig["n_star"] == 200


def test_bin_edges_and_small_k_max():
    """A score exactly 62 keys below the largest is in bin 62, 63 and more
    below in bin 63; with K_max below 63 a zero is in bin K_max."""
    top = 0x3F800000
    s62 = top - (62 << 21)
    s63 = top - (63 << 21)
    tr = imp.mass_trace(np.array([top, s62, s63, s63 - (5 << 21), 0], np.uint32),
                        np.ones(5, bool), 9, ONE)
    assert tr.counts[0] == 1 and tr.counts[62] == 1 and tr.counts[63] == 3
    small = 7 << 23  # 2^-120: key 28
    tr = imp.mass_trace(np.array([small, 0, 0], np.uint32), np.ones(3, bool), 9, ONE)
    assert tr.k_max == 28 and tr.counts[28] == 2
    # P small: b* = 0, the zeros (bin 28) dropped.
    assert check([small, 0, 0], [True] * 3, 9, 1)[0] == [0]


def test_subnormal_scores():
    """Subnormals (zero exponent, loaded by IMP_LOAD) have no implicit one;
    E' = max(E_max, 1): a subnormal largest score and mixes with the
    smallest normals."""
    scores = [0x00400000, 0x00200000, 0x00000001, 0]
    check(scores, [True] * 4, 9, ONE)
    check(scores, [True] * 4, 9, 20000)
    scores = [0x00800000, 0x00FFFFFF, 0x007FFFFF, 0x00000003, 0x01000000]
    for p in (1, 30000, 60000, ONE):
        check(scores, [True] * 5, 9, p)
    assert imp.mass_of(np.array([0x007FFFFF, 0x00800000], np.uint32), 4).tolist() == [
        0x7FFFFF, 0x800000]


def test_target_rounds_up():
    """T = ceil(P * S / 65536): with P = 1 any S > 0 gives T >= 1, so only
    bin 0 is taken; a product with zero low bits is not rounded."""
    scores = u32([1.0, 0.9, 0.8])
    got, fig = check(scores, [True] * 3, 9, 1)
    assert fig["t"] == -(-fig["s"] // ONE) and got == [0]
    scores = u32([1.0, 1.0])
    got, fig = check(scores, [True] * 2, 9, 32768)
    assert fig["t"] == 1 << 23 and got == [0, 1]


@pytest.mark.parametrize("kind", ["uniform", "exponential", "ties", "zeros", "special",
                                  "bits", "narrow", "subnormal"])
def test_random_against_reference(kind):
    rng = np.random.default_rng(abs(hash(kind)) % 10000)
    for _ in range(25):
        n = int(rng.integers(1, 300))
        if kind == "uniform":
            s = u32(rng.random(n))
        elif kind == "exponential":
            s = u32(rng.exponential(1.0, n) ** 3)
        elif kind == "ties":
            s = u32(rng.choice([0.5, 1.0, 1.25, 4.0], n))
        elif kind == "zeros":
            s = u32(np.where(rng.random(n) < 0.7, 0.0, rng.random(n)))
        elif kind == "special":
            s = u32(rng.random(n))
            sp = rng.random(n) < 0.05
            s[sp] = rng.choice([0x7F800000, 0x7FC00000, 0xBF800000, 0x80000000, 0xFF800000],
                               int(sp.sum()))
        elif kind == "bits":
            s = rng.integers(0, 1 << 32, n, dtype=np.uint64).astype(np.uint32)
        elif kind == "narrow":
            s = u32(1.0 + rng.random(n) * 2.0 ** -20)
        else:
            s = rng.integers(0, 0x01800000, n).astype(np.uint32)
        cand = rng.random(n) < 0.85
        p = int(rng.choice([1, ONE, int(rng.integers(1, ONE + 1))]))
        k = int(rng.choice([1, 65535, int(rng.integers(1, n + 2))]))
        check(s, cand, k, p)


# ---------------------------------------------------------------------------
# Through the model: descriptors, slot, not-pruned bits, warm-up, errors
# ---------------------------------------------------------------------------


def _model():
    model = nh_model.NpuModel(nh_model.ModelConfig.smallcell(mem_size=4 << 20))
    model.reg_write(d.REG_KL_BASE, KL_BASE)
    model.reg_write(d.REG_KL_SHIFT, KL_SHIFT)
    return model


def _run(model, job, body):
    view = d.Ring(RING_BASE, 64)
    model.setup_ring(0, view.base, 64)
    model.doorbell(0, view.push(model, [d.job_begin(job)] + body + [d.job_end(job, REC_BASE)]))
    model.run()
    return struct.unpack("<II", model.read(REC_BASE, 8))


def _slot(model, slot):
    addr = KL_BASE + (slot << KL_SHIFT)
    count, mask = struct.unpack("<HH", model.spad_read(addr, 4))
    return count, mask, np.frombuffer(model.spad_read(addr + 8, 2 * count), "<u2").tolist()


def test_encoding():
    words = d.words_of(d.select_mass(3, 2, 17, ONE, src="heads"))
    assert words[2] == 17 | (1 << 16) | (1 << 17) and words[3] == ONE
    assert d.decode(d.select_mass(3, 2, 17, 12345))["p"] == 12345


def test_mass_select_through_model():
    rng = np.random.default_rng(21)
    model = _model()
    t, h = 200, 4
    tok = rng.exponential(1.0, t).astype(np.float32)
    hv = np.array([0.5, 2.0, 1.9, 0.01], np.float32)
    model.spad_write(0x0000, tok.tobytes())
    model.spad_write(0x0800, hv.tobytes())
    body = [d.imp_clear(1, t, h, 0), d.imp_add(1, 0x0000, 0, t),
            d.imp_add(1, 0x0800, 0, h, src="heads"),
            d.select_mass(1, 0, 65535, 40000),
            d.select_mass(1, 1, 3, 52000, src="heads"),
            d.select_mass(1, 2, 5, ONE),
            d.imp_store(1, IMG)]
    assert _run(model, 1, body) == (1, d.ST_OK)
    bits = tok.view(np.uint32)
    kept0, _ = ref_mass(bits.tolist(), [True] * t, 65535, 40000)
    kh, _ = ref_mass(hv.view(np.uint32).tolist(), [True] * h, 3, 52000)
    assert kh == [1, 2]
    hmask = sum(1 << i for i in kh)
    assert _slot(model, 0) == (len(kept0), 0xF, kept0)
    assert _slot(model, 1) == (2, hmask, kh)
    kept2, _ = ref_mass(bits.tolist(), [i in kept0 for i in range(t)], 5, ONE)
    assert _slot(model, 2) == (len(kept2), hmask, kept2)
    image = model.spad_read(IMG, d.image_bytes(256, 4))
    assert struct.unpack_from("<H", image, 8)[0] == hmask
    tok_bits = np.unpackbits(np.frombuffer(image[16:48], np.uint8), bitorder="little")
    assert np.flatnonzero(tok_bits).tolist() == kept2


def test_mass_warmup_keeps_all():
    model = _model()
    model.spad_write(0, np.arange(16, dtype=np.float32).tobytes())
    body = [d.imp_clear(2, 16, 4, 1), d.imp_add(2, 0, 0, 16), d.select_mass(2, 0, 2, 1)]
    assert _run(model, 2, body) == (2, d.ST_OK)
    assert _slot(model, 0)[2] == list(range(16))


@pytest.mark.parametrize("name", ["p_zero", "p_above", "p_all_ones", "w3_bit17", "w3_bit31",
                                  "w3_without_mass", "w2_bit18", "k_zero", "no_slot",
                                  "kl_heads", "before_clear", "w4"])
def test_mass_descriptor_errors(name):
    model = _model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    clear = d.imp_clear(4, 8, 2)
    good = d.words_of(d.select_mass(4, 0, 3, 100))
    bad = {
        "p_zero": [clear, d.raw(good[:3] + [0])],
        "p_above": [clear, d.select_mass(4, 0, 3, ONE + 1)],
        "p_all_ones": [clear, d.select_mass(4, 0, 3, 0x1FFFF)],
        "w3_bit17": [clear, d.raw(good[:3] + [100 | (1 << 17)])],
        "w3_bit31": [clear, d.raw(good[:3] + [100 | (1 << 31)])],
        "w3_without_mass": [clear, d.select(4, 0, 3, p=100)],
        "w2_bit18": [clear, d.raw(good[:2] + [good[2] | (1 << 18), good[3]])],
        "k_zero": [clear, d.select_mass(4, 0, 0, 100)],
        "no_slot": [clear, d.select_mass(4, None, 3, 100)],
        "kl_heads": [clear, d.select_mass(4, 0, 3, 100, kl_heads=True)],
        "before_clear": [d.select_mass(4, 0, 3, 100)],
        "w4": [clear, d.raw(good[:4] + [1])],
    }[name]
    _run(model, 4, bad + [d.imp_clear(4, 8, 2), d.select_mass(4, 1, 3, ONE)])
    statuses = [x.status for x in model.log if x.op.startswith("SELECT")]
    assert statuses == [d.ST_DESC_ERR, d.ST_OK]
    assert model.faults.first_src == d.FLT_DESC
    assert _slot(model, 1) == (3, 0b11, [0, 1, 2])  # all +0: the first three
