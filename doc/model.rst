Transaction-level reference model
=================================

The package ``dv/model`` is the block's one reference model. It is written
from the specification (:doc:`descriptors`, :doc:`interfaces`,
:doc:`faults`, :doc:`registers`, :doc:`units/cmdproc`,
``rtl/include/nh_defs.vh`` and ``rtl/include/nh_regs.vh``), never from the
RTL, and maps command rings and a memory image to the resulting memory
image, scratchpad image, completion records and fault record. Tests import it
with ``dv`` on ``sys.path``::

    from model import nh_desc, nh_model, nh_onnx_ref

It needs Python 3.11, NumPy and, for ``nh_onnx_ref`` only, onnx and
onnxruntime. Its self-tests run in a few seconds::

    python3 -m pytest -q dv/model

Modules
-------

``nh_desc``
    Constants, descriptor encoders and ring placement (the API every test
    uses).
``nh_model``
    ``ModelConfig`` and ``NpuModel``: rings, jobs, command execution, faults,
    determinacy masks, register view.
``nh_checks``
    Descriptor legality: reserved bits, field ranges, alignment.
``nh_faults``
    Fault manager state: severities, mask, status, counters, first-error
    capture.
``nh_numerics``
    Operand addressing of MATMUL, CONV and DWCONV, INT32 accumulation and
    requantization.
``nh_fp``
    FP32 and BF16 numerics (rounding to FP32, inputs with a zero exponent
    field, flush to zero, canonical NaN, BF16 and integer conversions), the
    widening of FP8 E4M3 and E5M2 elements to BF16, the FP32 to FP8 output
    conversion (``fp32_to_fp8``), the BF16 accumulation order and the
    floating-point output path of ARRAY commands.
``nh_vec``
    VEC and FTAB_LOAD: their encoders (``vec(job, op, rows, cols, a,
    a_stride, c, c_stride, ...)`` with the keywords ``a_fmt, b_fmt, out_fmt``
    ('int8', 'int32', 'bf16', 'fp32'; ``out_fmt`` also 'e4m3' and 'e5m2',
    which set OUT_F8), ``b, b_stride, b_mode`` (None,
    'tensor', 'row'), ``p, pcol, clip=(lo, hi), transpose, scale, bias,
    out_zp, qclip`` and the signedness flags; ``ftab_load(job, regions,
    addr)``), the function table with its loaded bits, table lookup, exp,
    recip, rsqrt, silu and gelu, the row maximum and the row-sum order, and
    every OP with its output stage.
``nh_dma_model``
    DMA 3-D transfers, halo padding, the burst split rule, gather and
    scatter rows and head-mask planes.
``nh_ecc``
    Double-bit errors of the scratchpad: the armed word-mode injection, the
    poisoned words, the double-bit error count.
``nh_imp_model``
    SELECT-class commands: importance tables, the block's FP32 addition,
    the selection rules (top-k and probability-mass), the table image,
    keep-list slot reads and writes.
``nh_attn_model``
    ATTN: descriptor fields, the parameter record, the work-area layout, the
    numerics (``compute``: scores, chunked pass 1, nibble flags and
    recompute, pass 2, ``pq``, outputs, importance deltas, with every
    intermediate), the command's execution against the model and its
    reservation of the engines it owns.
``nh_onnx_ref``
    Independent INT32 accumulators from onnxruntime; it does not use the
    model.

Constants
---------

``nh_desc`` parses ``nh_defs.vh`` and ``nh_regs.vh`` at import. Every
``NH_<NAME>`` definition is available as ``nh_desc.<NAME>``: a number as an
``int`` (``OP_MATMUL``, ``ST_OK``, ``FLT_DESC``, ``SEV0_RESET``,
``REG_RING0``), a bit range ``H:L`` as the tuple ``(H, L)`` (``HDR_JOB``).
``nh_desc.DEFS`` holds all of them under their full names, and
``OPCODE_NAMES``, ``STATUS_NAMES`` and ``FAULT_NAMES`` map codes to names. A
definition the package needs and the headers lack raises ``ImportError``
naming it. The environment variable ``NH_INCLUDE_DIR`` points the parser at
another copy of the headers. The fields of the gather and scatter window
and of the MATMUL mode word (``DMA_WINDOW``, ``DMA_WIN_WORD``,
``DMA_WIN_FIRST``, ``DMA_WIN_NUM``, ``AR_MODE_WORD``, ``AR_GROUPED``,
``AR_A_PLANE``, ``AR_C_TRANS``, ``AR_MODE_RSVD``, ``AR_GROUP_K``) are taken
from the headers when they define them under those names, and otherwise
from the bit positions of :doc:`descriptors`.

Descriptor encoders
-------------------

Every encoder returns the 64 bytes of one descriptor. It checks that each
value fits its field and nothing else, so tests can build descriptors that
the hardware must reject; ``raw(words)`` builds one from up to sixteen
explicit words. Every encoder takes the header keywords ``wait=None|sem``,
``signal=None|sem``, ``fence=False``, ``kl=None|slot`` (KL_SLOT and KL_EN),
``kl_tokens=False``, ``kl_heads=False`` and ``out_f8=False`` (OUT_F8, header
``w1`` bit 7; on an opcode other than MATMUL, CONV, DWCONV and VEC the
reserved bit, for descriptor-error tests).

``nop(job)``, ``fence(job)``
    NOP and FENCE.
``job_begin(job, deadline=0)``
    JOB_BEGIN; ``deadline`` in core cycles, 0 for none.
``job_end(job, rec_addr, irq=True)``
    JOB_END writing the completion record at ``rec_addr``.
``opcode_only(opcode, job)``
    A header-only descriptor (VEC, ATTN and the other opcodes of a later
    release).
``select(job, slot, k, src='tokens', mass=False, p=None)``
    SELECT into keep-list slot ``slot``; ``src`` is 'tokens' or 'heads' (or
    0, 1); ``slot=None`` builds the illegal form without KL_EN; ``mass``
    sets MASS and ``p`` writes P into ``w3`` bits 16:0 (also without MASS,
    the illegal form).
``select_mass(job, slot, k, p, src='tokens')``
    SELECT with MASS: probability-mass selection of the fraction
    ``p / 65536`` with the cap ``k``.
``imp_clear(job, tokens, heads, warmup=0)``, ``imp_store(job, addr)``, ``imp_load(job, addr)``
    The table commands IMP_CLEAR, IMP_STORE and IMP_LOAD.
``imp_add(job, addr, first, count, src='tokens')``
    IMP_ADD of ``count`` FP32 values at scratchpad ``addr`` into entries
    ``first`` on.
``keep_slot(indices, head_mask=0)``, ``image_bytes(max_tokens, max_heads)``
    The bytes of a keep-list slot as software writes it, and the size of
    the importance-table image.
``dma(job, chan, dir, mem, spad, row_bytes, ...)``
    DMA, with the keywords ``rows=1, planes=1, mem_rs=0, mem_ps=0,
    spad_rs=0, spad_ps=0, pad=(0, 0, 0, 0), pad_byte=0, max_len=255,
    gather=False, scatter=False, window=None``; a gather or scatter also
    names its slot with ``kl=slot, kl_tokens=True``, and ``window=(FIRST,
    NUM)`` sets WINDOW and word 14. ``dir`` is 0 or 'rd' (memory to
    scratchpad), 1 or 'wr', 2 or 's2s' (``mem`` is then the source
    scratchpad address); ``pad`` is (top rows, bottom rows, left bytes,
    right bytes); ``*_rs`` and ``*_ps`` are row and plane strides.
``matmul(job, a, b, c, p, m, n, k, a_stride, b_stride, c_stride, ...)``
    MATMUL, with the keywords ``a_signed=False, b_signed=True,
    a_kmajor=False, b_kmajor=False, out_fmt='int8', out_signed=True,
    bias=True, clip=None, a_zp=0, out_zp=0, in_fmt=0, sparse=False,
    hm_n=False, hm_k=False, head_n=0, head_k=0`` and the mode word's
    ``grouped=False, group_k=0, a_plane=0`` (0, 1 or 'hi', 2 or 'lo', 3),
    ``c_trans=False, mode_rsvd=0`` (bits 15:4). ``out_fmt`` is 'int8',
    'int32', 'bf16', 'fp32', 'e4m3' or 'e5m2' (the FP8 formats set OUT_F8
    with OUT_FMT 0 or 1) or an effective code (below); ``clip`` is ``None``
    or (lo, hi) in the output's signedness; zero points are given in their
    operand's signedness.
``conv(job, a, b, c, p, n, cin, batch, oh, ow, kh, kw, ...)``
    CONV, then ``a_stride, b_stride, c_stride, img_stride, c_pitch``, the
    keywords ``sh=1, sw=1, dh=1, dw=1`` and those of ``matmul``.
    ``a_stride`` is the padded input row pitch, ``cin`` the input channels.
``dwconv(job, a, b, c, p, ch, batch, oh, ow, kh, kw, ...)``
    DWCONV, with the arguments of ``conv`` after ``kw`` and ``n=None``:
    N = C = ``ch`` unless ``n`` is given.
``param_records(bias, mult, shift, b_zp)``
    The bytes of the parameter table, 16 bytes per channel; scalars are
    broadcast.
``attn(job, h, dim, t, q, o, o_stride, k, v, work, param, ...)``
    ATTN, with the keywords ``nq=1, q_pos0=0, many=False, causal=False,
    nibble=False, imp=False, out_fmt='int8', out_signed=True, k_chan=0,
    v_chan=1, k_lo=0, k_tstride=None, v_tstride=None`` (token strides
    default to ``h*dim`` bytes, ``h*dim/2`` for the nibble planes);
    ``out_fmt`` is 'int8', 'bf16' or a raw code; the keep list comes from
    ``kl, kl_tokens, kl_heads``.
