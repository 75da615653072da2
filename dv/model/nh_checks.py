"""Descriptor legality checks of Nuthatch-NPU (Descriptors, jobs and
numerics): reserved bits, field ranges and alignment.  Each check returns
the command status, OK or DESC_ERR."""

from . import nh_desc as d

# Floating-point input formats (Descriptors, jobs and numerics, ARRAY "Element
# size"; FP8 inputs are widened to BF16 and computed as BF16 commands).
FP_IN_FMTS = (d.FMT_BF16, d.FMT_FP8E4M3, d.FMT_FP8E5M2)
IN_FMTS = (d.FMT_INT8, d.FMT_BF16, d.FMT_INT4, d.FMT_FP8E4M3, d.FMT_FP8E5M2)
# Effective output formats of an ARRAY command (OUT_FMT with OUT_F8 folded
# in, ``nh_desc.effective_out_fmt``).
OUT_FMTS = (d.OUT_INT8, d.OUT_INT32, d.OUT_BF16, d.OUT_FP32, d.OUT_E4M3, d.OUT_E5M2)
FP_K_MAX = 32767  # BF16 and FP8: the byte-step count 2K must fit 16 bits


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
_W1_USED = (_field_mask(d.HDR_KL_SLOT) | _field_mask(d.HDR_KL_EN) | _field_mask(d.HDR_KL_TOKENS)
            | _field_mask(d.HDR_KL_HEADS))


def kl_flags(words):
    """(KL_EN, KL_TOKENS, KL_HEADS) of a descriptor's header."""
    return (bool(d.get_field(words, 1, d.HDR_KL_EN)), bool(d.get_field(words, 1, d.HDR_KL_TOKENS)),
            bool(d.get_field(words, 1, d.HDR_KL_HEADS)))


_W1_OUT_F8 = _field_mask(d.HDR_OUT_F8)


def header_ok(words):
    """Reserved header bits are zero (OUT_F8 is a used bit of MATMUL, CONV,
    DWCONV and VEC only)."""
    used = _W1_USED
    if d.get_field(words, 0, d.HDR_OPCODE) in d.OUT_F8_OPS:
        used |= _W1_OUT_F8
    return not (words[0] & ~_W0_USED & 0xFFFFFFFF) and not (words[1] & ~used & 0xFFFFFFFF)


_CTRL_W0_RSVD = 0xF0000000  # header bits 31:28
_JE_REC_LO_RSVD = d.REC_BYTES - 1  # record address bits 3:0 (16-byte aligned)
_JE_REC_HI_RSVD = (0xFFFFFFFF << d.MEM_HI_BITS) & 0xFFFFFFFF  # address bits 63:40


def control_ok(words, first_reserved):
    """Static check of a CTRL descriptor (NOP, JOB_BEGIN, JOB_END, FENCE;
    command processor unit page, "CTRL commands and jobs"): header bits
    31:28 zero, IRQ_EN only on JOB_END, all of ``w1`` zero (no keep-list
    slot), no WAIT_EN or SIG_EN on JOB_BEGIN and JOB_END, and every body word
    the opcode does not define zero: the words from ``first_reserved`` on
    and, for JOB_END, the record address bits 3:0 and 63:40.  The opcode is
    taken from ``w0``."""
    w0 = words[0]
    opcode = d.get_field(words, 0, d.HDR_OPCODE)
    if w0 & _CTRL_W0_RSVD or words[1]:
        return False
    if d.get_field(words, 0, d.HDR_IRQ_EN) and opcode != d.OP_JOB_END:
        return False
    if opcode in (d.OP_JOB_BEGIN, d.OP_JOB_END) and (
            d.get_field(words, 0, d.HDR_WAIT_EN) or d.get_field(words, 0, d.HDR_SIG_EN)):
        return False
    if opcode == d.OP_JOB_END and (words[d.JE_REC_LO_WORD] & _JE_REC_LO_RSVD
                                   or words[d.JE_REC_HI_WORD] & _JE_REC_HI_RSVD):
        return False
    return not any(words[first_reserved:])


# First body word that each CTRL opcode leaves reserved.
CTRL_FIRST_RESERVED = {d.OP_NOP: 2, d.OP_FENCE: 2, d.OP_JOB_BEGIN: 3, d.OP_JOB_END: 4}


