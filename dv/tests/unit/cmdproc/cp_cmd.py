"""One descriptor placed in a ring, as the command processor scoreboard
follows it: where it is, what the specification says about it (issue class,
ordering attributes, static status) and what was observed (offer,
acceptance, completion, retirement)."""

from dataclasses import dataclass, field

from model import nh_checks as C
from model import nh_desc as D

ENG_CTRL = D.DEFS["NH_ENG_CTRL"]
CTRL_OPS = (D.OP_NOP, D.OP_JOB_BEGIN, D.OP_JOB_END, D.OP_FENCE)
# Issue classes (the command processor unit page, "Issue classes").
CLASS_OF = {
    D.OP_MATMUL: D.DEFS["NH_ENG_ARRAY"],
    D.OP_CONV: D.DEFS["NH_ENG_ARRAY"],
    D.OP_DWCONV: D.DEFS["NH_ENG_ARRAY"],
    D.OP_VEC: D.DEFS["NH_ENG_VECTOR"],
    D.OP_FTAB_LOAD: D.DEFS["NH_ENG_VECTOR"],
    D.OP_SELECT: D.DEFS["NH_ENG_SELECT"],
    D.OP_IMP_CLEAR: D.DEFS["NH_ENG_SELECT"],
    D.OP_ATTN: D.DEFS["NH_ENG_ATTN"],
}


def issue_class(desc):
    """Engine index of a descriptor by its opcode (and CHAN for DMA); CTRL
    for control opcodes and unknown opcodes."""
    words = D.words_of(desc)
    op = D.get_field(words, 0, D.HDR_OPCODE)
    if op == D.OP_DMA:
        return D.get_field(words, D.DMA_CTRL_WORD, D.DMA_CHAN)
    return CLASS_OF.get(op, ENG_CTRL)


def static_status(desc, eng_present):
    """Static status of the decode stage (unit page, "CTRL commands and
    jobs"): unknown opcode or a reserved field of a CTRL descriptor is
    DESC_ERR, an engine absent from ENG_PRESENT is NO_ENGINE. Engine-level
    field checks belong to the engines."""
    words = D.words_of(desc)
    op = D.get_field(words, 0, D.HDR_OPCODE)
    if op not in D.OPCODE_NAMES:
        return D.ST_DESC_ERR
    if op in CTRL_OPS:
        first_reserved = {D.OP_NOP: 2, D.OP_FENCE: 2, D.OP_JOB_BEGIN: 3, D.OP_JOB_END: 4}[op]
        if not C.control_ok(words, first_reserved):
            return D.ST_DESC_ERR
        return D.ST_OK
    eng = issue_class(desc)
    if not (eng_present >> eng) & 1:
        return D.ST_NO_ENGINE
    return D.ST_OK


@dataclass(eq=False)
class CpCmd:
    uid: int
    ring: int
    index: int
    addr: int
    desc: bytes
    job: int  # the job the program places it in (JOB field of JOB_BEGIN)
    eng: int  # issue class; ENG_CTRL for CTRL and error entries
    st: int  # expected static status
    op: int = 0
    wait: int = None
    signal: int = None
    fence: bool = False
    kl: int = None
    seq: int = 0
    offered: int = None
    accepted: int = None
    completed: int = None
    status: int = None
    retired: int = None
    dropped: bool = False
    aborted: bool = False
    extra: dict = field(default_factory=dict)

    @classmethod
    def make(cls, uid, ring, index, addr, desc, job, eng_present):
        f = D.decode(desc)
        st = static_status(desc, eng_present)
        eng = issue_class(desc) if st == D.ST_OK else ENG_CTRL
        return cls(uid, ring, index, addr, bytes(desc), job, eng, st, op=f["opcode"],
                   wait=f["wait"], signal=f["signal"], fence=f["fence"], kl=f["kl"])

    @property
    def on_engine(self):
        return self.eng != ENG_CTRL

    @property
    def barrier(self):
        return self.op in (D.OP_FENCE, D.OP_JOB_BEGIN, D.OP_JOB_END) and self.st == D.ST_OK

    @property
    def name(self):
        return f"{D.OPCODE_NAMES.get(self.op, hex(self.op))}#{self.uid}(r{self.ring}[{self.index}])"