``attn_params(scale, l_thr, out_scale, q_zp=0, k_zp=0, v_zp=0, out_zp=0, out_signed=True)``
    The 16-byte ATTN parameter record (floats are rounded to FP32, an
    ``int`` is taken as a raw FP32 bit pattern).
``decode(desc)``
    A dictionary of every field (debug).

``conv`` and ``dwconv`` take the same numeric keywords as ``matmul`` and
also ``a_kmajor`` and (``dwconv``) ``b_kmajor``, which those opcodes ignore,
so that every bit of the format can be set.

``Ring(base, size)`` is the software view of one ring: ``push(mem, descs)``
writes one descriptor or a list at the producer index, wrapping at ``size``,
and returns the new producer index; ``free()`` and ``pending()`` count slots
against its consumer view, which ``retire(cons)`` updates from RING_CONS.
``RingFull`` is raised past ``size - 1`` pending descriptors. ``mem`` is a
``bytearray``, a uint8 NumPy array, or any object with ``write(addr,
data)`` (the model, a memory agent).

The model
---------

``ModelConfig.macrocell()`` and ``ModelConfig.smallcell()`` carry the
parameters of :doc:`interfaces` and ``mem_size`` (default 16 MiB), the size
of the modelled memory at address 0. ``NpuModel(cfg)`` holds:

* ``mem`` and ``spad``: ``bytearray`` images (``mem_np``, ``spad_np``: NumPy
  views); ``write``/``read`` and ``spad_write``/``spad_read`` access them,
  scratchpad addresses wrapping at its size. The scratchpad is zero after
  ``reset()``; the memory image is kept.
* ``rings[r]``: base, size, prod, cons, enable, halted and ``state``
  (RING_STATE, derived; see "Rings and jobs"); ``setup_ring(r, base,
  size)`` programs a ring and sets the ring's and the engine's enable,
  ``doorbell(r, prod)`` writes RING_PROD, ``restart(r)`` is
  RING_CTRL.restart.
* ``last_job``: the running or last job's id (STATUS.job_id, 0 after
  reset); ``sems``: the 16 semaphore counts.
* ``faults``: severity per source from the reset values (the default
  column of the fault table, typed in ``nh_faults.DEFAULT_SEVERITY``; a
  self-test compares them with the headers' ``NH_SEV0_RESET`` and
  ``NH_SEV1_RESET``), mask, sticky
  status, first-error capture (``first_valid``, ``first_src``,
  ``first_job``, ``first_info``), 16-bit saturating ``counts``, ``fatal``,
  and the list of ``events`` (source, job, info, severity,
  ``info_specified``: False where the model does not know the info; a test
  that assigns ``info`` makes it specified).
* ``irq_status``, ``irq_mask``, ``irq_done``, ``irq_fault``.
* ``records``: the completion records written, in order; ``log``: every
  command processed, with its status.
* ``reg_read(offset)`` and ``reg_write(offset, value)`` for the
  identification, configuration, control and status, ring, interrupt and
  fault manager registers (``None``/``False`` outside that subset).

``run()`` executes until both rings are empty, halted or disabled, or the
running job waits for more descriptors or is hung. ``axi_error(lo, hi,
kind, side)`` makes every burst whose address span ``[AxADDR, AxADDR +
beats * beat bytes)`` touches ``[lo, hi)`` answer ``'slverr'``,
``'decerr'`` or ``'timeout'``, on the ``'read'``, ``'write'`` or
``'both'`` side; bursts beyond ``mem_size`` answer DECERR.
``sw_abort()`` models CTRL.abort, during the running job or with no job
active; ``abort_job(job_id, src, info=None)`` aborts the next job of that id
at an unknown point, as a deadline expiry (default) or a software abort at
run time does (the event's info is ``info`` if given, else 0, and for
CMDQ_PARITY, whose info names the failed descriptor, it is marked not
specified). ``cmdq_parity(ring, index)`` models a command queue parity
error (CMDQ_INJ) on the descriptor at that ring index: at its issue it is
not executed, CMDQ_PARITY is raised with its descriptor address and the job
aborts. ``lockstep_inject(group)`` is an LS_INJ arm of the lockstep
comparator's self-test (also by ``reg_write`` of LS_INJ with bit 0, which
reads back as 0; bit 31 is ``ModelConfig.cp_lockstep``): a group 0..4 raises
one LOCKSTEP event with the last (or running) job's id and the info of that
group alone (``nh_faults.lockstep_info``), handled at LOCKSTEP's severity;
a group 5..7 raises nothing. ``lockstep_in_job(job_id, group)`` places the
same event inside the next job of that id (at log severity the job goes on,
at abort or fatal it aborts, at fatal the model then stops). ``hung``
tells that the running job waits on a semaphore forever (with no job
active it is false: nothing waits outside a job).
``ModelError`` is raised for requests outside the specification (a memory
access outside ``mem_size`` by the test) and ``NotModelled`` for features
of a later release that a descriptor asks for.

Semantics
---------

Command order
~~~~~~~~~~~~~

Commands execute one at a time, atomically: a command issues and completes
in one step, in an order that the command processor may legally use. Inside
a job the model keeps a queue of up to 16 of the job's descriptors (the
command queue's depth, from the oldest one not retired) and executes the
oldest one that the rules of :doc:`units/cmdproc` ("Hazard rules") let
issue: in order per issue class (DMA0..DMA3 by CHAN, ARRAY, VECTOR, CTRL,
which also takes unknown opcodes and the absent SELECT and ATTN engines);
nothing passes a barrier (FENCE, JOB_BEGIN, JOB_END); a command with the
FENCE flag waits for every older command; the keep-list, importance-table
and function-table hazards; and a WAIT_EN command only while its
semaphore's count is above zero (the issue takes one). Descriptors retire in
ring order (RING_CONS). The next descriptor enters the queue only when
nothing in it can issue, so a program whose waits are all satisfied by older
signals runs in ring order, and a wait whose signal comes from a younger
command of another issue class is passed by that command, as in the
hardware. A descriptor with a nonzero static status (the decode's checks of
:doc:`units/cmdproc`, "CTRL commands and jobs": unknown opcode, reserved
header bits, the CTRL opcodes' checks, and NO_ENGINE for ATTN without the
attention sequencer) is of issue class CTRL and does not wait. When nothing
can issue and the queue window is full (16 descriptors not retired, counting
behind a fetched JOB_END the descriptors the fetch takes next: the next jobs
of either ring, as "Rings, fetch and wrap" of that page selects them, the
fetch staying at the boundary after a JOB_BEGIN that fails its static
check), the wait of the queue head can never be satisfied: the head
completes with DESC_ERR without taking the count and raises a DESC event with its
descriptor address, which aborts the job at abort severity and lets the
job go on at log severity (its record then has status DESC_ERR). When
nothing can issue, the window has room and nothing more can enter (the job's
JOB_END is in the queue, or the fetch waits for descriptors), the job is
hung: with a deadline this is a deadline fault, which aborts the job; without
one the job stays active with ``hung`` set until ``sw_abort()``. A queue that
waits for descriptors software has not written yet makes ``run()`` return;
the job goes on at the next ``run()``. The cycles the command processor takes
to see the full window are not modelled: a deadline that expires within them
is outside the model.

The model assumes that a job's result does not depend on which legal order
the hardware takes: every two commands that touch the same bytes, one of
them writing, are ordered by a semaphore chain, a fence or barrier, a shared
issue class or an implicit hazard. It executes one legal order and cannot
predict:

* commands of different issue classes that write the same bytes, or one
  reading what the other writes, with no such order (a data race: the model
  gives the result of its order);
* semaphore outcomes that depend on timing: a count that passes 255 only in
  some orders (an overflow), or several waiters on one semaphore whose
  count suffices for some of them only;
* the merging of overflow events: the hardware merges the masks of
  overflows that are pending together into one event, the model raises one
  event per overflowing signal;
* the order of fault events of commands that complete close together on
  different engines, and with it the first-error capture and the job's
  status (the first nonzero status in completion order) when two commands
  fail; and the events that follow an abort-severity event of the same job
  (the model raises none after it, apart from a semaphore overflow of the
  same command).

Semaphores
~~~~~~~~~~

Sixteen counts of 8 bits, cleared at reset, when a JOB_BEGIN starts a job
and at the abort flush; a JOB_END leaves them. A command signals when it
completes, whatever its status. A signal of a count at 255 saturates it, the
job status takes DESC_ERR if it is still OK, and a DESC event with the mask
of the overflowed semaphore (bits 15:0) and the running job's id is raised
after the command's own event, if it has one; the command's own status is
unchanged. A descriptor with a nonzero static status takes no semaphore: it
does not wait, and with SIG_EN it signals at its completion. A descriptor
outside a job takes no semaphore either: it does not wait for its WAIT_SEM
(it completes at once with DESC_ERR and a DESC event, its JOB field and
descriptor address, and nothing is aborted); its SIG_EN signals on the
counts the last job left. A JOB_BEGIN that fails its static check starts no
job, so the descriptors behind it are outside a job too.

Rings and jobs
~~~~~~~~~~~~~~

