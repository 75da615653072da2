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

    python3 -m pytest dv/model/test_model.py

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
    BF16 accumulation order and the floating-point output path of ARRAY
    commands.
``nh_vec``
    VEC and FTAB_LOAD: their encoders (``vec(job, op, rows, cols, a,
    a_stride, c, c_stride, ...)`` with the keywords ``a_fmt, b_fmt, out_fmt``
    ('int8', 'int32', 'bf16', 'fp32'), ``b, b_stride, b_mode`` (None,
    'tensor', 'row'), ``p, pcol, clip=(lo, hi), transpose, scale, bias,
    out_zp, qclip`` and the signedness flags; ``ftab_load(job, regions,
    addr)``), the function table with its loaded bits, table lookup, exp,
    recip, rsqrt, silu and gelu, the row maximum and the row-sum order, and
    every OP with its output stage.
``nh_dma_model``
    DMA 3-D transfers, halo padding and the burst split rule.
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
another copy of the headers.

Descriptor encoders
-------------------

Every encoder returns the 64 bytes of one descriptor. It checks that each
value fits its field and nothing else, so tests can build descriptors that
the hardware must reject; ``raw(words)`` builds one from up to sixteen
explicit words. Every encoder takes the header keywords ``wait=None|sem``,
``signal=None|sem``, ``fence=False`` and ``kl=None|slot``.

``nop(job)``, ``fence(job)``
    NOP and FENCE.
``job_begin(job, deadline=0)``
    JOB_BEGIN; ``deadline`` in core cycles, 0 for none.
``job_end(job, rec_addr, irq=True)``
    JOB_END writing the completion record at ``rec_addr``.
``opcode_only(opcode, job)``
    A header-only descriptor (VEC, SELECT, ATTN and the other opcodes of a
    later release).
``dma(job, chan, dir, mem, spad, row_bytes, ...)``
    DMA, with the keywords ``rows=1, planes=1, mem_rs=0, mem_ps=0,
    spad_rs=0, spad_ps=0, pad=(0, 0, 0, 0), pad_byte=0, max_len=255,
    gather=False, scatter=False``. ``dir`` is 0 or 'rd' (memory to
    scratchpad), 1 or 'wr', 2 or 's2s' (``mem`` is then the source
    scratchpad address); ``pad`` is (top rows, bottom rows, left bytes,
    right bytes); ``*_rs`` and ``*_ps`` are row and plane strides.
``matmul(job, a, b, c, p, m, n, k, a_stride, b_stride, c_stride, ...)``
    MATMUL, with the keywords ``a_signed=False, b_signed=True,
    a_kmajor=False, b_kmajor=False, out_fmt='int8', out_signed=True,
    bias=True, clip=None, a_zp=0, out_zp=0, in_fmt=0, sparse=False``.
    ``out_fmt`` is 'int8', 'int32' or a code; ``clip`` is ``None`` or (lo,
    hi) in the output's signedness; zero points are given in their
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
* ``faults``: severity per source from the reset values, mask, sticky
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
aborts. ``hung`` tells that the running job (or, with no job active, the
descriptor at the job boundary) waits on a semaphore forever.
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
hardware. When nothing can issue and nothing more can enter (the queue holds
16 descriptors, or the job's JOB_END), the job is hung: with a deadline this
is a deadline fault, which aborts the job; without one the job stays active
with ``hung`` set until ``sw_abort()``. A queue that waits for descriptors
software has not written yet makes ``run()`` return; the job goes on at the
next ``run()``.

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
  same command);
* a wait outside a job that only a younger descriptor outside a job would
  satisfy (at the job boundary the model takes descriptors in ring order).

Semaphores
~~~~~~~~~~

Sixteen counts of 8 bits, cleared at reset, when a JOB_BEGIN starts a job
and at the abort flush; a JOB_END leaves them. A command signals when it
completes, whatever its status. A signal of a count at 255 saturates it, the
job status takes DESC_ERR if it is still OK, and a DESC event with the mask
of the overflowed semaphore (bits 15:0) and the running job's id is raised
after the command's own event, if it has one; the command's own status is
unchanged. WAIT_EN and SIG_EN also apply to descriptors outside a job, on
the counts the last job left: a wait there on a zero count stops the command
processor (``hung`` with no job active).

Rings and jobs
~~~~~~~~~~~~~~

