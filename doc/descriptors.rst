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
(anything other than a JOB_BEGIN that passes its static check, at a job
boundary) are descriptor errors; they take no semaphore.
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
              decrements it. The signalling command must be older or among
              the 15 descriptors after it in its ring, else the command ends
              with DESC_ERR once the command queue is full and nothing can
              issue (:doc:`units/cmdproc`, "Semaphores"). A descriptor
              outside a job, or with an error that the command processor
              finds before issue, does not wait: it completes at once with
              its error status
w0   24:21    SIG_SEM: semaphore to signal
w0   25       SIG_EN: increment SIG_SEM when the command completes
w0   26       IRQ_EN (JOB_END): raise IRQ_STATUS.done when the job retires
w0   27       FENCE: issue only when every older command of the job has completed
w1   3:0      KL_SLOT: keep-list slot (read by gather, scatter, matmul,
              convolution, attention; written by select)
w1   4        KL_EN: the command names KL_SLOT
w1   5        KL_TOKENS: a reader takes the slot's token keep list (count and
              indices)
w1   6        KL_HEADS: a reader takes the slot's head keep mask
w1   7        OUT_F8 (MATMUL, CONV, DWCONV, VEC): the command's OUT_FMT selects
              an FP8 output format (section "FP8 outputs")
==== ======== ====================================================================

Header bits 31:28 and ``w1`` bits 31:8 are reserved for every opcode, and
``w1`` bit 7 (OUT_F8) for every opcode but MATMUL, CONV, DWCONV and VEC:
nonzero is a descriptor error (DESC_ERR), found by the command processor
before issue. KL_TOKENS or KL_HEADS without KL_EN, or on an opcode that does
not read a slot, is a descriptor error of the engine that receives the
command. CTRL opcodes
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
every older reader and writer; a SELECT after every older ATTN and an ATTN
after every older SELECT-class command (importance tables); a VEC after every older FTAB_LOAD; an ATTN after every older
command of the engines it reserves (ARRAY, VECTOR and the DMA channels
K_CHAN and V_CHAN), and every younger command of those engines after the
ATTN. It derives these from the opcode, the ATTN channel fields and
KL_SLOT/KL_EN, never from software-set hazard bits.

Opcodes
-------

=========== ====== ========= ======================================================
Opcode      Code   Engine    Function
=========== ====== ========= ======================================================
NOP         0x00   CTRL      wait and signal only
JOB_BEGIN   0x01   CTRL      job start, deadline
JOB_END     0x02   CTRL      fence, completion record
FENCE       0x03   CTRL      wait for every older command
DMA         0x10   DMA0..3   3-D transfer, halo, gather, scatter, head mask
MATMUL      0x20   ARRAY     INT8, INT4 weights, BF16 or FP8, keep list, head mask
CONV        0x21   ARRAY     INT8, INT4 weights, BF16 or FP8, keep list
DWCONV      0x22   ARRAY     INT8, INT4 weights, BF16 or FP8, keep list
VEC         0x30   VECTOR    standalone vector operation (vector unit page)
FTAB_LOAD   0x31   VECTOR    function table load (vector unit page)
SELECT      0x40   SELECT    top-k or probability-mass select into a keep-list slot
IMP_CLEAR   0x41   SELECT    clear the importance tables, set counts and warm-up
IMP_STORE   0x42   SELECT    write the table image to the scratchpad
IMP_LOAD    0x43   SELECT    load the table image from the scratchpad
IMP_ADD     0x44   SELECT    add an FP32 vector of the scratchpad into a table
ATTN        0x50   ATTN      attention layer step (attention sequencer page)
=========== ====== ========= ======================================================

Any other opcode is a descriptor error. A command for an engine that is not in
the RTL of a configuration (``ENG_PRESENT`` of the command processor)
completes in the command processor with status NO_ENGINE and a descriptor
fault.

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

Keep-list slots
---------------

Sixteen keep-list slots live in the scratchpad: slot ``s`` starts at byte
address ``KL_BASE + (s << KL_SHIFT)`` (registers KL_BASE and KL_SHIFT,
:doc:`registers`); software sizes them (``8 + 2 * MAX_TOKENS`` bytes hold
any list) and keeps other data out of them. A slot holds:

====== ==============================================================
Bytes  Field
====== ==============================================================
0..1   COUNT: kept entries, u16
2..3   HEAD_MASK: bit ``h`` set when head ``h`` is kept
4..7   zero
8..    COUNT u16 indices, strictly ascending, little endian
====== ==============================================================

SELECT writes a slot whole (header and list; bytes past the list are not
written). A token SELECT writes the token keep list and, as HEAD_MASK, the
head not-pruned bits of the importance tables at that time; a head SELECT
writes the kept head indices as the list and the new head not-pruned bits as
HEAD_MASK. So one slot carries both the tokens and the heads of a layer.
Software may also write a slot itself (a DMA or the host); the readers check
it: indices not strictly ascending, or COUNT above the reader's bound, are a
descriptor error of the reader.

A reader names the slot with ``KL_EN`` and says what it takes with
``KL_TOKENS`` and ``KL_HEADS``. The command processor orders every reader
of slot ``s`` after every older writer of ``s`` and every writer after every
older reader and writer (implicit hazards), so a SELECT followed by a gather
of the same slot needs no semaphore. A poisoned slot word read by an engine
fails its command with POISON.

DMA
---

===== ======= ===================================================================
Word  Bits    Field
===== ======= ===================================================================
w2    1:0     CHAN: channel 0..3 (engine DMA0..DMA3)
w2    3:2     DIR: 0 memory to scratchpad, 1 scratchpad to memory, 2 scratchpad
              to scratchpad
w2    4       GATHER: DIR 0 rows from the token keep list (below)
w2    5       SCATTER: DIR 1 rows to the token keep list's positions
w2    6       WINDOW: GATHER or SCATTER moves only the window of ``w14`` (below)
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
w14   15:0    FIRST: first keep-list entry moved (WINDOW only)
w14   31:16   NUM: keep-list entries moved at most, 1..65535 (WINDOW only)
===== ======= ===================================================================

``w2`` bits 7 and 31:24, ``w4`` bits 31:8, ``w7`` bits 31:16 and ``w15``
are reserved (nonzero is a descriptor error); ``w14`` must be zero without
WINDOW.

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

Gather (GATHER, DIR 0, with KL_EN and KL_TOKENS): the slot's COUNT ``n``
and indices ``i_0 < i_1 < ... < i_{n-1}`` replace the row loop. For each
plane ``z`` and list entry ``j``, ``ROW_BYTES`` bytes move from ``MEM +
z*mem_plane_stride + i_j*mem_row_stride`` to ``SPAD +
z*spad_plane_stride + j*spad_row_stride``: the rows are packed densely in
list order. ``ROWS`` is the row count of the memory tensor: an index at or
above ``ROWS`` is a descriptor error, found before any burst of that row is
issued (rows before it may have been moved). ``COUNT = 0`` moves nothing and
completes OK. Scatter (SCATTER, DIR 1, with KL_EN and KL_TOKENS) is the
matching write: dense scratchpad row ``j`` of plane ``z`` goes to ``MEM +
z*mem_plane_stride + i_j*mem_row_stride``. Halo fields must be zero with
GATHER (descriptor error otherwise); GATHER with DIR 1 or 2, SCATTER with DIR
0 or 2, GATHER and SCATTER together, or either without KL_EN and KL_TOKENS,
are descriptor errors. The burst split rule applies to each row as to a 3-D
row.