At a job boundary ring 0 is taken if it is enabled, not halted and has a
pending descriptor, else ring 1; a job runs to its JOB_END without
preemption. A JOB_BEGIN that passes its static check starts the job; any
other descriptor at a job boundary, a JOB_BEGIN that fails its static check
included, is a descriptor error outside a job: as for every event while no
job runs, it is recorded with the descriptor's JOB field and counted only,
and the descriptor is skipped. A JOB_BEGIN that fails its static check
starts no job and leaves the fetch at the job boundary, so every descriptor
behind it up to the next JOB_BEGIN that passes is outside a job (it takes
no semaphore, above) and the next descriptor is taken from ring 0 first
(the hardware takes it at its next fetch burst; the model has no bursts,
so it does not predict the order of the two rings' descriptors when ring 0
gets work while a burst of ring 1 is under way).
CTRL descriptors follow the static checks of :doc:`units/cmdproc` ("CTRL
commands and jobs"): header bits 31:28, IRQ_EN except on JOB_END, any bit
of ``w1`` (KL_SLOT, KL_EN), WAIT_EN or SIG_EN on JOB_BEGIN and JOB_END, the
body words the opcode does not define and the
reserved bits of the record address are descriptor errors. A JOB_END writes
the record (job id, status of the first failing command or OK, cycle count
written as zero and marked don't care), raises IRQ_STATUS.done if IRQ_EN
and retires; a JOB_END with a descriptor error (a static or job check)
ends the job without a record when the error only logs.

RING_STATE follows :doc:`units/cmdproc` ("Rings, fetch and wrap"): halted
after an abort of the ring's job until RING_CTRL.restart; running while the
enabled ring has pending descriptors (RING_CONS differs from RING_PROD) or a
job of the ring runs; idle otherwise. So after a fatal fault an enabled ring
that still has pending descriptors reads running.

STATUS.job_id is the running or last job's id (``last_job``); with no job
active the command processor's own events (SW_ABORT, FETCH, a semaphore
overflow outside a job) carry it too, while a descriptor error outside a job
carries the descriptor's JOB field (:doc:`units/cmdproc`, "Fault events").

Faults
~~~~~~

A command that ends with a nonzero status raises its fault event: DESC for
descriptor errors and NO_ENGINE (an engine absent from the configuration,
or a VEC whose OP is not in ``ModelConfig.vector_ops``), DMA_RD or DMA_WR for SLVERR and DECERR, DMA_TIMEOUT for
timeouts, FETCH for descriptor reads, CPL_WRITE for record writes. An event
whose severity is abort or fatal aborts the job: no record is written, the
ring's consumer index is set to its producer index and the ring halts; the
other ring goes on. After a fatal event the model stops, as the command
processor does after the drain. An event of log severity only records the
fault and the job goes on. A command queue parity error, a descriptor fetch
error, a deadline expiry and a software abort are causes of the abort
sequence itself and abort the job whatever their severity; outside a job a
parity error halts the ring of the failed descriptor, a fetch error the ring
it read from, and a software abort halts no ring. Info fields
follow :doc:`faults`: the descriptor address (CMDQ_PARITY, and DESC raised
by the command processor: static and job checks, ATTN), the mask of the overflowed semaphores (DESC for a semaphore
overflow), the MEM field (DESC from the DMA), the vector of failed checks
(DESC from the operand sequencer, keep-list rules in bit 8 and the
keep-list COUNT in bit 9), the opcode (DESC from the vector unit and the
SELECT engine, whose queue slot in bits 11:8 is not modelled, so their info
is not specified), the record address
(CPL_WRITE), zero (DEADLINE), the failing burst's AxADDR (DMA_RD, DMA_WR,
DMA_TIMEOUT) and
zero (SW_ABORT).

Double-bit errors
~~~~~~~~~~~~~~~~~

``ecc_inject(word)``, or a write of INJ_CTRL with arm, double and word mode
after INJ_ADDR (``reg_write``), arms the injection: the next write that
touches the word (a DMA from memory, an ARRAY command's output) stores it
poisoned, and the injection disarms; a write of all eight bytes stores a
clean word again. ``ecc.poisoned`` holds the poisoned words and
``reg_read(ECC_DBE_COUNT)`` counts the reads of poisoned words. Each read
of a poisoned word raises the scratchpad's SPAD_DBE event (client in bits
39:37, word address below, the running job), in read order, before the
consuming command's own event:

* a DMA store (DIR 1): each beat that takes a byte of a poisoned word reads
  it once (a word read by two beats counts twice) and leaves the memory
  bytes of the whole beat as they were; the other beats and bursts are
  written. The descriptor completes with POISON, its POISON event naming
  the AxADDR of the first poisoned burst, unless a burst with an error
  response comes first in burst order. The POISON event is raised also
  when a SPAD_DBE of severity abort aborts the job (Fault sources, "Info
  field"); the job then aborts as for any abort;
* a MATMUL with ACC_C (row-major partial): each partial word of a kept
  column and a row below M is read once, by the tile (``ARRAY_ROWS`` rows
  of a column block) that holds its elements. Per tile that reads a
  poisoned word the vector unit raises one POISON event with the byte
  address of the tile's first poisoned word (info not specified when the
  tile read more than one); the command completes with POISON and the
  outputs of such a tile are not determined;
* an INT8 MATMUL without the mode word's layouts and without a keep list
  whose A or B word is poisoned, each poisoned word read by one tile (A:
  the tile's rows of A, once per column block; B: the block's columns of B,
  once per row tile), client OPA or OPB: one POISON event of the operand
  sequencer per command with the byte address of the first poisoned word
  (not specified when it read more than one); the command completes with
  POISON and its outputs are not determined (which tiles the poison
  reaches is a matter of timing);
* word 0 (bias and multiplier) of a parameter record of an INT8-output
  MATMUL on the integer path without a head mask, ACC_C or IMP_HEAD: read
  by the vector unit (client VEC) once per tile of the record's column
  block; one POISON event per such tile with the word's byte address; the
  command completes with POISON and those tiles' outputs are not
  determined;
* an elementwise VEC (OP below EXP, not transposed) with one poisoned A or
  B (tensor) word read by one row: SPAD_DBE (client VEC), the completion
  with POISON and the vector unit's event with the word's byte address;
  the rows before the word's row are written, that row is not determined,
  later rows keep their contents. A VEC that reads no poisoned word runs
  as usual while a word is poisoned or an injection is armed, and its
  writes poison or clean words as every write does;
* an attention VEC operation (ATT_P1 without ATT_INIT, ATT_P2, ATT_IMP
  other than STREAM) with exactly one poisoned word among the state words
  ``(m, l)`` of its rows taking part, which it reads before any walk, and no
  other poisoned word among its reads (client VEC): SPAD_DBE, then the
  completion with POISON and the vector unit's event with the word's byte
  address; no vector is admitted, so nothing is written (state, P bytes,
  delta words) and no token update is sent. An attention VEC operation that
  reads and writes no poisoned word while no injection is armed runs as
  usual;
* a legal FTAB_LOAD whose image holds a poisoned word (client VEC): the
  load reads every image word in order; it completes with POISON, the
  vector unit's event naming the first poisoned image word's byte address,
  and its regions are not loaded;
* a legal IMP_LOAD or IMP_ADD that reads one poisoned word (client SEL;
  IMP_LOAD reads its header word first, then the image in address order,
  IMP_ADD its values in order): it completes with POISON, the SELECT
  engine's event naming the word's byte address; after an IMP_LOAD the
  tables are not determined (the cleared flag is not set), an IMP_ADD has
  applied the values of the words before the poisoned one;
* an ATTN that passes its static checks while exactly one word is
  poisoned and no injection is armed, that word being its slot header
  (with KL_TOKENS or KL_HEADS) or a word of its parameter record (client
  SEL, the three reads in that order): it completes with POISON before any
  sub-command, the attention sequencer's event naming the word's byte
  address; a command that would also fail one of the checks after those
  reads raises ``NotModelled`` (the page does not order them).

In every case the consumer's POISON events are raised also when a SPAD_DBE
of severity abort aborts the job first (Fault sources, "Info field"); the
job then aborts as for any abort. With SPAD_DBE or POISON at an abort
severity, a case whose poisoned words meet more than one read unit (two
tiles, two words of one command) raises ``NotModelled``, since the reads
after the abort are a matter of timing.

Double-bit errors that the model does not follow raise ``NotModelled``:
single-bit and bank-mode injection, a partial write of a poisoned word,
poisoned words of more than one kind (operand, record, partial) in one
ARRAY command, a poisoned operand of a CONV, a DWCONV, a MATMUL with the
mode word's layouts or a keep list, a word read by more than one tile,
word 1 of a parameter record (the operand sequencer reads its B zero point
too), a record of another command than the one above, a transposed ACC_C
partial, a scratchpad-to-scratchpad DMA, a DMA store that meets a poisoned
word in or after a burst with an error response, a VEC that reads more than
one poisoned word or a poisoned P record or B row, a transposed VEC that
reads one, an attention VEC operation while an injection is armed, with a
poisoned A, B, keep-list or delta word, several poisoned state words, a
poisoned state word of ATT_FLAG or a write to a poisoned word, an IMP_LOAD or IMP_ADD that reads more than one, an FTAB_LOAD
that reads more than one at an abort severity, an ATTN other than the one
above, and any other VECTOR command, SELECT-class command or keep-list read
while a word is poisoned or an injection is armed.

DMA transfers follow the row, plane and halo definitions byte for byte, with
scratchpad addresses wrapping. The burst split rule gives each memory row's
bursts (at most ``min(MAX_LEN + 1, MAX_BURST_BEATS)`` beats, the
configuration's limit being 16 beats in the smallcell and 256 in the
macrocell); the status and fault info of a failing transfer are those of its
first failing burst in descriptor order (info: its AxADDR). A failing read
burst writes nothing; the model performs no burst after the first failing
one.

