"""Transaction-level reference model of Nuthatch-NPU.

``NpuModel(cfg)`` maps the command rings and a memory image to the resulting
memory image, scratchpad image, completion records and fault record, from
the specification (Descriptors, jobs and numerics; Unit interfaces; Fault
sources; the command processor unit page; the shared definitions and the
register map).  Commands execute one at a time, in an order the command
processor may legally use: inside a job the oldest descriptor of a 16-entry
queue that the ordering rules and the semaphores let issue, so a wait may be
passed by the younger command that signals it.  Cycle counts, performance
counters, watchdogs and the scratchpad's single-bit errors and scrubber
are not modelled; double-bit errors are, as far as ``nh_ecc`` says.

Typical use::

    model = NpuModel(ModelConfig.macrocell())
    model.write(addr, data)                  # memory image
    ring = nh_desc.Ring(base, 64)
    model.setup_ring(0, base, 64)
    model.doorbell(0, ring.push(model, descs))
    model.run()
    model.read(addr, n), model.spad_read(addr, n), model.records, model.faults

After an aborted job or a failed burst some bytes are not determined:
``mem_care(lo, hi)`` and ``spad_care()`` give boolean masks (True: the byte
must match), which also mark the cycle-count bytes of completion records as
don't care.
"""

import copy
import struct
from dataclasses import dataclass, field

import numpy as np

from . import nh_attn_model
from . import nh_checks
from . import nh_desc as d
from . import nh_dma_model
from . import nh_ecc
from . import nh_faults
from . import nh_fp
from . import nh_imp_model
from . import nh_numerics
from . import nh_vec
from . import nh_vec_att
from .nh_checks import ModelError, NotModelled
from .nh_faults import FaultEvent, FaultManager  # noqa: F401 - part of this API

SEMAPHORES = 16
SEM_MAX = 255
QUEUE_DEPTH = 16  # command queue entries (command processor unit page)
REC_CARE = bytes([0xFF] * 8 + [0x00] * 8)  # care mask of a completion record

ERROR_KINDS = ("slverr", "decerr", "timeout")
ERROR_SIDES = ("read", "write", "both")

CTRL_OPS = (d.OP_NOP, d.OP_JOB_BEGIN, d.OP_JOB_END, d.OP_FENCE)
NO_ENGINE_OPS = (d.OP_VEC, d.OP_FTAB_LOAD, d.OP_ATTN)
# Names of the VEC OP codes (VECTOR commands, Function table, and the
# attention sequencer's sub-operations), as ModelConfig.vector_ops names them.
VEC_OP_CODE_NAMES = dict(nh_vec.OP_CODE_NAMES)
VEC_OP_CODE_NAMES.update({code: name.upper() for name, code in nh_vec_att.ATT_NAMES.items()})
VEC_OP_NAMES = frozenset(VEC_OP_CODE_NAMES.values())
ARRAY_OPS = {d.OP_MATMUL: "matmul", d.OP_CONV: "conv", d.OP_DWCONV: "dwconv"}


# ---------------------------------------------------------------------------
# Configuration
# ---------------------------------------------------------------------------


@dataclass(frozen=True)
class ModelConfig:
    """Parameters of nh_npu_top (Unit interfaces, Parameters) and the size of
    the modelled memory at address 0."""

    name: str
    array_rows: int
    array_cols: int
    axi_data_w: int
    axi_id_w: int
    spad_kb: int
    spad_banks: int
    rd_bursts: int
    wr_bursts: int
    sel_cmps: int
    vec_lanes: int
    max_tokens: int
    max_heads: int
    mem_size: int = 16 << 20
    # Longest AXI burst of the configuration in beats (MAX_BURST_BEATS)
    max_burst_beats: int = 256
    # VEC operations that run as the specification defines them: True (every
    # OP), False (none) or a frozenset of the OP names built
    # (nh_vec.VEC_OPS_BUILT: the vector unit of this release; ATT_P1,
    # ATT_FLAG, ATT_P2 and ATT_IMP name the attention sub-operations). A
    # legal VEC whose OP is not built completes with NO_ENGINE and a DESC
    # event and writes nothing.
    vector_ops: object = False
    # ATTN runs as the attention sequencer page defines it (the release:
    # ATTN_PRESENT 1 in both configurations); False (a configuration
    # without the attention sequencer): it completes with NO_ENGINE
    attn_engine: bool = True
    # MANY (prefill) as the attention sequencer page specifies it: False (no
    # MANY path built: a MANY ATTN that passes the checks completes with
    # DESC_ERR), "dense" (MANY built without NIBBLE and IMP_EN, which
    # complete with DESC_ERR: this release's sequencer) or True (every MANY
    # command)
    attn_many: object = "dense"
    # VEC and FTAB_LOAD descriptor checks, FTAB_LOAD and the FTAB status
    # (False: every VECTOR command completes with NO_ENGINE)
    vector_table: bool = True
    # The command processor is a lockstep pair (CP_LOCKSTEP 1, both shipped
    # configurations): LS_INJ bit 31 reads 1 and its arm raises LOCKSTEP
    cp_lockstep: bool = True

    def __post_init__(self):
        if not isinstance(self.vector_ops, bool):
            names = {str(n).upper() for n in self.vector_ops}
            unknown = names - VEC_OP_NAMES
            if unknown:
                raise ValueError(f"vector_ops: no VEC operation {sorted(unknown)}")

    def vec_op_built(self, op):
        """True when the VEC OP code ``op`` runs under ``vector_ops``."""
        name = VEC_OP_CODE_NAMES.get(op)
        return name is not None and nh_vec.op_built(self.vector_ops, name)

    @classmethod
    def macrocell(cls, mem_size=16 << 20):
        return cls("macrocell", 32, 16, 256, 5, 512, 16, 16, 8, 8, 32, 4096, 16, mem_size)

    @classmethod
    def smallcell(cls, mem_size=16 << 20):
        return cls("smallcell", 4, 4, 64, 3, 16, 4, 4, 2, 2, 4, 256, 4, mem_size,
                   max_burst_beats=16)

    @property
    def spad_bytes(self):
        return self.spad_kb * 1024

    @property
    def beat_bytes(self):
        return self.axi_data_w // 8


# ---------------------------------------------------------------------------
# State records
# ---------------------------------------------------------------------------


@dataclass
class RingRegs:
    """Registers of one descriptor ring.  ``halted`` is set by an abort that
    halts the ring (of its job, or a parity or fetch error of its descriptor
    with no job active) and cleared by RING_CTRL.restart; ``job_active``
    while a job of this ring runs."""

    base: int = 0
    size: int = 0
    prod: int = 0
    cons: int = 0
    enable: bool = False
    halted: bool = False
    job_active: bool = False

    def pending(self):
        if self.size == 0:
            return 0
        return (self.prod - self.cons) % self.size

    @property
    def state(self):
        """RING_STATE (command processor unit page, "Rings, fetch and
        wrap"): halted after an abort of the ring's job until the restart;
        running while the enabled ring has pending descriptors or a job of
        the ring runs (its descriptors are in the queue or being fetched);
        idle otherwise."""
        if self.halted:
            return d.RING_ST_HALTED
        if self.job_active or (self.enable and self.pending()):
            return d.RING_ST_RUNNING
        return d.RING_ST_IDLE


@dataclass
class CompletionRecord:
    """A completion record written by JOB_END (cycle count not modelled)."""

    ring: int
    addr: int
    job: int
    status: int
    irq: bool

    def data(self):
        """The 16 record bytes; bytes 8..15 (cycle count) are written as zero
        and are don't care (``REC_CARE``)."""
        return struct.pack("<IIQ", self.job, self.status, 0)


@dataclass
class CommandLog:
    """One retired (or aborting) command, for debug and scoreboards."""

    ring: int
    index: int
    op: str
    job: int
    status: int


@dataclass(eq=False)
class _Entry:
    """One descriptor of the running job in the model's command queue, with
    the ordering attributes that the command processor derives at decode."""

    index: int  # ring index
    desc: bytes
    opcode: int
    issue_class: str  # DMA0..DMA3, ARRAY, VECTOR or CTRL (error entries too)
    barrier: bool  # FENCE, JOB_BEGIN, JOB_END: nothing younger passes it
    fence: bool  # FENCE flag: waits for every older command
    wait: object  # semaphore index or None
    kl_rd: bool
    kl_wr: bool
    kl_slot: int
    done: bool = False


@dataclass
class _Job:
    ring: int
    job_id: int
    begin_index: int
    deadline: int
    fetch_index: int = 0  # next ring index to take into the queue
    status: int = d.ST_OK
    sems: list = field(default_factory=lambda: [0] * SEMAPHORES)  # the model's counters
    hung: bool = False
    issued: list = field(default_factory=list)  # descriptors fetched so far
    queue: list = field(default_factory=list)  # _Entry, oldest first, not retired
    end_fetched: bool = False  # the job's JOB_END is in the queue


class _Abort(Exception):
    """Internal: the running job is aborted."""


class _Stall(Exception):
    """Internal: the descriptor at the job boundary cannot issue."""


# ---------------------------------------------------------------------------
# The model
# ---------------------------------------------------------------------------


