"""Transaction-level reference model of Nuthatch-NPU.

``NpuModel(cfg)`` maps the command rings and a memory image to the resulting
memory image, scratchpad image, completion records and fault record, from
the specification (Descriptors, jobs and numerics; Unit interfaces; the
shared definitions and the register map).  Commands execute one at a time in
ring order: semaphores and fences do not change the results of a correct
program.  Cycle counts, performance counters, watchdogs, ECC and the command
queue parity are not modelled.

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

import struct
from dataclasses import dataclass, field

import numpy as np

from . import nh_checks
from . import nh_desc as d
from . import nh_dma_model
from . import nh_numerics
from .nh_checks import ModelError, NotModelled
from .nh_faults import FaultEvent, FaultManager  # noqa: F401 - part of this API

SEMAPHORES = 16
SEM_MAX = 255
REC_CARE = bytes([0xFF] * 8 + [0x00] * 8)  # care mask of a completion record

ERROR_KINDS = ("slverr", "decerr", "timeout")
ERROR_SIDES = ("read", "write", "both")

NO_ENGINE_OPS = (d.OP_VEC, d.OP_FTAB_LOAD, d.OP_SELECT, d.OP_IMP_CLEAR, d.OP_ATTN)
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

    @classmethod
    def macrocell(cls, mem_size=16 << 20):
        return cls("macrocell", 32, 16, 256, 5, 512, 16, 16, 8, 8, 32, 4096, 16, mem_size)

    @classmethod
    def smallcell(cls, mem_size=16 << 20):
        return cls("smallcell", 4, 4, 64, 3, 16, 4, 4, 2, 2, 4, 256, 4, mem_size)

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
    """Registers of one descriptor ring."""

    base: int = 0
    size: int = 0
    prod: int = 0
    cons: int = 0
    enable: bool = False
    state: int = d.RING_ST_IDLE

    def pending(self):
        if self.size == 0:
            return 0
        return (self.prod - self.cons) % self.size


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


@dataclass
class _Job:
    ring: int
    job_id: int
    begin_index: int
    deadline: int
    status: int = d.ST_OK
    sems: list = field(default_factory=lambda: [0] * SEMAPHORES)
    hung: bool = False
    issued: list = field(default_factory=list)  # descriptors fetched so far


class _Abort(Exception):
    """Internal: the running job is aborted."""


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
        self._pending_aborts = {}
        # Not-determined bytes: set by aborts, failing bursts and record
        # cycle counts, carried along by every copy or computation that reads
        # them, cleared by determined writes.
        self._mem_indet = np.zeros(self.cfg.mem_size, dtype=bool)
        self._spad_indet = np.zeros(self.cfg.spad_bytes, dtype=bool)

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
        regs.state = d.RING_ST_IDLE
        if enable:
            self.ctrl_enable = True

    def doorbell(self, ring, prod):
        """Software writes RING_PROD."""
        self.rings[ring].prod = prod & 0xFFFF

    def restart(self, ring):
        """RING_CTRL.restart: a halted ring returns to idle."""
        if self.rings[ring].state == d.RING_ST_HALTED:
            self.rings[ring].state = d.RING_ST_IDLE

    def sw_abort(self):
        """CTRL.abort: abort the running job (software abort fault)."""
        if self.job is None:
            self.faults.event(d.FLT_SW_ABORT, 0, 0)
            self._fault_irq(d.FLT_SW_ABORT)
            return
        try:
            self._fault(d.FLT_SW_ABORT, 0, True, force_abort=True)
        except _Abort:
            pass

    def abort_job(self, job_id, src=None):
        """Abort the next job with id ``job_id`` when it starts, as a deadline
        expiry (default) or a software abort at an unknown point of the job
        would: everything the job could write becomes not determined."""
        self._pending_aborts[job_id] = d.FLT_DEADLINE if src is None else src

    @property
    def hung(self):
        """True when the running job waits on a semaphore nothing signals and
        has no deadline: the hardware would wait until software aborts it."""
        return self.job is not None and self.job.hung

    @property
    def irq_done(self):
        return bool(self.irq_status & self.irq_mask & self.IRQ_DONE)

    @property
    def irq_fault(self):
        return bool(self.irq_status & self.irq_mask & self.IRQ_FAULT)

    # -- fetch and execution ---------------------------------------------------

    def run(self, max_commands=1 << 20):
        """Execute until both rings are empty, halted or disabled, or the
        running job waits for descriptors or is hung.  Returns the number of
        descriptors processed."""
        done = 0
        while done < max_commands and self._step():
            done += 1
        return done

    def _select_ring(self):
        if not self.ctrl_enable:
            return None
        for index, regs in enumerate(self.rings):
            if regs.enable and regs.state != d.RING_ST_HALTED and regs.pending():
                return index
        return None

    def _desc_addr(self, ring, index):
        return self.rings[ring].base + (index % self.rings[ring].size) * d.DESC_BYTES

    def _fetch(self, ring):
        """The descriptor at the consumer index, or None after a fetch fault."""
        regs = self.rings[ring]
        addr = self._desc_addr(ring, regs.cons)
        beat = self.cfg.beat_bytes
        lo = addr - addr % beat
        kind = self._error_of(lo, addr + d.DESC_BYTES, False)
        if kind is None:
            return bytes(self.mem[addr:addr + d.DESC_BYTES])
        self._fetch_kind = kind
        return None

    def _step(self):
        if self.faults.fatal:
            return False  # after a fatal fault the command processor stops
        if self.job is not None:
            if self.job.hung:
                return False
            ring = self.job.ring
            if not self.rings[ring].pending():
                return False
        else:
            ring = self._select_ring()
            if ring is None:
                return False
        regs = self.rings[ring]
        index = regs.cons
        desc = self._fetch(ring)
        try:
            if desc is None:
                self._fetch_fault(ring, index)
            elif self.job is None:
                self._boundary(ring, index, desc)
            else:
                self._command(ring, index, desc)
        except _Abort:
            pass
        return True

    def _retire(self, ring):
        regs = self.rings[ring]
        regs.cons = (regs.cons + 1) % regs.size

    def _fault_irq(self, src):
        if self.faults.raises_irq(src):
            self.irq_status |= self.IRQ_FAULT

    def _fetch_fault(self, ring, index):
        addr = self._desc_addr(ring, index)
        job_id = self.job.job_id if self.job else 0
        severity = self.faults.event(d.FLT_FETCH, job_id, addr, info_specified=False)
        self._fault_irq(d.FLT_FETCH)
        status = {"slverr": d.ST_AXI_SLVERR, "decerr": d.ST_AXI_DECERR}.get(
            self._fetch_kind, d.ST_AXI_TIMEOUT)
        self.log.append(CommandLog(ring, index, "FETCH", job_id, status))
        if self.job is None or severity == d.SEV_LOG:
            # An event while no job runs is recorded and counted only; the
            # descriptor that cannot be read is skipped.
            self._retire(ring)
            return
        self._abort_job()

    def _halt(self, ring):
        regs = self.rings[ring]
        regs.cons = regs.prod
        regs.state = d.RING_ST_HALTED

    def _boundary(self, ring, index, desc):
        """A descriptor at a job boundary: JOB_BEGIN starts a job; anything
        else is a descriptor error."""
        words = d.words_of(desc)
        opcode = d.get_field(words, 0, d.HDR_OPCODE)
        job_id = d.get_field(words, 0, d.HDR_JOB)
        if opcode != d.OP_JOB_BEGIN:
            addr = self._desc_addr(ring, index)
            # No job runs: the event is recorded and counted only, and the
            # descriptor is skipped.
            self.faults.event(d.FLT_DESC, job_id, addr)
            self._fault_irq(d.FLT_DESC)
            name = nh_checks.op_name(opcode)
            self.log.append(CommandLog(ring, index, name, job_id, d.ST_DESC_ERR))
            self._retire(ring)
            return
        self.job = _Job(ring, job_id, index, words[d.JB_DEADLINE_WORD])
        self.rings[ring].state = d.RING_ST_RUNNING
        if job_id in self._pending_aborts:
            src = self._pending_aborts.pop(job_id)
            self._fault(src, 0, True, force_abort=True)
        status = d.ST_OK if nh_checks.control_ok(words, 3) else d.ST_DESC_ERR
        self._complete(ring, index, words, "JOB_BEGIN", status, d.FLT_DESC,
                       self._desc_addr(ring, index))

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
        for step in range(regs.pending()):
            addr = self._desc_addr(job.ring, regs.cons + step)
            if self._error_of(addr, addr + d.DESC_BYTES, False) is not None:
                continue
            desc = bytes(self.mem[addr:addr + d.DESC_BYTES])
            self._mark_footprint(desc)
            if desc[0] == d.OP_JOB_END:
                break
        self.log.append(CommandLog(job.ring, regs.cons, "ABORT", job.job_id, d.ST_ABORTED))
        self.job = None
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

    def _command(self, ring, index, desc):
        """One descriptor inside the running job."""
        job = self.job
        job.issued.append(desc)
        words = d.words_of(desc)
        opcode = d.get_field(words, 0, d.HDR_OPCODE)
        name = nh_checks.op_name(opcode)
        addr = self._desc_addr(ring, index)
        header_ok = nh_checks.header_ok(words) and d.get_field(words, 0, d.HDR_JOB) == job.job_id
        if d.get_field(words, 0, d.HDR_WAIT_EN):
            job.sems[d.get_field(words, 0, d.HDR_WAIT_SEM)] -= 1
        if not header_ok:
            self._complete(ring, index, words, name, d.ST_DESC_ERR, d.FLT_DESC, addr)
            return
        if opcode == d.OP_JOB_END:
            self._job_end(ring, index, words)
            return
        if opcode == d.OP_FENCE or opcode == d.OP_NOP:
            status = d.ST_OK if nh_checks.control_ok(words, 2) else d.ST_DESC_ERR
            if opcode == d.OP_FENCE and status == d.ST_OK:
                self._check_deadlock()
            self._complete(ring, index, words, name, status, d.FLT_DESC, addr)
            return
        if opcode in NO_ENGINE_OPS:
            self._complete(ring, index, words, name, d.ST_NO_ENGINE, d.FLT_DESC, addr)
            return
        if opcode == d.OP_DMA:
            self._dma(ring, index, words, desc, addr)
            return
        if opcode in ARRAY_OPS:
            self._array(ring, index, words, desc, opcode, addr)
            return
        # Unknown opcode, or JOB_BEGIN inside a job.
        self._complete(ring, index, words, name, d.ST_DESC_ERR, d.FLT_DESC, addr)

    def _complete(self, ring, index, words, name, status, src, info, info_specified=True):
        """Completion of a command: status, fault event, semaphore signal,
        retirement."""
        job = self.job
        if d.get_field(words, 0, d.HDR_SIG_EN):
            # A command completes (and signals) whatever its status.
            sem = d.get_field(words, 0, d.HDR_SIG_SEM)
            if job.sems[sem] >= SEM_MAX:
                if status == d.ST_OK:
                    status, src = d.ST_DESC_ERR, d.FLT_DESC
                    info = self._desc_addr(ring, index)
            else:
                job.sems[sem] += 1
        self.log.append(CommandLog(ring, index, name, job.job_id, status))
        if status != d.ST_OK:
            if job.status == d.ST_OK:
                job.status = status
            self._fault(src, info or 0, info_specified)
        self._retire(ring)

    def _check_deadlock(self):
        """At a fence every older wait must have been satisfied by an older
        signal; otherwise the job never gets past it."""
        job = self.job
        if min(job.sems) >= 0:
            return
        if job.deadline:
            self._fault(d.FLT_DEADLINE, 0, True, force_abort=False)
            # A deadline fault of log severity leaves the job waiting.
        job.hung = True
        raise _Abort()

    def _job_end(self, ring, index, words):
        job = self.job
        addr = words[d.JE_REC_LO_WORD] | (words[d.JE_REC_HI_WORD] << 32)
        legal = (
            nh_checks.control_ok(words, 4)
            and addr % d.REC_BYTES == 0
            and addr >> d.AXI_ADDR_W == 0
        )
        if not legal:
            self._complete(ring, index, words, "JOB_END", d.ST_DESC_ERR, d.FLT_DESC,
                           self._desc_addr(ring, index))
            # A descriptor error of log severity: the job ends without a record.
            self.job = None
            self.rings[ring].state = d.RING_ST_IDLE
            return
        self._check_deadlock()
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
        if d.get_field(words, 0, d.HDR_SIG_EN):
            sem = d.get_field(words, 0, d.HDR_SIG_SEM)
            job.sems[sem] = min(job.sems[sem] + 1, SEM_MAX)
        self._retire(ring)
        if irq:
            self.irq_status |= self.IRQ_DONE
        self.job = None
        self.rings[ring].state = d.RING_ST_IDLE

    def _dma(self, ring, index, words, desc, addr):
        f = d.decode(desc)
        status = nh_checks.check_dma(f, words)
        if status != d.ST_OK:
            self._complete(ring, index, words, "DMA", status, d.FLT_DESC, addr)
            return
        result = nh_dma_model.transfer(f, self.mem_np, self._mem_indet, self.spad_np,
                                       self._spad_indet, self.cfg.beat_bytes, self._error_of)
        self._complete(ring, index, words, "DMA", result.status, result.fault_src, result.info,
                       info_specified=True)

    def _array(self, ring, index, words, desc, opcode, addr):
        f = d.decode(desc)
        name = nh_checks.op_name(opcode)
        status = nh_checks.check_array(f, words, opcode)
        if status != d.ST_OK:
            self._complete(ring, index, words, name, status, d.FLT_DESC, addr)
            return
        kind = ARRAY_OPS[opcode]
        if kind != "matmul":
            f = dict(f)
            f["m"] = f["batch"] * f["oh"] * f["ow"]
        spad = self.spad_np
        bias, mult, shift, b_zp = nh_numerics.params(spad, f["p"], f["n"], f["b_signed"])
        acc = nh_numerics.accumulate(spad, f, kind, b_zp)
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
        rows = f["c"] + np.arange(f["m"], dtype=np.int64) * f["c_stride"]
        index_arr = (rows[:, None] + np.arange(width, dtype=np.int64)[None, :]) % spad.size
        spad[index_arr.reshape(-1)] = out.reshape(-1)
        self._spad_indet[index_arr.reshape(-1)] = undet.reshape(-1)
        self._complete(ring, index, words, name, d.ST_OK, None, None)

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
            | ((self.job.job_id if self.job else 0) << 8)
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