MATMUL, CONV and DWCONV follow the operand definitions and the numerics of
:doc:`descriptors` exactly: accumulation of 9-bit differences modulo 2^32,
bias, INT32 output, or requantization with the exact 64-bit product, rounding
half toward positive infinity, output zero point, saturation and clip.

Gather and scatter windows (DMA word 2 bit 6 WINDOW, word 14 FIRST and NUM)
move the list entries ``FIRST <= j < min(FIRST + NUM, COUNT)`` only, entry
``j`` to or from dense scratchpad row ``j - FIRST``; the strictly ascending
order is checked between consecutive moved entries and, with FIRST above 0
and at least one entry moved, between entry FIRST-1 and the window's first
entry (so that windows over consecutive parts of a list check the order of
the whole list); the ROWS bound is checked on the moved entries only, so the
other entries outside the window may hold anything. An empty window (FIRST
at or past COUNT) compares nothing.
The MATMUL mode word (word 13): GROUPED sums the k-steps of group ``n``
only, with ``b(k,n) = B[k]`` (one vector of ``N*GROUP_K`` bytes, B_KMAJOR
and the B stride ignored), skips the groups and output columns of pruned
heads with KL_HEADS, and replaces M by COUNT with KL_TOKENS; A_PLANE reads
4-bit elements (element ``k`` of row ``m`` in byte ``A + m*A_stride + (k >>
1)``, bits 3:0 for even ``k``), sign-extended for the high plane and
zero-extended for the low plane; C_TRANS stores element ``(m, n)`` at ``C +
n*C_stride + m*size`` on every output path. All of word 13 zero is the
MATMUL of before; CONV and DWCONV keep their kernel word.

The attention sequencer's extensions of the grouped MATMUL (attention
sequencer page, "Extensions of other units"): A_GKMAJOR reads ``a(m,
n*GROUP_K + j) = A[j*A_stride + n*A_GSTRIDE + m]`` (word 14 bits 31:16
A_GSTRIDE); B_GSTRIDE reads ``b(n*GROUP_K + j, n) = B[n*B_stride + j]``;
ACC_C adds the INT32 partial at ``ACC + n*ACC_STRIDE + 4m`` (C_TRANS) or
``ACC + m*ACC_STRIDE + 4n`` (word 15 ACC, word 3 bits 31:16 ACC_STRIDE) to
``acc`` with wrapping before the output path; the command reads every
partial before it writes, so C may be the partials themselves; FP_PATH
takes the floating-point output path for INT8 and INT32 outputs; GROUP_SKIP
(word 14 bits 15:0) skips group ``n < 16`` as KL_HEADS does, both combined;
IMP_HEAD sums ``|v|`` of each column not skipped over the rows in ascending
order from +0 and applies ``s_h[n] = fl(s_h[n] + sum)`` to the head table;
without GROUPED (word 14 bits 7:0 IMP_HIDX) every column's sum, columns
ascending, is applied to the one head IMP_HIDX, ``s_h[IMP_HIDX] =
fl(s_h[IMP_HIDX] + sum_n)``; a head index at or above the head table's
size is not sent, in both forms (``model.imp_head_last`` keeps the last
sums sent: ``{column: sum}`` with GROUPED, ``[(IMP_HIDX, sum)]`` in column
order without). Descriptor errors: A_GKMAJOR, B_GSTRIDE or ACC_C without
GROUPED; IMP_HEAD without GROUPED with word 14 bits 31:8 nonzero, HM_N,
HM_K or IN_FMT INT4; A_GSTRIDE nonzero without A_GKMAJOR, A_GKMAJOR with
A_PLANE, ACC or ACC_STRIDE not a multiple of 8 with ACC_C, word 13 bits
15:9. Readings: with GROUPED, word 14 is GROUP_SKIP and A_GSTRIDE (HEAD_N
and HEAD_K mean nothing without HM_N and HM_K); without ACC_C, ACC and
ACC_STRIDE are ignored, as the unused words of MATMUL are; FP_PATH with a
BF16 or FP32 output changes nothing; IMP_HEAD on the integer output path
(INT8 or INT32 output without FP_PATH) has no ``v`` and raises
``NotModelled``.

INT4 weights (IN_FMT INT4, "INT4 weights") take the INT8 formulas with the
packed channel ``n >> 1`` in B's address and nibble ``n & 1`` of the byte
(bits 3:0 for an even channel) in B's signedness, and the zero point from
bits 3:0 of record byte 9 (``nh_numerics.b_channel``, ``b_values``,
``b_zero_point``); the accumulators are exact and wrap as for INT8, on every
layout, convolution, depthwise convolution, keep list and head mask, on the
integer and the floating-point output path. GROUPED, A_PLANE and HM_N with
a HEAD_N that is not a multiple of ``2*ARRAY_COLS`` are descriptor errors
with INT4 weights. ``nh_desc.pack_int4`` packs
weights as software stores them. ``dv/model/test_int4_model.py`` checks the
accumulators against onnxruntime's MatMulInteger and ConvInteger on the
weights widened to int8 or uint8 and against NumPy.

BF16 inputs and BF16 or FP32 outputs follow "Floating-point conventions",
"BF16 accumulation" and "Floating-point output path" bit for bit. Values are
bit patterns; products and integer conversions are formed exactly in float64
and rounded once to 24 bits with an unbounded exponent before the overflow
and flush-to-zero checks, and sums of two FP32 values use float32 addition,
whose gradual underflow cannot differ from the flush rule (both operands
are zero or normal, so a sum below 2^-126 is exact and flushed). The E and O
partial sums run over k in increasing order from +0 and are added at the
drain. ``fl_fraction`` evaluates ``fl`` on exact fractions for the
self-tests.

FP8 outputs (OUT_F8 with OUT_FMT 0 or 1, :doc:`descriptors`, "FP8
outputs"): the decoded ``out_fmt`` of an ARRAY or VEC descriptor is an
effective code, the OUT_FMT field with ``nh_desc.OUT_F8_FLAG`` (0x100) added
when OUT_F8 is set, so ``nh_desc.OUT_E4M3`` (0x100) and ``OUT_E5M2``
(0x101), and 0x102 and 0x103 for the reserved combinations, which equal no
format (``nh_desc.set_out_fmt`` and ``effective_out_fmt`` write and read
it). An FP8 output takes the floating-point output path for every IN_FMT
(``nh_checks.fp_path``) and stores ``nh_fp.fp32_to_fp8(v)``, one byte per
element at the INT8 addresses (C_TRANS too); OUT_ZP, OUT_SIGNED and the
clip are not used. A VEC with OUT_F8 stores ``fp32_to_fp8(t)`` of its output
stage after the FP32 clip (``nh_vec.output_bytes``, ``OUT_SIZES``). The
conversion works on the FP32 fields with integer arithmetic: the 24-bit
significand is divided by the quantum of the FP8 binade ``max(e, 1 -
bias)`` with one round to nearest even (the shift capped at 26, past which
every quotient is below a quarter), the exponent field and the rounded
quotient are added so that a carry moves to the next binade and a
subnormal's quotient is its code, then the magnitude is capped at the
largest finite code (0x7E, 0x7B), an infinity gives that code, a zero or an
FP32 input with a zero exponent field a zero of its sign, and every NaN
0x7F; no value goes through BF16. Descriptor checks: OUT_F8 with OUT_FMT 2
or 3 sets ``CHK_OUT_FMT`` (check bit 6) on MATMUL, CONV and DWCONV and is a
VEC descriptor error, as are OUT_F8 on REQUANT and on the attention VEC
operations; OUT_F8 on any other opcode fails ``nh_checks.header_ok`` (the
command processor's static DESC_ERR, info the descriptor's address).

FP8 inputs (IN_FMT FP8 E4M3 and FP8 E5M2, :doc:`descriptors`, "FP8
inputs"): A and B are bytes at the INT8 addresses (``nh_fp.array_index``
with element size 1: K-contiguous rows of K bytes, K-major sides one byte
per element, the K-major CONV weight row ``(ky*KW + kx)*C_PITCH + c``).
``nh_fp.fp8_to_bf16`` widens each code to BF16 through ml_dtypes'
conversion of ``float8_e4m3fn`` or ``float8_e5m2`` to float32, exact and
with the low 16 bits zero for every finite value, and replaces every NaN by
``0x7FC0`` (+-0 and the E5M2 infinities keep their sign); from there the
command is the model's BF16 command on the widened elements (the same
products, E and O, FP32 bias and scale, every OUT_FMT, FP_PATH, keep list
and head masks). The checks are BF16's (``nh_checks.FP_IN_FMTS``): A_ZP,
A_SIGNED, B_SIGNED and K (MATMUL) or C (CONV, DWCONV) above 32767 set
``CHK_IN_FMT``, a nonzero record B zero point ends the command at its
column block as above, GROUPED and a nonzero A_PLANE are mode-word errors,
C_PITCH must be at least C bytes; IN_FMT 5 to 15 set ``CHK_IN_FMT``.

