Fault sources
=============

Each source is one bit of ``FLT_STATUS`` (``NH_FLT_*`` in
``rtl/include/nh_defs.vh``) with a 2-bit severity (0 log, 1 abort the job,
2 fatal, 3 treated as fatal), an interrupt mask bit, a saturating 16-bit
counter and a part in the first-error capture (source, job id, 40-bit
info). Default severities are the reset values of ``FLT_SEV0`` and
``FLT_SEV1``. Sources 18..31 are unused: no unit raises them.

====== ============== ========== ==================================================
Bit    Source         Default    Raised by
====== ============== ========== ==================================================
0      CMDQ_PARITY    abort      command processor: command queue parity mismatch
                                 at issue
1      DESC           abort      command processor: failed static check (unknown
                                 opcode, a reserved field of a CTRL descriptor
                                 nonzero), failed job check, engine not present,
                                 semaphore overflow, a wait that can never be
                                 satisfied;
                                 DMA, operand sequencer, vector unit, SELECT
                                 engine, attention sequencer: a descriptor the
                                 engine rejects (for the vector unit a rejected
                                 VEC or FTAB_LOAD)
2      FETCH          abort      command processor: descriptor read error
3      CPL_WRITE      abort      command processor: completion record write error
4      DEADLINE       abort      command processor: job deadline expired
5      DMA_RD         abort      DMA: SLVERR or DECERR on a read burst
6      DMA_WR         abort      DMA: SLVERR or DECERR on a write burst
7      DMA_TIMEOUT    abort      DMA: per-burst response timer expired
8      SPAD_SBE       log        scratchpad: corrected single-bit error
9      SPAD_DBE       abort      scratchpad: double-bit error
10     POISON         abort      data with a double-bit error was consumed by a
                                 scratchpad client: DMA (W beats, keep-list header
                                 and index words), operand sequencer (operand,
                                 zero-point and record words, keep-list header),
                                 vector unit (parameter records, ACC_C partials,
                                 VEC and attention-operation operands, FTAB_LOAD
                                 image words), SELECT engine (IMP_LOAD image and
                                 IMP_ADD value words), attention sequencer (slot
                                 header and parameter record words)
11     WATCHDOG       abort      fault manager: engine busy without progress
12     CHECKSUM       abort      operand sequencer: a drained tile's sum differs from
                                 the checksum of its operands
13     FTAB           abort      vector unit, attention sequencer: a function
                                 table region that the command uses was never
                                 loaded
14     QUIESCE        fatal      command processor: engines did not quiesce within
                                 QUIESCE_LIMIT after an abort
15     REFETCH        abort      attention sequencer: a low-plane refetch failed
                                 (info: the head's low-plane address)
16     SW_ABORT       abort      command processor: software abort request
17     LOCKSTEP       fatal      lockstep comparator of the command processor
                                 pair: an output of the main copy differs from
                                 the shadow copy's (or the self-test injection
                                 of LS_INJ); the command processor's decisions
                                 can no longer be trusted
====== ============== ========== ==================================================

Info field
----------

``flt_info`` is 40 bits (``FLT_FIRST_LO`` holds bits 31:0, ``FLT_FIRST_HI``
bits 39:32); bits not listed are 0. An engine never sees the address of the
descriptor it runs, so its events carry a field of the descriptor or a
detail vector instead. The job id is that of the command (engines: the
descriptor's JOB field) or of the running job (command processor job
events: the last job when none runs; watchdog: ``cp_job_id``; scratchpad:
the job that runs when the scratchpad raises the event).

No-job value: a scratchpad event raised while no job runs (the scrubber
between jobs, an error found by a read after an abort ended the job)
captures job ``0x100``: ``FLT_FIRST_JOB`` bit 8 set and bits 7:0 zero
(``NH_FLT_NO_JOB``). Every 8-bit value is a legal job id, so the marker is
a ninth bit rather than a reserved id. Only the scratchpad port marks
events this way; the other units' events always belong to a command or
name the last job. One job runs at a time, so the scratchpad takes the
running job from the command processor (``cp_job_active``, ``cp_job_id``)
when the event leaves its event queue, a few cycles after the access that
found the error.

============== =================== ==================================================
Source         Raised by           Info
============== =================== ==================================================
CMDQ_PARITY    command processor   descriptor address, ``RING_BASE + 64 * index``
DESC           command processor   descriptor address; for a semaphore overflow the
                                   mask of the overflowed semaphores in bits 15:0