def ctrl_ok(words):
    """``control_ok`` with the opcode's own reserved body words."""
    opcode = d.get_field(words, 0, d.HDR_OPCODE)
    return control_ok(words, CTRL_FIRST_RESERVED[opcode])


MAX_HEAD_PLANES = 16  # HEAD_MASK bits
_DMA_W2_USED = 0
for _rng in (d.DMA_CHAN, d.DMA_DIR, d.DMA_GATHER, d.DMA_SCATTER, d.DMA_PAD_BYTE, d.DMA_MAX_LEN,
             d.DMA_WINDOW):
    _DMA_W2_USED |= _field_mask(_rng)


def check_dma(f, words):
    """Descriptor status of a DMA descriptor (OK or DESC_ERR)."""
    if words[d.DMA_CTRL_WORD] & ~_DMA_W2_USED & 0xFFFFFFFF:
        return d.ST_DESC_ERR
    if words[d.DMA_MEM_HI_WORD] >> d.MEM_HI_BITS:
        return d.ST_DESC_ERR
    if words[d.DMA_PLANE_WORD] & ~_field_mask(d.DMA_PLANES) & 0xFFFFFFFF:
        return d.ST_DESC_ERR
    window = bool(d.get_field(words, d.DMA_CTRL_WORD, d.DMA_WINDOW))
    # Word 14 is the window (FIRST, NUM) with WINDOW and zero without; word
    # 15 is reserved.
    if any(words[d.DMA_WIN_WORD + 1:]) or (not window and words[d.DMA_WIN_WORD]):
        return d.ST_DESC_ERR
    if any(words[d.DMA_HALO_LR_WORD + 1:d.DMA_WIN_WORD]):
        return d.ST_DESC_ERR
    if window and not (f["gather"] or f["scatter"]):
        return d.ST_DESC_ERR
    if window and d.get_field(words, d.DMA_WIN_WORD, d.DMA_WIN_NUM) == 0:
        return d.ST_DESC_ERR
    kl_en, kl_tok, kl_heads = kl_flags(words)
    if (kl_tok or kl_heads) and not kl_en:
        return d.ST_DESC_ERR
    if f["gather"] and f["scatter"]:
        return d.ST_DESC_ERR
    if f["gather"] and (f["dir"] != d.DIR_RD or not kl_tok or any(f["pad"])):
        return d.ST_DESC_ERR
    if f["scatter"] and (f["dir"] != d.DIR_WR or not kl_tok):
        return d.ST_DESC_ERR
    if kl_tok and not (f["gather"] or f["scatter"]):
        return d.ST_DESC_ERR  # a plain transfer has no use for the token list
    if kl_heads and f["planes"] > MAX_HEAD_PLANES:
        return d.ST_DESC_ERR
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
_AR_HM_BITS = _field_mask(d.AR_HM_N) | _field_mask(d.AR_HM_K)  # MATMUL only


# Bits of the operand sequencer's DESC info (Fault sources, info table).
CHK_OPCODE = 1 << 0
CHK_ALIGN = 1 << 1
CHK_PITCH = 1 << 2
CHK_ZERO = 1 << 3
CHK_IN_FMT = 1 << 4
CHK_SPARSE = 1 << 5
CHK_OUT_FMT = 1 << 6
CHK_DW_N = 1 << 7
CHK_RESERVED = 1 << 8  # reserved fields and the static keep-list rules
CHK_KEEP_COUNT = 1 << 9  # keep-list COUNT above the output rows