A BF16 command applies no B zero point; a nonzero one (record byte 9) is
found when the records of a column block are read (:doc:`descriptors`,
"Element size"; operand sequencer page, "BF16"). The model walks the column
blocks (``ARRAY_COLS`` columns each) in column order, leaves out the blocks
of pruned heads (HM_N), the records past ``N`` and every record of a
command without output rows (COUNT 0, or HM_N with no kept head that has
columns), none of which is read, and at the first block with a nonzero byte
9 ends the command with DESC_ERR and a DESC event whose info is check bit 4
(``CHK_IN_FMT``): the output columns of the blocks before it are written,
those of that block and of the later blocks are not.
``dv/model/test_fp.py`` checks this in both configurations (a zero point in
channel 0, in the second block, in a narrow last block, past ``N``, and in
a pruned and a kept head's block).

The VEC sub-operations of the attention sequencer (``nh_vec_att``, run
with ``ModelConfig.vector_ops`` as the other VEC operations: True or a set
that names them; otherwise they are the descriptor errors of the reserved OP
codes): ATT_P1 continues the
pass-1 state of each row at ``P + 8r`` over COLS positions in chunks of
``R = ARRAY_ROWS`` (from ``m = -inf``, ``l = +0`` with ATT_INIT), with
B_MODE 1 on the integer scores ``a + b`` (wrapping) stored to C; ATT_FLAG
returns its flags in ``model.att_flags`` and writes nothing; ATT_P2 stores
``pq`` as u8; ATT_IMP sums ``P`` over the rows in ascending order from +0
and updates the token table per position (token ``t``, or ``B[t]`` of the
u16 list with ATT_KLIST), without changing the layer count (that is the
sequencer's ``imp_layer_done``). Rows at or above 16, and rows below 16
with their ROW_MASK bit set, take part. Readings where the page lists only
the fields each operation uses: the other fields of word 2 (signedness,
PCOL, CLIP_EN, TRANSPOSE, B_FMT without B) are zero; ATT_FLAG has A_FMT
and OUT_FMT 0; ATT_P1 without B and ATT_IMP have OUT_FMT 0; ATT_P2 has
OUT_FMT INT8 and OUT_SIGNED 0; every address and the strides of the
operands read are multiples of 8; an ATT_IMP token at or above the token
table's size raises ``NotModelled``. The MANY fields are modelled for
ATT_IMP only (ATT_P1, ATT_FLAG and ATT_P2 with MANY are descriptor errors
in the model): MANY (ROWS up to ``max(MAX_HEADS, ARRAY_ROWS)``, ROW_MASK
the whole of ``w13``), CAUSAL with QPOS (a masked position adds ``P =
+0``), DELTA (the sum of position ``t`` starts from the delta buffer's word
``w15 + 4t`` below INIT_FROM and from +0 at and after it; the result is
written there as whole words, an odd COLS's last word with +0 in its upper
half; no token update) and STREAM (position ``t`` carries the word at ``A +
4t`` below VALID and +0 from VALID on, as ATT_IMP's token updates; no
function-table region; ROW_MASK plays no part, since the sequencer's TS
leaves it zero; A_FMT INT32 as for ATT_IMP). ``nh_attn_subcmds`` builds the
sub-commands of the page's single-query sequence as ordinary descriptors
for the composition self-tests.

Determinacy
-----------

Where the hardware may legally differ from the model, the bytes are marked
not determined and ``mem_care(lo, hi)`` and ``spad_care(lo, hi)`` return
False for them; ``indeterminate_ranges(space)`` lists them and
``mem_mismatches(lo, actual)`` and ``spad_mismatches(actual, lo)`` compare an
image from the device over the determined bytes only. Bytes are marked:

* the cycle-count bytes 8..15 of every completion record;
* after an aborted job, every byte that any command of that job (from its
  JOB_BEGIN to its JOB_END) could write, whether ordered before or after the
  failing command: engines run concurrently, so any of them may or may not
  have run;
* after a failing burst of a job that goes on (log severity): the
  destination bytes of every later burst of the descriptor and every pad
  byte of the descriptor, and for a write the failing burst's own bytes.

Marks travel with the data: a DMA copies the mark of every byte it moves (a
pad byte is determined), and an output element of MATMUL, CONV or DWCONV is
marked when any operand byte or used parameter byte it depends on is marked.
A determined write (a DMA of determined bytes, an ARRAY output, a record,
or the test's own ``write`` or ``spad_write``) clears the marks of the bytes
it writes. Everything not marked must match.

Interpretations
---------------

The specification leaves these points open; the model takes the reading
below, and a test that depends on one should say so:

* Zero M, N, K (MATMUL) or zero N, C, BATCH, OH or OW (CONV, DWCONV) is a
  descriptor error; so is a DWCONV with N different from C and a nonzero
  halo field on a DMA with DIR 1 or 2.
* SIGNAL applies to every descriptor whatever its status; WAIT to every
  descriptor without a static error, those that fail the job check or an
  engine's field checks included (both come after the pick has taken the
  count).
* Reserved header bits of an engine opcode (``w0`` bits 31:28, ``w1`` bits
  31:7) are a descriptor error with the descriptor address as info
  (:doc:`descriptors`: a nonzero reserved field is a descriptor error),
  although the DMA unit page says the DMA does not check the header words
  and the command processor checks them on CTRL opcodes only.
* KL_EN alone (neither KL_TOKENS nor KL_HEADS) on a DMA or ARRAY command
  names the slot for the hazard rules only. On a CTRL opcode and on the
  table commands (IMP_CLEAR, IMP_STORE, IMP_LOAD, IMP_ADD) it is a
  descriptor error (top-k selector page).
* The first-error capture takes the first event of any severity and any
  mask; IRQ_STATUS.fault is set by an event of a source whose FLT_MASK bit
  is set; IRQ_RAW reads as IRQ_STATUS.
* The info field of a FETCH event is the failing descriptor's address
  (``info_specified`` is False): the hardware reads descriptors in bursts
  of up to four, so its burst address may be an earlier descriptor's.
* A JOB_END with an illegal record address and log severity ends the job
  without a record.
* A record write error of log severity retires the job without a record;
  the record bytes are not determined.
* A shift byte above 31 in a parameter record is used as it is.
* Overlapping destination rows of one DMA or one ARRAY command are written in
  descriptor order.
* A gather or scatter with WINDOW still fails with DESC_ERR before any
  burst when the slot's COUNT is above ROWS (the header check of every
  gather); the index checks are limited to the moved entries and entry
  FIRST-1.
* The descriptor errors of the MATMUL mode word have no check bit in the
  model's DESC info (the operand sequencer page gives them check bits 10
  and 11): a MATMUL that fails one of them has its info marked not
  specified. A nibble-plane A with BF16 or FP8 input is one of them (the
  operand sequencer page, check bit 10).
* BF16 element addressing: every bare element index (k, m, n, c) of the
  operand formulas is doubled, and C_PITCH, the strides and the image stride
  stay in bytes; the row index of a B_KMAJOR CONV weight is
  ``(ky*KW + kx)*(C_PITCH/2) + c``. For CONV and DWCONV, C_PITCH must be at
  least 2C bytes (CHK_PITCH).
* A BF16 or FP8 command with A_ZP, A_SIGNED or B_SIGNED set, or with K
  (MATMUL) or C (CONV, DWCONV) above 32767, fails the IN_FMT check
  (CHK_IN_FMT in the DESC info). A record byte 9 that the model does not
  determine in a block a BF16 or FP8 command reads raises ``NotModelled``,
  and so does a poisoned word read by a BF16, FP8 or INT4 command.
* FP8 element addressing: the INT8 formulas (element size 1), C_PITCH at
  least C bytes; the widening happens as the elements are read, so a
  scratchpad byte is one FP8 element.
* The k of DWCONV's even/odd partial sums is the kernel tap ``ky*KW + kx``
  of the channel.
* CHK_OUT_FMT is set only by OUT_F8 with OUT_FMT 2 or 3 (without OUT_F8
  every OUT_FMT code is legal).
* VEC: every address (A, B, C, P) is checked for alignment, used or not; a
  stride only when its operand is used (B_STRIDE with B_MODE 1). The DESC
  event of a VEC or FTAB_LOAD carries the opcode with the queue slot not
  specified, as the vector unit's other DESC events do.
* The bytes a VEC writes are not determined when any byte it reads (A, B,
  P) or a table region it uses is not determined. After an aborted job
  every region an FTAB_LOAD of that job names has an unknown state, and a
  later VEC that needs it raises ``NotModelled`` until the region is loaded
  again.
* ``ModelConfig.vector_ops`` selects the VEC operations that run: True
  (every operation of the specification), False (none; the default) or a
  frozenset of the OP names built, as the Function table of "VECTOR
  commands" spells them in upper case (ATT_P1, ATT_FLAG, ATT_P2 and ATT_IMP
  for the attention sub-operations; another name is refused with
  ``ValueError``). ``nh_vec.VEC_OPS_BUILT`` is the set of the vector unit
  of this release: CVT, ADD, MUL, AFFINE, REQUANT, EXP, RECIP, RSQRT, RMAX
  and RSUM (TRANSPOSE is a field of these). A legal VEC whose regions are
  loaded and whose OP is not built completes with NO_ENGINE and a DESC
  event with its opcode and writes nothing (a VEC that needs a region never
  loaded completes with FTAB first, built or not), while the descriptor
  checks, FTAB_LOAD and the FTAB status stay; an attention sub-operation
  not in the set is the reserved OP code (DESC_ERR). An aborted job marks
  only the scratchpad bytes of the built operations not determined.
  ``ModelConfig.vector_table`` False models a vector unit without the
  function table as well (every VECTOR command completes with NO_ENGINE).
* The FTAB event's info holds the queue slot in bits 19:16, which the model
  does not know: its info is marked not specified.

Not modelled
------------

* Cycle timing: cycle counts, deadlines as counters (use ``abort_job``;
  the model raises the deadline fault only for a job that can never end),
  watchdogs, response timeouts as timers (use ``axi_error(..., 'timeout')``),
  the quiesce limit and its fatal fault, and the performance counters.
