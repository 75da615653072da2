Descriptors, jobs and numerics
==============================

Field positions are the ``NH_*`` definitions of ``rtl/include/nh_defs.vh``.
A descriptor is 64 bytes, sixteen little-endian 32-bit words ``w0`` to
``w15``. Reserved bits are written as zero; a nonzero reserved field of an
implemented opcode is a descriptor error.

Rings
-----

Ring ``r`` (0 slot-critical, 1 background) is ``RING_SIZE`` descriptors at
``RING_BASE`` (64-byte aligned). Software writes descriptors, then the
producer index ``RING_PROD``; hardware fetches from the consumer side,
advances ``RING_CONS`` as each descriptor retires, and wraps both indices at
``RING_SIZE``. The ring is empty when the two indices are equal, so at most
``RING_SIZE - 1`` descriptors are pending. Ring states: running (enabled
with descriptors pending, or a job of the ring in the queue or being
fetched), idle otherwise, halted
(the ring's job was aborted; fetch stops until software writes
``RING_CTRL.restart``, which returns the ring to idle).

Job selection: at each job boundary (no job active) the command processor
takes ring 0 if it has a pending descriptor and is enabled and not halted,
else ring 1. A job runs from JOB_BEGIN to JOB_END; descriptors outside a job
(anything other than JOB_BEGIN at a job boundary) are descriptor errors.
There is no preemption inside a job: a ring 0 job waits for the running ring 1
job to end.

Abort and restart: on abort the command processor drains every engine,
flushes the queue, clears the semaphores and hazards, sets the aborted ring's
``RING_CONS`` to its ``RING_PROD`` (every pending descriptor of that ring is
discarded) and halts the ring. An aborted job writes no completion record;
its record is the fault manager's first-error capture and IRQ_STATUS.fault.
Software writes ``RING_CTRL.restart`` and re-queues what it still wants. The
other ring goes on.

Common header
-------------

==== ======== ====================================================================
Word Bits     Field
==== ======== ====================================================================
w0   7:0      OPCODE
w0   15:8     JOB: job id (JOB_BEGIN sets the job's id; other descriptors carry it
              for fault records and must match the running job)
w0   19:16    WAIT_SEM: semaphore to wait on
w0   20       WAIT_EN: issue only when WAIT_SEM's count is above zero; issuing
              decrements it
w0   24:21    SIG_SEM: semaphore to signal
w0   25       SIG_EN: increment SIG_SEM when the command completes
w0   26       IRQ_EN (JOB_END): raise IRQ_STATUS.done when the job retires
w0   27       FENCE: issue only when every older command of the job has completed
w1   3:0      KL_SLOT: keep-list slot (read by gather, matmul, attention;
              written by select)
w1   4        KL_EN: the command names KL_SLOT
==== ======== ====================================================================

Header bits 31:28 are reserved for every opcode: nonzero is a descriptor
error (DESC_ERR), found by the command processor before issue. CTRL opcodes
(NOP, JOB_BEGIN, JOB_END, FENCE) are also descriptor errors with IRQ_EN set
on anything but JOB_END, any bit of w1, WAIT_EN or SIG_EN on JOB_BEGIN and
JOB_END, or a nonzero body word that the opcode does not define.

Semaphores: 16 counters of 8 bits, cleared at JOB_BEGIN; a signal of a
counter at 255 leaves it at 255 and is a descriptor error of the job: the
job's status takes DESC_ERR if it is still OK and a DESC event names the
overflowed semaphores (:doc:`faults`); the signalling command's own status
is unchanged.

Implicit hazards: the command processor orders, without semaphores, a reader
of a keep-list slot after every older writer of that slot and a writer after
every older reader and writer; a SELECT after every older ATTN (importance
tables); a VEC after every older FTAB_LOAD. It derives these from the opcode
and KL_SLOT/KL_EN, never from software-set hazard bits.

Opcodes
-------

=========== ====== ========= ======================================================
Opcode      Code   Engine    First release
=========== ====== ========= ======================================================
NOP         0x00   CTRL      yes (wait and signal only)
JOB_BEGIN   0x01   CTRL      yes
JOB_END     0x02   CTRL      yes
FENCE       0x03   CTRL      yes
DMA         0x10   DMA0..3   yes (3-D transfer, halo); gather and scatter later
MATMUL      0x20   ARRAY     yes (INT8)
CONV        0x21   ARRAY     yes (INT8)
DWCONV      0x22   ARRAY     yes (INT8)
VEC         0x30   VECTOR    later (issue path only: NO_ENGINE)
FTAB_LOAD   0x31   VECTOR    later (issue path only: NO_ENGINE)
SELECT      0x40   SELECT    later
IMP_CLEAR   0x41   SELECT    later
ATTN        0x50   ATTN      later
=========== ====== ========= ======================================================

Any other opcode is a descriptor error. A command for an engine that is not in
the RTL (SELECT, IMP_CLEAR, ATTN) completes in the command processor with
status NO_ENGINE and a descriptor fault. VEC and FTAB_LOAD are issued to the
vector unit, which completes them with NO_ENGINE and a descriptor fault
without executing them.