Window (WINDOW, with GATHER or SCATTER): only the keep-list entries ``j``
with ``FIRST <= j < min(FIRST + NUM, COUNT)`` move, and entry ``j`` goes to
dense scratchpad row ``j - FIRST``: for a gather, ``ROW_BYTES`` bytes move
from ``MEM + z*mem_plane_stride + i_j*mem_row_stride`` to ``SPAD +
z*spad_plane_stride + (j - FIRST)*spad_row_stride`` (a scatter the reverse).
``FIRST >= COUNT`` moves nothing and completes OK. The index checks (below
``ROWS``, strictly ascending) apply to the moved entries: ascending order
is checked between consecutive moved entries and, with ``FIRST > 0``,
between list entry ``FIRST - 1`` and the window's first entry, which must
be strictly greater (so consecutive windows of one list find a descent or
repetition at their boundary as well). A first entry not above entry
``FIRST - 1`` is a descriptor error exactly as a non-ascending pair inside
the window (status DESC_ERR, the same fault event and info field); it is
found before any burst of the window's first row, so nothing of the
window is transferred. Entry ``FIRST - 1`` moves nothing; an index taken
from a poisoned word there fails the first row with POISON. The entries
before ``FIRST - 1`` (before ``FIRST`` when ``FIRST`` is 0) are not read
(entry ``j`` of the slot is at byte ``8 + 2j``). ``COUNT`` above ``ROWS``
is still a descriptor error, checked on the header before the window. A
head mask combines with a window as with a plain gather or scatter (the
window's rows in every kept plane). WINDOW without GATHER or SCATTER, or
with ``NUM = 0``, is a descriptor error.

Head mask (KL_EN and KL_HEADS, any direction, with or without gather or
scatter): the planes are heads. Plane ``z`` is skipped, neither read nor
written on either side, when bit ``z`` of the slot's HEAD_MASK is clear;
kept planes keep their addresses (nothing is packed across planes). PLANES
above 16 with KL_HEADS is a descriptor error.

The keep list is read by the channel from the scratchpad ahead of the bursts;
a poisoned slot word fails the descriptor with POISON before any burst of the
rows it names.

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
w2   5:4     OUT_FMT: 0 INT8, 1 INT32, 2 BF16, 3 FP32; with OUT_F8 (``w1``
             bit 7): 0 FP8 E4M3, 1 FP8 E5M2, 2 and 3 descriptor error
             (section "FP8 outputs")
w2   6       BIAS_EN
w2   7       CLIP_EN (INT8 output)
w2   11:8    IN_FMT: 0 INT8; 1 BF16; 2 INT4 weights (INT8 A, INT4 B,
             section "INT4 weights"); 3 FP8 E4M3, 4 FP8 E5M2 (A and B,
             section "FP8 inputs"); 5..15 descriptor error
w2   12      SPARSE: 2:4 structured sparsity, reserved for the next release
w2   13      OUT_SIGNED: INT8 output is int8 (else uint8)
w2   14      HM_N (MATMUL with KL_HEADS): skip the output columns of pruned
             heads
w2   15      HM_K (MATMUL with KL_HEADS): skip the K ranges of pruned heads
w2   23:16   A_ZP: zero point of A (per tensor), in A's signedness
w2   31:24   OUT_ZP: output zero point, in the output's signedness
w3   7:0     CLIP_LO, 15:8 CLIP_HI: clip bounds in the output's signedness
w3   31:16   C_PITCH (CONV, DWCONV): bytes per input pixel, a multiple of 8, at
             least C elements (C*size bytes)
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
w13          CONV/DWCONV: KH 3:0, KW 7:4, stride SH 11:8, SW 15:12, dilation DH
             19:16, DW 23:20 (each 1..15; 0 is a descriptor error), 31:24
             reserved; MATMUL: the mode word (below)
w14  15:0    OH; 31:16 OW (CONV/DWCONV output height and width);
             MATMUL: 15:0 HEAD_N (output columns per head), 31:16 HEAD_K
             (K per head), used with HM_N and HM_K
w15          image stride (CONV/DWCONV): bytes between input images
==== ======= ===================================================================

Alignment: A, B, C and P addresses and the A, B, C and image strides are
multiples of 8 bytes, and C_PITCH is a multiple of 8 (a descriptor error
otherwise). Edge tiles of any M, N and K are masked in the array, never padded
in memory. Unused fields of an opcode are ignored.

Element size: one byte for INT8 and FP8, two bytes (little endian) for
BF16, half a byte for an INT4 weight (section "INT4 weights" below); every
address formula below counts elements, so a BF16 operand's byte offset is
twice the element offset (``C_PITCH``, the strides and the image stride stay
in bytes). BF16 and FP8 operands have no zero points: A_ZP, the records' B
zero points, A_SIGNED and B_SIGNED must be zero (descriptor error otherwise). A
nonzero B zero point is found when the operand sequencer reads the records
of a column block, before that block is computed: the command completes
with DESC_ERR (the DESC event's info is check bit 4), the output columns of
the earlier column blocks are written and those of that block and of the
later blocks are not. The records of pruned heads (HM_N) and of a command
without output rows are not read and so not checked.

Keep list (KL_EN and KL_TOKENS, any ARRAY opcode): the command's output row
count (MATMUL: M; CONV and DWCONV: ``BATCH*OH*OW``) is replaced by the slot's
COUNT, read by the operand sequencer when the command starts; the rows were
compacted by a gather, so row ``m < COUNT`` is computed exactly as row ``m``
of the descriptor. COUNT = 0 writes nothing and completes OK. A COUNT above
the descriptor's row count is a descriptor error.

Head mask (MATMUL with KL_EN and KL_HEADS): with HM_N, output columns
``[h*HEAD_N, (h+1)*HEAD_N)`` of a pruned head ``h`` (HEAD_MASK bit clear)
are neither computed nor written, and their B rows and parameter records are
not read; HEAD_N must be a nonzero multiple of ``ARRAY_COLS``. Only heads
with output columns (``h*HEAD_N < N``) take part: a HEAD_MASK bit of a head
without columns is ignored. With HM_N and no kept head that has columns the
command completes OK, writes nothing and reads no B row, zero point or
parameter record. With HM_K, the terms ``k`` in ``[h*HEAD_K, (h+1)*HEAD_K)``
of a pruned head are left out of every sum (their A and B elements are not
read); HEAD_K must be a nonzero multiple of 8. Heads at or above 16 are
kept. KL_HEADS without HM_N or HM_K
(except on a GROUPED MATMUL, below), or HM_N or HM_K without KL_HEADS, is a
descriptor error.

Operand definitions (``a(m,k)``, ``b(k,n)``, unsigned or signed per flag):

* MATMUL: ``a(m,k) = A[m*A_stride + k]`` (A_KMAJOR: ``A[k*A_stride + m]``),
  ``b(k,n) = B[n*B_stride + k]`` (B_KMAJOR: ``B[k*B_stride + n]``); ``m < M``,
  ``n < N``, ``k < K``.
* CONV over NHWC input already padded by the DMA: output pixel ``m`` is
  ``(img, oy, ox)`` in row-major order over ``BATCH x OH x OW``; ``k`` is
  ``(ky, kx, c)`` in row-major order over ``KH x KW x C``; ``a(m,k) =
  A[img*image_stride + (oy*SH + ky*DH)*A_stride + (ox*SW + kx*DW)*C_PITCH +
  c]``; weights are ``b(k,n) = B[n*B_stride + (ky*KW + kx)*C_PITCH + c]`` or,
  B_KMAJOR, ``B[((ky*KW + kx)*(C_PITCH/size) + c)*B_stride + n]`` (the
  pixel pitch in elements, ``size`` the element size in bytes).
* DWCONV: output channel ``n`` uses input channel ``n`` only (N = C);
  ``acc(m,n) = sum over (ky,kx) of a(m,(ky,kx,n)) * w(ky,kx,n)`` with the
  input as CONV and ``w(ky,kx,n) = B[(ky*KW + kx)*B_stride + n]``.
* Output row ``m`` is at ``C + m*C_stride``; element ``n`` at ``+ n`` (INT8)
  or ``+ 4n`` (INT32, little endian).

MATMUL mode word (w13; all zero gives the plain MATMUL above):

==== ======= ===================================================================
Word Bits    Field
==== ======= ===================================================================
w13  0       GROUPED: output column ``n`` sums only the k-steps of its group
w13  2:1     A_PLANE: 0 INT8 A bytes; 1 A is a high nibble plane (4-bit signed
             elements, weighed by 16); 2 A is a low nibble plane (4-bit
             unsigned elements); 3 reserved (descriptor error)
w13  3       C_TRANS: transposed output
w13  4       A_GKMAJOR (GROUPED only): A is K-major per group
w13  5       B_GSTRIDE (GROUPED only): group ``n`` of B starts ``n*B_stride``
w13  6       ACC_C (GROUPED only): the drain adds an INT32 partial to ``acc``
w13  7       FP_PATH: INT8 and INT32 outputs take the floating-point output path
w13  8       IMP_HEAD: column sums of ``|v|`` as head scores
w13  15:9    reserved (zero; descriptor error otherwise)
w13  31:16   GROUP_K: k-steps per group, 1..65535 (GROUPED only)
w14  15:0    GROUP_SKIP (GROUPED): group ``n < 16`` with bit ``n`` set is skipped
w14  31:16   A_GSTRIDE (GROUPED): bytes between the groups of a K-major A
             (zero without A_GKMAJOR)
w14  7:0     IMP_HIDX (IMP_HEAD without GROUPED): the head of every column's
             sum; bits 31:8 zero
w15          ACC (ACC_C): scratchpad byte address of the INT32 partial
w3   31:16   ACC_STRIDE (ACC_C): bytes between the partial's rows (C_TRANS:
             columns)
==== ======= ===================================================================

With GROUPED, word 14 holds GROUP_SKIP and A_GSTRIDE instead of HEAD_N and
HEAD_K (HM_N and HM_K are errors there), and so does IMP_HIDX with IMP_HEAD
without GROUPED; word 15 and word 3 bits 31:16 have no other use in a
MATMUL.

* GROUPED: ``acc(m,n) = sum over k in [n*GROUP_K, (n+1)*GROUP_K) of
  (a(m,k) - A_ZP) * (B[k] - zb(n))``: B is one vector of ``N*GROUP_K``
  elements at ``B`` (B_KMAJOR and the B stride are ignored) and ``a(m,k)``
  is row-major (``A[m*A_stride + k]``, the group's elements contiguous in
  the row). K must equal ``N*GROUP_K``. Descriptor errors: GROUP_K zero,
  A_KMAJOR, IN_FMT BF16, FP8 or INT4, HM_N or HM_K set, or K different from
  ``N*GROUP_K``; a nonzero GROUP_K without GROUPED. With KL_EN and
  KL_HEADS (no HM_N or HM_K), the slot's HEAD_MASK holds one head per output
  column: the group of a pruned head ``n`` (bit ``n`` clear, ``n < 16``;
  columns at or above 16 are kept) is not run and its output column is not
  written. With KL_TOKENS, M is replaced by the slot's COUNT as for any
  MATMUL. The array runs it in the grouped mode of DWCONV (one column active
  per k-step), ``ARRAY_ROWS`` MACs per cycle at most.
* A_PLANE 1 or 2: element ``k`` of row ``m`` is bits 3:0 (even ``k``) or
  7:4 (odd ``k``) of byte ``A + m*A_stride + (k >> 1)``; the 9-bit operand
  ``a(m,k)`` is 16 times the signed nibble (plane 1: the high nibble at its
  weight in an INT8 key, -128 to 112) or the unsigned nibble (plane 2), so
  the sums of the two planes of one INT8 key add up to its INT8 sum; K counts
  elements (``ceil(K/2)`` bytes per row). A_ZP must be zero, A_KMAJOR clear
  and IN_FMT INT8 (descriptor error otherwise); A_SIGNED is ignored (the
  plane gives the signedness). Allowed with or without GROUPED.
* C_TRANS: output element ``(m, n)`` is stored at ``C + n*C_stride +
  m*size`` instead of ``C + m*C_stride + n*size``, for every OUT_FMT
  (C_stride: bytes between output columns, a multiple of 8 as before).
* A_GKMAJOR: ``a(m, n*GROUP_K + j) = A[j*A_stride + n*A_GSTRIDE + m]``
  (group ``n`` of A is K-major, its row vectors ``A_GSTRIDE`` bytes after
  those of group ``n-1``; the PV of single-query attention reads the V
  chunk ``[token][head][dim]`` this way, rows = dimensions). A_GSTRIDE is
  a multiple of 8 (an alignment error otherwise, as for the other strides)
  and zero without A_GKMAJOR; A_PLANE nonzero with A_GKMAJOR is a
  descriptor error.
* B_GSTRIDE: ``b(n*GROUP_K + j, n) = B[n*B_stride + j]`` (clear: ``B[k]``).
* GROUP_SKIP: the group of a column ``n < 16`` with its bit set is not run
  and its output column is not written, as for a pruned head of KL_HEADS
  (both apply).
* ACC_C: ``acc'(m, n) = wrap32(acc(m, n) + partial)`` with the INT32
  partial at ``ACC + m*ACC_STRIDE + 4n`` (C_TRANS: ``ACC + n*ACC_STRIDE +
  4m``), before the bias and the output path. ACC and ACC_STRIDE are
  multiples of 8 (alignment error otherwise). The drain's partial reads of
  a tile are ordered after the stores of every earlier tile of the unit, so
  a chain of MATMULs may store and reread one partial in place.
* FP_PATH (any MATMUL): an INT8 or INT32 output takes the floating-point
  output path (record bytes 4..7 an FP32 scale) instead of the integer path.
* IMP_HEAD: the vector unit sums ``|v|`` (the FP32 ``v`` of the
  floating-point output path) of each column not skipped, over the rows in
  ascending order, each add ``fl`` from ``+0``, and sends the column's sum
  as the score of head ``n`` once its last row tile has drained. Without
  GROUPED (the PV of many-query attention, where the columns are the
  dimensions of one head) every column's sum, over the rows of its column
  block, is sent as an update of head IMP_HIDX, columns in ascending
  order. Word 14 bits 31:8 must then be zero and HM_N, HM_K and IN_FMT INT4
  are descriptor errors (an INT4 tile drains as two tiles of alternating
  column blocks). A head index at or above ``MAX_HEADS`` is not sent, in
  both forms. The command completes after its last head update has been
  accepted.

A_GKMAJOR, B_GSTRIDE and ACC_C without GROUPED are descriptor errors. ACC_C
needs INT8 input, which GROUPED requires already. The
operand sequencer implements A_GKMAJOR, B_GSTRIDE and GROUP_SKIP and passes
ACC_C, FP_PATH and IMP_HEAD to the vector unit in the tile information
(:doc:`interfaces`, "Compute path").

The checks of these fields are those of the operand sequencer page
(check bits 1, 8, 10 and 11 of the descriptor fault's info field).

Parameter record of output channel ``n`` at ``P + 16n``: bytes 0..3 bias
(int32), 4..7 multiplier (int32, Q31), byte 8 shift (0..31 in normal use;
every byte 0..255 is defined by the formula below), byte 9 B zero
point ``zb(n)`` in B's signedness (IN_FMT INT4: bits 3:0 of byte 9 are a
4-bit zero point in B's signedness, bits 7:4 are ignored), bytes 10..15
zero. The record is read for every ARRAY command (B zero points are always
applied).

INT4 weights
------------

IN_FMT = 2 (``NH_FMT_INT4``): A is INT8 exactly as for IN_FMT INT8 (A_SIGNED,
A_ZP, both A layouts); B holds 4-bit weights, two per byte.

* Packing: two adjacent output channels share a byte. Channel ``2p`` is in
  bits 3:0 and channel ``2p+1`` in bits 7:4 of the byte that the INT8
  formula of the mode gives for channel ``p``: the INT4 weight tensor of
  ``N`` output channels is stored as an INT8 tensor of ``ceil(N/2)``
  packed channels. With N odd, bits 7:4 of the last packed channel's bytes
  are ignored.
* Sign: B_SIGNED set, each nibble is a two's-complement int4 (-8..7);
  clear, an unsigned uint4 (0..15). The zero point ``zb(n)`` is bits 3:0 of
  record byte 9, in the same signedness (bits 7:4 ignored).
* Operands (``nib(x, h)`` is bits ``4h+3 .. 4h`` of byte x):

  * MATMUL: ``b(k,n) = nib(B[(n>>1)*B_stride + k], n&1)``; B_KMAJOR:
    ``nib(B[k*B_stride + (n>>1)], n&1)``. So a [N][K] weight matrix is
    ``ceil(N/2)`` rows of K bytes, byte k of row p holding channels 2p and
    2p+1 of k-step k, and a [K][N] one is K rows of ``ceil(N/2)`` bytes
    (consecutive channels of a row packed low nibble first).
  * CONV: ``b(k,n) = nib(B[(n>>1)*B_stride + (ky*KW + kx)*C_PITCH + c],
    n&1)`` or, B_KMAJOR, ``nib(B[((ky*KW + kx)*C_PITCH + c)*B_stride +
    (n>>1)], n&1)``.
  * DWCONV: ``w(ky,kx,n) = nib(B[(ky*KW + kx)*B_stride + (n>>1)], n&1)``.

* Accumulation: ``acc(m,n) = sum over k of (a(m,k) - A_ZP) * (b(k,n) -
  zb(n))`` modulo 2^32, with ``b(k,n) - zb(n)`` a 5-bit signed value
  (-15..15), exactly. This equals ONNX MatMulInteger and ConvInteger on the
  weights and zero points widened to int8 (B_SIGNED) or uint8 (element
  value unchanged). Bias, requantization, the floating-point output path
  (FP_PATH, BF16 and FP32 outputs), clip and every OUT_FMT are those of INT8
  inputs; the output tensor and the parameter records (one per output
  channel at ``P + 16n``) are laid out as for INT8.
* Modes: every MATMUL layout (A [M][K] or [K][M], B [N][K] or [K][N]),
  C_TRANS and FP_PATH, CONV (any stride, dilation, kernel, batch, either B
  layout), DWCONV, the keep list (KL_TOKENS) and both head masks. With
  HM_N, HEAD_N must be a nonzero multiple of ``2*ARRAY_COLS`` (a column
  block of INT4 weights is ``2*ARRAY_COLS`` channels; descriptor error
  otherwise). GROUPED (whose B is an activation vector, not weights) and
  A_PLANE are descriptor errors with INT4, and so are the fields that need
  GROUPED.
* Alignment: the B address and B stride are multiples of 8 as for INT8;
  ``C_PITCH`` and the A side are unchanged. Rates per mode are in the
  operand sequencer page ("INT4 weights").

FP8 inputs
----------

IN_FMT = 3 (``NH_FMT_FP8E4M3``) and IN_FMT = 4 (``NH_FMT_FP8E5M2``): A and B
are both 8-bit floating-point elements of the command's IN_FMT (the two
formats are not mixed in one command), in the OCP 8-bit floating-point
formats:

* E4M3: sign bit 7, exponent bits 6:3 (bias 7), mantissa bits 2:0; no
  infinities; ``S.1111.111`` (``0x7F`` and ``0xFF``) is NaN; the largest
  finite magnitude is 448; exponent field 0 holds the subnormals ``m *
  2^-9`` (``m`` = 1..7) and the zeros. This is ``ml_dtypes.float8_e4m3fn``.
* E5M2: sign bit 7, exponent bits 6:2 (bias 15), mantissa bits 1:0;
  exponent field 31 is infinity with mantissa 0 and NaN otherwise;
  exponent field 0 holds the subnormals ``m * 2^-16`` (``m`` = 1..3) and
  the zeros. This is ``ml_dtypes.float8_e5m2``.

Widening: every element is widened exactly to BF16 before the array. Every
finite E4M3 and E5M2 value, subnormals included, is a BF16 value, and a
widened subnormal is a BF16 normal number (the smallest, ``2^-16``, is far
above ``2^-126``), so the DAZ rule of the BF16 path does not touch it.
``+0`` and ``-0`` widen to BF16 ``+0`` and ``-0``; E5M2 infinities to BF16
infinities of their sign; every NaN of either format, of either sign, to
the canonical BF16 NaN ``0x7FC0``.

Numerics: from the widened operands on, the command is computed exactly as
the BF16 command on them ("Floating-point conventions", "BF16
accumulation", "Floating-point output path": exact product rounded to FP32,
partial sums ``E`` and ``O``, ``acc = fl(E + O)``, the FP32 bias and scale
of the parameter record, every OUT_FMT, FP_PATH). An FP8 command's output is
therefore bit for bit the output of the BF16 command with the same fields
whose A and B hold the widened elements at the same element positions (the
BF16 command's byte offsets are twice those of this section, its C_PITCH and
strides twice as large).

Storage: one byte per element. Every address formula of this section's
opcodes is the INT8 one (element size 1): ``a(m,k)`` and ``b(k,n)`` of
"Operand definitions" are bytes at the INT8 offsets, a K-contiguous row
holds eight elements per 64-bit word, a K-major side one byte per element
per line, a K-major CONV weight row is ``(ky*KW + kx)*C_PITCH + c``, and
``C_PITCH`` must be at least ``C`` bytes. The alignment rules are those of
INT8.

Checks, as for BF16 (check bit 4 of the operand sequencer's DESC event):
A_ZP, A_SIGNED or B_SIGNED nonzero, and K (MATMUL) or C (CONV, DWCONV)
above 32767 (the limit of BF16) are descriptor errors; a parameter record
with a nonzero B zero point (byte 9) fails the command at its column block
exactly as a BF16 command does (section "ARRAY: MATMUL, CONV, DWCONV",
element size paragraph). SPARSE stays reserved (descriptor error) and
IN_FMT 5..15 stay descriptor errors.

Modes: every opcode and layout of a BF16 command: MATMUL with either A and
either B layout, C_TRANS, FP_PATH and IMP_HEAD as BF16 allows them, CONV
(any stride, dilation, kernel, batch, either B layout), DWCONV, the keep
list (KL_TOKENS) and both head masks (HM_N, HM_K; HEAD_K counts elements).
What BF16 refuses FP8 refuses with the same check bit: GROUPED (and the
fields that need it: A_GKMAJOR, B_GSTRIDE, ACC_C, GROUP_SKIP) and a nonzero
A_PLANE are descriptor errors (check bit 10).

Output: OUT_FMT as for BF16 (INT8 and INT32 through the floating-point
output path, BF16, FP32, and with OUT_FMT and OUT_F8 the FP8 output formats
of section "FP8 outputs"). The checksum is not compared for tiles of FP8
inputs, as for every floating-point tile. Rates per mode are in the operand
sequencer page ("FP8"): those of BF16, with half the operand words (eight
elements per 64-bit word).

FP8 outputs
-----------

The output formats FP8 E4M3 and FP8 E5M2 are the formats of section "FP8
inputs" (OCP 8-bit floating point; E4M3: bias 7, no infinities, NaN only
``S.1111.111``, largest finite magnitude 448, smallest subnormal ``2^-9``;
E5M2: bias 15, infinities and NaNs as IEEE 754, largest finite magnitude
57344, smallest subnormal ``2^-16``). They are selected by OUT_F8 (header
``w1`` bit 7) together with OUT_FMT of the command:

======= ======= =========================================================
OUT_F8  OUT_FMT Output format
======= ======= =========================================================
0       0..3    INT8, INT32, BF16, FP32 (as without this section)
1       0       FP8 E4M3 (``NH_OUT_F8_E4M3``)
1       1       FP8 E5M2 (``NH_OUT_F8_E5M2``)
1       2, 3    reserved: descriptor error
======= ======= =========================================================

Commands: MATMUL, CONV and DWCONV (drain post-processing, every IN_FMT:
INT8, INT4 weights, BF16, FP8 E4M3 and E5M2) and VEC with the OPs listed
in "VECTOR commands" below. On any other opcode OUT_F8 is a reserved header
bit (a static descriptor error of the command processor, above); ATTN's own
OUT_FMT (its PV output) stays INT8 or BF16, and the sub-commands of an ATTN
never set OUT_F8.

Value: an FP8 output takes the floating-point output path whatever IN_FMT
(as BF16 output does): the stored byte is ``fp8(v)`` of the FP32 ``v`` of
"Floating-point output path" below (the same ``v`` that OUT_FMT FP32
stores and BF16 rounds), with ``fp8`` the conversion of "Floating-point
conventions" for the selected format. A VEC stores ``fp8(t)`` of its output
stage. With an FP8 output OUT_SIGNED, OUT_ZP, CLIP_EN, CLIP_LO and CLIP_HI
of an ARRAY command are ignored (as with BF16 output); FP_PATH is allowed
and changes nothing (the path is the floating-point one already);
BIAS_EN and the parameter record are those of the floating-point output
path; IMP_HEAD sums ``|v|`` as for every floating-point output.

Storage: one byte per element, exactly as INT8 output: output element
``n`` of row ``m`` at ``C + m*C_stride + n`` (C_TRANS: ``C + n*C_stride +
m``), VEC element ``(r, c)`` at ``C_ADDR + r*C_STRIDE + c`` (TRANSPOSE:
``C_ADDR + c*C_STRIDE + r``), with the alignment rules, the strides, the
column masks, the transposed stores and the rates of INT8 output. The
checksum compare depends on the input format only: it is made for INT8 and
INT4-weight inputs whatever OUT_FMT (their sums are INT32), and not for BF16
and FP8 inputs, with an FP8 output as with any other.

Descriptor errors: OUT_F8 with OUT_FMT 2 or 3 is a descriptor error of the
operand sequencer for MATMUL, CONV and DWCONV (check bit 6, OUT_FMT, of its
DESC event's info field; the command writes nothing) and of the vector unit
for VEC (its DESC event, "VECTOR commands"). Every other check is unchanged
by OUT_F8.

Numerics
--------

INT8 inputs with INT8 or INT32 output take the integer path:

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

Floating-point conventions (every FP32 and BF16 operation of the block):

* FP32 is IEEE 754 binary32; BF16 is its upper 16 bits. ``fl(x)`` rounds an
  exact result to FP32 with round to nearest, ties to even.
* Subnormals: an FP32 or BF16 input with a zero exponent field is taken as
  zero of its sign; a result whose magnitude after rounding is below
  ``2^-126`` is replaced by zero of the result's sign (flush to zero).
* Overflow rounds to infinity of the result's sign; infinities follow IEEE
  754 (``inf - inf`` and ``0 * inf`` are invalid).
* Every NaN result, including an invalid operation and any operation with a
  NaN input, is the canonical quiet NaN ``0x7FC00000`` (BF16 ``0x7FC0``).
* ``x + (-x)`` is ``+0``; ``(-0) + (-0)`` is ``-0``.
* FP32 to BF16: round to nearest even on bit 16, overflow to infinity, NaN to
  ``0x7FC0``. FP32 to INT8 or INT32: round to nearest, ties to even, then
  saturate to the range; NaN converts to 0. INT32 to FP32: ``fl``.
* FP32 to FP8 (``fp8``: E4M3 or E5M2, section "FP8 outputs"): the FP32 value
  ``x`` is rounded once, directly to the FP8 format (never through BF16),
  to nearest with ties to even, with the format's subnormals (no flush to
  zero):

  * ``+0`` and ``-0`` give ``0x00`` and ``0x80``; an FP32 input with a zero
    exponent field (a subnormal) is a zero of its sign here too (rounding
    it would also give that zero);
  * ``0 < |x| <= 2^-10`` (E4M3) or ``|x| <= 2^-17`` (E5M2), half the
    smallest subnormal, gives zero of the sign of ``x`` (exactly half rounds
    to even, that is to zero); above it the result is the nearest value of
    the format's subnormals and normals, ties to the even code (mantissa
    bit 0 clear);
  * saturation: a finite ``|x|`` whose rounded value would exceed the
    largest finite magnitude (448 for E4M3, 57344 for E5M2), and ``+-inf``,
    give the largest finite value of the sign of ``x``: E4M3 ``0x7E`` and
    ``0xFE``, E5M2 ``0x7B`` and ``0xFB`` (so E4M3 never yields its NaN
    codes from a number and E5M2 never an infinity);
  * every NaN gives ``0x7F`` in both formats (sign clear).

  The result is the byte of the format: sign bit 7, then the exponent and
  mantissa fields of section "FP8 inputs".