* Scratchpad ECC beyond the double-bit errors of section "Double-bit
  errors" (single-bit correction, scrubbing, bank-mode injection), the
  checksum unit, and which queue entry the parity injection register hits
  (the test names it with ``cmdq_parity``).
* Features of a later release: the reserved formats and sparsity
  (descriptor errors). ATTN completes with NO_ENGINE unless
  ``ModelConfig.attn_engine`` is set (section "Attention"); without it the
  layer count ``L`` of the importance tables changes only by IMP_CLEAR and
  IMP_LOAD.
* Poison of VEC operands beyond the elementwise case and of function-table
  images, and poisoned words read by the SELECT engine or by a keep-list
  reader (``NotModelled``, see "Double-bit errors"); partial effects of a
  failing IMP_LOAD or IMP_ADD.
* Registers other than those named above.

Attention
---------

With ``ModelConfig.attn_engine`` (on by default, as in both
configurations; off, ATTN completes with NO_ENGINE) an ATTN runs as
the attention sequencer page, sections "Descriptor", "Numerics" and "Work
area", defines it, bit for bit: every FP32 operation is one ``nh_fp``
operation and exp, recip and max are ``nh_vec``'s evaluations on the loaded
function table (``model.ftab``). The command issues in its own class
``ATTN`` and neither passes nor is passed by an uncompleted command of
ARRAY, VECTOR or its two DMA channels (the reservation). It reads the slot
header, then the list, Q, the parameter record, K (or the two planes) and V,
writes the output rows of the kept heads, marks the work area not
determined and, with IMP_EN, updates the token and head scores of the kept
entries and ``L``; ``model.attn_last`` keeps the last command's
``AttnResult`` for tests. ``split_planes(k)`` and ``pack_planes(k)`` give
the nibble planes of INT8 keys and their memory rows.

Error bound of the float64 comparison (derived on the attention sequencer
page, "Numerics"; ``u = 2^-24``, a row of ``n_c`` chunks of ``R`` with
unmasked scores ``|S| <= S_max``): ``eta = 2.2e-5 + 4u S_max`` per exp,
``eps_l = n_c eta + (log2 R + 2 n_c) u``, ``eps_P = 1.01 (eta + eps_l +
6.1e-5 + 2u)``; then ``|P - p| <= eps_P p + 2^-120``, ``|pq/255 - p| <=
1/510 + (eps_P + u) p + 2^-120`` and ``|o - o_ref| <= 255 |OUT_SCALE| sum
over t of (1/510 + (eps_P + u) p(t)) |v(t) - V_ZP| + 2u |o_ref|``; the token
delta is within ``sum of (eps_P p + 2^-120) + 1.01 N u sum of p`` of the
float64 sum (``N = H' NQ`` adds) and the head delta within ``B_h + NQ D u
(sum of |o_ref| + B_h)`` (``B_h`` the head's output bounds). After an abort, the output rows of every head, the
work area and (IMP_EN) the tables are not determined. Readings of the page
(written into it): a masked key and every key of a row without an unmasked
kept key have ``P = +0``; ``Q_ZP`` applies to the nibble-plane sums; reserved
bits and misaligned WORK or PARAM are descriptor errors (misaligned Q, O and
O_STRIDE too, as the page lists); the work-area size
takes the slot's COUNT; a missing exp or recip table region
completes with FTAB. The work area of a single query is the page's
("Work area"): K buffers ``2*RC*KS`` (row stride ``KS = EK + 8``), V
buffers ``2*RC*E``, the score
buffer ``4*H*TP``, the low-score buffer ``4*TP`` (NIBBLE), the state buffer
``8*H``, the P buffer ``H*TP``, the O partial ``4*H*D`` and the records
``32*H``, each at the next multiple of 64 bytes, with ``RC = max(ARRAY_ROWS,
8)``, ``TP = max(NC, 1)*RC`` and ``NC = ceil(T'/RC)``; every per-head region
counts all H heads, pruned or not, so the head mask does not change the
size (the single-query target's work area is 300,160 bytes dense and
218,240 with its keep list of 1,024 tokens). The bound is
checked after the slot header and the parameter record are read, then the
function-table regions, then (as the DMA reads the list for a chunk) the
list's order and range, so a missing table region is reported before a bad
list.

MANY (prefill) follows the page's section "Many queries (prefill)"
(``compute_many``): query ``q`` is the list position ``Q_POS0 + q`` (with
KL_TOKENS the kept token ``i_(Q_POS0+q)``, row ``q`` of Q); blocks of
``QB = ARRAY_ROWS`` queries, block ``b`` over the positions ``[0, n_b)``
with ``n_b = T'`` or, with CAUSAL, ``min(T', Q_POS0 + q0 + QB_b)``; each
(query, head) row runs pass 1 and pass 2 over its block's positions in
numeric chunks of ``R = ARRAY_ROWS`` from position 0 (a position after the
query's own is masked; positions at or after ``n_b`` do not exist for the
row: ``P = 0``, ``s = -inf``); a NIBBLE row is flagged on its own ``l`` and
recomputed alone. Token importance: ``delta(t)`` adds ``P`` from ``+0`` for
the pairs (block, kept head) in walk order and the block's queries
ascending, over the pairs whose ``n_b`` is above ``t``, then one table
update per kept position; head importance: per pair ``D`` table updates
(``d`` ascending, each the sum over the block's queries ascending, a flagged
row adding ``+0``), then one update per flagged row of the pair (its sum
over ``d``), right after its pair's (the model's reading: the page leaves
open whether a flagged row's update can follow a later pair of the same
head). The work area is the page's MANY table (K and V regions
``NC*RC*KS`` and ``NC*RC*E``, score slots ``2*4*QB*TP``, state slots
``2*8*QB``, P slots ``2*QB*TP``, records ``16*QB + 16*D`` plus ``16*H`` with
NIBBLE, the delta buffer ``4*TP`` with IMP_EN, the low-plane buffer
``NC*RC*D/2`` and the low-score buffer ``4*TP`` with NIBBLE), bounded like
decode's; only the positions below every block's ``n_b`` are read; a
refetch error is searched in the pairs with a flagged row in walk order,
each over its block's positions. MANY's descriptor errors: ``Q_POS0 + NQ``
above COUNT with KL_TOKENS, ``H * T'`` above 65535 with NIBBLE, the MANY
work area outside the scratchpad. ``ModelConfig.attn_many`` says which MANY
commands the configuration's sequencer runs: False (none: DESC_ERR once the
checks have passed), ``"dense"`` (all but those with NIBBLE or IMP_EN,
which the page's release refuses with DESC_ERR after the function-table
check: the default, this release's sequencer; the MANY top-level tests of
that set use it) or True (every MANY command, as the page specifies it: the
MANY top-level tests of NIBBLE or IMP_EN and
``dv/model/test_attn_many_model.py`` use it). The composed sub-commands of the page's
NIBBLE sequence give the ATTN of "Numerics": the high-plane QK^T (an INT32
MATMUL with A_PLANE 1, whose operands are 16 times the signed nibbles)
stores ``16*hi``, the score of an unflagged row, in the score buffer, and
the rerun R1 adds the low-plane scores, ``a + b``. A low-plane refetch
that answers an error: the flagged heads are refetched in ascending order,
each as a gather of the head's ``D/2`` bytes of every kept token in list
order split by the burst split rule; the first burst that answers an error
raises the DMA's event (DMA_RD, or DMA_TIMEOUT, with the burst's AxADDR),
then ``NH_FLT_REFETCH`` (info ``K_LO + h*D/2`` of the failing head ``h``),
and the command completes with the DMA's
status; the job aborts by the severity of either event; the output rows,
the work area and (IMP_EN) the tables are not determined. An error on a
low-plane row that no flagged head reads is never seen. The order of the
two events at the fault manager is the model's reading: the first-error
capture may hold either. An AXI error on a K or V fetch (but for
KV_STREAM, below), and operands or slots the model does not determine,
raise ``NotModelled``.