JOB_BEGIN: ``w2`` deadline in core cycles (0: none). The down-counter starts
when JOB_BEGIN issues; reaching zero before JOB_END retires raises the
deadline fault, which aborts the job.

JOB_END: ``w3:w2`` completion record address (16-byte aligned, bits 63:40
zero). JOB_END is a fence. It writes the 16-byte record: bytes 0..3 job id,
bytes 4..7 status (0 when every command completed with OK; otherwise the first
nonzero command status), bytes 8..15 the cycle count from JOB_BEGIN's issue to
JOB_END's issue; waits for the B response; retires; raises IRQ_STATUS.done if
IRQ_EN. A record write error is a CPL_WRITE fault.

FENCE: issues when every older command of the job has completed.

DMA
---

===== ======= ===================================================================
Word  Bits    Field
===== ======= ===================================================================
w2    1:0     CHAN: channel 0..3 (engine DMA0..DMA3)
w2    3:2     DIR: 0 memory to scratchpad, 1 scratchpad to memory, 2 scratchpad
              to scratchpad
w2    4       GATHER (reserved in the first release)
w2    5       SCATTER (reserved in the first release)
w2    15:8    PAD_BYTE: value of halo bytes
w2    23:16   MAX_LEN: maximum AXI burst length minus one (0..255); bursts are
              also limited to the configuration's ``MAX_BURST_BEATS``
w4:w3         MEM address (40 bits); for DIR 2 the source scratchpad byte address
w5            SPAD byte address (destination for DIR 0 and 2, source for DIR 1)
w6    15:0    ROW_BYTES: contiguous bytes per row, 1..65535
w6    31:16   ROWS: rows per plane, 1..65535
w7    15:0    PLANES: 1..65535
w8            MEM row stride, bytes
w9            MEM plane stride, bytes
w10           SPAD row stride, bytes
w11           SPAD plane stride, bytes
w12   15:0    PAD_TOP rows; 31:16 PAD_BOTTOM rows (DIR 0 only)
w13   15:0    PAD_LEFT bytes; 31:16 PAD_RIGHT bytes (DIR 0 only)
===== ======= ===================================================================

The transfer moves, for each plane ``z`` and row ``y``, ``ROW_BYTES`` bytes
from ``src + z*src_plane_stride + y*src_row_stride`` to ``dst +
z*dst_plane_stride + y*dst_row_stride``. With halo padding (DIR 0), each
destination plane is ``PAD_TOP + ROWS + PAD_BOTTOM`` rows of ``PAD_LEFT +
ROW_BYTES + PAD_RIGHT`` bytes: the destination address ``SPAD`` is the first
byte of the top-left pad, the data of row ``y`` lands at ``SPAD +
z*spad_plane_stride + (PAD_TOP + y)*spad_row_stride + PAD_LEFT``, and every
pad byte is written with PAD_BYTE without a memory read. Any byte alignment
of every address and length is legal on both sides. Memory bursts never cross
a 4 KiB boundary and never exceed ``min(MAX_LEN + 1, MAX_BURST_BEATS)`` beats.
Scratchpad addresses wrap modulo the scratchpad size.

Burst split rule (the same for reads and writes): each row of the memory side
is split on its own (a burst never spans two rows). A row's first burst starts
at the row's first byte address rounded down to a beat (``AXI_DATA_W/8``
bytes); every burst ends at the first of: the end of the row,
``min(MAX_LEN + 1, MAX_BURST_BEATS)`` beats, or a 4 KiB boundary; the next
burst starts at the next beat. AxADDR is the burst's beat-aligned start
address. ``MAX_BURST_BEATS`` is a parameter of ``nh_npu_top``, the
configuration's burst cap: 256 in macrocell (where the 4 KiB boundary, 128
beats of 32 bytes, is the tighter limit) and 16 in smallcell (128 bytes).
A ``MAX_LEN`` at or above ``MAX_BURST_BEATS - 1`` therefore limits bursts to
``MAX_BURST_BEATS`` beats; it is not an error. The rule applies to DIR 2 too,
where the source scratchpad side takes the place of the memory side.

Status: OK, or SLVERR, DECERR or TIMEOUT of the first failing burst in
descriptor order; a failed read burst writes none of its data, and the fault
event's info field is the failing burst's AxADDR. Bursts after a failing one
may or may not have been issued and written.

ARRAY: MATMUL, CONV, DWCONV
---------------------------

==== ======= ===================================================================
Word Bits    Field
==== ======= ===================================================================
w2   0       A_SIGNED: A elements are int8 (else uint8)
w2   1       B_SIGNED
w2   2       B_KMAJOR: B stored [K][N] (else [N][K], K contiguous)
w2   3       A_KMAJOR: A stored [K][M] (MATMUL only; else [M][K])
w2   5:4     OUT_FMT: 0 INT8 (requantized), 1 INT32, 2 BF16 (later)
w2   6       BIAS_EN
w2   7       CLIP_EN (INT8 output)
w2   11:8    IN_FMT: 0 INT8; 1 BF16 (later); 2 INT4, 3 FP8 E4M3, 4 FP8 E5M2
             reserved for the next release