BF16 accumulation: the product of two BF16 values is formed exactly and
rounded to FP32 (``fl``: only overflow and flush to zero can change it). Each
output ``(m,n)`` keeps two FP32 partial sums, ``E`` over the even ``k`` and
``O`` over the odd ``k``, each starting at ``+0`` and updated in increasing
``k`` as ``E = fl(E + p(k))``; the drained sum is ``acc = fl(E + O)``.
Skipped terms (HM_K) leave their partial sum unchanged.

Floating-point output path: taken when IN_FMT is BF16 or FP8, OUT_FMT is
BF16 or FP32, OUT_F8 is set (an FP8 output format) or FP_PATH is set. The record's bytes 0..3 are the bias (INT32 for INT8 inputs,
FP32 for BF16 and FP8 inputs) and bytes 4..7 an FP32 scale; the shift byte
is ignored and the B zero point (byte 9) applies to INT8 inputs as on the
integer path.

* ``f = fl(wrap32(acc + bias))`` (INT8 inputs; ``bias`` is 0 without
  BIAS_EN) or ``f = fl(acc + bias)`` (BF16 and FP8 inputs with BIAS_EN;
  ``f = acc`` without);
* ``v = fl(f * scale)``;
* OUT_FMT FP32 stores ``v`` (4 bytes), BF16 stores ``bf16(v)`` (2 bytes),
  INT32 stores ``int32(v)``, INT8 takes ``r = int32(v) + OUT_ZP``, saturates
  it to the output range and clips it as the integer path does; FP8 E4M3 and
  FP8 E5M2 (OUT_F8) store ``fp8(v)`` (1 byte).