MANY with KV_STREAM (word 2 bit 12, the page's section "Streamed keys and
values (KV_STREAM)") computes exactly the numerics of MANY above
(``compute_many``, unchanged); what the bit changes in the model: the
descriptor errors of KV_STREAM without MANY, with NIBBLE and with IMP_EN
(checked with the other static fields, before the slot header and the
parameter record are read), word 2 bits 7 and 31:13 reserved; the streamed
work area (``stream_regions``: K buffers ``2*RC*(D + 8)``, V buffers
``2*RC*D``, score buffer ``4*QB*SW``, state buffer ``8*QB``, P buffer
``QB*SW``, records ``32*QB``, O partial ``4*QB*D``, ``SW = 3*RC``, each at
the next multiple of 64 bytes) in place of the MANY one in the bound, so a
command that the resident form refuses for size runs; the memory rows the
command reads (``stream_fetch_rows``: per pair in walk order the ``D``-byte
rows of the pair's head at the block's positions ``[0, n_b)``, K twice and
V once, which the tests turn into AXI read bytes with the burst split
rule); and a failing K or V chunk fetch (``stream_fetch_error``): pairs run
one after the other, so the first pair in walk order with a row whose burst
answers an error fails the command with the DMA's status and event (DMA_RD
or DMA_TIMEOUT with the burst's AxADDR), the O rows of every earlier pair
are written, those of the failing and later pairs are not, and the work
area is not determined; a pair with more than one failing burst raises
``NotModelled`` (its K and V fetches run on two channels at once). A keep
list found bad by a streamed command's fetch leaves the O rows not
determined (earlier pairs may have written theirs).

SELECT engine, keep lists, gather and scatter
---------------------------------------------

The SELECT-class commands run in the SELECT issue class, in order. The
tables (``model.imp``: FP32 bit patterns of the token and head scores,
not-pruned bits, ``T``, ``H``, ``W``, ``L`` and the cleared flag) keep their
contents across jobs; JOB_BEGIN clears only the flag, and SELECT, IMP_STORE
and IMP_ADD are descriptor errors until an IMP_CLEAR or a successful
IMP_LOAD of the job. Updates are ``s = fl(s + v)`` in order, with the
floating-point conventions of :doc:`descriptors`: NumPy's float32 addition
(IEEE round to nearest even) on inputs whose zero-exponent values are taken
as zeros of their sign, results below ``2^-126`` replaced by zeros of their
sign (a sum of two FP32 values in that range is exact, so flushing the
rounded sum equals flushing the rounded exact sum) and every NaN replaced
by ``0x7FC00000``. A select keeps, among the candidates (not-pruned bit
set, index below ``T`` or ``H``), every candidate while ``L < W`` or when
``k`` is at least their number, else the first ``k`` in the order (bit
pattern descending as unsigned integers, index ascending); it clears the
not-pruned bits of the others and writes COUNT, HEAD_MASK (the head bits
after the select), four zero bytes and the indices at ``KL_BASE + (slot <<
KL_SHIFT)`` (registers ``REG_KL_BASE``, ``REG_KL_SHIFT`` through
``reg_write``; KL_SHIFT clamped to 6..16); bytes past the list are not
written. IMP_LOAD loads not-pruned bits at or above the counts as zero.

A select with MASS set (probability-mass selection, ``mass_trace`` and
``mass_select``) keeps every candidate while ``L < W``; otherwise it
takes the candidates' scores as bit patterns, counts the special ones
(sign bit set or exponent 255: ``n_sp``), and over the finite
non-negative ones forms the key (bits 30:21), ``K_max`` (0 when there is
none), the mass (the significand, with the implicit one when the exponent
is nonzero, shifted right by ``max(K_max >> 2, 1) - max(e, 1)`` and zero
from a shift of 24), the bin ``min(K_max - key, 63)`` of the 64 bins and
each bin's count and mass as Python integers (exact, no floating-point
sum). Then ``S`` is the sum of the bins' masses, ``T = ceil(P * S / 65536)``
in integers, ``b*`` the first bin from bin 0
whose cumulative mass is at least ``T`` (0 when ``S = 0``), ``n* = n_sp``
plus the counts of bins 0 to ``b*``, and the kept set is the first
``min(n*, K)`` candidates of the top-k order (the top-k rule with ``k =
min(n*, K)``, so the same tie rule and the same slot, not-pruned-bit and
HEAD_MASK updates as a top-k select). The descriptor checks of MASS are
those of Descriptors, jobs and numerics: ``w2`` bits 31:18 nonzero, ``w3``
nonzero with MASS clear, with MASS set P = 0 or above 65536 or ``w3`` bits
31:17 nonzero, words 4..15 nonzero, besides the checks of every SELECT.
A zero (key 0) is in bin ``min(K_max, 63)``, as the bin formula gives:
the last bin only when ``K_max`` is at least 63. The field positions (``SEL_MASS``, ``SEL_P_WORD``, ``SEL_P``) and the key,
significand and bin constants (``MASS_KEY``, ``MASS_KEY_W``,
``MASS_SIG_W``, ``MASS_BINS``) are taken from the Verilog header when it
defines them and otherwise are those of the descriptor format.

Readers: a DMA with KL_TOKENS (gather or scatter) takes the slot's COUNT
(at most ``ROWS``) and strictly ascending indices below ``ROWS``, checked
before anything moves in the model (the hardware may have moved the rows
before a bad index: the model marks the descriptor's footprint not
determined); a DMA with KL_HEADS skips the planes whose HEAD_MASK bit is
clear, on either side, halo rows included. An ARRAY command with KL_TOKENS
computes the first COUNT output rows (COUNT above the descriptor's rows is
DESC_ERR, COUNT 0 writes nothing); a MATMUL with KL_HEADS and HM_N writes
no column of a pruned head, with HM_K leaves the K terms of pruned heads
out of every sum (heads at or above 16 are kept). Only heads with output
columns (``h*HEAD_N < N``) or K terms (``h*HEAD_K < K``) take part, so a
HEAD_MASK bit of a head without them changes nothing; with HM_N and no
kept head that has columns the command completes OK, writes nothing and
raises no event (operand sequencer page, "Keep list and head mask"). A reader of a slot byte
that the model does not determine raises ``ModelError``. After an abort the
whole slot of a SELECT of the job and the image of an IMP_STORE are not
determined, and the tables are marked undetermined until the next
IMP_CLEAR (an IMP_LOAD or IMP_ADD of undetermined bytes marks them too, and
what a SELECT or IMP_STORE then writes is not determined).

Readings taken where :doc:`descriptors` is open, from the unit pages: the
table size that bounds ``FIRST + COUNT`` of IMP_ADD is ``MAX_TOKENS`` or
``MAX_HEADS``; the DMA bound of COUNT is ``ROWS``; KL_TOKENS on a DMA
without GATHER or SCATTER is a descriptor error; an ARRAY reader checks
COUNT only, not the order of the indices.

Independent accumulators
------------------------

``nh_onnx_ref`` builds one-node ONNX graphs in code and runs them with
onnxruntime on the CPU: ``matmul_integer(a, b, a_zp, b_zp)`` (MatMulInteger,
per-tensor A zero point, per-column B zero point), ``conv_integer(x, w, x_zp,
w_zp, strides, dilations)`` (ConvInteger on an NHWC input converted to NCHW,
OHWI weights, pads zero because the input is already padded) and
``dwconv_integer(...)`` (group equal to the channels). All return INT32
accumulators. Operands are passed as uint8 (a signed operand plus 128, its
zero point plus 128, which keeps every difference): onnxruntime's uint8 x
int8 kernels on AVX2 hosts saturate 16-bit pair sums and return wrong
results for large operands. ConvInteger takes one weight zero point, so
channels are run in groups that share one.

Self-tests
----------

``dv/model/test_model.py`` checks the field positions of every encoder
against the bit positions of :doc:`descriptors`; MATMUL (both layouts of A
and B, both signednesses), CONV (stride, dilation, kernel, batch, both B
layouts) and DWCONV INT32 results against onnxruntime and against NumPy;
onnxruntime itself at extreme operands; requantization against a Python
integer evaluation of the formula and its rounding of ties; an end-to-end
job (DMA in, INT8 MATMUL, DMA out) against onnxruntime plus the formula;
DMA transfers with halo, unaligned ends and scratchpad wrap against a
byte-by-byte loop in both configurations; the burst split rule against a
walk over beats; ring wrap, ring priority, records, aborts, descriptor
errors, NO_ENGINE, semaphore hangs, deadline and software aborts, record
and fetch errors, the register view and the determinacy masks; against the
command processor unit page and the fault tables: the last job's id of a
software abort without a job, the CMDQ_PARITY info, the semaphore overflow
mask, the CTRL static checks, a JOB_BEGIN that fails them (each kind of
static error, with WAIT_EN descriptors and a JOB_END behind it outside a
job on either ring; ring 0 taken behind one on ring 1; the window counted
past one into ring 1), RING_STATE, waits passed by younger signals within
the 16 queue entries, static errors
that take no semaphore (inside and outside a job, with WAIT_EN and SIG_EN),
and the wait distance: signals 1 and 15 descriptors after the waiter, and 16
and 24 ending the wait with DESC_ERR at both severities, a failed waiter's
signal, the window counted across a JOB_END into the next jobs, and a
waiter outside a job.

``dv/model/test_fp.py`` compares FP32 addition and multiplication bit for
bit with ``fl_fraction`` over edge operands (signed zeros, smallest and
largest normals, subnormals, infinities, NaNs) and random ones, including
products at the flush and overflow thresholds and sums with cancellation or
wide alignment; checks the conventions of "Floating-point conventions", the
FP32 to BF16 and to integer conversions and INT32 to FP32; checks the even /
odd order of ``paired_sum`` with sums whose result depends on it; and runs
BF16 MATMUL (three layouts), CONV (stride and dilation) and DWCONV through
the model against float64 NumPy within the bound of the summation order
(``(ceil(K/2) + 1) u`` of the sum of absolute terms, ``u = 2^-24``, plus
one rounding per later step), and bit for bit against a scalar evaluation on
fractions; INT8 layers with FP32 and BF16 outputs; BF16 with INT32 and INT8
outputs; special operands; and the BF16 descriptor errors.

``dv/model/test_fp8_model.py`` checks the widening of all 256 codes of both
FP8 formats against a decoding written there from the format definitions
(sign, biased exponent, mantissa, subnormals, the NaN and infinity codes,
values exact in BF16 by fractions), against ml_dtypes' conversions to
float32 and to BF16 and against onnxruntime's Cast of the ONNX FP8 types,
and that every finite widened value is a BF16 normal or zero; the special
codes of the rule sheet (NaN only at ``S.1111.111`` in E4M3, 448, 57344,
the subnormal ranges, the E5M2 infinities, signed zeros); that the FP8
operand addresses equal the INT8 ones (every MATMUL layout, CONV with
either weight layout, DWCONV); that FP8 MATMULs (four layouts, every
output format, codes drawn from all 256 or finite with special codes),
CONV and DWCONV are bit for bit the BF16 commands on the widened operands
stored as BF16; random finite FP8 matmuls against float64 NumPy on the
ml_dtypes values within the bound of the even/odd order, and that this
bound rejects a widening that flushes the subnormals; the special values
of a K = 2 MATMUL against the fraction evaluation of the rules (FP32 and
BF16 outputs, biases -0, +inf, NaN); and the descriptor checks (A_ZP,
A_SIGNED, B_SIGNED, SPARSE, IN_FMT 5 to 15, a record B zero point in the
second column block, GROUPED and A_PLANE as for BF16, K 32767 legal and
32768 not, C_PITCH of C bytes legal for FP8 and not for BF16).