def mode_ok(f):
    """The MATMUL mode word's own rules (Descriptors, jobs and numerics,
    ARRAY "MATMUL mode word", and the attention sequencer page, "Extensions
    of other units"): reserved bits 15:9 zero, A_PLANE not 3; A_GKMAJOR,
    B_GSTRIDE and ACC_C only with GROUPED; IMP_HEAD without GROUPED with
    word 14 bits 31:8 zero (bits 7:0 IMP_HIDX), HM_N and HM_K clear and
    IN_FMT not INT4; A_GSTRIDE zero without
    A_GKMAJOR; A_GKMAJOR without A_PLANE; ACC and ACC_STRIDE multiples of 8
    with ACC_C;
    GROUPED with GROUP_K nonzero, K = N*GROUP_K, A_KMAJOR clear, INT8
    input, HM_N and HM_K clear; GROUP_K zero without GROUPED; A_PLANE
    nonzero with A_ZP zero, A_KMAJOR clear and an integer input (not BF16
    or FP8).  True for CONV and DWCONV,
    whose word 13 is the kernel word."""
    if f["opcode"] != d.OP_MATMUL:
        return True
    if f["mode_rsvd"] or f["a_plane"] == 3:
        return False
    grouped_only = f["a_gkmajor"] or f["b_gstride"] or f["acc_c"]
    if f["grouped"]:
        if f["group_k"] == 0 or f["k"] != f["n"] * f["group_k"]:
            return False
        if f["a_kmajor"] or f["in_fmt"] in FP_IN_FMTS or f["hm_n"] or f["hm_k"]:
            return False
        # With GROUPED, w14 is GROUP_SKIP and A_GSTRIDE (HEAD_N and HEAD_K
        # have no meaning without HM_N and HM_K).
        if f["a_gstride"] and not f["a_gkmajor"]:
            return False
        if f["a_gkmajor"] and f["a_plane"]:
            return False
        if f["acc_c"] and (f["acc"] % 8 or f["acc_stride"] % 8):
            return False
        if f["a_gstride"] % 8:
            return False
    elif f["group_k"] or grouped_only:
        return False
    elif f["imp_head"] and (f["imp_hidx_rsvd"] or f["hm_n"] or f["hm_k"]
                            or f["in_fmt"] == d.FMT_INT4):
        # IMP_HEAD without GROUPED: word 14 is IMP_HIDX, so it holds no
        # HEAD_N or HEAD_K; an INT4 tile drains as two tiles of alternating
        # column blocks.
        return False
    if f["a_plane"] and (f["a_zp"] or f["a_kmajor"] or f["in_fmt"] in FP_IN_FMTS):
        # A nibble plane is an INT8 operand form (operand sequencer page,
        # check bit 10: A_PLANE with IN_FMT BF16 or FP8).
        return False
    if f["in_fmt"] == d.FMT_INT4 and (f["grouped"] or f["a_plane"]):
        # GROUPED takes an activation vector as B, and A_PLANE is an INT8
        # operand form: neither is defined with INT4 weights.
        return False
    return True


def array_check_bits(f, words, opcode):
    """The failed checks of a MATMUL, CONV or DWCONV descriptor as the
    operand sequencer reports them in its DESC event (0: legal)."""
    conv = opcode != d.OP_MATMUL
    bits = 0
    if opcode not in (d.OP_MATMUL, d.OP_CONV, d.OP_DWCONV):
        bits |= CHK_OPCODE
    aligned = ["a", "b", "c", "p", "a_stride", "b_stride", "c_stride"]
    if conv:
        aligned.append("img_stride")
    if any(f[name] % 8 for name in aligned):
        bits |= CHK_ALIGN
    fp_in = f["in_fmt"] in FP_IN_FMTS
    elem = 2 if f["in_fmt"] == d.FMT_BF16 else 1
    if conv and (f["c_pitch"] % 8 or f["c_pitch"] < elem * f["k"]):
        bits |= CHK_PITCH
    sizes = ["n", "k"]
    sizes += ["batch", "oh", "ow", "kh", "kw", "sh", "sw", "dh", "dw"] if conv else ["m"]
    if any(f[name] == 0 for name in sizes):
        bits |= CHK_ZERO
    if f["in_fmt"] not in IN_FMTS:
        bits |= CHK_IN_FMT  # codes 5..15: reserved
    if fp_in and (f["a_zp"] or f["a_signed"] or f["b_signed"]):
        bits |= CHK_IN_FMT  # BF16 and FP8 operands have no zero points or signedness flags
    if fp_in and f["k"] > FP_K_MAX:
        bits |= CHK_IN_FMT  # K (MATMUL) or C (CONV, DWCONV) above the byte-step limit
    if f["sparse"]:
        bits |= CHK_SPARSE
    if f["out_fmt"] not in OUT_FMTS:
        bits |= CHK_OUT_FMT  # OUT_F8 with OUT_FMT 2 or 3
    if opcode == d.OP_DWCONV and f["n"] != f["k"]:
        bits |= CHK_DW_N
    used = _AR_W2_USED if conv else _AR_W2_USED | _AR_HM_BITS
    if words[d.AR_FLAGS_WORD] & ~used & 0xFFFFFFFF or (conv and words[d.AR_KERN_WORD] >> 24):
        bits |= CHK_RESERVED
    return bits