Output element sizes: INT8, FP8 E4M3 and FP8 E5M2 1 byte, BF16 2, INT32 and
FP32 4; output element ``n`` of row ``m`` is at ``C + m*C_stride + n*size``
(MATMUL with C_TRANS: ``C + n*C_stride + m*size``).

Statuses
--------

``NH_ST_*``: OK 0, DESC_ERR 1, NO_ENGINE 2, AXI_SLVERR 3, AXI_DECERR 4,
AXI_TIMEOUT 5, POISON 6, ABORTED 7, FTAB 8 (a function-table region used
by a VEC was never loaded). A command that ends with a nonzero status
raises the matching fault event; the fault's severity decides whether the job
aborts (default: every error aborts; a corrected single-bit error only logs).

VECTOR commands
---------------

VEC (opcode ``0x30``) runs one operation of the vector unit over a tensor of
``ROWS`` rows of ``COLS`` elements in the scratchpad: elementwise operations
of one or two operands, row reductions and the two normalizations. Element
``(r, c)`` of an operand X is at ``X_ADDR + r*X_STRIDE + c*size`` (``size``
= 1 for INT8 and the FP8 output formats, 2 for BF16, 4 for INT32 and FP32,
little endian).

==== ======= ===================================================================
Word Bits    Field
==== ======= ===================================================================
w2   7:0     OP: operation (table below)
w2   9:8     A_FMT: element format of A (``NH_VF_*``: 0 INT8, 1 INT32, 2 BF16,
             3 FP32, the codes of OUT_FMT)