``dv/model/test_fp8_out_model.py`` checks the FP8 output conversion
against an independent formulation written there (the 256 codes of each
format decoded by the format definition to exact values, the nearest code
chosen by exact comparison with the midpoints between neighbours, a tie to
the even mantissa, saturation at the largest finite value): over every FP32
upper half with low halves that place the guard and sticky bits in every
deciding way, every FP8 value and midpoint with their FP32 neighbours (both
signs), 2^20 random FP32 patterns and values around each format's range;
monotonicity; the directed boundaries of both formats (ties among normals
and subnormals, a value above a tie whose BF16 rounding is the tie, half the
smallest subnormal and beside it, the subnormal/normal border, 448 and
57344 with the ties above them, infinities, every kind of NaN, signed zeros,
FP32 subnormals); and against ml_dtypes' casts where they are finite, with
the saturated value where ml_dtypes overflows to NaN or infinity. Through
the model: the OUT_F8 encoding of ARRAY and VEC descriptors; MATMUL from
every IN_FMT (INT8, INT4 weights, BF16, both FP8 formats), CONV and DWCONV
(FP8 and INT8 inputs), whose FP8 outputs must equal the table conversion of
the same command's FP32 output (with C_TRANS, and with OUT_ZP, OUT_SIGNED,
the clip and FP_PATH set, which change nothing); every VEC operation with an
output stage, row-major and transposed, against the table conversion of
its FP32 output; and the descriptor errors (OUT_F8 with OUT_FMT 2 and 3 on
ARRAY commands with check bit 6 and on VEC, on REQUANT, on the attention VEC
operations, and on NOP, DMA, SELECT, IMP_CLEAR, FTAB_LOAD and ATTN).

``dv/model/test_vec.py`` checks that the committed function-table image is
the generator's output; each table primitive over every 23-bit fraction and
exp, recip, rsqrt, silu and gelu over the whole FP32 input range (every
997th bit pattern) against float64 within the error-bound table of
"Vector numerics" where the result is normal (gelu against the tanh form
written as ``x * sigmoid(z)``, which float64 evaluates without
cancellation), and below the stated limits of silu and gelu the size of
the result; their special values; exp, recip and rsqrt step by step on
fractions; the row-sum order against a scalar evaluation on fractions for
4 and 32 lanes; the row maximum's order; and through the model's command
execution: FTAB status and its info, FTAB_LOAD packing of a partial region
mask, descriptor errors, ADD, MUL (row broadcast), CVT and AFFINE in six
format combinations against fractions, AFFINE with per-column pairs, clip
and transposed store, REQUANT against the integer formula, softmax and
layer norm in both configurations against float64, RMAX, RSUM with a
transposed store, BF16 exp in place, ``vector_ops=False`` and
``vector_ops=VEC_OPS_BUILT`` (each built OP's results equal those with
every OP, the other four NO_ENGINE with a DESC event and no write, FTAB
before NO_ENGINE, an unknown name refused).
``dv/model/test_attn_model.py`` compares ATTN rows with a scalar float32
evaluation of the chunked pass 1 and pass 2 (bit for bit, chunks of 4, 16
and 32) and the scores with ``fl(fp32(si) * SCALE)``; checks that the
chunked normalizer differs from a one-chunk one for some seed; compares
``P``, ``pq`` and ``o`` of single and many queries (zero points, D from 16
to 128) with a float64 attention within the bound of the attention
sequencer page, "Numerics", and checks that a command that leaves out the
last chunk fails that bound; checks the BF16 and INT8 stores against
ml_dtypes and a rounding formula; the causal mask with a fully masked row
and a row of one key; the nibble flag rule with no, some and all rows
flagged (L_THR chosen from float64 normalizers), flagged rows equal to the
INT8-key result and unflagged rows to the ``16*k_hi`` result, bit for bit;
keep lists and head masks equal to the dense computation on the kept set,
bit for bit; the token and head deltas against a float32 sum in the stated
order (bit for bit) and against float64 within the stated bound; and,
through the model's command execution, keep list and head mask (pruned
head rows not written) with INT8, BF16 and nibble keys, the chunk size of
each configuration (macrocell single query) and the causal mask from
``Q_POS0``, two IMP_EN layers
against the float32 table updates and ``L``, IMP_EN without IMP_CLEAR,
NO_ENGINE with the engine off, FTAB without the table, 28 descriptor errors
and a legal command, and the reservation of the K channel.

``dv/model/test_attn_many_model.py`` checks the MANY path: ``P``, ``pq``
and ``o`` of every (query, head) row against a float64 attention within the
page's bound, each row with the chunks of its block's ``n_b`` positions
(smallcell and macrocell shapes, several blocks, partial blocks, CAUSAL
with and without Q_POS0, keep lists, head masks); each block equal to a
one-block computation on its own keys, positions at or after ``n_b`` with
``P = 0``; with a keep list, queries at list positions and the causal rule
by list position, equal to a dense command on the kept rows and excluding
exactly the keys whose token index is after the query's; the token delta
and the head table against scalar float32 loops in the page's pair order
(bit for bit, with and without flagged rows) and against float64 within
the stated bounds; flags per row on the row's own high-plane ``l``, flagged
rows equal to the INT8-key result and unflagged rows to the ``16*k_hi``
result; the MANY work-area regions; through the command execution, output
rows (pruned head untouched), token and head tables and the work area not
determined; the MANY descriptor errors; the built sets of ``attn_many``;
and a refetch SLVERR found in pair order, an error on a position no block
fetches never seen.

``dv/model/test_attn_stream_model.py`` checks KV_STREAM: the bit's
position and the reserved bits beside it; the streamed work area against
the page's figures (33,536 and 3,904 bytes with D = 64, 49,920 and 6,976
with D = 128, macrocell and smallcell) and its independence of H, T' and
NQ, and that MAX_TOKENS with MAX_HEADS and D = 64 fits both scratchpads
with Q and O of one block; its descriptor errors (without MANY, with
NIBBLE, with IMP_EN, bit 13, the work area past the scratchpad by 64
bytes) and the legal work area at the scratchpad's end; the same commands
with and without KV_STREAM giving the same status, O bytes and events;
a command the resident form refuses for size running streamed with the
``compute_many`` result; the traffic rows of the page's formula (``2*D*H'*S``
bytes of K and ``D*H'*S`` of V); and a SLVERR on a K and on a V row first
read by a middle pair (the DMA event with the burst's AxADDR, the earlier
pairs' O rows written, the others not), an error on a row no pair reads
never seen.

``dv/model/test_ext_model.py`` checks the window and mode-word encoders
against the bit positions of the formats; gathers and scatters with random
windows (inside the list, past its end, from past COUNT) and head masks
against a row-by-row evaluation of the format; that entries outside the
window are neither checked nor moved; every window descriptor error; the
grouped MATMUL against a NumPy einsum per group (random N, GROUP_K, M,
signedness, zero points, B_KMAJOR ignored), with a head mask and a keep
list (pruned columns and rows keep their bytes); the high and low nibble
planes of a split INT8 A, grouped and not, against NumPy and ``16*hi + lo``
against the INT8 result; C_TRANS with INT32, INT8, FP32 and BF16 outputs
against the plain output's placement and with a keep list; every mode-word
descriptor error (nothing written, info not specified); and legal mode
words and a CONV with its kernel word. ``dv/model/test_attn_model.py`` also
checks the refetch error (SLVERR, DECERR, time-out: the two events, the
AxADDR, the status, the abort) and that an error on a row no flagged head
reads is not seen.

``dv/model/test_imp_model.py`` checks the FP32 addition against an exact
rational evaluation rounded by hand (special values, flush, ties, 12,000
random pairs), the selection rule against a rank count (a candidate is kept
when fewer than ``k`` candidates beat it) over ties, equal, two-valued,
sorted, reverse sorted, negative and NaN scores, every SELECT-class command
and its descriptor errors through the model, the table image, gathers and
scatters with head masks against a byte loop in both configurations,
MATMUL keep lists and head masks against NumPy (in both configurations:
HEAD_MASK bits of heads without columns, with KL_TOKENS and with HM_K, and
HM_N with every head pruned), and a select followed by a gather of its slot
in one job.

``dv/model/test_mass_model.py`` checks the probability-mass selection
against a second formulation of its definitions over exact rationals (a
score's value as a fraction, its key found as the quarter of the octave
that holds the value, its mass as the value in units of ``2^(E' - 150)``
truncated, ``T`` by a rational ceiling, ``b*`` as the smallest bin whose
cumulative mass reaches ``T``, the kept set as a prefix of the candidates
sorted in the order, and, when ``n* <= K``, that this prefix is the value
threshold): the worked example of Descriptors, jobs and numerics with its
stated figures, small hand-worked cases, all-zero and all-equal scores,
special scores (negative, ``-0``, infinities, NaN, a cap below their
number, only specials), P = 65536 with zero-mass candidates, a cap below
``n*``, bin edges (62, 63 and more keys below, ``K_max`` below 63 so that
a zero is in bin ``K_max``), subnormal scores, the rounding of ``T``, and
200 random sets of eight kinds with random P, K and candidates; through
the model the encoding, a token, a head and a second token select with
the slots and the stored not-pruned bits, warm-up, and each MASS
descriptor error followed by a legal select.