class NpuModel:
    """Transaction-level model of one Nuthatch-NPU instance."""

    IRQ_DONE = 1
    IRQ_FAULT = 2

    def __init__(self, cfg=None):
        self.cfg = cfg or ModelConfig.macrocell()
        self.mem = bytearray(self.cfg.mem_size)
        self.mem_np = np.frombuffer(self.mem, dtype=np.uint8)
        self.spad = bytearray(self.cfg.spad_bytes)
        self.spad_np = np.frombuffer(self.spad, dtype=np.uint8)
        self._errors = []
        self.reset()

    # -- reset and memory ------------------------------------------------------

    def reset(self):
        """Hardware reset: registers, scratchpad (zero), fault state.  The
        memory image and the injected AXI errors are kept; every byte is
        determined again."""
        self.spad_np[:] = 0
        self.ctrl_enable = False
        self.rings = [RingRegs(), RingRegs()]
        self.faults = FaultManager()
        self.irq_status = 0
        self.irq_mask = 0
        self.records = []
        self.log = []
        self.job = None
        self.last_job = 0  # cp_job_id: the running or last job's id, 0 after reset
        # The 16 semaphores: cleared at reset, when a JOB_BEGIN issues and at
        # the abort flush; a JOB_END leaves them as they are.
        self.sems = [0] * SEMAPHORES
        self._pending_aborts = {}
        self._pending_events = {}  # job id -> (source, info) raised inside the job
        self.ls_inj_grp = 0  # LS_INJ bits 10:8
        self._parity = set()  # (ring, ring index) of entries with a parity error
        self._current = None  # the queue entry being executed
        # Not-determined bytes: set by aborts, failing bursts and record
        # cycle counts, carried along by every copy or computation that reads
        # them, cleared by determined writes.
        self._mem_indet = np.zeros(self.cfg.mem_size, dtype=bool)
        self._spad_indet = np.zeros(self.cfg.spad_bytes, dtype=bool)
        self.ftab = nh_vec.FunctionTable()  # regions not loaded after reset
        # Armed word-mode double-bit injection and poisoned scratchpad words.
        self.ecc = nh_ecc.SpadPoison(self.cfg.spad_bytes)
        self._inj_addr = 0
        # The last ATT_FLAG's flags (the att_flag port) and the last IMP_HEAD
        # MATMUL's head sums sent on the head stream: {column: FP32 bits}
        # (GROUPED) or [(IMP_HIDX, FP32 bits)] in column order (without).
        self.att_flags = None
        self.imp_head_last = None
        self._reset_select()

    def write(self, addr, data):
        """Write bytes into the memory image."""
        data = bytes(data)
        if addr < 0 or addr + len(data) > self.cfg.mem_size:
            raise ModelError(f"memory write {addr:#x}+{len(data)} outside the model's memory")
        self.mem[addr:addr + len(data)] = data
        self._mem_indet[addr:addr + len(data)] = False

    def read(self, addr, length):
        """Bytes of the memory image."""
        if addr < 0 or addr + length > self.cfg.mem_size:
            raise ModelError(f"memory read {addr:#x}+{length} outside the model's memory")
        return bytes(self.mem[addr:addr + length])

    def spad_write(self, addr, data):
        """Write bytes into the scratchpad image (addresses wrap)."""
        index = (addr + np.arange(len(data), dtype=np.int64)) % self.cfg.spad_bytes
        self.spad_np[index] = np.frombuffer(bytes(data), dtype=np.uint8)
        self._spad_indet[index] = False

    def spad_read(self, addr, length):
        """Bytes of the scratchpad image (addresses wrap)."""
        index = (addr + np.arange(length, dtype=np.int64)) % self.cfg.spad_bytes
        return bytes(self.spad_np[index])

    # -- determinacy masks -----------------------------------------------------

    def mem_care(self, lo, hi):
        """Boolean mask of memory bytes [lo, hi): True where the device's
        memory must equal the model's."""
        return ~self._mem_indet[lo:hi]

    def spad_care(self, lo=0, hi=None):
        """Boolean mask of scratchpad bytes [lo, hi) (no wrap): True where the
        device's scratchpad must equal the model's."""
        hi = self.cfg.spad_bytes if hi is None else hi
        return ~self._spad_indet[lo:hi]

    def indeterminate_ranges(self, space="spad"):
        """[lo, hi) ranges of bytes that are not determined ('spad' or 'mem';
        for 'mem' the don't-care cycle-count bytes of records are included)."""
        mask = self._spad_indet if space == "spad" else self._mem_indet
        edges = np.flatnonzero(np.diff(np.concatenate(([0], mask.view(np.int8), [0]))))
        return [(int(lo), int(hi)) for lo, hi in zip(edges[0::2], edges[1::2])]

    def mem_mismatches(self, lo, actual):
        """(address, expected, actual) of every determined memory byte of
        ``actual`` (bytes starting at ``lo``) that differs from the model."""
        actual = np.frombuffer(bytes(actual), dtype=np.uint8)
        hi = lo + actual.size
        expect = self.mem_np[lo:hi]
        bad = np.flatnonzero((expect != actual) & self.mem_care(lo, hi))
        return [(lo + int(i), int(expect[i]), int(actual[i])) for i in bad]

    def spad_mismatches(self, actual, lo=0):
        """(address, expected, actual) of every determined scratchpad byte of
        ``actual`` (bytes starting at ``lo``, no wrap) that differs."""
        actual = np.frombuffer(bytes(actual), dtype=np.uint8)
        hi = lo + actual.size
        expect = self.spad_np[lo:hi]
        bad = np.flatnonzero((expect != actual) & self.spad_care(lo, hi))
        return [(lo + int(i), int(expect[i]), int(actual[i])) for i in bad]

    def _mark_mem(self, addr, length):
        lo = max(0, addr)
        hi = min(self.cfg.mem_size, addr + length)
        if hi > lo:
            self._mem_indet[lo:hi] = True

    def _mark_spad(self, addr, length):
        size = self.cfg.spad_bytes
        if length >= size:
            self._spad_indet[:] = True
            return
        start = addr % size
        end = start + length
        if end <= size:
            self._spad_indet[start:end] = True
        else:
            self._spad_indet[start:] = True
            self._spad_indet[:end - size] = True

    # -- error injection ---------------------------------------------------------

    def axi_error(self, lo, hi, kind="slverr", side="both"):
        """Answer every burst whose address span touches [lo, hi) with an
        error: ``kind`` 'slverr', 'decerr' or 'timeout' (no response before
        the response timer expires), ``side`` 'read', 'write' or 'both'."""
        if kind not in ERROR_KINDS or side not in ERROR_SIDES:
            raise ValueError("kind is slverr/decerr/timeout, side is read/write/both")
        self._errors.append((lo, hi, kind, side))

    def clear_axi_errors(self):
        self._errors = []

    def _error_of(self, lo, hi, is_write):
        """Error kind of a burst spanning [lo, hi), or None.  Bursts beyond
        the modelled memory answer DECERR."""
        for e_lo, e_hi, kind, side in self._errors:
            if side != "both" and (side == "write") != is_write:
                continue
            if lo < e_hi and e_lo < hi:
                return kind
        if hi > self.cfg.mem_size or lo < 0:
            return "decerr"
        return None

    # -- register-level controls ------------------------------------------------

    def setup_ring(self, ring, base, size, enable=True):
        """Program RING_BASE and RING_SIZE, reset the indices to zero, set the
        ring's and the engine's enable (CTRL.enable)."""
        if base % d.DESC_BYTES:
            raise ModelError("ring base must be 64-byte aligned")
        regs = self.rings[ring]
        regs.base, regs.size, regs.prod, regs.cons = base, size, 0, 0
        regs.enable = enable
        regs.halted = False
        if enable:
            self.ctrl_enable = True

    def doorbell(self, ring, prod):
        """Software writes RING_PROD."""
        self.rings[ring].prod = prod & 0xFFFF

    def restart(self, ring):
        """RING_CTRL.restart: a halted ring returns to idle."""
        self.rings[ring].halted = False

    def sw_abort(self):
        """CTRL.abort: abort the running job (software abort fault).  Without
        a job the SW_ABORT event carries the last job's id and no ring
        halts."""
        if self.job is None:
            self.faults.event(d.FLT_SW_ABORT, self.last_job, 0)
            self._fault_irq(d.FLT_SW_ABORT)
            self.sems[:] = [0] * SEMAPHORES  # the flush clears the semaphores
            return
        try:
            self._fault(d.FLT_SW_ABORT, 0, True, force_abort=True)
        except _Abort:
            pass

    def abort_job(self, job_id, src=None, info=None):
        """Abort the next job with id ``job_id`` when it starts, as a deadline
        expiry (default) or a software abort at an unknown point of the job
        would: everything the job could write becomes not determined.  The
        event's info is ``info`` if given, else the source's fixed info (0
        for DEADLINE and SW_ABORT); a source whose info names a descriptor
        (CMDQ_PARITY) without ``info`` gives an event whose info is not
        specified.  ``cmdq_parity`` models a parity error exactly."""
        src = d.FLT_DEADLINE if src is None else src
        self._pending_aborts[job_id] = (src, info)

    def lockstep_inject(self, group):
        """LS_INJ arm with ``group`` (command processor page, "Lockstep
        pair", self-test injection) at a point where the model stands: a
        group 0..4 raises one LOCKSTEP event with the main copy's
        ``cp_job_id`` (the running or the last job) and the info of a
        mismatch of that group alone, handled at LOCKSTEP's severity; a
        group 5..7 raises nothing. Returns the event's severity or None.
        For an arm while a job runs in the hardware use ``lockstep_in_job``
        (the model executes jobs without timing)."""
        if not self.cfg.cp_lockstep or group >= len(nh_faults.LS_GROUPS):
            return None
        info = nh_faults.lockstep_info(group, 1 << group)
        if self.job is None:
            severity = self.faults.event(d.FLT_LOCKSTEP, self.last_job, info)
            self._fault_irq(d.FLT_LOCKSTEP)
            return severity
        severity = self.faults.sev[d.FLT_LOCKSTEP]
        try:
            self._fault(d.FLT_LOCKSTEP, info, True)
        except _Abort:
            pass
        return severity

    def lockstep_in_job(self, job_id, group):
        """A LOCKSTEP self-test injection of ``group`` while the next job
        with id ``job_id`` runs: the event carries the job's id; at log
        severity the job goes on and completes as without it, at abort or
        fatal severity the job aborts (everything it could write becomes not
        determined) and at fatal the command processor stops."""
        if not self.cfg.cp_lockstep or group >= len(nh_faults.LS_GROUPS):
            return
        self._pending_events[job_id] = (d.FLT_LOCKSTEP,
                                        nh_faults.lockstep_info(group, 1 << group))

    def ecc_inject(self, word):
        """Arm the scratchpad's error injection in word mode with two bits
        (INJ_ADDR = ``word``, INJ_CTRL arm and double): the next write that
        touches the word stores it poisoned (module ``nh_ecc``)."""
        self.ecc.arm(word)

    def cmdq_parity(self, ring, index):
        """The descriptor at ring index ``index`` of ring ``ring`` is stored
        in the command queue with a parity error (CMDQ_INJ): at its issue it
        is not executed, a CMDQ_PARITY event with the descriptor address is
        raised and the abort sequence runs, whatever the severity (command
        processor unit page, "Abort sequence").  Outside a job the event
        carries the descriptor's JOB field and the entry's ring halts."""
        if not self.rings[ring].size:
            raise ModelError("cmdq_parity on a ring that is not set up")
        self._parity.add((ring, index % self.rings[ring].size))

    @property
    def hung(self):
        """True when the running job waits on a semaphore nothing signals and
        has no deadline, while the queue window still has room (a full one
        ends the wait with DESC_ERR): the hardware would wait until software
        aborts it or adds descriptors."""
        if self.job is None:
            return False  # nothing waits while no job runs
        return self.job.hung

    @property
    def irq_done(self):
        return bool(self.irq_status & self.irq_mask & self.IRQ_DONE)

    @property
    def irq_fault(self):
        return bool(self.irq_status & self.irq_mask & self.IRQ_FAULT)

    # -- fetch and execution ---------------------------------------------------

    def run(self, max_commands=1 << 20):
        """Execute until both rings are empty, halted or disabled, or the
        running job waits for more descriptors or is hung.  Returns the number
        of descriptors processed (executed, or skipped outside a job)."""
        done = 0
        while done < max_commands and self._step():
            done += 1
        return done

    def _select_ring(self):
        if not self.ctrl_enable:
            return None
        for index, regs in enumerate(self.rings):
            if regs.enable and not regs.halted and regs.pending():
                return index
        return None

    def _desc_addr(self, ring, index):
        return self.rings[ring].base + (index % self.rings[ring].size) * d.DESC_BYTES

    def _fetch(self, ring, index):
        """The descriptor at ring index ``index``, or None after a read error
        (its kind in ``_fetch_kind``)."""
        addr = self._desc_addr(ring, index)
        beat = self.cfg.beat_bytes
        lo = addr - addr % beat
        kind = self._error_of(lo, addr + d.DESC_BYTES, False)
        if kind is None:
            return bytes(self.mem[addr:addr + d.DESC_BYTES])
        self._fetch_kind = kind
        return None

    def _step(self):
        """Process one descriptor: at a job boundary the one at the consumer
        index, inside a job the oldest ready one of the queue.  False when
        nothing can be processed now."""
        if self.faults.fatal:
            return False  # after a fatal fault the command processor stops
        try:
            if self.job is not None:
                return self._job_step()
            ring = self._select_ring()
            if ring is None:
                return False
            index = self.rings[ring].cons
            desc = self._fetch(ring, index)
            if desc is None:
                self._fetch_fault(ring, index)
            else:
                self._boundary(ring, index, desc)
        except _Abort:
            pass
        except _Stall:
            return False
        return True

    def _retire(self, ring):
        regs = self.rings[ring]
        regs.cons = (regs.cons + 1) % regs.size

    def _fault_irq(self, src):
        if self.faults.raises_irq(src):
            self.irq_status |= self.IRQ_FAULT

    def _fetch_fault(self, ring, index):
        """A descriptor read error is a cause of the abort sequence itself,
        whatever the severity (command processor unit page, "Abort
        sequence"): it aborts the running job, or with no job active halts
        the ring of the failed fetch."""
        addr = self._desc_addr(ring, index)
        job_id = self.job.job_id if self.job else self.last_job
        self.faults.event(d.FLT_FETCH, job_id, addr, info_specified=False)
        self._fault_irq(d.FLT_FETCH)
        status = {"slverr": d.ST_AXI_SLVERR, "decerr": d.ST_AXI_DECERR}.get(
            self._fetch_kind, d.ST_AXI_TIMEOUT)
        self.log.append(CommandLog(ring, index, "FETCH", job_id, status))
        if self.job is None:
            self.sems[:] = [0] * SEMAPHORES  # the flush clears the semaphores
            self._halt(ring)
            return
        self._abort_job()

    def _halt(self, ring):
        regs = self.rings[ring]
        regs.cons = regs.prod
        regs.halted = True

    def _end_job(self):
        job = self.job
        self.rings[job.ring].job_active = False
        self.job = None

    def _boundary(self, ring, index, desc):
        """A descriptor at a job boundary: a JOB_BEGIN that passes its static
        check starts a job; anything else is a descriptor error outside a job
        (recorded and counted only, the descriptor is skipped).  No
        descriptor outside a job takes a semaphore: it does not wait for its
        WAIT_SEM (command processor unit page, "Semaphores").  A JOB_BEGIN
        that fails its static check starts no job and leaves the fetch at
        the job boundary, so the descriptors behind it, up to the next
        JOB_BEGIN that passes, are outside a job too, and the next
        descriptor is taken from ring 0 first.  WAIT_EN on a JOB_BEGIN is a
        static error.  SIG_EN applies to the counts the previous job left."""
        words = d.words_of(desc)
        opcode = d.get_field(words, 0, d.HDR_OPCODE)
        job_id = d.get_field(words, 0, d.HDR_JOB)
        addr = self._desc_addr(ring, index)
        static = self._static_status(words)
        if (ring, index) in self._parity:
            # The issue stage finds the parity error first; without a job the
            # abort halts the ring of the failed entry.
            self._parity.discard((ring, index))
            self.faults.event(d.FLT_CMDQ_PARITY, job_id, addr)
            self._fault_irq(d.FLT_CMDQ_PARITY)
            self.log.append(CommandLog(ring, index, "PARITY", job_id, d.ST_ABORTED))
            self._halt(ring)
            return
        if opcode != d.OP_JOB_BEGIN or static != d.ST_OK:
            self._outside_error(ring, index, words, job_id, addr)
            return
        size = self.rings[ring].size
        self.sems[:] = [0] * SEMAPHORES
        self.imp.job_begin()
        self.job = _Job(ring, job_id, index, words[d.JB_DEADLINE_WORD],
                        fetch_index=(index + 1) % size, sems=self.sems)
        self.job.issued.append(desc)
        self.last_job = job_id
        self.rings[ring].job_active = True
        if job_id in self._pending_aborts:
            src, info = self._pending_aborts.pop(job_id)
            specified = info is not None or src != d.FLT_CMDQ_PARITY
            self._fault(src, info or 0, specified, force_abort=True)
        if job_id in self._pending_events:
            src, info = self._pending_events.pop(job_id)
            self._fault(src, info, True)
        self.log.append(CommandLog(ring, index, "JOB_BEGIN", job_id, d.ST_OK))
        self._retire(ring)

    def _outside_error(self, ring, index, words, job_id, addr):
        """A descriptor outside a job completes with DESC_ERR: a DESC event
        with its JOB field and address (no job to abort), its signal, and
        retirement."""
        self.faults.event(d.FLT_DESC, job_id, addr)
        self._fault_irq(d.FLT_DESC)
        name = nh_checks.op_name(d.get_field(words, 0, d.HDR_OPCODE))
        self.log.append(CommandLog(ring, index, name, job_id, d.ST_DESC_ERR))
        if d.get_field(words, 0, d.HDR_SIG_EN):
            sem = d.get_field(words, 0, d.HDR_SIG_SEM)
            if self.sems[sem] >= SEM_MAX:
                # The job controller's event: the last job's id.
                self.faults.event(d.FLT_DESC, self.last_job, 1 << sem)
                self._fault_irq(d.FLT_DESC)
            else:
                self.sems[sem] += 1
        self._retire(ring)

    def _static_status(self, words):
        """The static status that the command processor's decode gives a
        descriptor (command processor unit page, "CTRL commands and jobs",
        static checks): DESC_ERR for an unknown opcode, nonzero reserved
        header bits and the CTRL opcodes' checks, NO_ENGINE for an engine
        absent from the configuration (ATTN without the attention
        sequencer), OK otherwise.  Engine-level field checks are not
        static."""
        opcode = d.get_field(words, 0, d.HDR_OPCODE)
        if opcode not in d.OPCODE_NAMES or not nh_checks.header_ok(words):
            return d.ST_DESC_ERR
        if opcode in CTRL_OPS and not nh_checks.ctrl_ok(words):
            return d.ST_DESC_ERR
        if opcode == d.OP_ATTN and not self.cfg.attn_engine:
            return d.ST_NO_ENGINE
        return d.ST_OK

    def _fetch_eligible(self, ring, position):
        regs = self.rings[ring]
        return (self.ctrl_enable and regs.enable and not regs.halted and regs.size
                and position != regs.prod)

    def _fetchable(self, positions, job_ring, limit):
        """How many more descriptors (at most ``limit``) the fetch can write
        into the queue from the fetch positions ``positions`` (next ring
        index per ring), following the command processor unit page, "Rings,
        fetch and wrap": inside a job (``job_ring``, or after a JOB_BEGIN
        that passes its static check; one that fails starts no job) the
        fetch stays on that ring until it has taken a JOB_END; at a job
        boundary it takes ring 0 when ring 0 has a descriptor to fetch, else
        ring 1.  It stops at a ring with nothing to fetch inside a job, at
        both rings empty at a boundary, and at a descriptor read error."""
        pos = list(positions)
        ring = job_ring
        count = 0
        while count < limit:
            if job_ring is None:
                ring = next((r for r in (0, 1) if self._fetch_eligible(r, pos[r])), None)
                if ring is None:
                    break
            elif not self._fetch_eligible(ring, pos[ring]):
                break
            addr = self._desc_addr(ring, pos[ring])
            if self._error_of(addr - addr % self.cfg.beat_bytes, addr + d.DESC_BYTES,
                              False) is not None:
                break
            desc = bytes(self.mem[addr:addr + d.DESC_BYTES])
            opcode = desc[0]
            pos[ring] = (pos[ring] + 1) % self.rings[ring].size
            count += 1
            if opcode == d.OP_JOB_BEGIN and self._static_status(d.words_of(desc)) == d.ST_OK:
                job_ring = ring
            elif opcode == d.OP_JOB_END:
                job_ring = None
        return count

    def _fault(self, src, info, info_specified, force_abort=False):
        """Raise a fault event for the running job; abort it if its severity
        (or ``force_abort``) says so."""
        job = self.job
        severity = self.faults.event(src, job.job_id, info, info_specified)
        self._fault_irq(src)
        if force_abort or severity != d.SEV_LOG:
            self._abort_job()
            raise _Abort()

    def _abort_job(self):
        """Abort the running job: its whole write footprint becomes not
        determined, no record is written, the ring halts (cons = prod).

        The footprint covers the descriptors the job has fetched and those
        still pending in the ring up to its JOB_END (retired slots may
        already hold newer descriptors, so they are not reread)."""
        job = self.job
        regs = self.rings[job.ring]
        for desc in job.issued:
            self._mark_footprint(desc)
        if not job.end_fetched:
            for step in range(regs.pending()):
                addr = self._desc_addr(job.ring, regs.cons + step)
                if self._error_of(addr, addr + d.DESC_BYTES, False) is not None:
                    continue
                desc = bytes(self.mem[addr:addr + d.DESC_BYTES])
                self._mark_footprint(desc)
                if desc[0] == d.OP_JOB_END:
                    break
        self.log.append(CommandLog(job.ring, regs.cons, "ABORT", job.job_id, d.ST_ABORTED))
        self.sems[:] = [0] * SEMAPHORES  # the flush clears the semaphores
        self._end_job()
        self._halt(job.ring)

    def _mark_footprint(self, desc):
        """Mark every byte a legal descriptor may write as not determined."""
        words = d.words_of(desc)
        opcode = d.get_field(words, 0, d.HDR_OPCODE)
        if opcode == d.OP_DMA:
            f = d.decode(desc)
            if nh_checks.check_dma(f, words) != d.ST_OK:
                return
            spad_ranges, mem_ranges = nh_dma_model.footprint(f, self.cfg.spad_bytes)
            for addr, length in spad_ranges:
                self._mark_spad(addr, length)
            for addr, length in mem_ranges:
                self._mark_mem(addr, length)
        elif opcode in ARRAY_OPS:
            f = d.decode(desc)
            try:
                legal = nh_checks.check_array(f, words, opcode) == d.ST_OK
            except NotModelled:
                legal = False
            if not legal:
                return
            rows, width = nh_checks.array_out_shape(f, opcode)
            for m in range(rows):
                self._mark_spad(f["c"] + m * f["c_stride"], width)
            if f["imp_head"]:
                self.imp_undet = True
        elif (opcode == d.OP_VEC
              and d.get_field(words, d.VEC_CTRL_WORD, d.VEC_OP) in nh_vec_att.ATT_OPS
              and self.cfg.vec_op_built(d.get_field(words, d.VEC_CTRL_WORD, d.VEC_OP))):
            ranges, tables = nh_vec_att.att_footprint(
                words, self.cfg.max_heads, max(self.cfg.max_heads, self.cfg.array_rows))
            for addr, length in ranges:
                self._mark_spad(addr, length)
            if tables:
                self.imp_undet = True
        elif opcode == d.OP_VEC and self.cfg.vector_ops:
            f = nh_vec.decode_vec(words)
            if nh_vec.check_vec(f) and self.cfg.vec_op_built(f["op"]):
                for addr, length in nh_vec.vec_footprint(f):
                    self._mark_spad(addr, length)
        elif opcode == d.OP_FTAB_LOAD and (self.cfg.vector_ops or self.cfg.vector_table):
            self.ftab.abort_load(nh_vec.ftab_load_regions(words))
        elif opcode in nh_imp_model.SELECT_OPS:
            self._mark_select_footprint(words, opcode)
        elif opcode == d.OP_ATTN and self.cfg.attn_engine:
            nh_attn_model.footprint(self, words)

    # -- the running job's queue --------------------------------------------------

    def _job_step(self):
        """Execute the oldest ready command of the running job.  Descriptors
        are taken into the queue only while nothing in it is ready, so a
        program whose waits never overtake their signals runs in ring order;
        a wait whose signal is younger is passed by the younger commands that
        the ordering rules let issue.  When nothing can issue and the queue
        window is full (with the JOB_END fetched, counting the descriptors the
        fetch takes behind it), the waiting head completes with DESC_ERR.
        Returns False when the job waits for descriptors or is hung."""
        job = self.job
        while True:
            entry = self._pick(job)
            if entry is not None:
                self._execute(entry)
                return True
            room = QUEUE_DEPTH - len(job.queue)
            if job.end_fetched and room > 0:
                # Behind the JOB_END the fetch goes on with the next jobs'
                # descriptors, which cannot issue before it.
                positions = [regs.cons for regs in self.rings]
                positions[job.ring] = job.fetch_index
                room -= self._fetchable(positions, None, room)
            if room <= 0:
                self._wait_never_satisfied(job)
                return True
            if job.end_fetched:
                return self._hang()
            regs = self.rings[job.ring]
            if job.fetch_index == regs.prod:
                return False  # the job waits for more descriptors
            index = job.fetch_index
            desc = self._fetch(job.ring, index)
            if desc is None:
                self._fetch_fault(job.ring, index)
                if self.job is not job:
                    return True
                continue
            job.fetch_index = (index + 1) % regs.size
            job.issued.append(desc)
            job.queue.append(self._entry(index, desc))
            if desc[0] == d.OP_JOB_END:
                job.end_fetched = True  # nothing after a JOB_END is fetched

    def _entry(self, index, desc):
        """Queue entry of a descriptor with the attributes the decode derives
        from the opcode and the header alone."""
        words = d.words_of(desc)
        opcode = d.get_field(words, 0, d.HDR_OPCODE)
        kl_en = bool(d.get_field(words, 1, d.HDR_KL_EN))
        static_error = self._static_status(words) != d.ST_OK
        if opcode in CTRL_OPS or static_error:
            # A descriptor with a nonzero static status is classed CTRL and
            # takes no semaphore: it does not wait (it still signals).
            issue_class = "CTRL"
        elif opcode == d.OP_DMA:
            issue_class = f"DMA{d.get_field(words, d.DMA_CTRL_WORD, d.DMA_CHAN)}"
        elif opcode in ARRAY_OPS:
            issue_class = "ARRAY"
        elif opcode in (d.OP_VEC, d.OP_FTAB_LOAD):
            issue_class = "VECTOR"
        elif opcode in nh_imp_model.SELECT_OPS:
            issue_class = "SELECT"
        elif opcode == d.OP_ATTN and self.cfg.attn_engine:
            issue_class = "ATTN"
        else:
            issue_class = "CTRL"  # ATTN without the sequencer: a static status above
        return _Entry(
            index=index,
            desc=desc,
            opcode=opcode,
            issue_class=issue_class,
            barrier=opcode in (d.OP_FENCE, d.OP_JOB_BEGIN, d.OP_JOB_END),
            fence=bool(d.get_field(words, 0, d.HDR_FENCE)),
            wait=d.get_field(words, 0, d.HDR_WAIT_SEM)
            if d.get_field(words, 0, d.HDR_WAIT_EN) and not static_error else None,
            kl_rd=kl_en and (opcode == d.OP_DMA or opcode in ARRAY_OPS or opcode == d.OP_ATTN),
            kl_wr=kl_en and opcode == d.OP_SELECT,
            kl_slot=d.get_field(words, 1, d.HDR_KL_SLOT),
        )

    def _pick(self, job):
        """The oldest entry that the scoreboard would let issue now (command
        processor unit page, "Hazard rules"), or None."""
        older = []  # entries older than the candidate that have not completed
        for entry in job.queue:
            if entry.done:
                continue
            if self._ready(job, entry, older):
                return entry
            older.append(entry)
        return None

    @staticmethod
    def _ready(job, entry, older):
        if older and (entry.barrier or entry.fence):
            return False
        for o in older:
            if o.barrier or o.issue_class == entry.issue_class:
                return False
            if nh_attn_model.conflicts(entry, o):
                return False
            if entry.kl_rd and o.kl_wr and o.kl_slot == entry.kl_slot:
                return False
            if entry.kl_wr and (o.kl_rd or o.kl_wr) and o.kl_slot == entry.kl_slot:
                return False
            if entry.opcode in (d.OP_SELECT, d.OP_IMP_CLEAR) and o.opcode == d.OP_ATTN:
                return False
            if entry.opcode == d.OP_VEC and o.opcode == d.OP_FTAB_LOAD:
                return False
        return entry.wait is None or job.sems[entry.wait] > 0

    def _wait_never_satisfied(self, job):
        """The queue window is full and no entry can issue (command processor
        unit page, "Semaphores"): the head, which then waits on a semaphore,
        completes with DESC_ERR without being issued and without taking the
        count, with a DESC event naming its descriptor address; it signals
        with SIG_EN.  At abort severity the job aborts; at log severity the
        entries behind it go on."""
        head = job.queue[0]
        if head.done or head.wait is None or job.sems[head.wait] > 0:
            raise ModelError("the queue window is full but its head does not wait on a "
                             "semaphore")
        job.hung = False
        self._current = head
        words = d.words_of(head.desc)
        name = nh_checks.op_name(head.opcode)
        self._complete(job.ring, head.index, words, name, d.ST_DESC_ERR, d.FLT_DESC,
                       self._desc_addr(job.ring, head.index))

    def _hang(self):
        """Nothing in the queue can issue and nothing more can be fetched:
        the job waits forever, or until its deadline."""
        job = self.job
        if job.hung:
            return False
        job.hung = True
        if job.deadline:
            # Deadline expiry is a cause of the abort sequence itself, whatever
            # the severity (command processor unit page, "Abort sequence").
            try:
                self._fault(d.FLT_DEADLINE, 0, True, force_abort=True)
            except _Abort:
                return True
        return False

    def _execute(self, entry):
        """Issue and complete one queue entry."""
        job = self.job
        ring = job.ring
        addr = self._desc_addr(ring, entry.index)
        if (ring, entry.index) in self._parity:
            # Parity is checked at issue: the entry is not executed.
            self._parity.discard((ring, entry.index))
            self.log.append(CommandLog(ring, entry.index, "PARITY", job.job_id, d.ST_ABORTED))
            self._fault(d.FLT_CMDQ_PARITY, addr, True, force_abort=True)
        if entry.wait is not None:
            job.sems[entry.wait] -= 1  # the pick takes the count
        self._current = entry
        self._command(ring, entry.index, entry.desc)

    def _command(self, ring, index, desc):
        """One descriptor inside the running job."""
        job = self.job
        words = d.words_of(desc)
        opcode = d.get_field(words, 0, d.HDR_OPCODE)
        name = nh_checks.op_name(opcode)
        addr = self._desc_addr(ring, index)
        job_ok = d.get_field(words, 0, d.HDR_JOB) == job.job_id
        if opcode in CTRL_OPS:
            status = d.ST_OK if job_ok and nh_checks.ctrl_ok(words) else d.ST_DESC_ERR
            if opcode == d.OP_JOB_END:
                self._job_end(ring, index, words, status)
                return
            if opcode == d.OP_JOB_BEGIN:
                status = d.ST_DESC_ERR  # a JOB_BEGIN inside a job
            self._complete(ring, index, words, name, status, d.FLT_DESC, addr)
            return
        if not (nh_checks.header_ok(words) and job_ok):
            self._complete(ring, index, words, name, d.ST_DESC_ERR, d.FLT_DESC, addr)
            return
        vec_op = d.get_field(words, d.VEC_CTRL_WORD, d.VEC_OP)
        vec_elementwise = (opcode == d.OP_VEC and self.cfg.vector_ops
                           and (vec_op < d.VOP_EXP or vec_op in nh_vec_att.ATT_OPS
                                and self.cfg.vec_op_built(vec_op)))
        # Commands whose reads of poisoned words the model follows: the
        # DMA, the ARRAY commands, elementwise VECs, the attention VEC
        # operations (``_att_poison``), FTAB_LOAD, IMP_LOAD, IMP_ADD and
        # IMP_CLEAR (which reads nothing), and ATTN up to its slot header
        # and parameter reads (``nh_attn_model.header_poison``).
        poison_ops = (d.OP_DMA, *ARRAY_OPS, d.OP_FTAB_LOAD, d.OP_IMP_LOAD, d.OP_IMP_ADD,
                      d.OP_IMP_CLEAR)
        if self.ecc.active and opcode != d.OP_ATTN and (
                opcode not in poison_ops and not vec_elementwise
                or d.get_field(words, 1, d.HDR_KL_EN)):
            raise NotModelled(f"{name} (or a keep-list read) while a scratchpad word is "
                              "poisoned or an injection is armed")
        if opcode in (d.OP_VEC, d.OP_FTAB_LOAD) and (self.cfg.vector_ops
                                                     or self.cfg.vector_table):
            self._vector(ring, index, words, name, opcode)
            return
        if opcode in (d.OP_VEC, d.OP_FTAB_LOAD):
            # The vector unit's DESC event: opcode in bits 7:0 and the queue
            # slot (not modelled) in bits 11:8.
            self._complete(ring, index, words, name, d.ST_NO_ENGINE, d.FLT_DESC, opcode,
                           info_specified=False)
            return
        if opcode == d.OP_ATTN and self.cfg.attn_engine:
            self.attn_abort = False
            result = nh_attn_model.execute(self, words)
            dbe_abort = False
            if result[0] == d.ST_POISON:
                # The slot header or parameter read through the SELECT
                # engine's client port found the poisoned word.
                word = result[2] // nh_ecc.WORD_BYTES
                self.ecc.read(word)
                dbe_abort = self._spad_dbe_events(d.SC_SEL, [word])
            self._complete(ring, index, words, name, *result)
            if dbe_abort:
                self._abort_job()
                raise _Abort()
            if self.attn_abort:
                # A failed refetch raises the DMA's event before the
                # sequencer's: the job aborts by the severity of either.
                self._abort_job()
                raise _Abort()
            return
        if opcode in NO_ENGINE_OPS:
            self._complete(ring, index, words, name, d.ST_NO_ENGINE, d.FLT_DESC, addr)
            return
        if opcode == d.OP_DMA:
            # The DMA's DESC event names the descriptor by its MEM field.
            mem_field = words[d.DMA_MEM_LO_WORD] | (words[d.DMA_MEM_HI_WORD] << 32)
            self._dma(ring, index, words, desc, mem_field & ((1 << d.FLT_INFO_W) - 1))
            return
        if opcode in ARRAY_OPS:
            self._array(ring, index, words, desc, opcode, addr)
            return
        if opcode in nh_imp_model.SELECT_OPS:
            self._select_engine(ring, index, words, opcode)
            return
        # Unknown opcode.
        self._complete(ring, index, words, name, d.ST_DESC_ERR, d.FLT_DESC, addr)

    def _complete(self, ring, index, words, name, status, src, info, info_specified=True):
        """Completion of a command: status, fault event, semaphore signal,
        retirement.  A command completes (and signals) whatever its status; a
        signal of a count at 255 saturates, sets the job status to DESC_ERR
        if it is still OK and raises its own DESC event with the mask of the
        overflowed semaphore as info."""
        job = self.job
        overflow = 0
        if d.get_field(words, 0, d.HDR_SIG_EN):
            sem = d.get_field(words, 0, d.HDR_SIG_SEM)
            if job.sems[sem] >= SEM_MAX:
                overflow = 1 << sem
            else:
                job.sems[sem] += 1
        self.log.append(CommandLog(ring, index, name, job.job_id, status))
        self._current.done = True
        abort = False
        if status != d.ST_OK:
            if job.status == d.ST_OK:
                job.status = status
            severity = self.faults.event(src, job.job_id, info or 0, info_specified)
            self._fault_irq(src)
            abort = severity != d.SEV_LOG
        if overflow:
            if job.status == d.ST_OK:
                job.status = d.ST_DESC_ERR
            severity = self.faults.event(d.FLT_DESC, job.job_id, overflow)
            self._fault_irq(d.FLT_DESC)
            abort = abort or severity != d.SEV_LOG
        if abort:
            self._abort_job()
            raise _Abort()
        self._retire_done(job)

    def _retire_done(self, job):
        """Completed entries retire from the head in ring order."""
        while job.queue and job.queue[0].done:
            job.queue.pop(0)
            self._retire(job.ring)

    def _job_end(self, ring, index, words, status):
        """JOB_END, issued when every older command has completed."""
        job = self.job
        addr = words[d.JE_REC_LO_WORD] | (words[d.JE_REC_HI_WORD] << 32)
        if status != d.ST_OK:
            self._complete(ring, index, words, "JOB_END", d.ST_DESC_ERR, d.FLT_DESC,
                           self._desc_addr(ring, index))
            # A descriptor error of log severity: the job ends without a record.
            self._end_job()
            return
        irq = bool(d.get_field(words, 0, d.HDR_IRQ_EN))
        record = CompletionRecord(ring, addr, job.job_id, job.status, irq)
        beat = self.cfg.beat_bytes
        axaddr = addr - addr % beat
        kind = self._error_of(axaddr, addr + d.REC_BYTES, True)
        if kind is not None:
            self._mark_mem(addr, d.REC_BYTES)
            self.log.append(CommandLog(ring, index, "JOB_END", job.job_id, d.ST_OK))
            self._fault(d.FLT_CPL_WRITE, addr, True)
            # A record write error of log severity: the job retires.
        else:
            self.mem[addr:addr + d.REC_BYTES] = record.data()
            self._mem_indet[addr:addr + 8] = False
            self._mem_indet[addr + 8:addr + d.REC_BYTES] = True
            self.records.append(record)
            self.log.append(CommandLog(ring, index, "JOB_END", job.job_id, d.ST_OK))
        job.queue.clear()
        self._retire(ring)
        if irq:
            self.irq_status |= self.IRQ_DONE
        self._end_job()

    def _dma(self, ring, index, words, desc, addr):
        """A DMA command; ``addr`` is the info of its descriptor error."""
        f = d.decode(desc)
        status = nh_checks.check_dma(f, words)
        if status != d.ST_OK:
            self._complete(ring, index, words, "DMA", status, d.FLT_DESC, addr)
            return
        if not self._dma_keep(ring, index, words, f, addr):
            return
        result = nh_dma_model.transfer(f, self.mem_np, self._mem_indet, self.spad_np,
                                       self._spad_indet, self.cfg.beat_bytes, self._error_of,
                                       self.cfg.max_burst_beats, self.ecc)
        # Each poisoned word read gives the scratchpad's SPAD_DBE event; the
        # channel's POISON (the descriptor's one event) follows, also when a
        # SPAD_DBE of severity abort aborts the job first (Fault sources,
        # "Info field").
        dbe_abort = self._spad_dbe_events(d.SC_DMA, result.dbe_words)
        self._complete(ring, index, words, "DMA", result.status, result.fault_src, result.info,
                       info_specified=True)
        if dbe_abort:
            self._abort_job()
            raise _Abort()

    def _spad_dbe_events(self, client, words):
        """SPAD_DBE events of the running job for the poisoned words
        ``words`` read by ``client``; True when one of them aborts."""
        abort = False
        for word in words:
            severity = self.faults.spad_event(d.FLT_SPAD_DBE, nh_ecc.dbe_info(client, word),
                                              self.job.job_id)
            self._fault_irq(d.FLT_SPAD_DBE)
            abort = abort or severity != d.SEV_LOG
        return abort

    def _array(self, ring, index, words, desc, opcode, addr):
        f = d.decode(desc)
        name = nh_checks.op_name(opcode)
        status = nh_checks.check_array(f, words, opcode, self.cfg.array_cols)
        if status != d.ST_OK:
            # The operand sequencer's DESC event carries the failed checks.
            bits = nh_checks.array_check_info(f, words, opcode, self.cfg.array_cols)
            specified = nh_checks.array_info_specified(f, words, opcode, self.cfg.array_cols)
            self._complete(ring, index, words, name, status, d.FLT_DESC, bits,
                           info_specified=specified)
            return
        kind = ARRAY_OPS[opcode]
        if kind != "matmul":
            f = dict(f)
            f["m"] = f["batch"] * f["oh"] * f["ow"]
        keep = self._array_keep(ring, index, words, f, name)
        if keep is None:
            return
        f, n_keep, k_keep = keep
        if kind == "matmul" and f["grouped"] and f["group_skip"]:
            # GROUP_SKIP: group n < 16 with its bit set is skipped as a
            # pruned head, in addition to KL_HEADS.
            cols = np.arange(f["n"]) if n_keep is None else n_keep
            n_keep = np.array([c for c in cols if c >= 16 or not f["group_skip"] >> int(c) & 1],
                              dtype=np.int64)
        if kind == "matmul" and f["imp_head"] and not nh_checks.fp_path(f):
            raise NotModelled("IMP_HEAD on the integer output path (the head sums are of the "
                              "floating-point path's v)")
        poison_tiles, dbe_reads, poison_events = self._array_poison(f, kind, n_keep)
        spad = self.spad_np
        v_fp = None
        zb_fail = self._bf16_zb_block(f, n_keep)
        if zb_fail is not None:
            # Output tiles of the column blocks before the failing one are
            # written; that block and the later ones are not.
            cols = np.arange(f["n"]) if n_keep is None else n_keep
            n_keep = cols[cols < zb_fail]
        if nh_checks.fp_path(f):
            out, v_fp = self._array_fp(f, kind, k_keep)
            elem_bytes = nh_checks.out_elem_bytes(f["out_fmt"])
            if nh_numerics.mode_active(f, kind):
                # The floating-point path reads the bias (with BIAS_EN), the
                # scale and the B zero point of each record.
                used = [4, 5, 6, 7, 9] + ([0, 1, 2, 3] if f["bias_en"] else [])
                p_index = (f["p"] + 16 * np.arange(f["n"], dtype=np.int64)[:, None]
                           + np.array(used)[None, :]) % spad.size
                undet = (nh_numerics.mode_operands_undetermined(self._spad_indet, f)
                         | self._spad_indet[p_index].any(axis=1)[None, :])
                undet = np.repeat(undet, elem_bytes, axis=1)
            else:
                undet = nh_fp.fp_undetermined(self._spad_indet, f, kind,
                                              nh_fp.in_elem_bytes(f), elem_bytes)
        else:
            bias, mult, shift, b_zp = nh_numerics.params(spad, f["p"], f["n"], f["b_signed"], f)
            acc = nh_numerics.accumulate(spad, f, kind, b_zp, k_keep)
            v = nh_numerics.wrap32(acc + bias[None, :]) if f["bias_en"] else acc
            if f["out_fmt"] == d.OUT_INT32:
                out = (v & 0xFFFFFFFF).astype("<u4").view(np.uint8).reshape(f["m"], 4 * f["n"])
            else:
                out = nh_numerics.requantize(v, mult, shift, f["out_zp"], f["out_signed"],
                                             f["clip_en"], f["clip_lo"], f["clip_hi"])
            undet = nh_numerics.output_undetermined(self._spad_indet, f, kind)
            elem_bytes = out.shape[1] // f["n"]
            undet = np.repeat(undet, elem_bytes, axis=1)
        width = out.shape[1]
        if kind == "matmul" and f["c_trans"]:
            # C_TRANS: element (m, n) at C + n*C_stride + m*size.
            col = np.arange(f["n"], dtype=np.int64)
            elem = (f["c"] + col[None, :, None] * f["c_stride"]
                    + (np.arange(f["m"], dtype=np.int64) * elem_bytes)[:, None, None]
                    + np.arange(elem_bytes, dtype=np.int64)[None, None, :])
            index_arr = elem.reshape(f["m"], width) % spad.size
        else:
            rows = f["c"] + np.arange(f["m"], dtype=np.int64) * f["c_stride"]
            index_arr = (rows[:, None] + np.arange(width, dtype=np.int64)[None, :]) % spad.size
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        if poison_tiles == "all":
            # Which tiles an operand's poison reaches is a matter of timing.
            undet = np.ones_like(undet)
        for tr, tc in ([] if poison_tiles == "all" else poison_tiles):
            # What a tile with a poisoned operand stores is not fixed.
            undet = undet.copy()
            lo = tc * cols * elem_bytes
            undet[tr * rows:(tr + 1) * rows, lo:lo + cols * elem_bytes] = True
        if n_keep is not None:
            # Output columns of pruned heads are not written.
            cols = (n_keep[:, None] * elem_bytes + np.arange(elem_bytes)[None, :]).reshape(-1)
            index_arr, out, undet = index_arr[:, cols], out[:, cols], undet[:, cols]
        self.ecc.write(index_arr)
        spad[index_arr.reshape(-1)] = out.reshape(-1)
        self._spad_indet[index_arr.reshape(-1)] = undet.reshape(-1)
        if kind == "matmul" and f["imp_head"]:
            self._imp_head(f, v_fp, n_keep, undet)
        if zb_fail is not None:
            self._complete(ring, index, words, name, d.ST_DESC_ERR, d.FLT_DESC,
                           nh_checks.CHK_IN_FMT)
            return
        if not poison_events:
            self._complete(ring, index, words, name, d.ST_OK, None, None)
            return
        # The scratchpad's SPAD_DBE of each poisoned word read, then the
        # consumers' POISON events (operand sequencer: one per command;
        # vector unit: one per tile); the last is the command's completion
        # event. They are raised also when a SPAD_DBE of severity abort
        # aborts the job first (Fault sources, "Info field").
        dbe_abort = False
        for client, word in dbe_reads:
            dbe_abort = self._spad_dbe_events(client, [word]) or dbe_abort
        for info, specified in poison_events[:-1]:
            severity = self.faults.event(d.FLT_POISON, self.job.job_id, info, specified)
            self._fault_irq(d.FLT_POISON)
            dbe_abort = dbe_abort or severity != d.SEV_LOG
        info, specified = poison_events[-1]
        self._complete(ring, index, words, name, d.ST_POISON, d.FLT_POISON, info,
                       info_specified=specified)
        if dbe_abort:
            self._abort_job()
            raise _Abort()

    def _array_poison(self, f, kind, n_keep):
        """Poisoned words that an INT8 ARRAY command reads (module ``nh_ecc``):
        ``(tiles, dbe, events)``. ``tiles`` lists the (row tile, column
        block) pairs whose outputs are not determined, or is "all"; ``dbe``
        the (client, word) of each read of a poisoned word, in read order;
        ``events`` the consumers' POISON events (info, info specified), the
        last one being the command's completion event. Modelled (Fault
        sources, "Info field"; operand sequencer page, "Poison"; vector
        unit page): poisoned A or B words of a MATMUL without the mode
        word's layouts, each read by one tile (one operand-sequencer event
        per command, its info the first poisoned word when only one is
        read); word 0 (bias and multiplier) of a parameter record of an
        INT8-output MATMUL without a head mask, read by the vector unit once
        per tile of its column block (one event per such tile); ACC_C
        partials (row-major), each read once by the tile that holds its
        elements (one event per tile). Under an abort severity of SPAD_DBE
        or POISON only one read unit may meet a poisoned word (the reads
        after the abort are a matter of timing). Every other case raises
        NotModelled."""
        ecc = self.ecc
        if not ecc.poisoned:
            return [], [], []
        size = self.cfg.spad_bytes
        if f["in_fmt"] != d.FMT_INT8:
            raise NotModelled("a poisoned word with a BF16, FP8 or INT4 ARRAY command")
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        row_tiles, col_blocks = -(-f["m"] // rows), -(-f["n"] // cols)
        tiles = [(tr, tc) for tc in range(col_blocks) for tr in range(row_tiles)]
        mode = kind == "matmul" and nh_numerics.mode_active(f, kind)
        if mode:
            operands = [nh_numerics.mode_a_index(f), nh_numerics.mode_b_index(f)]
        else:
            operands = list(nh_numerics.operand_index(f, kind))
        records = f["p"] + 16 * np.arange(f["n"], dtype=np.int64)
        record_hits = ecc.hits(records[:, None] + np.arange(16, dtype=np.int64)[None, :])
        operand_hits = [ecc.hits(np.asarray(r, dtype=np.int64) % size) for r in operands]
        partial_hits = []
        if kind == "matmul" and f.get("acc_c"):
            partial_hits = ecc.hits(nh_numerics.acc_index(f)[..., None] % size
                                    + np.arange(4, dtype=np.int64))
        kinds = [bool(operand_hits[0] or operand_hits[1]), bool(record_hits),
                 bool(partial_hits)]
        if sum(kinds) == 0:
            return [], [], []
        if sum(kinds) > 1:
            raise NotModelled("poisoned words of more than one kind (operand, parameter "
                              "record, ACC_C partial) in one ARRAY command")
        at_abort = (self.faults.sev[d.FLT_SPAD_DBE] != d.SEV_LOG
                    or self.faults.sev[d.FLT_POISON] != d.SEV_LOG)
        if kinds[0]:
            return self._operand_poison(f, kind, mode, operands, tiles, at_abort)
        if kinds[1]:
            return self._record_poison(f, n_keep, records, tiles, at_abort)
        return self._partial_poison(f, n_keep, tiles, at_abort)

    def _operand_poison(self, f, kind, mode, operands, tiles, at_abort):
        """A and B words of the operand sequencer (see ``_array_poison``)."""
        if kind != "matmul" or mode or f.get("kl_tokens") or f.get("kl_heads"):
            raise NotModelled("a poisoned operand word of a CONV, DWCONV, a MATMUL with the "
                              "mode word's layouts or a keep list")
        size = self.cfg.spad_bytes
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        a_idx, b_idx = (np.asarray(r, dtype=np.int64) % size for r in operands)
        units = []
        for tr, tc in tiles:
            units.append((d.SC_OPA, (tr, tc), a_idx[tr * rows:(tr + 1) * rows]))
            units.append((d.SC_OPB, (tr, tc), b_idx[:, tc * cols:(tc + 1) * cols]))
        found = self.ecc.reads_of(units)
        words = [w for _, _, w in found]
        if len(set(words)) != len(words):
            raise NotModelled("a poisoned operand word read by more than one tile or side")
        if at_abort and len(found) > 1:
            raise NotModelled("several poisoned operand words at an abort severity")
        for _, _, word in found:
            self.ecc.read(word)
        # One event per command: the first poisoned word (its order among
        # several is a matter of timing).
        info = nh_ecc.poison_info(min(words))
        return "all", [(c, w) for c, _, w in found], [(info, len(found) == 1)]

    def _record_poison(self, f, n_keep, records, tiles, at_abort):
        """Word 0 of parameter records, read by the vector unit per tile."""
        if (n_keep is not None or f["out_fmt"] != d.OUT_INT8 or nh_checks.fp_path(f)
                or f.get("acc_c") or f.get("imp_head")):
            raise NotModelled("a poisoned parameter record of a command with a head mask, "
                              "ACC_C, IMP_HEAD or an output other than INT8 on the integer path")
        size = self.cfg.spad_bytes
        cols = self.cfg.array_cols
        record_words = (records % size) // 8
        if self.ecc.hits(record_words * 8 + 8):
            raise NotModelled("a poisoned word 1 of a parameter record (the operand "
                              "sequencer reads its B zero point too)")
        units = [(d.SC_VEC, tile, record_words[tile[1] * cols:(tile[1] + 1) * cols] * 8)
                 for tile in tiles]
        found = self.ecc.reads_of(units)
        hit_tiles = sorted({t for _, t, _ in found}, key=tiles.index)
        if at_abort and len(hit_tiles) > 1:
            raise NotModelled("a poisoned parameter record read by several tiles at an abort "
                              "severity")
        events = []
        for tile in hit_tiles:
            words = [w for _, t, w in found if t == tile]
            for word in words:
                self.ecc.read(word)
            events.append((nh_ecc.poison_info(words[0]), len(words) == 1))
        return hit_tiles, [(c, w) for c, _, w in found], events

    def _partial_poison(self, f, n_keep, tiles, at_abort):
        """ACC_C partial words (row-major), each read once by the tile that
        holds its elements; one vector-unit event per tile, also when the
        job's abort comes first."""
        ecc = self.ecc
        size = self.cfg.spad_bytes
        if f["c_trans"]:
            raise NotModelled("a poisoned transposed ACC_C partial")
        words = (nh_numerics.acc_index(f) % size) // 8
        kept = np.ones(f["n"], dtype=bool)
        if n_keep is not None:
            kept[:] = False
            kept[np.asarray(n_keep, dtype=np.int64)] = True
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        units = []
        for tr, tc in sorted(tiles, key=lambda t: (t[1], t[0])):
            block = words[tr * rows:(tr + 1) * rows, tc * cols:(tc + 1) * cols]
            units.append((d.SC_VEC, (tr, tc), block[:, kept[tc * cols:(tc + 1) * cols]] * 8))
        found = ecc.reads_of(units)
        hit_tiles = []
        for _, tile, _ in found:
            if tile not in hit_tiles:
                hit_tiles.append(tile)
        if len(hit_tiles) > 1 and at_abort:
            raise NotModelled("poisoned ACC_C partials in several tiles at an abort severity")
        events = []
        for tile in hit_tiles:
            hit = [w for _, t, w in found if t == tile]
            for word in hit:
                ecc.read(word)
            # Info not specified when the tile read more than one.
            events.append((nh_ecc.poison_info(hit[0]), len(hit) == 1))
        return hit_tiles, [(c, w) for c, _, w in found], events

    def _bf16_zb_block(self, f, n_keep):
        """First column of the column block whose parameter records carry a
        nonzero B zero point (byte 9) in a BF16 or FP8 command, or None
        (operand sequencer, BF16; an FP8 command is checked as BF16).  The
        records of a block are read, and checked, before its first k-step;
        the blocks run in column order and a block
        of pruned heads (HM_N) is not read, so its records are not checked.
        Only the records of the command's columns (``n < N``) are read.
        ``n_keep``: None or the kept output columns."""
        if not nh_fp.fp_input(f):
            return None
        n = f["n"]
        kept = np.ones(n, dtype=bool)
        if n_keep is not None:
            kept[:] = False
            kept[np.asarray(n_keep, dtype=np.int64)] = True
        rec9 = (f["p"] + 16 * np.arange(n, dtype=np.int64) + 9) % self.spad_np.size
        zb = self.spad_np[rec9]
        zb_undet = self._spad_indet[rec9]
        block = self.cfg.array_cols
        for n0 in range(0, n, block):
            cols = slice(n0, min(n0 + block, n))
            if not kept[cols].any():
                continue
            if zb_undet[cols].any():
                raise NotModelled("a BF16 or FP8 command reads a parameter record whose B zero "
                                  "point the model does not determine")
            if zb[cols].any():
                return n0
        return None

    def _imp_head(self, f, v_fp, n_keep, undet):
        """IMP_HEAD (attention sequencer page, "Extensions of other units"):
        per column not skipped, the sum of ``|v|`` over the rows in
        ascending order from +0, each add ``fl``; the head stream then
        updates ``s_h[n] = fl(s_h[n] + sum)``. Without GROUPED every
        column's sum, columns ascending, updates the one head IMP_HIDX,
        ``s_h[IMP_HIDX] = fl(s_h[IMP_HIDX] + sum_n)``. A head index at or
        above MAX_HEADS is not sent, in both forms."""
        cols = np.arange(f["n"]) if n_keep is None else n_keep
        mag = (np.asarray(v_fp, dtype=np.uint32) & 0x7FFFFFFF).astype(np.uint32)
        total = np.zeros(f["n"], dtype=np.uint32)
        for m in range(f["m"]):
            total = nh_fp.fp32_add(total, mag[m])
        imp = self.imp
        if undet.any():
            self.imp_undet = True
        if not f["grouped"]:
            hidx = f["imp_hidx"]
            sent = [(hidx, int(total[int(c)])) for c in sorted(int(c) for c in cols)]
            if hidx >= imp.max_heads:
                sent = []
            for head, value in sent:
                imp.head[head] = nh_fp.fp32_add(imp.head[head:head + 1],
                                                np.array([value], dtype=np.uint32))[0]
            self.imp_head_last = sent
            return
        sent = [int(c) for c in cols if int(c) < imp.max_heads]
        for c in sent:
            imp.head[c] = nh_fp.fp32_add(imp.head[c:c + 1], total[c:c + 1])[0]
        self.imp_head_last = {c: int(total[c]) for c in sent}

    def _vector(self, ring, index, words, name, opcode):
        """A VEC or FTAB_LOAD command (VECTOR commands, Function table)."""
        words_op = d.get_field(words, d.VEC_CTRL_WORD, d.VEC_OP)
        if opcode == d.OP_VEC and words_op in nh_vec_att.ATT_OPS and self.cfg.vec_op_built(
                words_op):
            if self.ecc.active and self._att_poison(ring, index, words, name):
                return
            res = nh_vec_att.execute_att(self.spad_np, self._spad_indet, self.ftab, self.imp,
                                         words, self.cfg)
            if res.flags is not None:
                self.att_flags = res.flags
            if res.tables_undetermined:
                self.imp_undet = True
            self._complete(ring, index, words, name, res.status, res.src, res.info,
                           info_specified=res.info_specified)
            return
        if opcode == d.OP_VEC and self.ecc.active:
            self._vec_poison(ring, index, words, name)
            return
        if opcode == d.OP_VEC:
            res = nh_vec.execute_vec(self.spad_np, self._spad_indet, self.ftab, words,
                                     self.cfg.vec_lanes, self.cfg.vector_ops)
        else:
            if self.ecc.poisoned and self._ftab_poison(ring, index, words, name):
                return
            res = nh_vec.execute_ftab_load(self.spad_np, self._spad_indet, self.ftab, words)
        self._complete(ring, index, words, name, res.status, res.src, res.info,
                       info_specified=res.info_specified)

    def _att_poison(self, ring, index, words, name):
        """An attention VEC operation (ATT_P1, ATT_FLAG, ATT_P2, ATT_IMP) while
        a word is poisoned or an injection is armed (module ``nh_ecc``).
        Returns True when the command was completed here, False when it runs
        as usual (it reads and writes no poisoned word, or it ends before
        any access: DESC_ERR, FTAB).

        Modelled (vector unit page, "Attention VEC operations", Poison; the
        attention sequencer page, "VEC sub-operations"): exactly one
        poisoned word among the state words ``(m, l)`` at ``P + 8r`` of the
        rows taking part, which ATT_P1 without ATT_INIT, ATT_P2 and ATT_IMP
        (not STREAM) read before any walk, and no other poisoned word among
        the command's reads. No vector is admitted, so nothing is written
        (ATT_P1's state, ATT_P2's P bytes, DELTA's words) and no token
        update is sent; the scratchpad's SPAD_DBE (client VEC), then the
        completion with POISON and the vector unit's event with the word's
        byte address, also when the SPAD_DBE's abort comes first. An armed
        injection, a poisoned A, B, keep-list or delta word (where the walks
        stop is a matter of timing), several poisoned state words, a
        poisoned state word of ATT_FLAG (the page does not say whether its
        flags go out) and a write that would touch a poisoned word raise
        NotModelled."""
        cfg = self.cfg
        many_rows = max(cfg.max_heads, cfg.array_rows)
        if not nh_vec_att.check_att(words, cfg.max_heads, many_rows) or nh_vec.kl_reader_bits(
                words):
            return False
        f = nh_vec_att.decode_att(words)
        need = 0 if f.stream else nh_vec_att.REGIONS_USED[f.op]
        if any(need >> g & 1 and not self.ftab.loaded[g] for g in range(d.FTAB_REGIONS)):
            return False
        if self.ecc.armed is not None:
            raise NotModelled("an attention VEC operation while an injection is armed")
        size = self.spad_np.size
        rows = nh_vec_att.rows_taking_part(f)

        def span(addr, length):
            return (int(addr) + np.arange(int(length), dtype=np.int64)) % size

        reads_state = bool(rows) and not f.stream and not (f.op == d.VOP_ATT_P1 and f.init)
        state = [span(f.p + 8 * r, 8) for r in rows] if reads_state else []
        other = []
        if f.stream:
            other.append(span(f.a, 4 * min(f.count, f.cols)))
        elif f.op != d.VOP_ATT_FLAG:
            other += [span(f.a + r * f.a_stride, 4 * f.cols) for r in rows]
            if f.op == d.VOP_ATT_P1 and f.with_b:
                other += [span(f.b + r * f.b_stride, 4 * f.cols) for r in rows]
            if f.delta:
                other.append(span(f.delta_addr, 4 * min(f.count, f.cols)))
        if f.op == d.VOP_ATT_IMP and f.klist:
            other.append(span(f.b, 2 * f.cols))
        state_hits = self.ecc.hits(np.concatenate(state)) if state else []
        other_hits = self.ecc.hits(np.concatenate(other)) if other else []
        if other_hits:
            raise NotModelled("a poisoned A, B, keep-list or delta word of an attention VEC "
                              "operation")
        if not state_hits:
            ranges, _ = nh_vec_att.att_footprint(words, cfg.max_heads, many_rows)
            if any(self.ecc.hits(span(a, n)) for a, n in ranges):
                raise NotModelled("an attention VEC operation that writes a poisoned word")
            return False
        if f.op == d.VOP_ATT_FLAG or len(state_hits) > 1:
            raise NotModelled("a poisoned state word of ATT_FLAG, or several poisoned state "
                              "words of an attention VEC operation")
        self._consumer_poison(ring, index, words, name, d.SC_VEC, state_hits)
        return True

    def _consumer_poison(self, ring, index, words, name, client, found):
        """Completion of a command that read the poisoned words ``found``
        (ascending, in the order the unit receives them) through ``client``:
        one SPAD_DBE per word read, then the command's POISON status and its
        one POISON event naming the first word's byte address, also when
        the SPAD_DBE's abort reaches the unit first (rules of the faults
        page, "Info field": the event of a word consumed before the
        abort)."""
        for word in found:
            self.ecc.read(word)
        dbe_abort = self._spad_dbe_events(client, found)
        self._complete(ring, index, words, name, d.ST_POISON, d.FLT_POISON,
                       nh_ecc.poison_info(found[0]))
        if dbe_abort:
            self._abort_job()
            raise _Abort()

    def _poison_at_abort(self):
        """True when SPAD_DBE or POISON does not have log severity: an abort
        then stops the unit's reads, so how many poisoned words it reads
        depends on timing."""
        sev = self.faults.sev
        return sev[d.FLT_SPAD_DBE] != d.SEV_LOG or sev[d.FLT_POISON] != d.SEV_LOG

    def _ftab_poison(self, ring, index, words, name):
        """A legal FTAB_LOAD whose image holds a poisoned word (vector unit
        page, "Function table"): the load reads every image word in order
        and completes with POISON, the event naming the first poisoned image
        word; its regions stay not loaded (their loaded bits cleared when
        the load started). Returns False when the image holds no poisoned
        word (the load runs as usual). With an abort severity only one
        poisoned word is modelled."""
        regions = nh_vec.ftab_load_regions(words)
        if not regions:
            return False
        count = bin(regions).count("1")
        addr = words[d.FTL_ADDR_WORD]
        idx = (addr + np.arange(8 * d.FTAB_SEGS * count, dtype=np.int64)) % self.cfg.spad_bytes
        found = [w for w in dict.fromkeys((idx // nh_ecc.WORD_BYTES).tolist())
                 if w in self.ecc.poisoned]
        if not found:
            return False
        if len(found) > 1 and self._poison_at_abort():
            raise NotModelled("several poisoned FTAB_LOAD image words at an abort severity")
        for g in range(d.FTAB_REGIONS):
            if regions >> g & 1:
                self.ftab.loaded[g] = False
                self.ftab.indet[g] = False
                self.ftab.unknown[g] = False
        self._consumer_poison(ring, index, words, name, d.SC_VEC, found)
        return True

    def _select_poison(self, ring, index, words, opcode, name):
        """An IMP_LOAD or IMP_ADD that reads a poisoned word (importance
        tables page, "Commands"): it ends with POISON and the SELECT
        engine's event naming the word's byte address. IMP_LOAD reads the
        image header word first (a bad count ends it with DESC_ERR before
        any other read) and then the image in address order; the fields
        loaded before the word are not modelled (the tables become not
        determined) and the cleared flag is not set. IMP_ADD reads its
        values in order; the values of the words before the poisoned one
        are applied. Returns False when the command reads no poisoned word
        or fails a check before its reads. One poisoned word read is
        modelled."""
        imp = self.imp
        trial = copy.deepcopy(imp)
        status = nh_imp_model.execute(trial, opcode, words, self.spad_read, lambda a, x: None,
                                      self.kl_base, self.kl_shift)
        addr = words[d.IMP_ADDR_WORD]
        size = self.cfg.spad_bytes
        if opcode == d.OP_IMP_LOAD:
            nbytes = imp.image_bytes
            header = (addr % size) // nh_ecc.WORD_BYTES
            if status != d.ST_OK and header in self.ecc.poisoned:
                raise NotModelled("a poisoned IMP_LOAD header word in a command that fails a "
                                  "check")
        else:
            nbytes = 4 * d.get_field(words, d.IMPA_WORD, d.IMPA_COUNT)
        if status != d.ST_OK:
            return False
        idx = (addr + np.arange(nbytes, dtype=np.int64)) % size
        order = list(dict.fromkeys((idx // nh_ecc.WORD_BYTES).tolist()))
        found = [w for w in order if w in self.ecc.poisoned]
        if not found:
            return False
        if len(found) > 1:
            raise NotModelled(f"several poisoned words read by one {name}")
        if opcode == d.OP_IMP_LOAD:
            self.imp_undet = True
        else:
            src = d.get_field(words, d.SEL_WORD, d.SEL_SRC)
            first = d.get_field(words, d.IMPA_WORD, d.IMPA_FIRST)
            applied = int(np.count_nonzero(idx[::4] // nh_ecc.WORD_BYTES < found[0]))
            if applied:
                values = np.frombuffer(self.spad_read(addr, 4 * applied), dtype="<u4")
                imp.add(src, first, values.astype(np.uint32))
                self.imp_undet = self.imp_undet or self._spad_undet_any(addr, 4 * applied)
        self._consumer_poison(ring, index, words, name, d.SC_SEL, found)
        return True

    def _vec_poison(self, ring, index, words, name):
        """An elementwise VEC (OP below EXP) while a word is poisoned or an
        injection is armed (module ``nh_ecc``). Its writes store or clear
        poison as every write does. A poisoned A or B word (VECTOR commands,
        "Status and faults"; vector unit page, "Poison") is modelled when it
        is the only poisoned word the command reads and one row reads it:
        the scratchpad's SPAD_DBE (client VEC), then the completion with
        POISON and the vector unit's POISON event with the word's byte
        address, also when the SPAD_DBE's abort comes first (Fault sources,
        "Info field"). Rows before the word's row are written, that row is
        not determined (its vectors before the poisoned one are written),
        later rows are not written. A poisoned P record, a B row
        (B_MODE ROW, read for every row) or a transposed store raises
        NotModelled."""
        spad, undet = self.spad_np, self._spad_indet
        f = nh_vec.decode_vec(words)
        legal = nh_vec.check_vec(f) and not nh_vec.kl_reader_bits(words)
        found = []
        if legal:
            rows, cols = f["rows"], f["cols"]
            units = []
            a_size = nh_vec.SIZES[f["a_fmt"]]
            a_addr = nh_vec._addr(f["a"], f["a_stride"], rows, cols, a_size)
            b_addr = None
            if f["b_mode"] == d.VB_TENSOR:
                b_size = nh_vec.SIZES[f["b_fmt"]]
                b_addr = nh_vec._addr(f["b"], f["b_stride"], rows, cols, b_size)
            for r in range(rows):
                units.append((d.SC_VEC, r, (a_addr[r][:, None] + np.arange(a_size)) % spad.size))
                if b_addr is not None:
                    units.append((d.SC_VEC, r,
                                  (b_addr[r][:, None] + np.arange(b_size)) % spad.size))
            found = self.ecc.reads_of(units)
            # The ranges after A, and after B unless B is a tensor: a B row
            # or the P records.
            other = nh_vec._read_ranges(f)[2 if f["b_mode"] == d.VB_TENSOR else 1:]
            if any(self.ecc.hits((a[..., None] + np.arange(sz)) % spad.size)
                   for a, sz in other):
                raise NotModelled("a poisoned P record or B row of a VEC")
            if found and (len(found) > 1 or f["transpose"]):
                raise NotModelled("more than one read of a poisoned word by a VEC, or a "
                                  "transposed VEC that reads one")
        footprint = nh_vec.vec_footprint(f) if legal else []
        out_idx = [(a + np.arange(n, dtype=np.int64)) % spad.size for a, n in footprint]
        keep = [(idx, spad[idx].copy(), undet[idx].copy()) for idx in out_idx]
        res = nh_vec.execute_vec(spad, undet, self.ftab, words, self.cfg.vec_lanes,
                                 self.cfg.vector_ops)
        if not found or res.status != d.ST_OK:
            # A status found before any access (FTAB, NO_ENGINE) reads nothing.
            if res.status == d.ST_OK:
                for idx in out_idx:
                    self.ecc.write(idx)
            self._complete(ring, index, words, name, res.status, res.src, res.info,
                           info_specified=res.info_specified)
            return
        _, row, word = found[0]
        for r, (idx, old, old_undet) in enumerate(keep):
            if r == row:
                undet[idx] = True
            elif r > row:
                spad[idx], undet[idx] = old, old_undet
        for idx in out_idx[:row + 1]:
            self.ecc.write(idx)
        self.ecc.read(word)
        dbe_abort = self._spad_dbe_events(d.SC_VEC, [word])
        self._complete(ring, index, words, name, d.ST_POISON, d.FLT_POISON,
                       nh_ecc.poison_info(word))
        if dbe_abort:
            self._abort_job()
            raise _Abort()

    def _array_fp(self, f, kind, k_keep=None):
        """(stored bytes [M, N*size], FP32 ``v`` [M, N]) of an ARRAY command on
        the floating-point output path (BF16 or FP8 input, BF16 or FP32
        output, or a MATMUL with FP_PATH).  A BF16 or FP8 command applies no
        B zero point (a nonzero one is found by ``_bf16_zb_block``); FP8
        operands are widened to BF16 and take the BF16 accumulation.
        ``k_keep``: None or the boolean mask over k of the terms taken."""
        spad = self.spad_np
        bias, scale, zb_raw = nh_fp.fp_params(spad, f["p"], f["n"])
        bf16_in = nh_fp.fp_input(f)
        if bf16_in:
            acc = nh_fp.bf16_accumulate(spad, f, kind, k_keep)
        else:
            b_zp = nh_numerics.b_zero_point(zb_raw, f)
            acc = nh_numerics.accumulate(spad, f, kind, b_zp)
            if k_keep is not None:
                raise NotModelled("INT8 floating-point path with a head mask over K")
        v = nh_fp.fp_output(acc, bf16_in, f["bias_en"], bias, scale)
        return nh_fp.store_bytes(v, f["out_fmt"], f["out_zp"], f["out_signed"], f["clip_en"],
                                 f["clip_lo"], f["clip_hi"],
                                 (d.OUT_INT8, d.OUT_INT32, d.OUT_BF16, d.OUT_FP32,
                                  d.OUT_FP8_NAMES)), v

    # -- register file view ------------------------------------------------------

    def reg_read(self, offset):
        """Read a register of the modelled subset (identification,
        configuration, control and status, rings, interrupts, fault manager).
        Returns None for offsets outside the subset."""
        cfg = self.cfg
        fm = self.faults
        fixed = {
            d.REG_ID: d.ID_VALUE,
            d.REG_VERSION: d.VERSION_VALUE,
            d.REG_CFG0: cfg.array_rows | (cfg.array_cols << 16),
            d.REG_CFG1: cfg.axi_data_w | (cfg.spad_kb << 16),
            d.REG_CFG2: cfg.spad_banks | (cfg.rd_bursts << 8) | (cfg.wr_bursts << 16)
            | (cfg.sel_cmps << 24),
            d.REG_CFG3: cfg.vec_lanes | (cfg.max_heads << 8) | (cfg.max_tokens << 16),
            d.REG_CTRL: int(self.ctrl_enable),
            d.REG_STATUS: 1 | (int(fm.fatal) << 2)
            | (self.last_job << 8)
            | (int(self.job is not None) << 16)
            | (int(self.job is not None) << 1),
            d.REG_IRQ_STATUS: self.irq_status,
            d.REG_IRQ_MASK: self.irq_mask,
            d.REG_IRQ_RAW: self.irq_status,
            d.REG_FLT_STATUS: fm.status,
            d.REG_FLT_MASK: fm.mask,
            d.REG_FLT_SEV0: fm.sev_words()[0],
            d.REG_FLT_SEV1: fm.sev_words()[1],
            d.REG_FLT_FIRST_SRC: (int(fm.first_valid) << 31) | fm.first_src,
            d.REG_FLT_FIRST_JOB: fm.first_job,
            d.REG_FLT_FIRST_LO: fm.first_info & 0xFFFFFFFF,
            d.REG_FLT_FIRST_HI: fm.first_info >> 32,
        }
        fixed[d.REG_KL_BASE] = self.kl_base
        fixed[d.REG_ECC_DBE_COUNT] = self.ecc.dbe_count
        fixed[d.REG_KL_SHIFT] = self.kl_shift
        # LS_INJ: bit 0 reads 0 (the comparator takes an arm within cycles),
        # bit 31 says whether the pair is built.
        fixed[d.REG_LS_INJ] = (int(self.cfg.cp_lockstep) << 31) | (self.ls_inj_grp << 8)
        if offset in fixed:
            return fixed[offset]
        if d.REG_FLT_COUNT0 <= offset < d.REG_FLT_COUNT0 + 4 * d.FLT_NUM and offset % 4 == 0:
            return fm.counts[(offset - d.REG_FLT_COUNT0) // 4]
        for ring, regs in enumerate(self.rings):
            base = d.REG_RING0 + ring * d.REG_RING_STRIDE
            ring_regs = {
                d.RING_BASE_LO: regs.base & 0xFFFFFFC0,
                d.RING_BASE_HI: (regs.base >> 32) & 0xFF,
                d.RING_SIZE: regs.size,
                d.RING_PROD: regs.prod,
                d.RING_CONS: regs.cons,
                d.RING_STATE: regs.state,
                d.RING_CTRL: int(regs.enable),
            }
            if offset - base in ring_regs:
                return ring_regs[offset - base]
        return None

    def reg_write(self, offset, value):
        """Write a register of the modelled subset; returns False for offsets
        outside it.  Ring and interrupt writes take effect at the next
        ``run()``."""
        fm = self.faults
        if offset == d.REG_CTRL:
            self.ctrl_enable = bool(value & 1)
            if value & 2:
                self.sw_abort()
        elif offset == d.REG_IRQ_STATUS:
            self.irq_status &= ~value
        elif offset == d.REG_IRQ_MASK:
            self.irq_mask = value & 3
        elif offset == d.REG_FLT_STATUS:
            fm.status &= ~value
        elif offset == d.REG_FLT_MASK:
            fm.mask = value & 0xFFFFFFFF
        elif offset == d.REG_FLT_SEV0:
            fm.set_sev_words(value, fm.sev_words()[1])
        elif offset == d.REG_FLT_SEV1:
            fm.set_sev_words(fm.sev_words()[0], value)
        elif offset == d.REG_FLT_CLEAR:
            if value & 1:
                fm.first_valid = False
        elif offset == d.REG_KL_BASE:
            self.kl_base = value & 0xFFFFFFC0
        elif offset == d.REG_INJ_ADDR:
            self._inj_addr = value
        elif offset == d.REG_INJ_CTRL:
            if value & 1:
                if value & 0x6 != 0x4:
                    raise NotModelled("ECC injection other than two bits in word mode")
                self.ecc_inject(self._inj_addr)
        elif offset == d.REG_KL_SHIFT:
            self.kl_shift = min(max(value & 0x1F, d.KL_SHIFT_MIN), d.KL_SHIFT_MAX)
        elif offset == d.REG_LS_INJ:
            self.ls_inj_grp = (value >> 8) & 0x7
            if value & 1:
                self.lockstep_inject(self.ls_inj_grp)
        else:
            for ring, regs in enumerate(self.rings):
                rel = offset - (d.REG_RING0 + ring * d.REG_RING_STRIDE)
                if rel == d.RING_BASE_LO:
                    regs.base = (regs.base & ~0xFFFFFFFF) | (value & 0xFFFFFFC0)
                elif rel == d.RING_BASE_HI:
                    regs.base = (regs.base & 0xFFFFFFFF) | ((value & 0xFF) << 32)
                elif rel == d.RING_SIZE:
                    regs.size = value & 0xFFFF
                elif rel == d.RING_PROD:
                    regs.prod = value & 0xFFFF
                elif rel == d.RING_CTRL:
                    regs.enable = bool(value & 1)
                    if value & 2:
                        self.restart(ring)
                else:
                    continue
                return True
            return False
        return True

    # -- SELECT engine and keep-list readers ---------------------------------------
    # (Descriptors, jobs and numerics: "SELECT-class commands", "Keep-list
    # slots", DMA "Gather" and "Head mask", ARRAY "Keep list" and "Head mask")

    def _reset_select(self):
        cfg = self.cfg
        self.imp = nh_imp_model.ImpTables(cfg.max_tokens, cfg.max_heads)
        # Tables whose content depends on bytes the model does not determine.
        self.imp_undet = False
        self.kl_base = 0
        self.kl_shift = d.KL_SHIFT_MIN

    def slot_addr(self, slot):
        """Scratchpad byte address of keep-list slot ``slot``."""
        return nh_imp_model.slot_addr(self.kl_base, self.kl_shift, slot)

    def _spad_undet_any(self, addr, length):
        index = (addr + np.arange(length, dtype=np.int64)) % self.cfg.spad_bytes
        return bool(self._spad_indet[index].any())

    def _select_engine(self, ring, index, words, opcode):
        """One SELECT-class command.  The SELECT engine's DESC event info is
        not fixed by the specification."""
        name = nh_checks.op_name(opcode)
        imp = self.imp
        if (self.ecc.poisoned and opcode in (d.OP_IMP_LOAD, d.OP_IMP_ADD)
                and self._select_poison(ring, index, words, opcode, name)):
            return
        if opcode == d.OP_IMP_LOAD:
            addr = words[d.IMP_ADDR_WORD]
            undet = self._spad_undet_any(addr, imp.image_bytes)
        elif opcode == d.OP_IMP_ADD:
            addr = words[d.IMP_ADDR_WORD]
            count = d.get_field(words, d.IMPA_WORD, d.IMPA_COUNT)
            undet = self.imp_undet or self._spad_undet_any(addr, 4 * count)
        elif opcode == d.OP_IMP_CLEAR:
            undet = False
        else:
            undet = self.imp_undet
        written = []

        def spad_write(a, data):
            self.spad_write(a, data)
            written.append((a, len(data)))

        status = nh_imp_model.execute(imp, opcode, words, self.spad_read, spad_write,
                                      self.kl_base, self.kl_shift)
        if status == d.ST_OK:
            self.imp_undet = undet
            if undet:
                for a, length in written:
                    self._mark_spad(a, length)
        self._complete(ring, index, words, name, status, d.FLT_DESC, 0, info_specified=False)

    def _mark_select_footprint(self, words, opcode):
        """Bytes an aborted SELECT-class command may have written: the whole
        slot of a SELECT (header and the longest list), the image of an
        IMP_STORE.  The tables themselves are undetermined after an abort
        but every job starts with them not cleared."""
        self.imp_undet = True
        if opcode == d.OP_SELECT and d.get_field(words, 1, d.HDR_KL_EN):
            slot = d.get_field(words, 1, d.HDR_KL_SLOT)
            self._mark_spad(self.slot_addr(slot), d.KL_HDR_BYTES + 2 * self.cfg.max_tokens)
        elif opcode == d.OP_IMP_STORE:
            self._mark_spad(words[d.IMP_ADDR_WORD], self.imp.image_bytes)

    def _read_keep(self, words, bound):
        """(status, KeepList or None) of a reader's slot; a slot with an
        undetermined byte makes the result undetermined (reported as
        ModelError: tests do not do this)."""
        kl_en, kl_tok, kl_heads = nh_checks.kl_flags(words)
        if not kl_en or not (kl_tok or kl_heads):
            return d.ST_OK, None
        addr = self.slot_addr(d.get_field(words, 1, d.HDR_KL_SLOT))
        count = struct.unpack("<H", self.spad_read(addr, 2))[0]
        if self._spad_undet_any(addr, d.KL_HDR_BYTES + (2 * count if kl_tok else 0)):
            raise ModelError("a keep-list reader reads a slot the model does not determine")
        return nh_imp_model.read_slot(self.spad_read, addr, bound, kl_tok, kl_heads)

    def _read_window(self, words, f):
        """(status, KeepList) of a gather or scatter with WINDOW: the header
        check (COUNT at most ROWS) as for every gather, and the strictly
        ascending order between consecutive entries of the window and, with
        FIRST > 0, between entry FIRST-1 (read for this compare only, never
        moved) and the window's first entry, so that windows over
        consecutive parts of one list check the whole list's order.  Other
        entries outside the window are not checked; indices at or above
        ROWS are found by the caller.  An empty window (FIRST at or past
        COUNT) moves nothing and compares nothing.  The list holds every
        entry; ``rows_of`` takes the window."""
        addr = self.slot_addr(d.get_field(words, 1, d.HDR_KL_SLOT))
        count, head_mask = struct.unpack("<HH", self.spad_read(addr, 4))
        kl_heads = bool(d.get_field(words, 1, d.HDR_KL_HEADS))
        keep = nh_imp_model.KeepList(head_mask=head_mask if kl_heads else None)
        lo, hi = nh_dma_model.window_of(f, count)
        before = 1 if 0 < lo < hi else 0  # entry FIRST-1 is read for the compare
        if self._spad_undet_any(addr, d.KL_HDR_BYTES) or self._spad_undet_any(
                addr + d.KL_HDR_BYTES + 2 * (lo - before), 2 * (hi - lo + before)):
            raise ModelError("a keep-list reader reads a slot the model does not determine")
        if count > f["rows"]:
            return d.ST_DESC_ERR, keep
        idx = np.frombuffer(self.spad_read(addr + d.KL_HDR_BYTES, 2 * count), dtype="<u2")
        keep.indices = idx.astype(np.int64)
        window = keep.indices[lo - before:hi]
        if window.size > 1 and not np.all(np.diff(window) > 0):
            return d.ST_DESC_ERR, keep
        return d.ST_OK, keep

    def _dma_keep(self, ring, index, words, f, addr):
        """Keep list of a DMA: attaches it to ``f``; False after completing
        the command with a descriptor error (a bad list, or an index at or
        above ROWS: rows before it may have moved)."""
        if f["window"]:
            status, keep = self._read_window(words, f)
        else:
            status, keep = self._read_keep(words, f["rows"])
        f["keep"] = keep
        if status == d.ST_OK and keep is not None and keep.indices is not None:
            lo, hi = nh_dma_model.window_of(f, len(keep.indices))
            if (f["gather"] or f["scatter"]) and np.any(keep.indices[lo:hi] >= f["rows"]):
                status = d.ST_DESC_ERR
        if status == d.ST_OK:
            return True
        good = dict(f)
        good["keep"] = None
        spad_ranges, mem_ranges = nh_dma_model.footprint(good, self.cfg.spad_bytes)
        for a, length in spad_ranges:
            self._mark_spad(a, length)
        for a, length in mem_ranges:
            self._mark_mem(a, length)
        self._complete(ring, index, words, "DMA", status, d.FLT_DESC, addr)
        return False

    def _array_keep(self, ring, index, words, f, name):
        """Keep list and head mask of an ARRAY command: (f with M = COUNT,
        kept output columns or None, kept k mask or None), or None after
        completing the command (COUNT = 0: OK with nothing written; COUNT
        above the descriptor's rows: DESC_ERR)."""
        kl_en, kl_tok, kl_heads = nh_checks.kl_flags(words)
        if not kl_en or not (kl_tok or kl_heads):
            return f, None, None
        addr = self.slot_addr(d.get_field(words, 1, d.HDR_KL_SLOT))
        count, head_mask = struct.unpack("<HH", self.spad_read(addr, 4))
        if self._spad_undet_any(addr, 4):
            raise ModelError("an ARRAY command reads a slot the model does not determine")
        f = dict(f)
        if kl_tok:
            if count > f["m"]:
                self._complete(ring, index, words, name, d.ST_DESC_ERR, d.FLT_DESC,
                               nh_checks.CHK_KEEP_COUNT)
                return None
            f["m"] = count
        if f["m"] == 0:
            self._complete(ring, index, words, name, d.ST_OK, None, None)
            return None
        keep = nh_imp_model.KeepList(head_mask=head_mask)
        n_keep = k_keep = None
        if kl_heads and f.get("grouped"):
            # A grouped MATMUL skips the group (and output column) of each
            # pruned head n.
            n_keep = np.flatnonzero([keep.head_kept(int(n)) for n in range(f["n"])])
        if kl_heads and f["hm_n"]:
            heads = np.arange(f["n"]) // f["head_n"]
            n_keep = np.flatnonzero([keep.head_kept(int(h)) for h in heads])
        if kl_heads and f["hm_k"]:
            heads = np.arange(f["k"]) // f["head_k"]
            k_keep = np.array([keep.head_kept(int(h)) for h in heads], dtype=bool)
        return f, n_keep, k_keep