w2   11:10   B_FMT: element format of B
w2   13:12   OUT_FMT: element format of the result C; with OUT_F8 (``w1`` bit
             7): 0 FP8 E4M3, 1 FP8 E5M2, 2 and 3 descriptor error (section
             "FP8 outputs")
w2   14      A_SIGNED: INT8 A is int8 (else uint8)
w2   15      B_SIGNED: INT8 B is int8 (else uint8)
w2   16      OUT_SIGNED: INT8 C is int8 (else uint8)
w2   18:17   B_MODE: 0 no B; 1 B is a tensor of the shape of A; 2 row
             broadcast: row 0 of B serves every row (B_STRIDE ignored);
             3 reserved
w2   19      PCOL (AFFINE): scale and bias per column from P
w2   20      CLIP_EN: clip the result (FP32 bounds; REQUANT: byte bounds)
w2   21      TRANSPOSE: element ``(r, c)`` of C is stored at ``C_ADDR +
             c*C_STRIDE + r*size``
w2   31:22   reserved
w3   15:0    ROWS, 1..65535
w3   31:16   COLS (row length), 1..65535
w4           A_ADDR (scratchpad byte address)
w5           A_STRIDE: bytes between rows of A
w6           B_ADDR
w7           B_STRIDE
w8           C_ADDR
w9           C_STRIDE: bytes between rows of C (TRANSPOSE: between its columns)
w10          P_ADDR: per-column records (AFFINE with PCOL, REQUANT, LAYERNORM)
w11          SCALE (FP32); LAYERNORM: INV_N, the FP32 value ``1 / COLS``
             rounded, programmed by software
w12          BIAS (FP32); LAYERNORM: EPS (FP32)
w13          CLIP_LO (FP32)
w14          CLIP_HI (FP32)
w15  7:0     OUT_ZP: INT8 output zero point, in the output's signedness
w15  15:8    QCLIP_LO, 23:16 QCLIP_HI: REQUANT byte clip bounds, in the
             output's signedness
w15  31:24   reserved
==== ======= ===================================================================

Operations (``x`` = element of A, ``y`` = element of B, both after input
conversion; ``t`` = FP32 result before the output stage):

=========== ===== =============================================================
OP          Code  Result
=========== ===== =============================================================
CVT         0x00  ``t = x`` (format conversion)
ADD         0x01  ``t = fl(x + y)``
MUL         0x02  ``t = fl(x * y)``
AFFINE      0x03  ``t = fl(fl(x * s) + b)``: ``s`` = SCALE, ``b`` = BIAS, or with
                  PCOL the FP32 pair of column ``c`` at ``P_ADDR + 8c`` (bytes
                  0..3 ``s``, 4..7 ``b``)
