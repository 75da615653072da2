"""Descriptor encoders and shared constants of Nuthatch-NPU.

The constants are parsed from ``rtl/include/nh_defs.vh`` and
``rtl/include/nh_regs.vh`` at import, so the Verilog headers stay the one
source of truth.  Each ``NH_<NAME>`` definition is exported here as ``<NAME>``
(``OP_MATMUL``, ``ST_OK``, ``FLT_DESC``, ``REG_RING0`` ...): a sized or plain
number becomes an ``int`` and a bit range ``H:L`` becomes the tuple
``(H, L)``.  The dictionary ``DEFS`` holds every definition under its full
name.  A definition that this package needs and the headers lack raises
``ImportError``.

Encoders return the 64 bytes of one descriptor (sixteen little-endian 32-bit
words).  Every encoder checks only that each value fits its field; it does not
check the legality rules of the specification, so tests can build
descriptors that the hardware must reject.  ``raw(words)`` builds a
descriptor from explicit words.

Common keyword arguments of every encoder (``**hdr``):

* ``wait``: ``None`` or a semaphore index 0..15 (sets WAIT_SEM and WAIT_EN)
* ``signal``: ``None`` or a semaphore index 0..15 (sets SIG_SEM and SIG_EN)
* ``fence``: ``True`` sets FENCE
* ``kl``: ``None`` or a keep-list slot 0..15 (sets KL_SLOT and KL_EN)
* ``kl_tokens``, ``kl_heads``: ``True`` sets KL_TOKENS or KL_HEADS (a reader
  takes the slot's token list or head mask)
"""

import os
import re
import struct
from pathlib import Path

import numpy as np

# ---------------------------------------------------------------------------
# Definitions parsed from the Verilog headers
# ---------------------------------------------------------------------------

_REQUIRED = (
    "NH_DESC_BYTES NH_DESC_WORDS "
    "NH_HDR_OPCODE NH_HDR_JOB NH_HDR_WAIT_SEM NH_HDR_WAIT_EN NH_HDR_SIG_SEM "
    "NH_HDR_SIG_EN NH_HDR_IRQ_EN NH_HDR_FENCE NH_HDR_KL_SLOT NH_HDR_KL_EN "
    "NH_OP_NOP NH_OP_JOB_BEGIN NH_OP_JOB_END NH_OP_FENCE NH_OP_DMA NH_OP_MATMUL "
    "NH_OP_CONV NH_OP_DWCONV NH_OP_VEC NH_OP_FTAB_LOAD NH_OP_SELECT "
    "NH_OP_IMP_CLEAR NH_OP_ATTN "
    "NH_JB_DEADLINE_WORD NH_JE_REC_LO_WORD NH_JE_REC_HI_WORD NH_REC_BYTES "
    "NH_DMA_CTRL_WORD NH_DMA_CHAN NH_DMA_DIR NH_DMA_GATHER NH_DMA_SCATTER "
    "NH_DMA_PAD_BYTE NH_DMA_MAX_LEN NH_DMA_MEM_LO_WORD NH_DMA_MEM_HI_WORD "
    "NH_DMA_SPAD_WORD NH_DMA_SIZE_WORD NH_DMA_ROW_BYTES NH_DMA_ROWS "
    "NH_DMA_PLANE_WORD NH_DMA_PLANES NH_DMA_MEM_RS_WORD NH_DMA_MEM_PS_WORD "
    "NH_DMA_SPAD_RS_WORD NH_DMA_SPAD_PS_WORD NH_DMA_HALO_TB_WORD NH_DMA_PAD_TOP "
    "NH_DMA_PAD_BOTTOM NH_DMA_HALO_LR_WORD NH_DMA_PAD_LEFT NH_DMA_PAD_RIGHT "
    "NH_DIR_RD NH_DIR_WR NH_DIR_S2S "
    "NH_AR_FLAGS_WORD NH_AR_A_SIGNED NH_AR_B_SIGNED NH_AR_B_KMAJOR NH_AR_A_KMAJOR "
    "NH_AR_OUT_FMT NH_AR_BIAS_EN NH_AR_CLIP_EN NH_AR_IN_FMT NH_AR_SPARSE "
    "NH_AR_OUT_SIGNED NH_AR_A_ZP NH_AR_OUT_ZP NH_AR_CLIP_WORD NH_AR_CLIP_LO "
    "NH_AR_CLIP_HI NH_AR_A_ADDR_WORD NH_AR_B_ADDR_WORD NH_AR_C_ADDR_WORD "
    "NH_AR_P_ADDR_WORD NH_AR_A_STRIDE_WORD NH_AR_B_STRIDE_WORD NH_AR_C_STRIDE_WORD "
    "NH_AR_DIM0_WORD NH_AR_M NH_AR_N NH_AR_DIM1_WORD NH_AR_K NH_AR_BATCH "
    "NH_AR_KERN_WORD NH_AR_KH NH_AR_KW NH_AR_SH NH_AR_SW NH_AR_DH NH_AR_DW "
    "NH_AR_OUT_WORD NH_AR_OH NH_AR_OW NH_AR_IMG_WORD NH_AR_PITCH_WORD "
    "NH_AR_C_PITCH "
    "NH_FMT_INT8 NH_FMT_BF16 NH_FMT_INT4 NH_FMT_FP8E4M3 NH_FMT_FP8E5M2 NH_OUT_INT8 NH_OUT_INT32 NH_OUT_BF16 NH_OUT_FP32 NH_PREC_BYTES "
    "NH_ST_OK NH_ST_DESC_ERR NH_ST_NO_ENGINE NH_ST_AXI_SLVERR NH_ST_AXI_DECERR "
    "NH_ST_AXI_TIMEOUT NH_ST_POISON NH_ST_ABORTED "
    "NH_FLT_NUM NH_FLT_CMDQ_PARITY NH_FLT_DESC NH_FLT_FETCH NH_FLT_CPL_WRITE "
    "NH_FLT_DEADLINE NH_FLT_DMA_RD NH_FLT_DMA_WR NH_FLT_DMA_TIMEOUT "
    "NH_FLT_SPAD_SBE NH_FLT_SPAD_DBE NH_FLT_POISON NH_FLT_WATCHDOG "
    "NH_FLT_CHECKSUM NH_FLT_FTAB NH_FLT_QUIESCE NH_FLT_REFETCH NH_FLT_SW_ABORT "
    "NH_SEV_W NH_SEV_LOG NH_SEV_ABORT NH_SEV_FATAL NH_SEV0_RESET NH_SEV1_RESET "
    "NH_FLT_INFO_W NH_AXI_ADDR_W "
    "NH_HDR_KL_TOKENS NH_HDR_KL_HEADS NH_KL_HDR_BYTES NH_KL_SHIFT_MIN NH_KL_SHIFT_MAX "
    "NH_OP_IMP_STORE NH_OP_IMP_LOAD NH_OP_IMP_ADD NH_AR_HM_N NH_AR_HM_K NH_AR_HEAD_N "
    "NH_AR_HEAD_K NH_SEL_WORD NH_SEL_K NH_SEL_SRC NH_IMPC_WORD NH_IMPC_TOKENS "
    "NH_IMPC_HEADS NH_IMPC_WARMUP NH_IMP_ADDR_WORD NH_IMPA_WORD NH_IMPA_FIRST "
    "NH_IMPA_COUNT NH_REG_KL_BASE NH_REG_KL_SHIFT "
    "NH_REG_ID NH_REG_VERSION NH_REG_CFG0 NH_REG_CFG1 NH_REG_CFG2 NH_REG_CFG3 "
    "NH_REG_CTRL NH_REG_STATUS NH_REG_RING0 NH_REG_RING_STRIDE NH_RING_BASE_LO "
    "NH_RING_BASE_HI NH_RING_SIZE NH_RING_PROD NH_RING_CONS NH_RING_STATE "
    "NH_RING_CTRL NH_RING_ST_IDLE NH_RING_ST_RUNNING NH_RING_ST_HALTED "
    "NH_REG_IRQ_STATUS NH_REG_IRQ_MASK NH_REG_IRQ_RAW NH_REG_FLT_STATUS "
    "NH_REG_FLT_MASK NH_REG_FLT_SEV0 NH_REG_FLT_SEV1 NH_REG_FLT_FIRST_SRC "
    "NH_REG_FLT_FIRST_JOB NH_REG_FLT_FIRST_LO NH_REG_FLT_FIRST_HI "
    "NH_REG_FLT_CLEAR NH_REG_FLT_COUNT0 NH_ID_VALUE NH_VERSION_VALUE "
    "NH_ATTN_FLAGS_WORD NH_ATTN_MANY NH_ATTN_CAUSAL NH_ATTN_NIBBLE NH_ATTN_IMP_EN "
    "NH_ATTN_OUT_FMT NH_ATTN_OUT_SIGNED NH_ATTN_K_CHAN NH_ATTN_V_CHAN NH_ATTN_FLAGS_RSVD "
    "NH_ATTN_FLAGS_RSVD7 NH_ATTN_DIM_WORD NH_ATTN_H NH_ATTN_D NH_ATTN_T NH_ATTN_QRY_WORD "
    "NH_ATTN_NQ NH_ATTN_Q_POS0 NH_ATTN_Q_WORD NH_ATTN_O_WORD NH_ATTN_O_STRIDE_WORD "
    "NH_ATTN_K_LO_WORD NH_ATTN_V_LO_WORD NH_ATTN_KLO_LO_WORD NH_ATTN_ADDR_HI_WORD "
    "NH_ATTN_K_HI NH_ATTN_V_HI NH_ATTN_KLO_HI NH_ATTN_STRIDE_WORD NH_ATTN_K_TSTRIDE "
    "NH_ATTN_V_TSTRIDE NH_ATTN_WORK_WORD NH_ATTN_PARAM_WORD NH_ATTN_WORK_ALIGN "
    "NH_ATTN_PARAM_ALIGN NH_ATTN_PARAM_BYTES NH_ATTN_PAR_SCALE NH_ATTN_PAR_L_THR "
    "NH_ATTN_PAR_OUT_SCALE NH_ATTN_PAR_Q_ZP NH_ATTN_PAR_K_ZP NH_ATTN_PAR_V_ZP "
    "NH_ATTN_PAR_OUT_ZP "
    "NH_FLT_LOCKSTEP NH_REG_LS_INJ NH_LS_GRP_NUM NH_LS_INFO_GRP_LSB NH_LS_INFO_MASK_LSB"
).split()