At a job boundary ring 0 is taken if it is enabled, not halted and has a
pending descriptor, else ring 1; a job runs to its JOB_END without
preemption. A JOB_BEGIN that passes its static check starts the job; any
other descriptor at a job boundary, a JOB_BEGIN that fails its static check
included, is a descriptor error outside a job: as for every event while no
job runs, it is recorded with the descriptor's JOB field and counted only,
and the descriptor is skipped. CTRL descriptors follow the static checks of
:doc:`units/cmdproc` ("CTRL commands and jobs"): header bits 31:28, IRQ_EN
except on JOB_END, any bit of ``w1`` (KL_SLOT, KL_EN), WAIT_EN or SIG_EN on
JOB_BEGIN and JOB_END, the body words the opcode does not define and the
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
descriptor errors and NO_ENGINE (VEC, FTAB_LOAD, SELECT, IMP_CLEAR and ATTN
in this release), DMA_RD or DMA_WR for SLVERR and DECERR, DMA_TIMEOUT for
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
by the command processor: static and job checks, SELECT, IMP_CLEAR and
ATTN), the mask of the overflowed semaphores (DESC for a semaphore
overflow), the MEM field (DESC from the DMA), the vector of failed checks
(DESC from the operand sequencer), the opcode (DESC from the vector unit,
whose queue slot in bits 11:8 is not specified), the record address
(CPL_WRITE), zero (DEADLINE), the failing burst's AxADDR (DMA_RD, DMA_WR,
DMA_TIMEOUT) and
zero (SW_ABORT).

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
* WAIT and SIGNAL apply to every descriptor whatever its status, descriptor
  errors included (the command processor takes the semaphore fields from
  the header at decode).
* Reserved header bits of an engine opcode (``w0`` bits 31:28, ``w1`` bits
  31:5) are a descriptor error with the descriptor address as info
  (:doc:`descriptors`: a nonzero reserved field is a descriptor error),
  although the DMA unit page says the DMA does not check the header words
  and the command processor checks them on CTRL opcodes only.
* KL_EN is ignored, apart from the hazard rules, on the engine opcodes that
  do not read a keep list in this release; a MATMUL with KL_EN raises
  ``NotModelled``. On a CTRL opcode it is a descriptor error.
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
* BF16 element addressing: every bare element index (k, m, n, c) of the
  operand formulas is doubled, and C_PITCH, the strides and the image stride
  stay in bytes; the row index of a B_KMAJOR CONV weight is
  ``(ky*KW + kx)*(C_PITCH/2) + c``. For CONV and DWCONV, C_PITCH must be at
  least 2C bytes (CHK_PITCH).
* A BF16 command with A_ZP, A_SIGNED or B_SIGNED set fails the IN_FMT
  check (CHK_IN_FMT in the DESC info); one whose parameter records carry a
  nonzero B zero point is a descriptor error whose info is not specified.
* The k of DWCONV's even/odd partial sums is the kernel tap ``ky*KW + kx``
  of the channel.
* OUT_FMT has no illegal code, so CHK_OUT_FMT is never set.
* VEC: every address (A, B, C, P) is checked for alignment, used or not; a
  stride only when its operand is used (B_STRIDE with B_MODE 1). The DESC
  event of a VEC or FTAB_LOAD carries the opcode with the queue slot not
  specified, as the vector unit's other DESC events do.
* The bytes a VEC writes are not determined when any byte it reads (A, B,
  P) or a table region it uses is not determined. After an aborted job
  every region an FTAB_LOAD of that job names has an unknown state, and a
  later VEC that needs it raises ``NotModelled`` until the region is loaded
  again.
* ``ModelConfig.vector_ops`` selects the VEC operations of the
  specification (True) or a vector unit without them (False, the default
  while the RTL has none): a legal VEC whose regions are loaded then
  completes with NO_ENGINE and a DESC event with its opcode, while the
  descriptor checks, FTAB_LOAD and the FTAB status stay.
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
* Scratchpad ECC (single-bit correction, double-bit poison, scrubbing, error
  injection), the checksum unit, and which queue entry the parity injection
  register hits (the test names it with ``cmdq_parity``).
* Features of a later release: gather and scatter, keep lists, SELECT,
  IMP_CLEAR and ATTN (which complete with NO_ENGINE), and the reserved
  formats and sparsity (descriptor errors).
* Poison of VEC operands and of function-table images (scratchpad ECC is
  not modelled).
* Registers other than those named above.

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
mask, the CTRL static checks, a JOB_BEGIN that fails them, RING_STATE, and
waits passed by younger signals within the 16 queue entries.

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
transposed store, BF16 exp in place, and ``vector_ops=False``.
