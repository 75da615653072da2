Transaction-level reference model
=================================

The package ``dv/model`` is the block's one reference model. It is written
from the specification (:doc:`descriptors`, :doc:`interfaces`,
:doc:`faults`, ``rtl/include/nh_defs.vh`` and ``rtl/include/nh_regs.vh``), never from the
RTL, and maps command rings and a memory image to the resulting memory
image, scratchpad image, completion records and fault record. Tests import it
with ``dv`` on ``sys.path``::

    from model import nh_desc, nh_model, nh_onnx_ref

It needs Python 3.11, NumPy and, for ``nh_onnx_ref`` only, onnx and
onnxruntime. Its self-tests run in about two seconds::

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
* ``rings[r]``: base, size, prod, cons, enable, state; ``setup_ring(r, base,
  size)`` programs a ring and sets the ring's and the engine's enable,
  ``doorbell(r, prod)`` writes RING_PROD, ``restart(r)`` is
  RING_CTRL.restart.
* ``faults``: severity per source from the reset values, mask, sticky
  status, first-error capture (``first_valid``, ``first_src``,
  ``first_job``, ``first_info``), 16-bit saturating ``counts``, ``fatal``,
  and the list of ``events`` (source, job, info, severity,
  ``info_specified``).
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
``sw_abort()`` models CTRL.abort during the running job;
``abort_job(job_id, src)`` aborts the next job of that id at an unknown
point, as a deadline expiry (default) or a software abort at run time does.
``hung`` tells that the running job waits on a semaphore forever.
``ModelError`` is raised for requests outside the specification (a memory
access outside ``mem_size`` by the test) and ``NotModelled`` for features
of a later release that a descriptor asks for.

Semantics
---------

Commands execute one at a time in ring order. For a correct program the
semaphores and fences therefore do not change any result; the model still
tracks the semaphore counts (cleared at JOB_BEGIN, a wait decrements, a
signal increments when the command completes) to find a signal of a counter
at 255 (a descriptor error) and programs that cannot finish: a wait that no
older command satisfies at a FENCE or JOB_END is a hang, which becomes a
deadline fault when the job has a deadline and otherwise leaves the job
running with ``hung`` set until ``sw_abort()``.

At a job boundary ring 0 is taken if it is enabled, not halted and has a
pending descriptor, else ring 1; a job runs to its JOB_END without
preemption. A descriptor other than JOB_BEGIN at a job boundary is a
descriptor error; as for every event while no job runs, it is recorded and
counted only and the descriptor is skipped. A JOB_END writes the record
(job id, status of the first failing command or OK, cycle count written as
zero and marked don't care), raises IRQ_STATUS.done if IRQ_EN and retires.

A command that ends with a nonzero status raises its fault event: DESC for
descriptor errors and NO_ENGINE (VEC, FTAB_LOAD, SELECT, IMP_CLEAR and ATTN
in this release), DMA_RD or DMA_WR for SLVERR and DECERR, DMA_TIMEOUT for
timeouts, FETCH for descriptor reads, CPL_WRITE for record writes. An event
whose severity is abort or fatal aborts the job: no record is written, the
ring's consumer index is set to its producer index and the ring halts; the
other ring goes on. After a fatal event the model stops, as the command
processor does after the drain. An event of log severity only records the
fault and the job goes on. Info fields follow :doc:`faults`: the descriptor
address (DESC), the record address (CPL_WRITE), zero
(DEADLINE), the failing burst's AxADDR (DMA_RD, DMA_WR, DMA_TIMEOUT) and
zero (SW_ABORT).

DMA transfers follow the row, plane and halo definitions byte for byte, with
scratchpad addresses wrapping. The burst split rule gives each memory row's
bursts; the status and fault info of a failing transfer are those of its
first failing burst in descriptor order (info: its AxADDR). A failing read
burst writes nothing; the model performs no burst after the first failing
one.

MATMUL, CONV and DWCONV follow the operand definitions and the numerics of
:doc:`descriptors` exactly: accumulation of 9-bit differences modulo 2^32,
bias, INT32 output, or requantization with the exact 64-bit product, rounding
half toward positive infinity, output zero point, saturation and clip.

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
* WAIT and SIGNAL apply to every descriptor of a job whatever its status,
  descriptor errors included.
* KL_EN is ignored on opcodes that do not read a keep list in this release;
  a MATMUL with KL_EN raises ``NotModelled``.
* The first-error capture takes the first event of any severity and any
  mask; IRQ_STATUS.fault is set by an event of a source whose FLT_MASK bit
  is set; IRQ_RAW reads as IRQ_STATUS.
* The info field of a FETCH event is the failing descriptor's address
  (``info_specified`` is False): the hardware reads descriptors in bursts
  of up to four, so its burst address may be an earlier descriptor's.
* A fetch error while no job runs, or of log severity, skips the
  descriptor. A JOB_END with an illegal record address and log severity
  ends the job without a record.
* A record write error of log severity retires the job without a record;
  the record bytes are not determined.
* A shift byte above 31 in a parameter record is used as it is.
* Overlapping destination rows of one DMA or one ARRAY command are written in
  descriptor order.

Not modelled
------------

* Cycle timing: cycle counts, deadlines as counters (use ``abort_job``),
  watchdogs, response timeouts as timers (use ``axi_error(..., 'timeout')``),
  the quiesce limit and its fatal fault, and the performance counters.
* Scratchpad ECC (single-bit correction, double-bit poison, scrubbing, error
  injection), the checksum unit, and command queue parity injection.
* Features of a later release: BF16, gather and scatter, keep lists, VEC,
  FTAB_LOAD, SELECT, IMP_CLEAR and ATTN (which complete with NO_ENGINE), and
  the reserved formats and sparsity (descriptor errors).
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
and fetch errors, the register view and the determinacy masks.