def array_check_info(f, words, opcode, array_cols):
    """The operand sequencer's DESC info of a failing static check,
    keep-list rules included (operand sequencer page, "Keep list and head
    mask": they report check bit 8)."""
    bits = array_check_bits(f, words, opcode)
    if not array_keep_ok(f, words, opcode, array_cols):
        bits |= CHK_RESERVED
    return bits


def array_info_specified(f, words, opcode, array_cols):
    """True when the operand sequencer's DESC info of a failing ARRAY
    descriptor is fixed by the specification: the mode word's checks have
    no check bit assigned yet, so a descriptor that fails one of them has an
    info that the model leaves open."""
    return mode_ok(f) and array_keep_ok(f, words, opcode, array_cols)


def array_keep_ok(f, words, opcode, array_cols):
    """Static keep-list and head-mask rules of an ARRAY descriptor
    (Descriptors, jobs and numerics, ARRAY "Keep list" and "Head mask"):
    KL_TOKENS and KL_HEADS need KL_EN; KL_HEADS only on MATMUL and exactly
    with HM_N or HM_K; HEAD_N a nonzero multiple of the array columns with
    HM_N, HEAD_K a nonzero multiple of 8 with HM_K."""
    kl_en, kl_tok, kl_heads = kl_flags(words)
    if (kl_tok or kl_heads) and not kl_en:
        return False
    hm_n = bool(d.get_field(words, d.AR_FLAGS_WORD, d.AR_HM_N))
    hm_k = bool(d.get_field(words, d.AR_FLAGS_WORD, d.AR_HM_K))
    if opcode != d.OP_MATMUL:
        return not kl_heads
    if d.get_field(words, d.AR_MODE_WORD, d.AR_GROUPED):
        # A grouped MATMUL takes the head mask per group (HM_N and HM_K are
        # mode-word errors).
        return True
    if kl_heads != (hm_n or hm_k):
        return False
    head_n = d.get_field(words, d.AR_OUT_WORD, d.AR_HEAD_N)
    head_k = d.get_field(words, d.AR_OUT_WORD, d.AR_HEAD_K)
    # A column block of INT4 weights is 2*ARRAY_COLS channels.
    block = 2 * array_cols if f["in_fmt"] == d.FMT_INT4 else array_cols
    if hm_n and (head_n == 0 or head_n % block):
        return False
    if hm_k and (head_k == 0 or head_k % 8):
        return False
    return True


def check_array(f, words, opcode, array_cols=None):
    """Descriptor status of a MATMUL, CONV or DWCONV descriptor (static
    checks; the keep-list COUNT is checked when the command starts).  With
    ``array_cols`` None the keep-list rules are left out."""
    if array_check_bits(f, words, opcode) or not mode_ok(f):
        return d.ST_DESC_ERR
    if array_cols is not None and not array_keep_ok(f, words, opcode, array_cols):
        return d.ST_DESC_ERR
    return d.ST_OK


def array_out_shape(f, opcode):
    """(output rows, bytes per output row) of a legal ARRAY descriptor (a
    C_TRANS MATMUL: N rows of M elements, each at a multiple of C_stride)."""
    rows = f["m"] if opcode == d.OP_MATMUL else f["batch"] * f["oh"] * f["ow"]
    if opcode == d.OP_MATMUL and f["c_trans"]:
        return f["n"], rows * out_elem_bytes(f["out_fmt"])
    return rows, f["n"] * out_elem_bytes(f["out_fmt"])


def out_elem_bytes(out_fmt):
    """Bytes of one output element of an OUT_FMT code."""
    return {d.OUT_INT8: 1, d.OUT_INT32: 4, d.OUT_BF16: 2, d.OUT_FP32: 4, d.OUT_E4M3: 1,
            d.OUT_E5M2: 1}[out_fmt]


def fp_path(f):
    """True when an ARRAY command takes the floating-point output path (BF16
    or FP8 inputs, BF16, FP32 or FP8 outputs; a MATMUL with FP_PATH takes it
    for INT8 and INT32 outputs too)."""
    return (f["in_fmt"] in FP_IN_FMTS
            or f["out_fmt"] in (d.OUT_BF16, d.OUT_FP32, d.OUT_E4M3, d.OUT_E5M2)
            or bool(f.get("fp_path_bit")))