DESC           DMA                 the descriptor's 40-bit MEM field (words 3 and 4)
DESC           operand sequencer   check-bit vector, bits 8:0, one bit per failed
                                   check: 0 opcode not MATMUL, CONV or DWCONV;
                                   1 an address or stride not a multiple of 8;
                                   2 CONV/DWCONV C_PITCH not a multiple of 8 or
                                   below C; 3 a zero size, kernel, stride or
                                   dilation field; 4 IN_FMT not INT8, BF16, INT4
                                   or FP8, or a BF16 or FP8 field rule broken;
                                   5 SPARSE set;
                                   6 OUT_FMT neither INT8 nor INT32; 7 DWCONV with
                                   N different from C; 8 a reserved field nonzero
                                   (the operand sequencer's unit page lists the
                                   fields of each check)
DESC           vector unit         opcode in bits 7:0, command queue slot
                                   (``cmd_tag``) in bits 11:8, for a VEC or
                                   FTAB_LOAD that the vector unit rejects
FTAB           vector unit,        missing regions in bits 3:0, opcode in bits
               attention sequencer 15:8, command queue slot in bits 19:16
FETCH          command processor   AxADDR of the failing descriptor burst
CPL_WRITE      command processor   completion record address
DEADLINE       command processor   0
DMA_RD         DMA                 AxADDR of the failing burst (see below)
DMA_WR         DMA                 as DMA_RD
DMA_TIMEOUT    DMA                 as DMA_RD
SPAD_SBE       scratchpad          client (``NH_SC_*``, the scrubber
                                   ``NH_SC_SCRUB``) in bits 39:37, word address
                                   (byte address >> 3) in bits ``SPAD_WADDR_W-1:0``
SPAD_DBE       scratchpad          as SPAD_SBE
POISON         DMA                 AxADDR of the write burst that carried the
                                   poisoned data (its beat went out with WSTRB
                                   zero, unless an abort emptied the W buffer
                                   before the AW); for a scratchpad-to-scratchpad
                                   descriptor the beat-aligned source scratchpad
                                   byte address of that burst; for a keep-list
                                   header or index word, that word's scratchpad
                                   byte address; raised also when the job's
                                   abort drops the descriptor (below)
CHECKSUM       operand sequencer   bits 31:0 scratchpad byte address of the tile's
                                   first output element (the tile information's
                                   ``ti_c_addr``), bit 32 the tile's accumulator
                                   bank; one event per mismatching tile
POISON         operand sequencer   scratchpad byte address of the first poisoned
                                   operand word of the command (one event per
                                   command), also when the job's abort follows
                                   (below)
POISON         vector unit         scratchpad byte address of the poisoned word of
                                   the per-channel parameter table (one event per
                                   tile); for a MATMUL with ACC_C, the scratchpad
                                   byte address of the first poisoned INT32
                                   partial word of the tile in drain order (the
                                   tile's drain vectors in order, then the lowest
                                   word address within a vector; one event per
                                   tile). A tile with both raises both events,
                                   the parameter one first; for a VEC
                                   operation, the byte address of the first
                                   poisoned operand word (one event per
                                   command); for an FTAB_LOAD, the byte
                                   address of the first poisoned image word
                                   (one event per command); raised also when
                                   the job's abort drops the tile, the VEC or
                                   the load (below)
POISON         SELECT engine       scratchpad byte address of the first poisoned
                                   word of an IMP_LOAD image or of an IMP_ADD's
                                   values (one event per command), also when
                                   the job's abort drops the command (below)
POISON         attention sequencer scratchpad byte address of the first poisoned
                                   word of the slot header and the parameter
                                   record (one event per command, single query
                                   and MANY), also when the job's abort drops
                                   the command (below)
WATCHDOG       fault manager       engine index ``NH_ENG_*`` (0..3 DMA channels,
                                   4 ARRAY, 5 VECTOR, 6 SELECT, 7 ATTN, 8 CTRL)
QUIESCE        command processor   bits 7:0 engines not quiesced (bit ``e`` for
                                   ``NH_ENG_*`` engine ``e``, 0..7), bit 8
                                   descriptor fetch not idle, bit 9 completion
                                   record write outstanding, bit 10 retirement
                                   not idle
SW_ABORT       command processor   0
LOCKSTEP       lockstep comparator bits 2:0 the first differing output group
                                   (``NH_LS_GRP_*``: 0 ENG, 1 RD, 2 WR, 3 FLT,
                                   4 STATUS; the lowest code in the first cycle of
                                   the mismatch), bits 12:8 the mask of the groups
                                   that differ in that cycle (bit g for group g);
                                   job: the main copy's ``cp_job_id`` in the
                                   compared cycle (:doc:`units/cmdproc`,
                                   "Lockstep pair")
============== =================== ==================================================