REQUANT     0x04  integer requantization of INT32 A to INT8 C with the ARRAY
                  parameter record of column ``c`` at ``P_ADDR + 16c``
EXP         0x08  ``t = exp(x)``
GELU        0x09  ``t = gelu(x)`` (tanh form, below)
SILU        0x0A  ``t = silu(x) = x * sigmoid(x)``
RECIP       0x0B  ``t = recip(x)``
RSQRT       0x0C  ``t = rsqrt(x)``
RMAX        0x10  one result per row: ``max`` over the row
RSUM        0x11  one result per row: the row sum
SOFTMAX     0x12  row softmax with maximum subtraction
LAYERNORM   0x13  row layer normalization with FP32 gamma and beta
ATT_P1..    0x20  reserved for the attention sequencer's sub-operations
ATT_IMP     ..23  (ATT_P1, ATT_FLAG, ATT_P2, ATT_IMP: attention sequencer
                  page, "VEC sub-operations"); a descriptor error until built
=========== ===== =============================================================

Descriptor errors (DESC_ERR, found before any access): an OP not listed, a
nonzero reserved field, ROWS or COLS zero, B_MODE 3, B_MODE 0 with ADD or MUL
or nonzero with any other OP, PCOL on any OP but AFFINE, REQUANT with A_FMT
other than INT32 or OUT_FMT other than INT8, an A, B, C or P address or an A,
B or C stride that is not a multiple of 8 (the strides of operands not used
are ignored), KL_TOKENS or KL_HEADS set (VEC reads no keep-list slot),
OUT_F8 with OUT_FMT 2 or 3, OUT_F8 on REQUANT (whose C is INT8) or on an
attention sub-operation (ATT_P1, ATT_FLAG, ATT_P2, ATT_IMP). The
DESC event carries the opcode in ``flt_info[7:0]`` and the queue slot in
``flt_info[11:8]``.

FP8 output (OUT_F8, section "FP8 outputs"): CVT, ADD, MUL, AFFINE, EXP,
GELU, SILU, RECIP, RSQRT, RMAX, RSUM, SOFTMAX and LAYERNORM, with every
A_FMT, B_FMT and B_MODE they allow and with TRANSPOSE; C has one-byte
elements (the addresses, strides and rates of INT8 C).

Input conversion (A and B): INT8 is its value in its signedness, converted to
FP32 exactly; INT32 is ``fl(value)``; BF16 is widened to FP32 (a zero
exponent field gives zero of its sign); FP32 is taken as it is (a zero
exponent field gives zero of its sign). REQUANT takes the INT32 value itself.

Output stage, every OP but REQUANT: with CLIP_EN, ``t1 = CLIP_LO if t <
CLIP_LO else t`` and then ``t = CLIP_HI if t1 > CLIP_HI else t1``, under the
FP32 order with ``-0 < +0``, a comparison with a NaN operand being false (a
NaN ``t`` stays NaN, a NaN bound never replaces ``t``, CLIP_LO above CLIP_HI
gives CLIP_HI); then OUT_FMT FP32 stores ``t``, BF16
``bf16(t)``, INT32 ``int32(t)``, INT8 ``r = int32(t) + OUT_ZP`` (an exact sum)
saturated to [-128, 127] (OUT_SIGNED) or [0, 255], FP8 E4M3 and E5M2
(OUT_F8) ``fp8(t)`` (OUT_ZP and OUT_SIGNED are ignored; the FP32 clip
applies before the conversion as for every format), with the conversions of
"Floating-point conventions".

REQUANT: ``v = wrap32(x + bias(c))``; then exactly the integer path's INT8
output of "Numerics" with ``mult(c)`` and ``shift(c)`` of the record,
OUT_ZP and OUT_SIGNED, and, with CLIP_EN, the clip bounds QCLIP_LO and
QCLIP_HI (the bias is always added; a record with bias 0 leaves ``x``).

Reductions: RMAX and RSUM write one element per row, column 0 of C (element
``r`` at ``C_ADDR + r*C_STRIDE``, or with TRANSPOSE at ``C_ADDR + r*size``),
after the output stage. SOFTMAX and LAYERNORM write a result of the shape of
A. Their definitions and orders are in "Vector numerics" below.

Overlap: C may be A itself (same address, stride and element size) for the
elementwise operations (OP below 0x10); otherwise the bytes written must not
overlap the bytes read, or the result is undefined (not an error).

Status and faults: OK; DESC_ERR with a DESC event; FTAB (``NH_ST_FTAB``)
when the operation needs a function-table region that is not loaded (table
below), found before any access, with an ``NH_FLT_FTAB`` event whose
``flt_info`` holds the missing regions as a mask in bits 3:0, the
descriptor's OP field in bits 15:8 and the queue slot in bits 19:16 (nothing
is read or written); POISON when a word read (A, B
or P) is poisoned: the event names its address, rows written before it stay
written, nothing is written after it. A VEC waits for every older FTAB_LOAD
(implicit hazard), so it sees the regions that they loaded.

Regions used: EXP: EXP2; SOFTMAX, GELU and SILU: EXP2 and RECIP; RECIP:
RECIP; RSQRT and LAYERNORM: RSQRT_E and RSQRT_O; every other OP: none.

Rates: the lanes take one vector of ``VEC_LANES`` elements per cycle; the
scratchpad port of the vector unit moves ``VEC_SP_LANES`` words per cycle,
reads and writes together, and one INT8 vector is ``VEC_SP_LANES`` words. A
vector whose reads and writes take ``w`` words in all therefore runs at
``VEC_SP_LANES / w`` vectors per cycle: RMAX and RSUM over INT8 A at one
vector per cycle (one result per row), INT8 A to INT8 C at one per two
cycles, FP32 A to FP32 C at one per eight. The row operations read A once
per pass (RMAX, RSUM: one pass; SOFTMAX and LAYERNORM: three); SILU and GELU
take two and three lane passes per vector (vector unit page).

ATTN
----

ATTN (opcode ``0x50``, issue class ATTN) runs one attention layer step: the
descriptor, the parameter record, the numerics, the work area and the
sub-command sequence are those of the attention sequencer page
(:doc:`units/attn`, sections "Descriptor", "Numerics", "Work area" and
"Single query (decode)"); the field positions are the ``NH_ATTN_*``
definitions. Summary of the body:

============ ====================================================================
Word         Fields (bits)
============ ====================================================================
w1           KL_SLOT, KL_EN, KL_TOKENS, KL_HEADS (keep-list slot read)
w2           0 MANY; 1 CAUSAL; 2 NIBBLE; 3 IMP_EN; 5:4 OUT_FMT (INT8 or BF16);
             6 OUT_SIGNED; 9:8 K_CHAN; 11:10 V_CHAN; 12 KV_STREAM (MANY
             only: K and V streamed through per-chunk buffers); 7 and 31:13
             reserved
w3           7:0 H; 15:8 D (16, 32, 64, 128); 31:16 T
w4           15:0 NQ; 31:16 Q_POS0
w5 / w6 / w7 Q, O (scratchpad, 8-byte aligned), O_STRIDE (multiple of 8)
w8 / w9 /    K, V, K_LO memory address bits 31:0; w11 bits 7:0, 15:8, 23:16
w10 / w11    their bits 39:32; w11 bits 31:24 reserved
w12          15:0 K_TSTRIDE; 31:16 V_TSTRIDE
w13 / w14    WORK (64-byte aligned), PARAM (8-byte aligned)
w15          reserved
============ ====================================================================

While an ATTN runs, the ARRAY and VECTOR engines and its two DMA channels
execute its sub-commands only: the command processor orders every command
of those engines around it (implicit hazards above). Its sub-commands are
ordinary DMA, MATMUL and VEC descriptors with the fields listed on the
attention sequencer page ("Extensions of other units", "VEC
sub-operations"); software never writes them. Status: OK, DESC_ERR (the
sequencer's checks, or the first failing sub-command's), FTAB, POISON, or
the status of a failing sub-command (a failing low-plane refetch also
raises ``NH_FLT_REFETCH``).

Function table
--------------

The function table holds ``NH_FTAB_REGIONS`` = 4 regions of 64 segments.
Each segment is one 64-bit word: bits 31:0 the FP32 coefficient ``c0``, bits
63:32 the FP32 coefficient ``c1``. Region ``g`` is table words ``64g`` to
``64g + 63``:

