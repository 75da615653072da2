"""Descriptor legality checks of Nuthatch-NPU (Descriptors, jobs and
numerics): reserved bits, field ranges and alignment.  Each check returns
the command status, OK or DESC_ERR."""

from . import nh_desc as d


class ModelError(Exception):
    """The model was asked to do something the specification does not define."""


class NotModelled(ModelError):
    """A feature of a later release (or outside the model) was requested."""


def op_name(opcode):
    return d.OPCODE_NAMES.get(opcode, f"ILLEGAL_{opcode:#04x}")


def _field_mask(rng):
    lo, width = d.field_bits(rng)
    return ((1 << width) - 1) << lo


_W0_USED = 0
for _rng in (d.HDR_OPCODE, d.HDR_JOB, d.HDR_WAIT_SEM, d.HDR_WAIT_EN, d.HDR_SIG_SEM,
             d.HDR_SIG_EN, d.HDR_IRQ_EN, d.HDR_FENCE):
    _W0_USED |= _field_mask(_rng)
_W1_USED = _field_mask(d.HDR_KL_SLOT) | _field_mask(d.HDR_KL_EN)


def header_ok(words):
    """Reserved header bits are zero."""
    return not (words[0] & ~_W0_USED & 0xFFFFFFFF) and not (words[1] & ~_W1_USED & 0xFFFFFFFF)


def control_ok(words, first_reserved):
    """Control descriptors: header reserved bits and words from
    ``first_reserved`` on are zero.  IRQ_EN is meaningful on JOB_END only
    and ignored elsewhere."""
    return header_ok(words) and not any(words[first_reserved:])


_DMA_W2_USED = 0
for _rng in (d.DMA_CHAN, d.DMA_DIR, d.DMA_GATHER, d.DMA_SCATTER, d.DMA_PAD_BYTE, d.DMA_MAX_LEN):
    _DMA_W2_USED |= _field_mask(_rng)


def check_dma(f, words):
    """Descriptor status of a DMA descriptor (OK or DESC_ERR)."""
    if words[d.DMA_CTRL_WORD] & ~_DMA_W2_USED & 0xFFFFFFFF:
        return d.ST_DESC_ERR
    if words[d.DMA_MEM_HI_WORD] >> d.MEM_HI_BITS:
        return d.ST_DESC_ERR
    if words[d.DMA_PLANE_WORD] & ~_field_mask(d.DMA_PLANES) & 0xFFFFFFFF:
        return d.ST_DESC_ERR
    if any(words[d.DMA_HALO_LR_WORD + 1:]):
        return d.ST_DESC_ERR
    if f["gather"] or f["scatter"]:
        return d.ST_DESC_ERR  # reserved in the first release
    if f["dir"] not in (d.DIR_RD, d.DIR_WR, d.DIR_S2S):
        return d.ST_DESC_ERR
    if f["row_bytes"] == 0 or f["rows"] == 0 or f["planes"] == 0:
        return d.ST_DESC_ERR
    if f["dir"] != d.DIR_RD and any(f["pad"]):
        return d.ST_DESC_ERR  # halo padding is DIR 0 only
    return d.ST_OK


_AR_W2_USED = 0
for _rng in (d.AR_A_SIGNED, d.AR_B_SIGNED, d.AR_B_KMAJOR, d.AR_A_KMAJOR, d.AR_OUT_FMT,
             d.AR_BIAS_EN, d.AR_CLIP_EN, d.AR_IN_FMT, d.AR_SPARSE, d.AR_OUT_SIGNED, d.AR_A_ZP,
             d.AR_OUT_ZP):
    _AR_W2_USED |= _field_mask(_rng)


def check_array(f, words, opcode):
    """Descriptor status of a MATMUL, CONV or DWCONV descriptor."""
    if words[d.AR_FLAGS_WORD] & ~_AR_W2_USED & 0xFFFFFFFF:
        return d.ST_DESC_ERR
    if f["in_fmt"] != d.FMT_INT8 or f["sparse"]:
        return d.ST_DESC_ERR  # BF16 later; INT4, FP8 and sparsity next release
    if f["out_fmt"] not in (d.OUT_INT8, d.OUT_INT32):
        return d.ST_DESC_ERR  # BF16 output later
    if f["kl"] is not None and opcode == d.OP_MATMUL:
        raise NotModelled("MATMUL over a keep list (later release)")
    for name in ("a", "b", "c", "p", "a_stride", "b_stride", "c_stride"):
        if f[name] % 8:
            return d.ST_DESC_ERR
    if f["n"] == 0 or f["k"] == 0:
        return d.ST_DESC_ERR
    if opcode == d.OP_MATMUL:
        return d.ST_OK if f["m"] else d.ST_DESC_ERR
    if f["img_stride"] % 8 or f["c_pitch"] % 8 or f["c_pitch"] < f["k"]:
        return d.ST_DESC_ERR
    for name in ("batch", "oh", "ow", "kh", "kw", "sh", "sw", "dh", "dw"):
        if f[name] == 0:
            return d.ST_DESC_ERR
    if words[d.AR_KERN_WORD] >> 24:
        return d.ST_DESC_ERR
    if opcode == d.OP_DWCONV and f["n"] != f["k"]:
        return d.ST_DESC_ERR
    return d.ST_OK


def array_out_shape(f, opcode):
    """(output rows, bytes per output row) of a legal ARRAY descriptor."""
    rows = f["m"] if opcode == d.OP_MATMUL else f["batch"] * f["oh"] * f["ow"]
    width = f["n"] * (4 if f["out_fmt"] == d.OUT_INT32 else 1)
    return rows, width