A DMA descriptor raises at most one event: when it completes, or when the
job's abort drops it after one of its bursts failed. The event's source and
info are those of the first failing burst in burst order (an AXI error, a
response timeout or poisoned data, whichever burst comes first) among the
failures reported to the channel before the abort reached it, or DESC with
the MEM field when the descriptor check failed and nothing moved (such a
descriptor, dropped by an abort before it completes, raises nothing). A
poisoned word is consumed, and its burst has failed, once the DMA has built
its beat with WSTRB zero (into the W buffer, or towards the scratchpad write
for a scratchpad-to-scratchpad descriptor), which comes before the burst's
AW; so a double-bit error that a DMA consumes always raises the channel's
POISON event, also when the scratchpad's SPAD_DBE event for the same word
aborts the job first. The event reaches the fault manager before the
abort's drain ends.

The operand sequencer, the vector unit, the SELECT engine and the attention
sequencer report poisoned data in the same way: a poisoned word is consumed
once its read response has come back to the unit before the job's abort
reached it (a response in the abort's first cycle or later raises nothing),
and then the unit's POISON event is raised also when the abort comes before
the event would have been: the operand sequencer raises its one event of
the command in the cycle after that response; the vector unit raises, in
the first cycles of the abort, the event of a parameter-record load, of an
ACC_C tile, of a VEC and of an FTAB_LOAD that the abort drops, each with
the info of the table above over the words returned before the abort (for
an ACC_C tile the first poisoned partial word in drain order among them;
for a VEC the first poisoned operand word returned, the lowest lane in a
cycle); the SELECT engine (IMP_LOAD, IMP_ADD) and the attention sequencer
(slot header and parameter record, before any sub-command) raise the event
of a command that the abort drops in the cycle after the abort's first,
with the first poisoned word returned. The per-unit limits stay (one event
per command in the operand sequencer, the SELECT engine and the attention
sequencer; one per tile for records and for partials, one per VEC and one
per FTAB_LOAD in the vector unit). No unit reports quiesced before such an
event has left its event port, so it reaches the fault manager before the
abort's drain ends. For a DMA keep-list index word the point of
consumption is the walk's use of the row (DMA page, "Index checks"): an
index word read ahead and not yet used when the abort comes raises nothing.

CHECKSUM covers INT8 tiles only (the drained sums of a BF16 tile are FP32
values whose sum the operand checksum cannot predict). Its diagnostic is
checksum fault injection (:doc:`registers`, "Checksum fault injection"):
with CSUM_INJ armed, one product or accumulator of the chosen PE of the next
INT8 tile is XORed with CSUM_INJ_MASK in the array itself, so the tile's
drained sum differs from its operand checksum and CHECKSUM is raised with
that tile's address and bank, exactly as for a real fault of the datapath
(and, at the default severity, the job aborts).

The scratchpad's SPAD_DBE event names the poisoned word itself; the
consumer's POISON event names where the data was going (DMA) or which word
the command read (operand sequencer, vector unit, SELECT engine, attention
sequencer), so both are recorded for one double-bit error that is consumed,
at the default severities too (where SPAD_DBE aborts the job).

Severity and abort
------------------

An event of severity abort or fatal aborts the running job (see
:doc:`architecture`, "Errors and abort"). A fatal event also sets
``fault_fatal``, which stays high until reset; the command processor stops
after the drain. CMDQ_PARITY, FETCH, DEADLINE and SW_ABORT abort the job
whatever their severity. An event while no job runs is recorded and
counted; a queue parity or fetch error with no job running also halts the
ring it came from.

LOCKSTEP is fatal by default: after a mismatch one of the two copies is
wrong and nothing tells which, so the command processor stops after the
drain and only a reset recovers. Its diagnostic is the comparator
self-test (:doc:`registers`, "Lockstep comparator self-test"), which boot
software runs with LOCKSTEP at log severity. One event is raised per run of
consecutive mismatching cycles. At log or abort severity the copies may
stay diverged, and a later self-test injection that falls into such a run
raises no event of its own.

At log severity a CHECKSUM event changes no status: the tile is stored as
drained and the command and the job's record say OK; the fault is in
FLT_STATUS and the capture.

Verification
------------

The test plan (:doc:`testplan`, "Fault sources against tests") names, for
each source and each unit that raises it, the top-level tests that raise it
inside a job at log and at abort severity and check the status bit, the
counter, the capture (source, job, info), the interrupts, that nothing is
written after an abort, that the engines and the ring return to idle, and
that a following job completes. Not covered by any test: the operand
sequencer's POISON and CHECKSUM at log severity, and QUIESCE at a severity
other than fatal. LOCKSTEP is raised through the self-test injection
(``LS_INJ``, test_lockstep_selftest, at log, abort and fatal severity) and
by a one-cycle upset of one copy's ``cp_busy`` register
(test_lockstep_upset, at log and fatal severity). CHECKSUM is raised through the
checksum injection (``CSUM_INJ``, ``CSUM_INJ_MASK``). The no-job
value is tested by the scrubber tests (events between jobs) and the job id
of scratchpad events inside a job by the ECC injection, poison and
operand-swap tests.