====== =========== ===================================================
Region Name        Function of the reduced argument ``u = 1 + F/2^23``
====== =========== ===================================================
0      EXP2        ``2^(u - 1)``
1      RECIP       ``1 / u``
2      RSQRT_E     ``1 / sqrt(u)``
3      RSQRT_O     ``1 / sqrt(2u)``
====== =========== ===================================================

FTAB_LOAD (opcode ``0x31``): ``w2`` bits 3:0 REGIONS, the mask of regions to
load, bits 31:4 reserved; ``w3`` the scratchpad byte address of the image.
REGIONS zero, a nonzero reserved bit, an address that is not a multiple of 8,
or KL_TOKENS or KL_HEADS set is a descriptor error (DESC event as for VEC;
nothing is loaded and no loaded bit changes). Image addresses wrap modulo the
scratchpad size. Status: OK, DESC_ERR or POISON. The image holds the
selected regions in increasing region order, 64 words each, packed: region
``g`` is loaded from image words ``64j`` to ``64j + 63`` where ``j`` is the
number of selected regions below ``g``. Each region has a loaded bit, clear
after reset. FTAB_LOAD clears the loaded bits of its regions when it starts
and sets each when the command completes OK. A poisoned image word fails the
command with POISON (event with its address) and leaves every region of the
command not loaded; an abort during the load leaves them not loaded too.
Loaded bits and contents persist across commands and jobs until reset or the
next load of the region. A region is "never loaded" when its loaded bit is
clear. Software's image is the generator's output (the function-table image
of ``sw/ftab``); any other contents are legal and are evaluated by the same
formulas.

Table lookup ``T_g(F)`` of region ``g`` for a 23-bit fraction ``F``: the
segment is ``i = F >> 17`` (the top six bits), ``tau = (F mod 2^17) / 2^17``
(exact in FP32), and ``T_g(F) = fl(c0_i + fl(c1_i * tau))``, two FP32
operations under the conventions above (the multiply first).

Vector numerics
---------------

Every FP32 operation below is one ``fl()`` under "Floating-point
conventions" (inputs with a zero exponent field are zero, results below
``2^-126`` flush to zero, NaN results are ``0x7FC00000``). ``scale2(y, k)``
is ``fl(y * 2^k)`` for an integer ``k`` (exact except for overflow to
infinity and flush to zero). ``x = (-1)^s * 2^E * (1 + F/2^23)`` denotes a
normal FP32 input with unbiased exponent ``E`` and fraction field ``F``.

``exp(x)``: NaN gives NaN, ``+inf`` gives ``+inf``, ``-inf`` gives ``+0``.
Otherwise ``t = fl(x * LOG2E)`` with ``LOG2E = 0x3FB8AA3B``; ``t >= 128``
gives ``+inf`` and ``t < -126`` gives ``+0``. Otherwise ``T =
floor(t * 2^23)`` (an exact integer, read off the bits of ``t``), ``k = floor(T
/ 2^23)``, ``F = T - k * 2^23`` and ``exp(x) = scale2(T_EXP2(F), k)``.

``recip(x)``: NaN gives NaN, ``±0`` gives ``±inf``, ``±inf`` gives ``±0``;
otherwise ``(-1)^s * scale2(T_RECIP(F), -E)``.

``rsqrt(x)``: NaN and ``x < 0`` (``-inf`` included) give NaN, ``+0`` gives
``+inf``, ``-0`` gives ``-inf``, ``+inf`` gives ``+0``; otherwise, for even
``E``, ``scale2(T_RSQRT_E(F), -E/2)``, for odd ``E``, ``scale2(T_RSQRT_O(F),
-(E - 1)/2)``.

``silu(x)``: ``-inf`` gives ``-0``; otherwise ``e = exp(fl(-x))`` (the
negation is exact), ``d = fl(1 + e)``, ``y = fl(x * recip(d))``.

``gelu(x)``, the tanh form ``0.5 x (1 + tanh(sqrt(2/pi) (x + 0.044715
x^3)))`` written as ``x * sigmoid(z)``: ``-inf`` gives ``-0``; otherwise
``q = fl(x * x)``, ``a = fl(C1 + fl(C2 * q))``, ``z = fl(x * a)``, ``e =
exp(fl(-z))``, ``d = fl(1 + e)``, ``y = fl(x * recip(d))``, with ``C1 =
0x3FCC422A`` (``2 sqrt(2/pi)``) and ``C2 = 0x3D922279`` (``2 sqrt(2/pi) *
0.044715``).

``max``: the largest of the elements under the FP32 order with ``-0 < +0``;
NaN if any element is NaN. It does not depend on order.

Row sum ``sum(v_0 .. v_{n-1})`` (RSUM, SOFTMAX, LAYERNORM), with ``N`` =
``VEC_LANES`` of the configuration and ``D = 4`` (``NH_VEC_RED_DEPTH``):
``4N`` partial sums ``P_g`` start at ``+0``; for ``c = 0, 1, ..., n - 1`` in
increasing order, ``P_g = fl(P_g + v_c)`` with ``g = c mod 4N``. Then, for
each lane ``j < N``, ``S_j = fl(fl(P_j + P_{j+N}) + fl(P_{j+2N} +
P_{j+3N}))``, and the lane sums are added in a pairwise tree: level by level,
``S'_i = fl(S_{2i} + S_{2i+1})`` for ``i < N/2`` at each level, until one
value remains (``log2 N`` levels; for ``N = 4``: ``fl(fl(S_0 + S_1) + fl(S_2
+ S_3))``). The result depends on ``VEC_LANES``; the model takes it from the
configuration.

SOFTMAX of a row (SCALE applies to the scores): ``s_c = fl(SCALE * x_c)``;
pass 1 ``m = max(s_0 .. s_{n-1})``; pass 2 ``e_c = exp(fl(s_c - m))`` and ``l
= sum(e_0 .. e_{n-1})``; ``rl = recip(l)``; pass 3 ``t_c = fl(e_c * rl)``
(``e_c`` recomputed identically), then the output stage. No special case:
rows of infinities or NaN give what the formulas give.

LAYERNORM of a row: pass 1 ``mu = fl(sum(x_0 .. x_{n-1}) * INV_N)``; pass 2
``d_c = fl(x_c - mu)``, ``q_c = fl(d_c * d_c)``, ``var = fl(sum(q_0 ..
q_{n-1}) * INV_N)``, ``rs = rsqrt(fl(var + EPS))``; pass 3 ``t_c =
fl(fl(fl(d_c * rs) * gamma_c) + beta_c)`` with the FP32 pair of column ``c``
at ``P_ADDR + 8c`` (bytes 0..3 ``gamma_c``, 4..7 ``beta_c``), then the output
stage.

RMAX: ``t = max(x_0 .. x_{n-1})``; RSUM: ``t = sum(x_0 .. x_{n-1})``.

Error bounds of the generator's table against float64 evaluation of the
exact function (relative error; the table primitives' figures are the
generator's ``--bounds`` output over every FP32 ``tau`` of every segment, the
function figures add the rounding of the surrounding operations and the
error of ``t`` in ``exp``, derived, not measured):

================ =========================================================
Function         Bound
================ =========================================================
T_EXP2           1.48e-5 (chord interpolation, 64 segments)
T_RECIP          6.01e-5
T_RSQRT_E/O      2.26e-5
exp(x)           2.2e-5 where the result is normal (``t`` has an error of up
                 to ``1.22 * 2^-24 * abs(t)`` with the rounding of LOG2E,
                 ``abs(t) < 128``,
                 which adds 6.4e-6; the truncation of ``T`` adds 8e-8)
recip(x)         6.1e-5 where the result is normal
rsqrt(x)         2.3e-5
silu(x)          9e-5 for ``x >= -80``; below, the result is -0 or within
                 1e-32 of it
gelu(x)          1.1e-4 against float64 of the tanh form for ``x >= -9``;
                 below, within 1e-27 of zero. The tanh form differs from
                 the erf form ``x * Phi(x)`` by at most 4.8e-4 (absolute)
================ =========================================================

SELECT-class commands
---------------------