w2   12      SPARSE: 2:4 structured sparsity, reserved for the next release
w2   13      OUT_SIGNED: INT8 output is int8 (else uint8)
w2   23:16   A_ZP: zero point of A (per tensor), in A's signedness
w2   31:24   OUT_ZP: output zero point, in the output's signedness
w3   7:0     CLIP_LO, 15:8 CLIP_HI: clip bounds in the output's signedness
w3   31:16   C_PITCH (CONV, DWCONV): bytes per input pixel, a multiple of 8, at
             least C
w4           A address (scratchpad byte address)
w5           B address
w6           C (output) address
w7           P address: per-channel parameter records
w8           A stride: MATMUL bytes between rows of A; CONV/DWCONV bytes between
             input rows (the padded row pitch)
w9           B stride: bytes between rows of B as stored
w10          C stride: bytes between output rows (output pixels)
w11  15:0    M (MATMUL); 31:16 N (output channels; DWCONV: channels)
w12  15:0    K (MATMUL) or C (CONV/DWCONV input channels); 31:16 BATCH (CONV/DWCONV)
w13          KH 3:0, KW 7:4, stride SH 11:8, SW 15:12, dilation DH 19:16, DW 23:20
             (each 1..15; 0 is a descriptor error for CONV/DWCONV)
w14  15:0    OH; 31:16 OW (CONV/DWCONV output height and width)
w15          image stride (CONV/DWCONV): bytes between input images
==== ======= ===================================================================

Alignment: A, B, C and P addresses and the A, B, C and image strides are
multiples of 8 bytes, and C_PITCH is a multiple of 8 (a descriptor error
otherwise). Edge tiles of any M, N and K are masked in the array, never padded
in memory. Unused fields of an opcode are ignored.

Operand definitions (``a(m,k)``, ``b(k,n)``, unsigned or signed per flag):

* MATMUL: ``a(m,k) = A[m*A_stride + k]`` (A_KMAJOR: ``A[k*A_stride + m]``),
  ``b(k,n) = B[n*B_stride + k]`` (B_KMAJOR: ``B[k*B_stride + n]``); ``m < M``,
  ``n < N``, ``k < K``.
* CONV over NHWC input already padded by the DMA: output pixel ``m`` is
  ``(img, oy, ox)`` in row-major order over ``BATCH x OH x OW``; ``k`` is
  ``(ky, kx, c)`` in row-major order over ``KH x KW x C``; ``a(m,k) =
  A[img*image_stride + (oy*SH + ky*DH)*A_stride + (ox*SW + kx*DW)*C_PITCH +
  c]``; weights are ``b(k,n) = B[n*B_stride + (ky*KW + kx)*C_PITCH + c]`` or,
  B_KMAJOR, ``B[((ky*KW + kx)*C_PITCH + c)*B_stride + n]``.
* DWCONV: output channel ``n`` uses input channel ``n`` only (N = C);
  ``acc(m,n) = sum over (ky,kx) of a(m,(ky,kx,n)) * w(ky,kx,n)`` with the
  input as CONV and ``w(ky,kx,n) = B[(ky*KW + kx)*B_stride + n]``.
* Output row ``m`` is at ``C + m*C_stride``; element ``n`` at ``+ n`` (INT8)
  or ``+ 4n`` (INT32, little endian).

Parameter record of output channel ``n`` at ``P + 16n``: bytes 0..3 bias
(int32), 4..7 multiplier (int32, Q31), byte 8 shift (0..31 in normal use;
every byte 0..255 is defined by the formula below), byte 9 B zero
point ``zb(n)`` in B's signedness, bytes 10..15 zero. The record is read for
every ARRAY command (B zero points are always applied).

Numerics
--------

* Accumulation: ``acc(m,n) = sum over k of (a(m,k) - A_ZP) * (b(k,n) -
  zb(n))`` with each difference a 9-bit signed value, exactly, modulo 2^32
  (two's-complement wrap). This equals ONNX MatMulInteger and ConvInteger.
* Bias: ``v = acc + bias(n)`` modulo 2^32 when BIAS_EN, else ``v = acc``.
* INT32 output: ``v`` is stored.
* INT8 output: ``p = v * mult(n)`` as an exact 64-bit signed product;
  ``s = 31 + shift(n)`` for any shift byte; ``q = (p + 2^(s-1)) >> s``
  (arithmetic shift: round to nearest, ties toward positive infinity; the
  formula is evaluated exactly for every shift byte); ``r = q + OUT_ZP`` (OUT_ZP in the
  output's signedness); saturate ``r`` to [-128, 127] (OUT_SIGNED) or
  [0, 255]; if CLIP_EN, ``r = min(max(r, CLIP_LO), CLIP_HI)`` with the bounds in
  the output's signedness; store the low byte.

Statuses
--------

``NH_ST_*``: OK 0, DESC_ERR 1, NO_ENGINE 2, AXI_SLVERR 3, AXI_DECERR 4,
AXI_TIMEOUT 5, POISON 6, ABORTED 7. A command that ends with a nonzero status
raises the matching fault event; the fault's severity decides whether the job
aborts (default: every error aborts; a corrected single-bit error only logs).