_DEFINE_RE = re.compile(r"^\s*`define\s+(NH_\w+)\s+(.*)$")
_RANGE_RE = re.compile(r"^(\d+)\s*:\s*(\d+)$")
_SIZED_RE = re.compile(r"^(\d+)\s*'\s*([hdbHDB])\s*([0-9a-fA-F_]+)$")


def _include_dir():
    """Directory of the Verilog headers: NH_INCLUDE_DIR or the repository's."""
    env = os.environ.get("NH_INCLUDE_DIR")
    if env:
        return Path(env)
    return Path(__file__).resolve().parents[2] / "rtl" / "include"


def _parse_value(text):
    """Value of one definition: int, (hi, lo) tuple, or None if not a constant."""
    text = text.split("//", 1)[0].strip()
    match = _RANGE_RE.match(text)
    if match:
        return (int(match.group(1)), int(match.group(2)))
    match = _SIZED_RE.match(text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(2).lower()]
        return int(match.group(3).replace("_", ""), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def parse_header(path):
    """Parse one Verilog header into {full name: value} (constants only)."""
    defs = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = _DEFINE_RE.match(line)
            if not match:
                continue
            value = _parse_value(match.group(2))
            if value is not None:
                defs[match.group(1)] = value
    return defs


def _load_defs():
    inc = _include_dir()
    defs = {}
    for name in ("nh_defs.vh", "nh_regs.vh"):
        path = inc / name
        if not path.is_file():
            raise ImportError(f"nh_desc: header {name} not found in {inc}")
        defs.update(parse_header(path))
    missing = [n for n in _REQUIRED if n not in defs]
    if missing:
        raise ImportError("nh_desc: definitions missing from the headers: " + ", ".join(missing))
    return defs


DEFS = _load_defs()
globals().update({name[3:]: value for name, value in DEFS.items()})

OPCODE_NAMES = {
    DEFS[n]: n[len("NH_OP_"):] for n in DEFS if n.startswith("NH_OP_") and n != "NH_OP_W"
}
STATUS_NAMES = {
    DEFS[n]: n[len("NH_ST_"):] for n in DEFS if n.startswith("NH_ST_") and n != "NH_ST_W"
}
FAULT_NAMES = {
    DEFS[n]: n[len("NH_FLT_"):]
    for n in DEFS
    if n.startswith("NH_FLT_")
    and n not in ("NH_FLT_W", "NH_FLT_NUM", "NH_FLT_INFO_W", "NH_FLT_JOB_W", "NH_FLT_NO_JOB")
}

MEM_HI_BITS = AXI_ADDR_W - 32  # memory address bits held in the high word

# Fields of the attention sub-command extensions (Descriptors, jobs and
# numerics: DMA "gather and scatter window", ARRAY "MATMUL mode word").  A
# header that defines them (same names with the NH_ prefix) is taken as it
# is; otherwise the positions of the descriptor format apply.
_EXTENSION_FIELDS = {
    "DMA_WINDOW": 6,  # w2: gather or scatter window
    "DMA_WIN_WORD": 14,  # FIRST 15:0, NUM 31:16
    "DMA_WIN_FIRST": (15, 0),
    "DMA_WIN_NUM": (31, 16),
    "AR_MODE_WORD": 13,  # MATMUL mode word
    "AR_GROUPED": 0,
    "AR_A_PLANE": (2, 1),
    "AR_C_TRANS": 3,
    # Attention sequencer page, "Extensions of other units": the grouped
    # MATMUL's A_GKMAJOR, B_GSTRIDE, ACC_C, FP_PATH and IMP_HEAD bits, w14
    # GROUP_SKIP and A_GSTRIDE (GROUPED only), w15 ACC, w3 ACC_STRIDE.
    "AR_A_GKMAJOR": 4,
    "AR_B_GSTRIDE": 5,
    "AR_ACC_C": 6,
    "AR_FP_PATH": 7,
    "AR_IMP_HEAD": 8,
    "AR_MODE_RSVD": (15, 9),
    "AR_GROUP_K": (31, 16),
    "AR_GRP_WORD": 14,
    "AR_GROUP_SKIP": (15, 0),
    "AR_A_GSTRIDE": (31, 16),
    # IMP_HEAD without GROUPED: w14 bits 7:0 the one head of every column's
    # sum, bits 31:8 zero.
    "AR_IMP_HIDX": (7, 0),
    "AR_IMP_HIDX_RSVD": (31, 8),
    "AR_ACC_WORD": 15,
    "AR_ACC_STRIDE_WORD": 3,
    "AR_ACC_STRIDE": (31, 16),
    # VEC sub-operations of the attention sequencer: w2 bits 22 and 23,
    # w13 ROW_MASK.
    "VEC_ATT_INIT": 22,
    "VEC_ATT_KLIST": 23,
    "VEC_ROW_MASK_WORD": 13,
    "VEC_ROW_MASK": (15, 0),
    # Their MANY fields: w12 QPOS, w14 MANY, CAUSAL, DELTA, STREAM and
    # INIT_FROM or VALID, w15 the delta buffer.
    "VEC_QPOS_WORD": 12,
    "VEC_QPOS": (16, 0),
    "VEC_MANY_WORD": 14,
    "VEC_MANY": 0,
    "VEC_CAUSAL": 1,
    "VEC_DELTA": 2,
    "VEC_STREAM": 3,
    "VEC_MANY_RSVD": (15, 4),
    "VEC_MANY_COUNT": (31, 16),
    "VEC_DELTA_WORD": 15,
    "A_PLANE_INT8": 0,
    "A_PLANE_HI": 1,
    "A_PLANE_LO": 2,
    # Probability-mass SELECT (Descriptors, jobs and numerics,
    # "SELECT-class commands"): w2 bit 17 MASS, w3 P (16:0, 1..65536); the
    # key of a finite non-negative score (exponent and top two fraction
    # bits), the significand width of a mass and the bin count.
    "SEL_MASS": 17,
    "SEL_P_WORD": 3,
    "SEL_P": (16, 0),
    "SEL_P_ONE": 0x10000,
    "MASS_KEY": (30, 21),
    "MASS_KEY_W": 10,
    "MASS_SIG_W": 24,
    "MASS_BINS": 64,
    # FP8 outputs (Descriptors, jobs and numerics, "FP8 outputs"): header
    # w1 bit 7 OUT_F8 (MATMUL, CONV, DWCONV, VEC) makes OUT_FMT 0 FP8 E4M3
    # and 1 FP8 E5M2 (2 and 3 a descriptor error).
    "HDR_OUT_F8": 7,
    "OUT_F8_E4M3": 0,
    "OUT_F8_E5M2": 1,
    # ATTN w2 bit 12 KV_STREAM (attention sequencer page, "Descriptor" and
    # "Streamed keys and values (KV_STREAM)"): MANY with K and V streamed
    # through per-chunk buffers; word 2 bits 7 and 31:13 stay reserved.
    "ATTN_KV_STREAM": 12,
}
for _name, _value in _EXTENSION_FIELDS.items():
    globals()[_name] = DEFS.setdefault("NH_" + _name, _value)

# The model's effective output format of an ARRAY or VEC command: the OUT_FMT
# code without OUT_F8, and OUT_FMT plus OUT_F8_FLAG with it (so OUT_E4M3,
# OUT_E5M2, or a reserved combination that equals no format).
OUT_F8_FLAG = 0x100
OUT_E4M3 = OUT_F8_FLAG | OUT_F8_E4M3
OUT_E5M2 = OUT_F8_FLAG | OUT_F8_E5M2
OUT_FP8_FMTS = (OUT_E4M3, OUT_E5M2)
OUT_FP8_NAMES = {OUT_E4M3: "e4m3", OUT_E5M2: "e5m2"}
# Opcodes on which OUT_F8 is defined; elsewhere it is a reserved header bit.
OUT_F8_OPS = (OP_MATMUL, OP_CONV, OP_DWCONV, OP_VEC)

# ---------------------------------------------------------------------------
# Field access
# ---------------------------------------------------------------------------


def field_bits(rng):
    """(lo, width) of a bit range (H, L) or a single bit index."""
    if isinstance(rng, tuple):
        return rng[1], rng[0] - rng[1] + 1
    return rng, 1


def get_field(words, word, rng):
    """Read field ``rng`` of word ``word``."""
    lo, width = field_bits(rng)
    return (words[word] >> lo) & ((1 << width) - 1)


def set_field(words, word, rng, value, name="field"):
    """Write ``value`` into field ``rng`` of word ``word``; it must fit."""
    lo, width = field_bits(rng)
    value = int(value)
    if value < 0 or value >= (1 << width):
        raise ValueError(f"{name}={value} does not fit {width} bits")
    mask = ((1 << width) - 1) << lo
    words[word] = (words[word] & ~mask) | (value << lo)


def _byte(value, signed, name):
    """One byte of a value given in a signedness (raw bytes are accepted too)."""
    value = int(value)
    low = -128 if signed else 0
    if value < low or value > 255:
        raise ValueError(f"{name}={value} is not a {'signed' if signed else 'unsigned'} byte")
    return value & 0xFF


def _flag(value):
    return 1 if value else 0


def _words_to_bytes(words):
    return struct.pack("<16I", *[w & 0xFFFFFFFF for w in words])


def raw(words):
    """Descriptor from up to 16 explicit 32-bit words (the rest zero)."""
    words = [int(w) for w in words]
    if len(words) > DESC_WORDS:
        raise ValueError("a descriptor has 16 words")
    for w in words:
        if w < 0 or w > 0xFFFFFFFF:
            raise ValueError(f"word {w:#x} is not 32 bits")
    return _words_to_bytes(words + [0] * (DESC_WORDS - len(words)))


def words_of(desc):
    """The sixteen words of a 64-byte descriptor."""
    if len(desc) != DESC_BYTES:
        raise ValueError("a descriptor is 64 bytes")
    return list(struct.unpack("<16I", bytes(desc)))


def _header(opcode, job, wait=None, signal=None, fence=False, kl=None, irq=False,
            kl_tokens=False, kl_heads=False, out_f8=False):
    words = [0] * DESC_WORDS
    set_field(words, 0, HDR_OPCODE, opcode, "opcode")
    set_field(words, 0, HDR_JOB, job, "job")
    if wait is not None:
        set_field(words, 0, HDR_WAIT_SEM, wait, "wait")
        set_field(words, 0, HDR_WAIT_EN, 1)
    if signal is not None:
        set_field(words, 0, HDR_SIG_SEM, signal, "signal")
        set_field(words, 0, HDR_SIG_EN, 1)
    set_field(words, 0, HDR_IRQ_EN, _flag(irq))
    set_field(words, 0, HDR_FENCE, _flag(fence))
    if kl is not None:
        set_field(words, 1, HDR_KL_SLOT, kl, "kl")
        set_field(words, 1, HDR_KL_EN, 1)
    set_field(words, 1, HDR_KL_TOKENS, _flag(kl_tokens))
    set_field(words, 1, HDR_KL_HEADS, _flag(kl_heads))
    set_field(words, 1, HDR_OUT_F8, _flag(out_f8))
    return words


# ---------------------------------------------------------------------------
# Control descriptors
# ---------------------------------------------------------------------------


def nop(job, **hdr):
    """NOP: waits and signals only."""
    return _words_to_bytes(_header(OP_NOP, job, **hdr))


def job_begin(job, deadline=0, **hdr):
    """JOB_BEGIN of job ``job``; ``deadline`` in core cycles, 0 for none."""
    words = _header(OP_JOB_BEGIN, job, **hdr)
    set_field(words, JB_DEADLINE_WORD, (31, 0), deadline, "deadline")
    return _words_to_bytes(words)


def job_end(job, rec_addr, irq=True, **hdr):
    """JOB_END writing the 16-byte completion record at ``rec_addr``."""
    words = _header(OP_JOB_END, job, irq=irq, **hdr)
    rec_addr = int(rec_addr)
    if rec_addr < 0 or rec_addr >= (1 << 64):
        raise ValueError("rec_addr does not fit 64 bits")
    words[JE_REC_LO_WORD] = rec_addr & 0xFFFFFFFF
    words[JE_REC_HI_WORD] = rec_addr >> 32
    return _words_to_bytes(words)


def fence(job, **hdr):
    """FENCE: issues when every older command of the job has completed."""
    return _words_to_bytes(_header(OP_FENCE, job, **hdr))


def opcode_only(opcode, job, **hdr):
    """Descriptor with only a header (VEC, SELECT, ATTN ... of a later release)."""
    return _words_to_bytes(_header(opcode, job, **hdr))


# ---------------------------------------------------------------------------
# DMA
# ---------------------------------------------------------------------------

_DIR_NAMES = {"rd": DIR_RD, "m2s": DIR_RD, "wr": DIR_WR, "s2m": DIR_WR, "s2s": DIR_S2S}


def dir_code(direction):
    """Direction code from an int or one of 'rd'/'m2s', 'wr'/'s2m', 's2s'."""
    if isinstance(direction, str):
        return _DIR_NAMES[direction.lower()]
    return int(direction)


def dma(
    job,
    chan,
    dir,  # noqa: A002 - the specification's field name
    mem,
    spad,
    row_bytes,
    rows=1,
    planes=1,
    mem_rs=0,
    mem_ps=0,
    spad_rs=0,
    spad_ps=0,
    pad=(0, 0, 0, 0),
    pad_byte=0,
    max_len=255,
    gather=False,
    scatter=False,
    window=None,
    **hdr,
):
    """DMA 3-D transfer.

    ``dir``: 0/'rd' memory to scratchpad, 1/'wr' scratchpad to memory,
    2/'s2s' scratchpad to scratchpad (``mem`` is then the source scratchpad
    address).  ``pad`` is (top rows, bottom rows, left bytes, right bytes).
    ``*_rs`` and ``*_ps`` are the row and plane strides in bytes.
    ``window``: ``None`` or (FIRST, NUM) of a gather or scatter window (sets
    WINDOW and word 14).
    """
    words = _header(OP_DMA, job, **hdr)
    w = DMA_CTRL_WORD
    set_field(words, w, DMA_CHAN, chan, "chan")
    set_field(words, w, DMA_DIR, dir_code(dir), "dir")
    set_field(words, w, DMA_GATHER, _flag(gather))
    set_field(words, w, DMA_SCATTER, _flag(scatter))
    set_field(words, w, DMA_PAD_BYTE, _byte(pad_byte, True, "pad_byte"))
    set_field(words, w, DMA_MAX_LEN, max_len, "max_len")
    mem = int(mem)
    if mem < 0 or mem >= (1 << AXI_ADDR_W):
        raise ValueError(f"mem={mem:#x} does not fit {AXI_ADDR_W} bits")
    words[DMA_MEM_LO_WORD] = mem & 0xFFFFFFFF
    words[DMA_MEM_HI_WORD] = mem >> 32
    set_field(words, DMA_SPAD_WORD, (31, 0), spad, "spad")
    set_field(words, DMA_SIZE_WORD, DMA_ROW_BYTES, row_bytes, "row_bytes")
    set_field(words, DMA_SIZE_WORD, DMA_ROWS, rows, "rows")
    set_field(words, DMA_PLANE_WORD, DMA_PLANES, planes, "planes")
    set_field(words, DMA_MEM_RS_WORD, (31, 0), mem_rs, "mem_rs")
    set_field(words, DMA_MEM_PS_WORD, (31, 0), mem_ps, "mem_ps")
    set_field(words, DMA_SPAD_RS_WORD, (31, 0), spad_rs, "spad_rs")
    set_field(words, DMA_SPAD_PS_WORD, (31, 0), spad_ps, "spad_ps")
    top, bottom, left, right = pad
    set_field(words, DMA_HALO_TB_WORD, DMA_PAD_TOP, top, "pad_top")
    set_field(words, DMA_HALO_TB_WORD, DMA_PAD_BOTTOM, bottom, "pad_bottom")
    set_field(words, DMA_HALO_LR_WORD, DMA_PAD_LEFT, left, "pad_left")
    set_field(words, DMA_HALO_LR_WORD, DMA_PAD_RIGHT, right, "pad_right")
    if window is not None:
        first, num = window
        set_field(words, w, DMA_WINDOW, 1)
        set_field(words, DMA_WIN_WORD, DMA_WIN_FIRST, first, "first")
        set_field(words, DMA_WIN_WORD, DMA_WIN_NUM, num, "num")
    return _words_to_bytes(words)


# ---------------------------------------------------------------------------
# ARRAY: MATMUL, CONV, DWCONV
# ---------------------------------------------------------------------------

_OUT_FMT_NAMES = {"int8": OUT_INT8, "int32": OUT_INT32, "bf16": OUT_BF16, "fp32": OUT_FP32,
                  "e4m3": OUT_E4M3, "e5m2": OUT_E5M2, "fp8e4m3": OUT_E4M3,
                  "fp8e5m2": OUT_E5M2}
_IN_FMT_NAMES = {"int8": FMT_INT8, "bf16": FMT_BF16, "int4": FMT_INT4, "fp8e4m3": FMT_FP8E4M3,
                 "fp8e5m2": FMT_FP8E5M2, "e4m3": FMT_FP8E4M3, "e5m2": FMT_FP8E5M2}


def out_fmt_code(fmt):
    """Effective output format from an int or 'int8' / 'int32' / 'bf16' /
    'fp32' / 'e4m3' / 'e5m2' (an FP8 format is ``OUT_F8_FLAG`` plus its
    OUT_FMT code; an int with ``OUT_F8_FLAG`` sets OUT_F8 with any OUT_FMT,
    the reserved combinations included)."""
    if isinstance(fmt, str):
        return _OUT_FMT_NAMES[fmt.lower()]
    return int(fmt)


def set_out_fmt(words, word, rng, fmt):
    """Write an effective output format: OUT_FMT (field ``rng`` of ``word``)
    and, for an FP8 format, the header's OUT_F8 (a header keyword
    ``out_f8=True`` with another format gives a reserved combination or
    the FP8 format of that code, for descriptor-error tests)."""
    code = out_fmt_code(fmt)
    set_field(words, word, rng, code & ~OUT_F8_FLAG, "out_fmt")
    if code & OUT_F8_FLAG:
        set_field(words, 1, HDR_OUT_F8, 1)


def out_f8(words):
    """The header's OUT_F8 bit."""
    return get_field(words, 1, HDR_OUT_F8)


def effective_out_fmt(words, word, rng):
    """OUT_FMT of field ``rng`` of ``word`` with OUT_F8 folded in."""
    return get_field(words, word, rng) | (OUT_F8_FLAG if out_f8(words) else 0)


def _array_common(
    words,
    a,
    b,
    c,
    p,
    a_stride,
    b_stride,
    c_stride,
    a_signed,
    b_signed,
    a_kmajor,
    b_kmajor,
    out_fmt,
    out_signed,
    bias,
    clip,
    a_zp,
    out_zp,
    in_fmt,
    sparse,
):
    w = AR_FLAGS_WORD
    set_field(words, w, AR_A_SIGNED, _flag(a_signed))
    set_field(words, w, AR_B_SIGNED, _flag(b_signed))
    set_field(words, w, AR_B_KMAJOR, _flag(b_kmajor))
    set_field(words, w, AR_A_KMAJOR, _flag(a_kmajor))
    set_out_fmt(words, w, AR_OUT_FMT, out_fmt)
    set_field(words, w, AR_BIAS_EN, _flag(bias))
    set_field(words, w, AR_CLIP_EN, _flag(clip is not None))
    if isinstance(in_fmt, str):
        in_fmt = _IN_FMT_NAMES[in_fmt.lower()]
    set_field(words, w, AR_IN_FMT, in_fmt, "in_fmt")
    set_field(words, w, AR_SPARSE, _flag(sparse))
    set_field(words, w, AR_OUT_SIGNED, _flag(out_signed))
    set_field(words, w, AR_A_ZP, _byte(a_zp, a_signed, "a_zp"), "a_zp")
    set_field(words, w, AR_OUT_ZP, _byte(out_zp, out_signed, "out_zp"), "out_zp")
    if clip is not None:
        lo, hi = clip
        set_field(words, AR_CLIP_WORD, AR_CLIP_LO, _byte(lo, out_signed, "clip_lo"))
        set_field(words, AR_CLIP_WORD, AR_CLIP_HI, _byte(hi, out_signed, "clip_hi"))
    set_field(words, AR_A_ADDR_WORD, (31, 0), a, "a")
    set_field(words, AR_B_ADDR_WORD, (31, 0), b, "b")
    set_field(words, AR_C_ADDR_WORD, (31, 0), c, "c")
    set_field(words, AR_P_ADDR_WORD, (31, 0), p, "p")
    set_field(words, AR_A_STRIDE_WORD, (31, 0), a_stride, "a_stride")
    set_field(words, AR_B_STRIDE_WORD, (31, 0), b_stride, "b_stride")
    set_field(words, AR_C_STRIDE_WORD, (31, 0), c_stride, "c_stride")


def matmul(
    job,
    a,
    b,
    c,
    p,
    m,
    n,
    k,
    a_stride,
    b_stride,
    c_stride,
    a_signed=False,
    b_signed=True,
    a_kmajor=False,
    b_kmajor=False,
    out_fmt="int8",
    out_signed=True,
    bias=True,
    clip=None,
    a_zp=0,
    out_zp=0,
    in_fmt=0,
    sparse=False,
    hm_n=False,
    hm_k=False,
    head_n=0,
    head_k=0,
    grouped=False,
    group_k=0,
    a_plane=0,
    c_trans=False,
    mode_rsvd=0,
    a_gkmajor=False,
    a_gstride=0,
    b_gstride=False,
    acc=None,
    acc_stride=0,
    fp_path=False,
    imp_head=False,
    group_skip=0,
    imp_hidx=0,
    **hdr,
):
    """MATMUL C[m][n] = sum_k (a(m,k) - a_zp) * (b(k,n) - zb(n)), post-processed.

    ``a``, ``b``, ``c``, ``p``: scratchpad byte addresses of A, B, C and the
    parameter records.  ``clip``: ``None`` or (lo, hi) in the output's
    signedness.  ``out_fmt``: 'int8', 'int32' or a code.  The mode word
    (word 13): ``grouped`` and ``group_k`` (GROUPED, GROUP_K), ``a_plane``
    (0 INT8, 1 or 'hi' high nibble plane, 2 or 'lo' low plane, 3 reserved),
    ``c_trans`` (transposed output) and ``mode_rsvd`` (bits 15:9, for
    descriptor-error tests); the attention extensions ``a_gkmajor`` with
    ``a_gstride`` (w14 31:16), ``b_gstride``, ``acc`` (None, or the ACC
    address: sets ACC_C and w15) with ``acc_stride`` (w3 31:16),
    ``fp_path``, ``imp_head`` and ``group_skip`` (w14 15:0); ``imp_hidx``
    (w14 7:0, IMP_HEAD without GROUPED: the head of every column's sum).
    """
    words = _header(OP_MATMUL, job, **hdr)
    _array_common(
        words, a, b, c, p, a_stride, b_stride, c_stride, a_signed, b_signed, a_kmajor,
        b_kmajor, out_fmt, out_signed, bias, clip, a_zp, out_zp, in_fmt, sparse,
    )
    set_field(words, AR_DIM0_WORD, AR_M, m, "m")
    set_field(words, AR_DIM0_WORD, AR_N, n, "n")
    set_field(words, AR_DIM1_WORD, AR_K, k, "k")
    set_field(words, AR_FLAGS_WORD, AR_HM_N, _flag(hm_n))
    set_field(words, AR_FLAGS_WORD, AR_HM_K, _flag(hm_k))
    set_field(words, AR_OUT_WORD, AR_HEAD_N, head_n, "head_n")
    set_field(words, AR_OUT_WORD, AR_HEAD_K, head_k, "head_k")
    if isinstance(a_plane, str):
        a_plane = {"int8": A_PLANE_INT8, "hi": A_PLANE_HI, "lo": A_PLANE_LO}[a_plane.lower()]
    set_field(words, AR_MODE_WORD, AR_GROUPED, _flag(grouped))
    set_field(words, AR_MODE_WORD, AR_GROUP_K, group_k, "group_k")
    set_field(words, AR_MODE_WORD, AR_A_PLANE, a_plane, "a_plane")
    set_field(words, AR_MODE_WORD, AR_C_TRANS, _flag(c_trans))
    set_field(words, AR_MODE_WORD, AR_MODE_RSVD, mode_rsvd, "mode_rsvd")
    set_field(words, AR_MODE_WORD, AR_A_GKMAJOR, _flag(a_gkmajor))
    set_field(words, AR_MODE_WORD, AR_B_GSTRIDE, _flag(b_gstride))
    set_field(words, AR_MODE_WORD, AR_ACC_C, _flag(acc is not None))
    set_field(words, AR_MODE_WORD, AR_FP_PATH, _flag(fp_path))
    set_field(words, AR_MODE_WORD, AR_IMP_HEAD, _flag(imp_head))
    if a_gstride or group_skip:
        set_field(words, AR_GRP_WORD, AR_A_GSTRIDE, a_gstride, "a_gstride")
        set_field(words, AR_GRP_WORD, AR_GROUP_SKIP, group_skip, "group_skip")
    if imp_hidx:
        set_field(words, AR_GRP_WORD, AR_IMP_HIDX, imp_hidx, "imp_hidx")
    if acc is not None:
        words[AR_ACC_WORD] = acc
    if acc_stride:
        set_field(words, AR_ACC_STRIDE_WORD, AR_ACC_STRIDE, acc_stride, "acc_stride")
    return _words_to_bytes(words)


def _conv_like(
    opcode,
    job,
    a,
    b,
    c,
    p,
    n,
    cin,
    batch,
    oh,
    ow,
    kh,
    kw,
    a_stride,
    b_stride,
    c_stride,
    img_stride,
    c_pitch,
    sh,
    sw,
    dh,
    dw,
    a_signed,
    b_signed,
    a_kmajor,
    b_kmajor,
    out_fmt,
    out_signed,
    bias,
    clip,
    a_zp,
    out_zp,
    in_fmt,
    sparse,
    hdr,
):
    words = _header(opcode, job, **hdr)
    _array_common(
        words, a, b, c, p, a_stride, b_stride, c_stride, a_signed, b_signed, a_kmajor,
        b_kmajor, out_fmt, out_signed, bias, clip, a_zp, out_zp, in_fmt, sparse,
    )
    set_field(words, AR_PITCH_WORD, AR_C_PITCH, c_pitch, "c_pitch")
    set_field(words, AR_DIM0_WORD, AR_N, n, "n")
    set_field(words, AR_DIM1_WORD, AR_K, cin, "c")
    set_field(words, AR_DIM1_WORD, AR_BATCH, batch, "batch")
    for rng, value, name in (
        (AR_KH, kh, "kh"),
        (AR_KW, kw, "kw"),
        (AR_SH, sh, "sh"),
        (AR_SW, sw, "sw"),
        (AR_DH, dh, "dh"),
        (AR_DW, dw, "dw"),
    ):
        set_field(words, AR_KERN_WORD, rng, value, name)
    set_field(words, AR_OUT_WORD, AR_OH, oh, "oh")
    set_field(words, AR_OUT_WORD, AR_OW, ow, "ow")
    set_field(words, AR_IMG_WORD, (31, 0), img_stride, "img_stride")
    return _words_to_bytes(words)


def conv(
    job,
    a,
    b,
    c,
    p,
    n,
    cin,
    batch,
    oh,
    ow,
    kh,
    kw,
    a_stride,
    b_stride,
    c_stride,
    img_stride,
    c_pitch,
    sh=1,
    sw=1,
    dh=1,
    dw=1,
    a_signed=False,
    b_signed=True,
    b_kmajor=False,
    out_fmt="int8",
    out_signed=True,
    bias=True,
    clip=None,
    a_zp=0,
    out_zp=0,
    a_kmajor=False,
    in_fmt=0,
    sparse=False,
    **hdr,
):
    """CONV over a padded NHWC input.

    ``n`` output channels, ``cin`` input channels, ``batch`` images of
    ``oh`` x ``ow`` output pixels, kernel ``kh`` x ``kw``, strides ``sh``,
    ``sw``, dilations ``dh``, ``dw``.  ``a_stride`` is the padded input row
    pitch, ``c_pitch`` the bytes per input pixel, ``img_stride`` the bytes
    between input images, ``b_stride`` the bytes between weight rows as
    stored (per output channel, or per k with ``b_kmajor``).
    """
    return _conv_like(
        OP_CONV, job, a, b, c, p, n, cin, batch, oh, ow, kh, kw, a_stride, b_stride,
        c_stride, img_stride, c_pitch, sh, sw, dh, dw, a_signed, b_signed, a_kmajor,
        b_kmajor, out_fmt, out_signed, bias, clip, a_zp, out_zp, in_fmt, sparse, hdr,
    )


def dwconv(
    job,
    a,
    b,
    c,
    p,
    ch,
    batch,
    oh,
    ow,
    kh,
    kw,
    a_stride,
    b_stride,
    c_stride,
    img_stride,
    c_pitch,
    sh=1,
    sw=1,
    dh=1,
    dw=1,
    a_signed=False,
    b_signed=True,
    out_fmt="int8",
    out_signed=True,
    bias=True,
    clip=None,
    a_zp=0,
    out_zp=0,
    n=None,
    a_kmajor=False,
    b_kmajor=False,
    in_fmt=0,
    sparse=False,
    **hdr,
):
    """DWCONV: ``ch`` channels (N = C = ``ch`` unless ``n`` is given).

    Weights ``w(ky,kx,n)`` at ``b + (ky*kw + kx)*b_stride + n``; the input is
    addressed as for ``conv``.
    """
    return _conv_like(
        OP_DWCONV, job, a, b, c, p, ch if n is None else n, ch, batch, oh, ow, kh, kw,
        a_stride, b_stride, c_stride, img_stride, c_pitch, sh, sw, dh, dw, a_signed,
        b_signed, a_kmajor, b_kmajor, out_fmt, out_signed, bias, clip, a_zp, out_zp,
        in_fmt, sparse, hdr,
    )


# ---------------------------------------------------------------------------
# SELECT class: top-k selection and importance tables
# ---------------------------------------------------------------------------

_SRC_NAMES = {"tokens": 0, "token": 0, "heads": 1, "head": 1}


def _src_code(src):
    if isinstance(src, str):
        return _SRC_NAMES[src.lower()]
    return int(src)


def select(job, slot, k, src="tokens", mass=False, p=None, **hdr):
    """SELECT: keep the top ``k`` token (or head) scores, write the keep
    list into keep-list slot ``slot`` (KL_EN; pass ``slot=None`` to build
    the illegal form without it).  ``mass=True`` sets MASS
    (probability-mass selection, ``k`` the cap) and ``p`` the fraction
    ``P`` (w3 bits 16:0; given without MASS it builds the illegal form)."""
    words = _header(OP_SELECT, job, kl=slot, **hdr)
    set_field(words, SEL_WORD, SEL_K, k, "k")
    set_field(words, SEL_WORD, SEL_SRC, _src_code(src), "src")
    set_field(words, SEL_WORD, SEL_MASS, int(bool(mass)), "mass")
    if p is not None:
        set_field(words, SEL_P_WORD, SEL_P, p, "p")
    return _words_to_bytes(words)


def select_mass(job, slot, k, p, src="tokens", **hdr):
    """SELECT with MASS: keep the smallest leading set of candidates whose
    mass reaches ``p / 65536`` of the candidates' mass, at most ``k``."""
    return select(job, slot, k, src=src, mass=True, p=p, **hdr)


def imp_clear(job, tokens, heads, warmup=0, **hdr):
    """IMP_CLEAR: scores to +0, ``tokens`` valid tokens and ``heads`` valid
    heads not pruned, warm-up count ``warmup``, layer count 0."""
    words = _header(OP_IMP_CLEAR, job, **hdr)
    set_field(words, IMPC_WORD, IMPC_TOKENS, tokens, "tokens")
    set_field(words, IMPC_WORD, IMPC_HEADS, heads, "heads")
    set_field(words, IMPC_WORD, IMPC_WARMUP, warmup, "warmup")
    return _words_to_bytes(words)


def imp_store(job, addr, **hdr):
    """IMP_STORE: write the table image at scratchpad byte address ``addr``."""
    words = _header(OP_IMP_STORE, job, **hdr)
    set_field(words, IMP_ADDR_WORD, (31, 0), addr, "addr")
    return _words_to_bytes(words)


def imp_load(job, addr, **hdr):
    """IMP_LOAD: set the tables from the image at ``addr``."""
    words = _header(OP_IMP_LOAD, job, **hdr)
    set_field(words, IMP_ADDR_WORD, (31, 0), addr, "addr")
    return _words_to_bytes(words)


def imp_add(job, addr, first, count, src="tokens", **hdr):
    """IMP_ADD: add ``count`` FP32 values at scratchpad ``addr`` into table
    entries ``first``..``first + count - 1`` of the token (or head) scores."""
    words = _header(OP_IMP_ADD, job, **hdr)
    set_field(words, SEL_WORD, SEL_SRC, _src_code(src), "src")
    set_field(words, IMP_ADDR_WORD, (31, 0), addr, "addr")
    set_field(words, IMPA_WORD, IMPA_FIRST, first, "first")
    set_field(words, IMPA_WORD, IMPA_COUNT, count, "count")
    return _words_to_bytes(words)


def keep_slot(indices, head_mask=0):
    """Bytes of a keep-list slot as software writes it: COUNT, HEAD_MASK,
    four zero bytes, the u16 indices."""
    indices = [int(i) for i in indices]
    return struct.pack(f"<HH4x{len(indices)}H", len(indices), head_mask & 0xFFFF, *indices)


def image_bytes(max_tokens, max_heads):
    """Size of the importance-table image of a configuration."""
    return IMG_HDR_BYTES + max_tokens // 8 + 4 * max_heads + 4 * max_tokens


# ---------------------------------------------------------------------------
# ATTN (attention sequencer page, "Descriptor")
# ---------------------------------------------------------------------------

_ATTN_OUT_NAMES = {"int8": OUT_INT8, "bf16": OUT_BF16}


def attn(job, h, dim, t, q, o, o_stride, k, v, work, param, nq=1, q_pos0=0, many=False,
         causal=False, nibble=False, imp=False, out_fmt="int8", out_signed=True, k_chan=0,
         v_chan=1, k_lo=0, k_tstride=None, v_tstride=None, kv_stream=False, **hdr):
    """ATTN: one attention layer step over ``h`` heads of dimension ``dim``
    and ``t`` tokens.  ``q``, ``o``, ``work`` and ``param`` are scratchpad
    byte addresses, ``k``, ``v`` and ``k_lo`` 40-bit memory addresses; the
    token strides default to ``h * dim`` bytes (``h * dim / 2`` for the
    nibble planes).  ``out_fmt`` is 'int8', 'bf16' or a raw 2-bit code; the
    keep list comes from the header keywords ``kl``, ``kl_tokens`` and
    ``kl_heads``; ``kv_stream`` sets KV_STREAM (MANY with K and V
    streamed)."""
    words = _header(OP_ATTN, job, **hdr)
    fmt = _ATTN_OUT_NAMES[out_fmt.lower()] if isinstance(out_fmt, str) else int(out_fmt)
    w = ATTN_FLAGS_WORD
    set_field(words, w, ATTN_MANY, _flag(many))
    set_field(words, w, ATTN_CAUSAL, _flag(causal))
    set_field(words, w, ATTN_NIBBLE, _flag(nibble))
    set_field(words, w, ATTN_IMP_EN, _flag(imp))
    set_field(words, w, ATTN_KV_STREAM, _flag(kv_stream))
    set_field(words, w, ATTN_OUT_FMT, fmt, "out_fmt")
    set_field(words, w, ATTN_OUT_SIGNED, _flag(out_signed))
    set_field(words, w, ATTN_K_CHAN, k_chan, "k_chan")
    set_field(words, w, ATTN_V_CHAN, v_chan, "v_chan")
    set_field(words, ATTN_DIM_WORD, ATTN_H, h, "h")
    set_field(words, ATTN_DIM_WORD, ATTN_D, dim, "dim")
    set_field(words, ATTN_DIM_WORD, ATTN_T, t, "t")
    set_field(words, ATTN_QRY_WORD, ATTN_NQ, nq, "nq")
    set_field(words, ATTN_QRY_WORD, ATTN_Q_POS0, q_pos0, "q_pos0")
    set_field(words, ATTN_Q_WORD, (31, 0), q, "q")
    set_field(words, ATTN_O_WORD, (31, 0), o, "o")
    set_field(words, ATTN_O_STRIDE_WORD, (31, 0), o_stride, "o_stride")
    for addr, lo_word, hi_rng, name in ((k, ATTN_K_LO_WORD, ATTN_K_HI, "k"),
                                        (v, ATTN_V_LO_WORD, ATTN_V_HI, "v"),
                                        (k_lo, ATTN_KLO_LO_WORD, ATTN_KLO_HI, "k_lo")):
        if not 0 <= int(addr) < (1 << AXI_ADDR_W):
            raise ValueError(f"{name}={addr:#x} is not a {AXI_ADDR_W}-bit address")
        set_field(words, lo_word, (31, 0), int(addr) & 0xFFFFFFFF, name)
        set_field(words, ATTN_ADDR_HI_WORD, hi_rng, int(addr) >> 32, name)
    row = h * dim // 2 if nibble else h * dim
    set_field(words, ATTN_STRIDE_WORD, ATTN_K_TSTRIDE, row if k_tstride is None else k_tstride,
              "k_tstride")
    set_field(words, ATTN_STRIDE_WORD, ATTN_V_TSTRIDE, h * dim if v_tstride is None else v_tstride,
              "v_tstride")
    set_field(words, ATTN_WORK_WORD, (31, 0), work, "work")
    set_field(words, ATTN_PARAM_WORD, (31, 0), param, "param")
    return _words_to_bytes(words)


def attn_params(scale, l_thr, out_scale, q_zp=0, k_zp=0, v_zp=0, out_zp=0, out_signed=True):
    """The 16-byte ATTN parameter record: ``scale``, ``l_thr`` and
    ``out_scale`` as Python floats (rounded to FP32) or, given as ``int``,
    raw FP32 bit patterns; the zero points of Q, K and V are int8, OUT_ZP is
    in the output's signedness."""

    def f32(x):
        if isinstance(x, int):
            return struct.pack("<I", x & 0xFFFFFFFF)
        return struct.pack("<f", x)

    zps = bytes([_byte(q_zp, True, "q_zp"), _byte(k_zp, True, "k_zp"), _byte(v_zp, True, "v_zp"),
                 _byte(out_zp, out_signed, "out_zp")])
    return f32(scale) + f32(l_thr) + f32(out_scale) + zps


# ---------------------------------------------------------------------------
# Parameter records
# ---------------------------------------------------------------------------


def param_records(bias, mult, shift, b_zp):
    """Bytes of the per-channel parameter table (16 bytes per channel).

    ``bias`` int32, ``mult`` int32 (Q31), ``shift`` 0..31, ``b_zp`` the B zero
    point in B's signedness (-128..255 accepted, stored as its low byte).
    Scalars are broadcast to the longest sequence.
    """
    seqs = [bias, mult, shift, b_zp]
    length = max((len(s) for s in seqs if hasattr(s, "__len__")), default=1)
    cols = [list(s) if hasattr(s, "__len__") else [s] * length for s in seqs]
    if any(len(col) != length for col in cols):
        raise ValueError("parameter sequences differ in length")
    out = bytearray()
    for bias_n, mult_n, shift_n, zp_n in zip(*cols):
        bias_n, mult_n, shift_n, zp_n = int(bias_n), int(mult_n), int(shift_n), int(zp_n)
        if not -(1 << 31) <= bias_n < (1 << 31):
            raise ValueError(f"bias {bias_n} is not int32")
        if not -(1 << 31) <= mult_n < (1 << 31):
            raise ValueError(f"mult {mult_n} is not int32")
        if not 0 <= shift_n <= 255:
            raise ValueError(f"shift {shift_n} is not a byte")
        if not -128 <= zp_n <= 255:
            raise ValueError(f"b_zp {zp_n} is not a byte")
        out += struct.pack("<iiBB6x", bias_n, mult_n, shift_n, zp_n & 0xFF)
    return bytes(out)


def pack_int4(weights, fill=None):
    """Pack 4-bit weights two per byte along the last axis (Descriptors,
    jobs and numerics, "INT4 weights"): channel ``2p`` in bits 3:0 and
    channel ``2p+1`` in bits 7:4 of byte ``p``. ``weights`` holds int4
    (-8..7) or uint4 (0..15) values; with an odd channel count the unused
    high nibble of the last byte is ``fill`` (0 by default, any nibble:
    the hardware ignores it). Returns uint8 bytes with ``ceil(N/2)`` on the
    last axis."""
    w = np.asarray(weights, dtype=np.int64)
    if w.size and (w.min() < -8 or w.max() > 15):
        raise ValueError("INT4 weights must lie in -8..15")
    n = w.shape[-1]
    if n % 2:
        pad = np.full(w.shape[:-1] + (1,), 0 if fill is None else fill, dtype=np.int64)
        w = np.concatenate([w, pad], axis=-1)
    nib = w & 15
    return (nib[..., 0::2] | (nib[..., 1::2] << 4)).astype(np.uint8)


# ---------------------------------------------------------------------------
# Decoding (debug aid)
# ---------------------------------------------------------------------------


def decode(desc):
    """Dictionary of the fields of a descriptor (for debug messages)."""
    words = words_of(desc)
    opcode = get_field(words, 0, HDR_OPCODE)
    out = {
        "opcode": opcode,
        "op": OPCODE_NAMES.get(opcode, f"ILLEGAL_{opcode:#04x}"),
        "job": get_field(words, 0, HDR_JOB),
        "wait": get_field(words, 0, HDR_WAIT_SEM) if get_field(words, 0, HDR_WAIT_EN) else None,
        "signal": get_field(words, 0, HDR_SIG_SEM) if get_field(words, 0, HDR_SIG_EN) else None,
        "irq": bool(get_field(words, 0, HDR_IRQ_EN)),
        "fence": bool(get_field(words, 0, HDR_FENCE)),
        "kl": get_field(words, 1, HDR_KL_SLOT) if get_field(words, 1, HDR_KL_EN) else None,
        "kl_tokens": bool(get_field(words, 1, HDR_KL_TOKENS)),
        "kl_heads": bool(get_field(words, 1, HDR_KL_HEADS)),
        "out_f8": bool(get_field(words, 1, HDR_OUT_F8)),
        "words": words,
    }
    if opcode == OP_JOB_BEGIN:
        out["deadline"] = words[JB_DEADLINE_WORD]
    elif opcode == OP_JOB_END:
        out["rec_addr"] = words[JE_REC_LO_WORD] | (words[JE_REC_HI_WORD] << 32)
    elif opcode == OP_DMA:
        w = DMA_CTRL_WORD
        out.update(
            chan=get_field(words, w, DMA_CHAN),
            dir=get_field(words, w, DMA_DIR),
            gather=get_field(words, w, DMA_GATHER),
            scatter=get_field(words, w, DMA_SCATTER),
            pad_byte=get_field(words, w, DMA_PAD_BYTE),
            max_len=get_field(words, w, DMA_MAX_LEN),
            mem=words[DMA_MEM_LO_WORD] | (words[DMA_MEM_HI_WORD] << 32),
            spad=words[DMA_SPAD_WORD],
            row_bytes=get_field(words, DMA_SIZE_WORD, DMA_ROW_BYTES),
            rows=get_field(words, DMA_SIZE_WORD, DMA_ROWS),
            planes=get_field(words, DMA_PLANE_WORD, DMA_PLANES),
            mem_rs=words[DMA_MEM_RS_WORD],
            mem_ps=words[DMA_MEM_PS_WORD],
            spad_rs=words[DMA_SPAD_RS_WORD],
            spad_ps=words[DMA_SPAD_PS_WORD],
            pad=(
                get_field(words, DMA_HALO_TB_WORD, DMA_PAD_TOP),
                get_field(words, DMA_HALO_TB_WORD, DMA_PAD_BOTTOM),
                get_field(words, DMA_HALO_LR_WORD, DMA_PAD_LEFT),
                get_field(words, DMA_HALO_LR_WORD, DMA_PAD_RIGHT),
            ),
            window=get_field(words, w, DMA_WINDOW),
            win_first=get_field(words, DMA_WIN_WORD, DMA_WIN_FIRST),
            win_num=get_field(words, DMA_WIN_WORD, DMA_WIN_NUM),
        )
    elif opcode in (OP_MATMUL, OP_CONV, OP_DWCONV):
        w = AR_FLAGS_WORD
        out.update(
            a_signed=get_field(words, w, AR_A_SIGNED),
            b_signed=get_field(words, w, AR_B_SIGNED),
            b_kmajor=get_field(words, w, AR_B_KMAJOR),
            a_kmajor=get_field(words, w, AR_A_KMAJOR),
            out_fmt=effective_out_fmt(words, w, AR_OUT_FMT),
            bias_en=get_field(words, w, AR_BIAS_EN),
            clip_en=get_field(words, w, AR_CLIP_EN),
            in_fmt=get_field(words, w, AR_IN_FMT),
            sparse=get_field(words, w, AR_SPARSE),
            out_signed=get_field(words, w, AR_OUT_SIGNED),
            a_zp=get_field(words, w, AR_A_ZP),
            out_zp=get_field(words, w, AR_OUT_ZP),
            clip_lo=get_field(words, AR_CLIP_WORD, AR_CLIP_LO),
            clip_hi=get_field(words, AR_CLIP_WORD, AR_CLIP_HI),
            c_pitch=get_field(words, AR_PITCH_WORD, AR_C_PITCH),
            a=words[AR_A_ADDR_WORD],
            b=words[AR_B_ADDR_WORD],
            c=words[AR_C_ADDR_WORD],
            p=words[AR_P_ADDR_WORD],
            a_stride=words[AR_A_STRIDE_WORD],
            b_stride=words[AR_B_STRIDE_WORD],
            c_stride=words[AR_C_STRIDE_WORD],
            m=get_field(words, AR_DIM0_WORD, AR_M),
            n=get_field(words, AR_DIM0_WORD, AR_N),
            k=get_field(words, AR_DIM1_WORD, AR_K),
            batch=get_field(words, AR_DIM1_WORD, AR_BATCH),
            kh=get_field(words, AR_KERN_WORD, AR_KH),
            kw=get_field(words, AR_KERN_WORD, AR_KW),
            sh=get_field(words, AR_KERN_WORD, AR_SH),
            sw=get_field(words, AR_KERN_WORD, AR_SW),
            dh=get_field(words, AR_KERN_WORD, AR_DH),
            dw=get_field(words, AR_KERN_WORD, AR_DW),
            oh=get_field(words, AR_OUT_WORD, AR_OH),
            ow=get_field(words, AR_OUT_WORD, AR_OW),
            img_stride=words[AR_IMG_WORD],
            hm_n=get_field(words, w, AR_HM_N),
            hm_k=get_field(words, w, AR_HM_K),
            head_n=get_field(words, AR_OUT_WORD, AR_HEAD_N),
            head_k=get_field(words, AR_OUT_WORD, AR_HEAD_K),
        )
        if opcode == OP_MATMUL:
            out.update(
                grouped=get_field(words, AR_MODE_WORD, AR_GROUPED),
                group_k=get_field(words, AR_MODE_WORD, AR_GROUP_K),
                a_plane=get_field(words, AR_MODE_WORD, AR_A_PLANE),
                c_trans=get_field(words, AR_MODE_WORD, AR_C_TRANS),
                mode_rsvd=get_field(words, AR_MODE_WORD, AR_MODE_RSVD),
                a_gkmajor=get_field(words, AR_MODE_WORD, AR_A_GKMAJOR),
                b_gstride=get_field(words, AR_MODE_WORD, AR_B_GSTRIDE),
                acc_c=get_field(words, AR_MODE_WORD, AR_ACC_C),
                fp_path_bit=get_field(words, AR_MODE_WORD, AR_FP_PATH),
                imp_head=get_field(words, AR_MODE_WORD, AR_IMP_HEAD),
                group_skip=get_field(words, AR_GRP_WORD, AR_GROUP_SKIP),
                a_gstride=get_field(words, AR_GRP_WORD, AR_A_GSTRIDE),
                imp_hidx=get_field(words, AR_GRP_WORD, AR_IMP_HIDX),
                imp_hidx_rsvd=get_field(words, AR_GRP_WORD, AR_IMP_HIDX_RSVD),
                acc=words[AR_ACC_WORD],
                acc_stride=get_field(words, AR_ACC_STRIDE_WORD, AR_ACC_STRIDE),
            )
        else:
            out.update(grouped=0, group_k=0, a_plane=0, c_trans=0, mode_rsvd=0, a_gkmajor=0,
                       b_gstride=0, acc_c=0, fp_path_bit=0, imp_head=0, group_skip=0,
                       a_gstride=0, imp_hidx=0, imp_hidx_rsvd=0, acc=0, acc_stride=0)
    elif opcode == OP_SELECT:
        out.update(k=get_field(words, SEL_WORD, SEL_K), src=get_field(words, SEL_WORD, SEL_SRC),
                   mass=get_field(words, SEL_WORD, SEL_MASS),
                   p=get_field(words, SEL_P_WORD, SEL_P))
    elif opcode == OP_IMP_CLEAR:
        out.update(tokens=get_field(words, IMPC_WORD, IMPC_TOKENS),
                   heads=get_field(words, IMPC_WORD, IMPC_HEADS),
                   warmup=get_field(words, IMPC_WORD, IMPC_WARMUP))
    elif opcode in (OP_IMP_STORE, OP_IMP_LOAD, OP_IMP_ADD):
        out["addr"] = words[IMP_ADDR_WORD]
        if opcode == OP_IMP_ADD:
            out.update(src=get_field(words, SEL_WORD, SEL_SRC),
                       first=get_field(words, IMPA_WORD, IMPA_FIRST),
                       count=get_field(words, IMPA_WORD, IMPA_COUNT))
    return out


# ---------------------------------------------------------------------------
# Descriptor ring placement
# ---------------------------------------------------------------------------


def mem_write(mem, addr, data):
    """Write ``data`` at ``addr`` of a bytearray, a uint8 NumPy array, or any
    object with a ``write(addr, data)`` method (the model, a memory agent)."""
    data = bytes(data)
    if isinstance(mem, (bytearray, memoryview)):
        mem[addr:addr + len(data)] = data
    elif hasattr(mem, "dtype"):
        mem[addr:addr + len(data)] = list(data)
    elif hasattr(mem, "write"):
        mem.write(addr, data)
    else:
        raise TypeError("memory must be a bytearray, a NumPy array or have write(addr, data)")


class RingFull(Exception):
    """More descriptors than free ring slots."""


class Ring:
    """Software view of one descriptor ring.

    ``push(mem, descs)`` writes one descriptor or a sequence of them at the
    producer index (wrapping at ``size``) and returns the new producer index,
    which the caller writes to RING_PROD.  ``cons`` is this view of the
    consumer index: set it (or call ``retire``) from the RING_CONS register.
    At most ``size - 1`` descriptors are pending.
    """

    def __init__(self, base, size):
        if base % DESC_BYTES:
            raise ValueError("ring base must be 64-byte aligned")
        if not 1 <= size <= 0xFFFF:
            raise ValueError("ring size is 1..65535 entries")
        self.base = base
        self.size = size
        self.prod = 0
        self.cons = 0

    def slot_addr(self, index):
        """Memory address of ring slot ``index``."""
        return self.base + (index % self.size) * DESC_BYTES

    def pending(self):
        """Descriptors written and not yet retired."""
        return (self.prod - self.cons) % self.size

    def free(self):
        """Descriptors that can be pushed before the ring is full."""
        return self.size - 1 - self.pending()

    def push(self, mem, descs):
        """Place descriptors at the producer index; return the new index."""
        if isinstance(descs, (bytes, bytearray)):
            descs = [descs]
        descs = list(descs)
        if len(descs) > self.free():
            raise RingFull(f"{len(descs)} descriptors, {self.free()} free slots")
        for desc in descs:
            if len(desc) != DESC_BYTES:
                raise ValueError("a descriptor is 64 bytes")
            mem_write(mem, self.slot_addr(self.prod), desc)
            self.prod = (self.prod + 1) % self.size
        return self.prod

    place = push

    def retire(self, cons):
        """Update the consumer view from the RING_CONS register."""
        self.cons = cons % self.size