The SELECT engine executes the top-k selection and the importance-table
commands in issue order. The importance tables hold ``MAX_TOKENS`` FP32 token
scores and ``MAX_HEADS`` FP32 head scores, a not-pruned bit per token and per
head, the valid token count ``T`` and head count ``H``, the warm-up count
``W`` and the count ``L`` of ATTN layers that updated the tables. JOB_BEGIN
marks the tables not cleared; SELECT, IMP_STORE, IMP_ADD and an ATTN that
updates the tables are descriptor errors (DESC_ERR) until an IMP_CLEAR or
IMP_LOAD of the same job has completed. The tables persist across the
commands of a job.

IMP_CLEAR: ``w2`` TOKENS (15:0, ``T``, 1..MAX_TOKENS), HEADS (23:16, ``H``,
1..MAX_HEADS), WARMUP (31:24, ``W``). Every score becomes ``+0``, the
not-pruned bit of token ``i`` becomes ``i < T`` and that of head ``h``
``h < H``, and ``L`` becomes 0. A count of 0 or above the configuration's is
a descriptor error.

IMP_STORE: ``w3`` scratchpad byte address (8-byte aligned) of the table
image; IMP_LOAD reads the same image and sets every field from it (a count
of 0 or above the configuration's is a descriptor error and leaves the tables
unchanged, a poisoned word fails the command with POISON). The image, at byte
offsets from the address:

========================= ====================================================
Offset                    Field
========================= ====================================================
0                         u16 ``T``, u8 ``H``, u8 ``W``, u8 ``L``, 3 bytes zero
8                         u16 head not-pruned bits (bit ``h``), 6 bytes zero
16                        token not-pruned bits, ``MAX_TOKENS/8`` bytes (token
                          ``i`` in byte ``i/8``, bit ``i mod 8``)
16 + MAX_TOKENS/8         head scores, ``MAX_HEADS`` FP32
16 + MAX_TOKENS/8 + 4H'   token scores, ``MAX_TOKENS`` FP32 (``H'`` =
                          MAX_HEADS)
========================= ====================================================

IMP_ADD: ``w2`` bit 16 SRC (0 token scores, 1 head scores), ``w3``
scratchpad byte address (4-byte aligned) of ``COUNT`` FP32 values, ``w4``
FIRST (15:0) and COUNT (31:16, 1..65535). Value ``j`` is added to entry
``FIRST + j`` through the tables' update path; ``FIRST + COUNT`` above the
table size is a descriptor error. It is the software form of the ATTN
importance streams (scores from elsewhere, tests).

Updates (ATTN streams and IMP_ADD): each update ``(i, v)`` sets ``s[i] =
fl(s[i] + v)``; updates of one entry are applied in the order they are
produced, each rounded, whatever their spacing. Updates of pruned entries are
applied too (they no longer take part in a select).

SELECT: ``w2`` K (15:0, 1..65535; 0 is a descriptor error), SRC (bit 16:
0 tokens, 1 heads) and MASS (bit 17: 0 top-k selection, 1 probability-mass
selection); ``w3`` P (16:0, MASS set only: 1..65536, the fraction
``P / 65536`` of the candidates' mass); KL_EN names the written slot. The
candidates are the entries with their not-pruned bit set (which implies
index ``< T`` or ``< H``); ``c`` is their number. SRC selects the token or
the head table in both modes.

Descriptor errors of SELECT (DESC_ERR): KL_EN clear, or KL_TOKENS or
KL_HEADS set; K = 0; ``w2`` bits 31:18 nonzero; the tables not cleared in
this job; with MASS clear, ``w3`` nonzero; with MASS set, P = 0, P above
65536 (bit 16 set with any of bits 15:0), or ``w3`` bits 31:17 nonzero;
words 4..15 nonzero.

The order. Scores compare as unsigned 32-bit integers of their bit patterns
(non-negative FP32 values order the same way; the update path adds only
non-negative values to ``+0``, so negative scores arise only from IMP_LOAD
or IMP_ADD of negative values, which rank above every non-negative one, and
a NaN ``0x7FC00000`` ranks above ``+inf``). The order of the candidates is
score descending, index ascending: the lower index wins every tie. Both
modes keep a leading part of this order.

Top-k selection (MASS clear):

* Warm-up: while ``L < W`` every candidate is kept.
* Otherwise, with ``K >= c`` every candidate is kept; else exactly ``K``
  are kept: the first ``K`` candidates in the order.

Probability-mass selection (MASS set). K is a cap: at most K candidates are
kept. With ``x`` a candidate's score (bit pattern), ``e = x[30:23]`` and
``f = x[22:0]``:

* Warm-up: while ``L < W`` every candidate is kept (as with MASS clear).
* Special candidates: sign bit set (negative values, ``-0``) or ``e = 255``
  (infinities, NaN). They rank above every other candidate in the order and
  have no mass; ``n_sp`` is their number. The other candidates are the
  finite non-negative ones.
* Key: ``key(x) = x[30:21]`` (10 bits: the exponent and the top two fraction
  bits). ``K_max`` is the largest key of a finite non-negative candidate (0
  when there is none); ``E_max = K_max >> 2`` is the exponent of the largest
  finite non-negative candidate score.
* Mass (an integer, exact): significand ``m(x) = 2^23 + f`` when ``e > 0``
  and ``m(x) = f`` when ``e = 0``; ``e' = max(e, 1)``, ``E' = max(E_max,
  1)``; ``mass(x) = floor(m(x) / 2^(E' - e'))``, the significand shifted
  right by the exponent difference (0 once the difference is 24 or more). So
  ``mass(x) < 2^24``, the largest score has a mass of at least ``2^23``
  (unless it is a subnormal or zero), and a mass is the value in units of
  ``2^(E' - 150)`` truncated to an integer. Sums of masses are exact
  integers (no rounding, independent of the order).
* Bins: ``NB = 64`` bins (both configurations). A finite non-negative
  candidate falls in bin ``bin(x) = min(K_max - key(x), NB - 1)``: bin 0
  holds the scores whose key equals the largest's, bin ``b < NB - 1`` the
  scores of key ``K_max - b`` (a bin is a quarter of an octave), bin
  ``NB - 1`` every score 63 keys or more below the largest. A zero (key 0)
  is in bin ``min(K_max, NB - 1)``: the last bin when ``K_max >= 63``,
  otherwise bin ``K_max`` (the formula decides).
  Bin ``b`` has the count ``N_b`` and the mass ``M_b`` (sum of the masses)
  of its candidates.
* ``S = M_0 + ... + M_(NB-1)``, the total mass (``S < c * 2^24``).
* Target ``T = ceil(P * S / 65536)`` (exact integer arithmetic;
  ``T <= S``).
* Threshold bin ``b*``: the smallest ``b`` with ``M_0 + ... + M_b >= T``
  (it exists, as the sum over every bin is ``S >= T``). When ``S = 0`` (every
  finite non-negative score zero, or none), ``T = 0`` and ``b* = 0``.
* ``n* = n_sp + N_0 + ... + N_(b*)``.
* Kept set: the first ``min(n*, K)`` candidates in the order. When ``n* <=
  K`` these are every special candidate and every finite non-negative
  candidate of a bin at or above ``b*`` (``bin(x) <= b*``): a value
  threshold, all candidates of a score are kept or dropped together. When
  ``n* > K`` exactly ``K`` are kept, as a top-k selection with ``k = K``
  (ties broken by index).

Example (MASS set, ``L >= W``, P = 49,152, that is 0.75, K = 5): candidate
scores 4.0, 3.0, 1.0, 0.5 and +0 (``0x40800000``, ``0x40400000``,
``0x3F800000``, ``0x3F000000``, ``0``) have keys 516, 514, 508, 504 and 0,
``K_max`` = 516, ``E_max`` = 129, masses 8,388,608, 6,291,456, 2,097,152,
1,048,576 and 0, bins 0, 2, 8, 12 and 63; ``S`` = 17,825,792, ``T`` =
13,369,344; the cumulative mass is 8,388,608 after bin 0 and 14,680,064
after bin 2, so ``b*`` = 2, ``n*`` = 2, and the scores 4.0 and 3.0 are kept
(COUNT 2). With K = 1 only 4.0 is kept.

In both modes:

* The not-pruned bit of every candidate not kept is cleared.
* The slot gets COUNT = kept entries, the kept indices ascending, and
  HEAD_MASK = the head not-pruned bits after the select.
* Completion, abort, poison, busy, progress and the watchdog are the same
  for both modes (SELECT engine page).

ATTN updates ``L`` (``L = min(L + 1, 255)``) when it completes with its
importance flag set (attention sequencer page).
