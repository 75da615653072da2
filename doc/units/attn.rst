Attention sequencer
===================

Status: built for the single-query path described below and enabled
(``ATTN_PRESENT`` 1) in both shipped configurations: the command
processor's reservation, the sequencer ``nh_attn`` in ``nh_npu_top``, and
every sub-operation it issues to the DMA (the gather window), the operand
sequencer and the vector unit (the MATMUL extensions and the four VEC
sub-operations), and MANY (prefill) with NIBBLE and IMP_EN (section
"Release scope").
This page fixes the command, the sub-command sequence, the scratchpad work
area, the numerics and the interfaces; the fields it needs from other units
are collected in "Extensions of other units".

Function
--------

One ATTN command is one attention layer step over all heads of a job's
sequence, in hardware, with no software step between the phases:
``O = softmax(scale * Q K^T) V`` per head, over the kept tokens of a
keep-list slot and the kept heads of its head mask, with an optional causal
mask, optional progressive precision (keys stored as a high and a low nibble
plane) and the importance updates of cascade pruning ("Cascade Token Pruning
in SpAtten", sections 2.1 and 3.3). Softmax over long rows uses a running
maximum and normalizer across key chunks, as "SPARTA: A Sparse Ternary LLM
Accelerator with Adaptive Attention and Unified Datapath for Long-Context
Edge Inference" describes for prefill attention (section "Phase-aware Sparse
Dataflow"): only the running maximum, the normalizer and the output persist
across chunks.

The sequencer is a micro-sequencer: it expands the command into ordinary
sub-commands (DMA descriptors, ARRAY descriptors, VEC operations) and issues
them on the engine issue ports of the DMA channels, the ARRAY engine and the
VECTOR engine, which it owns while the command runs. It has no arithmetic of
its own beyond address and loop counters; every multiply, add, exp and
reciprocal is done by the array and the vector unit with their numerics.

Reservation
-----------

The command processor gives every queue entry a resource mask: ATTN names
the ARRAY, VECTOR and ATTN engines and the two DMA channels of its K_CHAN
and V_CHAN fields; any other engine command names its own engine; CTRL
commands and entries with a static error status name nothing. An entry
waits for the completion of every older, uncompleted entry whose mask meets
its own when either of the two is an ATTN (implicit resource hazard, derived
from the opcode and the channel fields, never from software bits). So an
ATTN issues only when every older command of ARRAY, VECTOR, K_CHAN and
V_CHAN has completed, and every younger command of those engines waits
until the ATTN completes; the other two DMA channels and SELECT keep
running beside it. The checker ``nh_cmdproc_chk`` asserts that no command of
a reserved engine is picked while an ATTN that reserves it is picked and not
completed, and that an ATTN is not picked while an older command of one of
its engines is picked and not completed.

While the command runs, the top level routes the owned engines' issue ports
(``cmd_*``, ``cpl_*``) to the sequencer instead of the command processor
(``att_own``, "Ports"); the reservation guarantees that the command
processor has nothing outstanding on them. ``busy`` and ``progress`` of the
ATTN engine are the sequencer's own; the owned engines keep their own
``busy``, ``progress`` and watchdogs for the sub-commands they hold.

Descriptor
----------

==== ======= ====================================================================
Word Bits    Field
==== ======= ====================================================================
w1           KL_SLOT, KL_EN, KL_TOKENS (keys restricted to the kept tokens),
             KL_HEADS (pruned heads skipped)
w2   0       MANY: many queries (prefill); else one query (decode)
w2   1       CAUSAL (MANY only): key ``t`` is masked for query ``q`` when
             ``t > Q_POS0 + q``
w2   2       NIBBLE: keys are a high and a low nibble plane (progressive
             precision)
w2   3       IMP_EN: update the importance tables and count the layer
w2   5:4     OUT_FMT: 0 INT8, 2 BF16 (others: descriptor error)
w2   6       OUT_SIGNED (INT8 output)
w2   9:8     K_CHAN: DMA channel of the K (and low-plane) fetches
w2   11:10   V_CHAN: DMA channel of the V fetches (differs from K_CHAN)
w2   12      KV_STREAM (MANY only): keys and values streamed through
             per-chunk buffers instead of resident (section "Streamed keys
             and values (KV_STREAM)")
w3   7:0     H: heads, 1..MAX_HEADS
w3   15:8    D: head dimension, 16, 32, 64 or 128
w3   31:16   T: tokens of the sequence, 1..MAX_TOKENS
w4   15:0    NQ: queries (1 without MANY)
w4   31:16   Q_POS0: token position of query 0 (CAUSAL)
w5           Q: scratchpad byte address of Q, ``[q][h][d]`` INT8, rows of
             ``H*D`` bytes (8-byte aligned)
w6           O: scratchpad byte address of O, ``[q][h][d]`` (8-byte aligned)
w7           O_STRIDE: bytes between query rows of O (8-byte aligned)
w8           K: memory address bits 31:0 (INT8 keys, or the high plane)
w9           V: memory address bits 31:0
w10          K_LO: memory address bits 31:0 of the low plane (NIBBLE)
w11  7:0     K bits 39:32; 15:8 V bits 39:32; 23:16 K_LO bits 39:32
w12  15:0    K_TSTRIDE: bytes between tokens of K (and of each plane)
w12  31:16   V_TSTRIDE: bytes between tokens of V
w13          WORK: scratchpad byte address of the work area (64-byte aligned)
w14          PARAM: scratchpad byte address of the parameter record (8-byte
             aligned)
==== ======= ====================================================================

K and V are token-major, ``[token][head][dim]``: element ``(t, h, d)`` of K is
at ``K + t*K_TSTRIDE + h*D + d`` (INT8); a nibble plane holds 4-bit elements,
two per byte, element ``e = h*D + d`` of token ``t`` in byte ``t*K_TSTRIDE +
e/2``, the even element in bits 3:0. The high plane is signed, the low plane
unsigned, and the key is ``k = 16*k_hi + k_lo`` (so an INT8 key splits into
the two planes exactly).

Parameter record (16 bytes at PARAM): bytes 0..3 SCALE (FP32, applied to the
integer scores: the query and key scales times ``1/sqrt(D)``), 4..7 L_THR
(FP32, the reciprocal of the progressive-precision threshold), 8..11
OUT_SCALE (FP32: the V scale over 255, divided by the output scale for INT8
output), byte 12 Q_ZP, 13 K_ZP, 14 V_ZP, 15 OUT_ZP (zero points in the
signedness of their tensors: Q, K and V are int8).

Descriptor errors (found before any sub-command): H, D, T or NQ out of range
(NQ 0 included); NQ above 1 without MANY; CAUSAL without MANY; NIBBLE with
K_ZP nonzero or K_LO zero; K_CHAN equal to V_CHAN; a reserved OUT_FMT; a
nonzero reserved bit (word 2 bits 7 and 31:13, word 11 bits 31:24, word 15);
KL_TOKENS or KL_HEADS without KL_EN; WORK not 64-byte, PARAM not 8-byte, or
Q, O or O_STRIDE not 8-byte aligned (the array's operand and output
addresses are whole words); a work area, Q, O or PARAM outside the
scratchpad (Q ends at ``Q + NQ*H*D``, O at ``O + (NQ-1)*O_STRIDE +
H*D*size``, PARAM at ``PARAM + 16``, the work area at ``WORK`` plus the size
of section "Work area"); IMP_EN before IMP_CLEAR or IMP_LOAD in the job; a
slot COUNT above T (the slot header, COUNT and HEAD_MASK, is read before any
sub-command: the work-area size depends on them). Indices not strictly
ascending or at or above T are found by the DMA when it reads the list for
a chunk: each chunk is a gather window, which checks its own entries and,
for every chunk but the first (FIRST = ``c*RC`` above 0), also requires its
first entry to be above the last entry of the previous chunk (list entry
FIRST-1), so a list that descends or repeats anywhere, across a chunk
boundary included, is found by the fetch of the chunk that holds the
offending entry, before any of that fetch's rows is moved: fetches and
sub-commands of earlier chunks may have been issued, so the work area is
not determined; the command ends with the DMA's
DESC_ERR, and O and the importance tables are not written. A command whose
exp or recip region of the function table was never loaded completes with
FTAB and an ``NH_FLT_FTAB`` event before any sub-command, as a VEC does
(``flt_info`` bits 3:0 the missing regions, 15:8 the opcode 0x50, 19:16 the
queue slot). A poisoned word of the slot header or the parameter record
ends the command with POISON and an ``NH_FLT_POISON`` event (the word's
scratchpad byte address) before any sub-command. MANY adds these
descriptor errors: with KL_TOKENS, ``Q_POS0 + NQ`` above COUNT; with NIBBLE,
``H * T'`` above 65535; the MANY work area (section "Many queries
(prefill)") outside the scratchpad. KV_STREAM without MANY, and
KV_STREAM with NIBBLE or with IMP_EN (not built in the streamed form), are
descriptor errors; with KV_STREAM the streamed work area (section
"Streamed keys and values (KV_STREAM)") replaces the MANY work area in the
bound.
The DESC event of the sequencer carries the opcode in ``flt_info[7:0]`` and
the queue slot in ``flt_info[11:8]``, like the vector unit's.

Numerics
--------

The floating-point conventions of :doc:`../descriptors` apply. ``exp`` and
``recip`` are the vector unit's function-table evaluations (their error
bounds are the vector unit page's). For a kept head ``h``, a query ``q`` and a
kept token ``t``:

* Integer score: ``si(q,h,t) = sum over d of (k(t,h,d) - K_ZP) * (q(q,h,d) -
  Q_ZP)``, exact in INT32. With NIBBLE: ``hi`` and ``lo`` are the same sum
  over the high-plane and low-plane elements (no key zero point; ``Q_ZP``
  applies: ``hi = sum over d of k_hi(t,h,d) * (q(q,h,d) - Q_ZP)``), and the
  score of a flagged row is ``16*hi + lo`` (INT32, exact; it equals the
  INT8-key score), of an unflagged row ``16*hi``.
* Score: ``s = fl(fp32(si) * SCALE)``; a causally masked key has ``s = -inf``.
  ``fl(a - b)`` below is ``fl(a + (-b))``; ``max`` is the vector unit's
  (``-0 < +0``, NaN if any element is NaN).
* Pass 1, per row ``(q,h)``, over the chunks ``c`` of ``R`` kept tokens in
  list order (``R = ARRAY_ROWS``, one vector of the vector unit's lanes, in
  both modes; MANY: section "Many queries (prefill)"):
  ``m`` starts at ``-inf`` and ``l`` at ``+0``; ``cm`` = the maximum of the
  chunk's scores (positions in the list only); ``m' = max(m, cm)``; if
  ``m'`` is ``-inf`` (every score so far masked) the chunk leaves ``m`` and
  ``l`` unchanged, else ``cs`` = the pairwise tree sum of
  ``exp(fl(s - m'))`` over the chunk's positions ``0..R-1`` (position ``2i``
  left of ``2i+1`` at every level, positions past the list contributing
  ``+0``); ``l = fl(fl(l * exp(fl(m - m'))) + cs)``; ``m = m'``.
  ``exp(-inf)`` is ``+0``.
* Flag (NIBBLE): after pass 1 over the high-plane scores, the row is flagged
  when ``l > L_THR`` (its largest probability ``1/l`` is below the threshold;
  compared without a divide, as FP32 values: false when either is NaN). A
  flagged row's pass 1 is run again from the start on the recomputed scores,
  and those scores replace the row's high-plane scores in the score buffer,
  so that pass 2 and the importance pass both use them.
* Pass 2: ``r = recip(l)``; ``P(t) = fl(exp(fl(s - m)) * r)``; a masked key,
  and every key of a row without an unmasked kept key (``m = -inf``, ``l =
  +0``), has ``P(t) = +0``; the PV operand is ``pq(t) = u8(fl(P(t) * 255))``
  (FP32 to integer: round to nearest even, saturate to [0, 255], NaN to 0).
* Output: ``oi(q,h,d) = sum over kept t of pq(t) * (v(t,h,d) - V_ZP)``, exact
  in INT32; ``o = fl(fp32(oi) * OUT_SCALE)``; stored as BF16 (``bf16(o)``) or
  INT8 (``int32(o) + OUT_ZP``, saturated to the output range, OUT_ZP in the
  output's signedness) at ``O + q*O_STRIDE + h*D*size + d*size``. Rows of
  pruned heads are not written. A row without an unmasked kept key has ``oi
  = 0`` and ``o = fl(0 * OUT_SCALE)``.
* Token importance (IMP_EN): ``delta(t)`` = the sum, from ``+0``, of ``P``
  (pass 2's values) over the kept heads in ascending order, each add ``fl``
  (MANY: the order of section "Many queries (prefill)"); the table
  update is ``s_t[t] = fl(s_t[t] + delta(t))``, one update per kept token
  per command (also for a token at or above the tables' ``T``).
* Head importance (IMP_EN): for each kept head ``h``, ``delta_h`` = the sum,
  from ``+0``, of ``|o(h,d)|`` (the FP32 ``o`` before the output
  conversion) over ``d`` ascending, each add ``fl``; ``s_h[h] = fl(s_h[h] +
  delta_h)`` (MANY: ``D`` updates per pair, section "Many queries
  (prefill)").
* The importance layer count ``L`` of the tables increments (``L = min(L +
  1, 255)``) when the command completes with OK and IMP_EN is set.

The reference model computes this bit for bit. Its self-tests compare it with
a float64 NumPy attention (``p = softmax(S)`` over the unmasked kept tokens
with the exact scores ``S = si * SCALE``, ``o_ref = 255 * OUT_SCALE * sum of
p(t) * (v(t) - V_ZP)``) within this bound, with ``u = 2^-24``, for a row of
``n`` kept tokens in ``n_c = ceil(n / R)`` chunks whose unmasked scores have
``|S| <= S_max``:

* every exp carries ``eta = 2.2e-5 + 4u * S_max`` (the exp bound of the
  vector unit page where the result is normal, plus the roundings of ``s``
  and of ``s - m``, which move the argument by at most ``2u (|S| + |M|)``);
* ``l`` carries ``eps_l = n_c * eta + (log2(R) + 2 n_c) u`` (its own exp, at
  most ``n_c - 1`` rescale factors, the tree levels, the multiply and add of
  each chunk);
* ``P`` carries ``eps_P = eta + eps_l + 6.1e-5 + 2u`` (recip's bound and the
  product's rounding); ``eps_P`` is widened by 1% for second-order terms;
* so ``|P - p| <= eps_P * p + 2^-120`` (the absolute term covers results
  flushed to zero), ``|pq/255 - p| <= 1/510 + (eps_P + u) p + 2^-120``
  (``1/510`` is the rounding to a multiple of ``1/255``), and ``|o - o_ref|
  <= 255 |OUT_SCALE| * sum over t of (1/510 + (eps_P + u) p(t)) |v(t) - V_ZP|
  + 2u |o_ref|`` (``oi`` is exact; ``fp32(oi)`` and the scale multiply round
  once each);
* ``|delta(t) - sum of p| <= sum of (eps_P p + 2^-120) + 1.01 N u * sum of
  p`` with ``N = H' * NQ`` additions, and ``|delta_h - sum of |o_ref|| <=
  B_h + NQ*D*u (sum of |o_ref| + B_h)`` with ``B_h`` the sum of the output
  bounds of the head.

The ``pq`` term dominates: the output bound is the worst case of the
quantization (every ``pq`` off by half a step), not an expected error.

Terms
-----

* ``R = ARRAY_ROWS``: positions per numeric chunk of pass 1 (section
  "Numerics").
* ``RC = max(ARRAY_ROWS, 8)``: kept tokens per fetch chunk (32 in the
  macrocell; 8 in the smallcell, two numeric chunks, so that every chunk's
  P-buffer offset is a whole scratchpad word).
* ``T'``: the slot's COUNT with KL_TOKENS, else T. ``NC = ceil(T'/RC)``
  chunks, counted by the sequencer by subtracting ``RC`` (no divide); chunk
  ``c`` holds list positions ``[c*RC, c*RC + n_c)``, ``n_c = min(RC, T' -
  c*RC)``.
* ``KM``: the kept heads, bit ``h < H`` set when KL_HEADS is clear, or when
  HEAD_MASK bit ``h`` is set, or ``h >= 16``. The *pruned form* of a fetch is
  used when some head below ``H`` is pruned, the *dense form* otherwise.
* ``E = H*D`` bytes per token of K or V; ``EK = E`` (INT8 keys) or ``E/2``
  (NIBBLE, one plane); ``DK = D`` or ``D/2``.
* ``KS = EK + 8``: the row stride of the K buffers in bytes, one
  scratchpad word more than a row. With rows ``EK`` bytes apart the four A
  lanes of a QK^T slot can meet in two scratchpad banks (the target's
  1,024-byte rows do: about 2,180 instead of about 1,150 cycles per chunk,
  :doc:`opseq`, "Attention extensions of the grouped MATMUL"); with
  ``KS`` consecutive rows are one word further apart in the bank map and
  the four lanes of a slot fall in four banks in all but about 2% of the
  slots (those where the row offset carries into bit 4 of the word
  address; computed for the target's rows, not measured).
* ``TP = max(NC, 1) * RC``: the row length of the score and P buffers.
* ``size``: the output element size (INT8 1, BF16 2).
* Buffer ``b = c mod 2`` of a double-buffered region (a bit of the chunk
  counter); for the refetch sub-commands KL and LA, ``b`` is the parity of
  the sub-command's place in the refetch sequence ``(h, c)`` (section
  "Progressive precision"), so the double-buffer rule runs across heads.

Work area
---------

Byte offsets from WORK, each region starting at the next multiple of 64
bytes after the previous one; a region of size zero takes no space. Rows of
pruned heads exist in every per-head region and are not read (only the
zero words of ``T' = 0`` and the column records are written for every
head).

================ ================================= ==============================
Region           Size (bytes)                      Use
================ ================================= ==============================
K buffers        ``2*RC*KS``                       double-buffered K chunks
                                                   ``[row][h][dk]``, rows ``KS``
                                                   bytes apart, buffer ``b`` at
                                                   ``b*RC*KS``; the low-plane
                                                   chunks of the refetch reuse
                                                   them ``[row][dk]`` (rows
                                                   ``D/2`` apart)
V buffers        ``2*RC*E``                        double-buffered V chunks
                                                   ``[row][h][d]``
score buffer     ``4*H*TP``                        INT32 scores ``[h][t]`` (INT8
                                                   keys or high plane; a flagged
                                                   row holds its recomputed
                                                   scores after its rerun)
low-score buffer ``4*TP`` (NIBBLE)                 low-plane scores of one
                                                   flagged head ``[t]``
state buffer     ``8*H``                           ``m`` (bytes 0..3) and ``l``
                                                   (4..7) of row ``h`` at ``8h``
P buffer         ``H*TP``                          ``pq`` ``[h][t]`` (u8)
O partial        ``4*H*D``                         INT32 PV partial sums
                                                   ``[h][d]`` between chunks
records          ``32*H``                          ARRAY column records: ``H``
                                                   for QK^T, then ``H`` for PV
================ ================================= ==============================

The column records are written by the sequencer after the parameter record
is read and before the first sub-command (two scratchpad words each): the
QK^T record of every column has bias 0, multiplier 0, shift 0 and B zero
point Q_ZP; the PV record has bias 0, bytes 4..7 OUT_SCALE (the FP32 scale
of the floating-point output path) and B zero point 0. The sequencer checks
that the work area lies inside the scratchpad. The work area's contents
after the command are not specified. MANY has a work area of its own
(section "Many queries (prefill)").

Single query (decode)
---------------------

Sub-commands carry the ATTN's job id in ``w0`` JOB, no semaphore fields and
no FENCE; their ``cmd_tag`` is the ATTN's. Unlisted fields are zero.
``SLOT`` is the slot's byte address ``KL_BASE + (KL_SLOT << KL_SHIFT)``.

K(c), DMA on K_CHAN, chunk ``c`` of the keys into K buffer ``b``:

* ``w2``: CHAN = K_CHAN, DIR 0, MAX_LEN 255; with KL_TOKENS: GATHER and
  WINDOW (``w14`` FIRST = ``c*RC``, NUM = ``RC``; ``w1`` KL_EN, KL_TOKENS,
  KL_SLOT) and MEM = K, ROWS = T; without: MEM = ``K + c*RC*K_TSTRIDE`` (an
  address counter that adds ``K_TSTRIDE << log2(RC)`` per chunk), ROWS =
  ``n_c``;
* SPAD = K buffer ``b`` (``b*RC*KS`` bytes into the K buffers); MEM row
  stride K_TSTRIDE; SPAD row stride ``KS`` (dense and pruned forms; the
  last 8 bytes of each row are not written);
* dense form: ROW_BYTES = ``EK``, PLANES 1 (one burst run per token);
  pruned form: PLANES = H, ROW_BYTES = ``DK``, both plane strides ``DK``,
  ``w1`` KL_EN and KL_HEADS (pruned heads' blocks are neither read nor
  written).

A(c), ARRAY MATMUL, the chunk's scores, rows = tokens, column = head:

* ``w2``: A_SIGNED, B_SIGNED, OUT_FMT INT32, IN_FMT INT8, A_ZP = K_ZP;
  ``w4`` A = K buffer ``b``; ``w5`` B = Q; ``w6`` C = score buffer ``+
  4*c*RC``; ``w7`` P = the QK^T records; ``w8`` A stride ``KS``; ``w10`` C
  stride ``4*TP``; ``w11`` M = ``n_c``, N = H; ``w12`` K = ``H*D``;
* ``w13``: GROUPED, GROUP_K = D, C_TRANS, A_PLANE 1 with NIBBLE (the
  high plane weighed by 16, so the stored scores are ``16*hi``, the score
  of an unflagged row);
* pruned form: ``w1`` KL_EN, KL_HEADS, KL_SLOT (pruned groups skipped).

P1(c), VEC ATT_P1, pass 1 of the chunk: ROWS = H, COLS = ``n_c``, A =
score buffer ``+ 4*c*RC``, A stride ``4*TP``, P = state buffer, SCALE,
ROW_MASK = KM, ATT_INIT for ``c = 0``.

V(c), DMA on V_CHAN: as K(c) with V, V_TSTRIDE, ``E`` and ``D`` bytes, into
V buffer ``b``.

FLAG (NIBBLE), VEC ATT_FLAG: ROWS = H, P = state buffer, SCALE = L_THR,
ROW_MASK = KM; the flags ``F`` come back on ``att_flag``. Without NIBBLE
``F = 0``. The heads ``U = KM & ~F`` go on at once.

P2(S), VEC ATT_P2 over the row set ``S``: ROWS = H, COLS = ``T'``, A =
score buffer, A stride ``4*TP``, P = state buffer, C = P buffer, C stride
``TP``, SCALE, ROW_MASK = S.

PV(c, S), ARRAY MATMUL, chunk ``c`` of the PV sums of the heads ``S``, rows
= dimensions, column = head:

* ``w2``: A_SIGNED, A_ZP = V_ZP, IN_FMT INT8; OUT_FMT INT32 for ``c <
  NC - 1``, else the ATTN's OUT_FMT with OUT_SIGNED and OUT_ZP;
* ``w4`` A = V buffer ``b``; ``w5`` B = P buffer ``+ c*RC``; ``w9`` B stride
  ``TP``; ``w7`` P = the PV records; ``w8`` A stride ``E``; ``w11`` M = D,
  N = H; ``w12`` K = ``H*n_c``;
* ``w6`` C and ``w10`` C stride: the O partial and ``4*D`` for ``c < NC -
  1``, else O and ``D*size`` (element ``(d, h)`` at ``O + h*D*size +
  d*size``);
* ``w13``: GROUPED, GROUP_K = ``n_c``, C_TRANS, A_GKMAJOR, B_GSTRIDE; ACC_C
  for ``c > 0`` (``w15`` ACC = the O partial, ``w3`` ACC_STRIDE ``4*D``);
  FP_PATH and, with IMP_EN, IMP_HEAD for ``c = NC - 1``;
* ``w14``: A_GSTRIDE = D, GROUP_SKIP = the heads below 16 not in ``S``.

A chunk of one PV covers ``RC`` tokens of every head in ``S``: ``RC*H'*D``
MACs at ``ARRAY_ROWS`` MACs per cycle, the same as the chunk's V bytes at
one AXI beat per cycle in the macrocell, so V streams once and the array
keeps pace. The INT32 partial sums stay exact (wrapping) across chunks, so
the numerics above do not depend on the chunking; the last chunk applies
OUT_SCALE and the output format. With ``T' = 0`` the sequencer writes a
zero word at the start of every head's row of the P buffer and runs one PV
with ``n_c = 1``, so ``oi = 0`` and ``o = fl(0 * OUT_SCALE)`` are written.

IMP (IMP_EN, ``T' > 0``), VEC ATT_IMP: ROWS = H, COLS = ``T'``, A = score
buffer, A stride ``4*TP``, P = state buffer, SCALE, ROW_MASK = KM; with
KL_TOKENS ATT_KLIST and B = ``SLOT + 8`` (the keep list), so position ``j``
updates token ``i_j``.

Order and overlap (each rule is a condition on counters of issued and
completed sub-commands, not a search):

* K(c) when ``c < 2`` or A(c-2) completed (K buffer ``b`` free); A(c) when
  K(c) completed; P1(c) when A(c) completed. So the fetch of chunk ``c+1``
  overlaps A(c) and P1(c), and A(c+1) follows A(c) on the array without
  waiting for P1(c).
* V(0) and V(1) once K(NC-1) has been issued (the V buffers are free during
  pass 1); V(c), ``c >= 2``, when PV(c-2, U) completed.
* With ``T' = 0`` no P1, FLAG, P2 or IMP is issued (``F = 0``).
* FLAG when P1(NC-1) completed; P2(U) when FLAG completed (without NIBBLE:
  when P1(NC-1) completed), skipped when ``U = 0``.
* PV(c, U) when V(c) and P2(U) completed and PV(c-1, U) completed (the ACC_C
  read of chunk ``c`` must see the partial that chunk ``c-1`` stored).
* IMP when every P2 completed; the command completes when every issued
  sub-command completed, and pulses ``imp_layer_done`` with IMP_EN and OK.
* The DMA, ARRAY and VECTOR sub-commands share one offer register
  (``att_cmd_desc``); one sub-command can be offered per cycle, and an
  engine takes it in the cycle it is offered, so two engines never wait for
  each other's offers.

Progressive precision (refetch queue)
-------------------------------------

The flagged heads ``F`` are taken in ascending order, one at a time, on
K_CHAN; the unflagged heads' P2 and PV run meanwhile on the array, the
vector unit and V_CHAN, so other heads never wait for a refetch.

* KL(h, c), DMA on K_CHAN: chunk ``c`` of head ``h``'s low plane, MEM =
  ``K_LO + h*D/2`` (plus ``c*RC*K_TSTRIDE`` without KL_TOKENS), ROW_BYTES =
  ``D/2``, PLANES 1, SPAD = K buffer ``b``, SPAD row stride ``D/2``, window
  and gather as K(c). The K buffers are free once A(NC-1) completed; the
  double-buffer rule of K(c) applies with LA in place of A, over the
  refetch sequence ``(h, c)`` in order.
* LA(h, c), ARRAY MATMUL: ``w13`` GROUPED, GROUP_K = D, A_PLANE 2, C_TRANS;
  ``w2`` A_SIGNED 0 (the low plane is unsigned), B_SIGNED 1 (Q is int8);
  A = K buffer ``b``, A stride ``D/2``, A_ZP 0, B = ``Q + h*D``, P = the
  QK^T records, C = low-score buffer ``+ 4*c*RC``, C stride ``4*TP``, M =
  ``n_c``, N = 1, K = D, OUT_FMT INT32. When KL(h, c) completed and, for
  ``c = 0``, the previous flagged head's R1 completed (one low-score
  buffer).
* R1(h), VEC ATT_P1 rerun of row ``h`` once LA(h, NC-1) completed: ROWS 1,
  COLS ``T'``, A = C = score buffer ``+ 4*h*TP`` (OUT_FMT INT32: the
  recomputed scores ``16*hi + lo`` replace the high-plane scores ``16*hi``
  that A(c) stored, the high plane being weighed by 16 in the array), B_MODE 1
  with B = low-score buffer, P = state buffer ``+ 8h``, SCALE, ATT_INIT,
  ROW_MASK 1.
* P2(h) when R1(h) completed (ROWS 1 on row ``h``: A = score buffer ``+
  4*h*TP``, P = state buffer ``+ 8h``, C = P buffer ``+ h*TP``).
* The late PV stream: VL(c), DMA on V_CHAN, the same transfer as V(c)
  (every kept head's V rows of the chunk), once the main stream is done
  (PV(NC-1, U) completed, or ``U = 0``) and every V(c) completed, with the
  double-buffer rule of V(c) against PVL; PVL(c) = PV(c, F) when VL(c)
  completed, every flagged head's P2 completed and PVL(c-1) completed. So V
  is read a second time when a head is flagged (one transfer per chunk keeps
  the bursts long; reading only the flagged heads' blocks would cost one
  short burst run per head and token); K of unflagged heads is read once.

A refetch sub-command (KL) that completes with SLVERR, DECERR or TIMEOUT
fails the command: the DMA's own fault event carries the burst address; the
sequencer raises ``NH_FLT_REFETCH`` with ``flt_info`` = ``K_LO + h*D/2``
(the head's block in token 0 of the low plane, from which the head follows),
issues nothing more (a sub-command picked before the failing completion
arrived, at most one, in the P or offer register, is still offered), waits
for every issued sub-command to complete, writes
nothing itself and completes with the DMA's status. The job aborts by the
severity of either source (both abort by default), so the corner case "a
low-plane refetch that returns SLVERR" ends in the REFETCH and DMA_RD fault
records with nothing written after the abort.

Any other sub-command that completes with a nonzero status ends the command
the same way (no new sub-command, completion with the first nonzero status
in completion order once the issued ones have completed); the owned engine
raised its own fault event with the ATTN's job id.

Many queries (prefill)
----------------------

A MANY command runs the attention of ``NQ`` queries, in blocks of
``QB = ARRAY_ROWS`` queries, over keys and values that stay resident in the
work area for the whole command. The sub-commands carry the ATTN's job id,
tag and no semaphore fields, as in decode; unlisted fields are zero.

Query rows and positions. Query ``q`` (``0 <= q < NQ``) is row ``q`` of Q
(``Q + q*H*D``) and row ``q`` of O (``O + q*O_STRIDE``). Its position is
``p(q) = Q_POS0 + q``: without KL_TOKENS a token index, with KL_TOKENS a
list position (query ``q`` is the kept token ``i_(Q_POS0 + q)``: Q holds the
rows of the kept tokens, as a pruned layer of a cascade job computes them,
and row ``q`` is the query of list position ``Q_POS0 + q``). Keys are the
kept tokens in list order (position ``t`` is token ``t`` without KL_TOKENS,
token ``i_t`` with it). With KL_TOKENS, ``Q_POS0 + NQ`` above COUNT is a
descriptor error (found after the slot header read, before any
sub-command); so a MANY command always has ``T' >= 1``. Without KL_TOKENS
``Q_POS0`` is not bounded: a query at or after position ``T - 1`` sees
every key (``Q_POS0 + NQ`` above T is legal). A long prompt runs as
several ATTN commands with consecutive ``Q_POS0``.

Causal rule (CAUSAL): key position ``t`` is excluded from query ``q``
(``s = -inf``) when ``t > p(q)``. Without KL_TOKENS this compares token
indices; with KL_TOKENS it compares list positions, which is the same as
comparing the token indices ``i_t > i_(Q_POS0 + q)`` because the list is
strictly ascending. So the rule is always "a key whose token index is
after the query's token" and needs no read of the list.

Blocks and keys of a block. Block ``b`` holds queries ``q0 = b*QB`` to
``q0 + QB_b - 1``, ``QB_b = min(QB, NQ - q0)`` (the last block may be
partial); ``NB = ceil(NQ / QB)`` blocks, counted by subtracting ``QB``. Its
first position is ``QP_b = Q_POS0 + q0``. The block's keys are the
positions ``[0, n_b)``:

* without CAUSAL ``n_b = T'``;
* with CAUSAL ``n_b = min(T', QP_b + QB_b)``: every position at or after
  ``n_b`` lies after every query of the block, so it is neither fetched for
  the block nor computed; positions below ``n_b`` after a row's own
  position are masked inside the VEC operations.

``n_b`` never decreases with ``b``; ``n_max = n_(NB-1)`` positions are
fetched, in ``NF = ceil(n_max / RC)`` fetch chunks (chunk ``c`` holds
positions ``[c*RC, c*RC + n_c)``, ``n_c = min(RC, n_max - c*RC)``), so a
chunk wholly after every query of the command is not fetched at all.

Pairs. The sequencer walks the pairs ``(b, h)`` of a block ``b`` and a kept
head ``h`` (``KM``), blocks ascending and, within a block, kept heads
ascending; ``j`` is the pair's place in that walk (``j = 0, 1, ...``) and
``s = j mod 2`` its slot (the slot bit toggles per pair); with no kept head
there is no pair: nothing is fetched and no O row is written (the work
area's records are), with IMP_EN the TS runs with VALID 0 (every kept
token gets its ``+0`` update), and the command completes OK. One pair is
one
QK^T MATMUL over all ``n_b`` keys, the passes of its ``QB_b`` rows and one
PV MATMUL over all ``n_b`` keys: the numeric chunk of ``R`` positions stays
inside the VEC operations and the fetch chunk inside the DMA stream, so
the array runs large sub-commands and the INT32 PV sums accumulate inside
the array over the whole row (no partial sums in the work area).

MANY work area (regions in this order, each starting at the next multiple
of 64 bytes from WORK; ``TP = max(NC, 1) * RC`` with ``NC = ceil(T'/RC)`` as
in decode; ``EK``, ``DK`` and ``KS`` as in "Terms"):

================ ================================= ==============================
Region           Size (bytes)                      Use
================ ================================= ==============================
K region         ``NC*RC*KS``                      every kept token's keys
                                                   ``[t][h][dk]``, rows ``KS``
                                                   apart (NIBBLE: the high plane)
V region         ``NC*RC*E``                       every kept token's values
                                                   ``[t][h][d]``, rows ``E`` apart
score slots      ``2*4*QB*TP``                     INT32 scores ``[q][t]`` of a
                                                   pair, slot ``s`` at
                                                   ``s*4*QB*TP``, rows ``4*TP``
                                                   apart
state slots      ``2*8*QB``                        ``m``, ``l`` of row ``r`` at
                                                   ``s*8*QB + 8r``
P slots          ``2*QB*TP``                       u8 ``pq`` ``[q][t]``, slot
                                                   ``s`` at ``s*QB*TP``, rows
                                                   ``TP`` apart
records          ``16*QB + 16*D`` (``+ 16*H``      QK^T records (``QB``), MANY PV
                 with NIBBLE)                      records (``D``), then with
                                                   NIBBLE the decode PV records
                                                   (``H``)
delta buffer     ``4*TP`` (IMP_EN)                 FP32 token deltas ``[t]``
low-plane buffer ``NC*RC*DK`` (NIBBLE)             one head's low plane
                                                   ``[t][dk]``, rows ``D/2``
                                                   apart
low-score buffer ``4*TP`` (NIBBLE)                 INT32 low-plane scores of one
                                                   flagged row ``[t]``
================ ================================= ==============================

Records (written by the sequencer before the first sub-command, two
scratchpad words each): every QK^T record has bias 0, multiplier 0, shift 0
and B zero point Q_ZP; every MANY PV record bias 0, bytes 4..7 OUT_SCALE and
B zero point V_ZP; the decode PV records (NIBBLE) are those of decode. The
work area must lie inside the scratchpad (a descriptor error otherwise,
with the regions above): the resident K and V regions bound ``T'`` by the
scratchpad, for example about 880 tokens of 4 heads of dimension 64 in the
macrocell (``T' * (KS + E) + 40*QB*TP`` bytes within 512 KiB); a longer
sequence runs with KV_STREAM (section "Streamed keys and values
(KV_STREAM)"), whose work area does not depend on ``T'``, or, resident, in
query groups of several commands only when its
keys fit. The work area's contents after the command are not specified.

Sub-commands of MANY (``QS = H*D``, the bytes of a Q row):

* K(c), DMA on K_CHAN for an even ``c`` and on V_CHAN for an odd ``c``,
  ``c < NF``: as decode's K(c) (dense or gather window, dense or pruned
  form, ``ROWS = n_c`` dense, gather window NUM = ``n_c``), with SPAD = K
  region ``+ c*RC*KS``.
* V(c), DMA on V_CHAN for an even ``c`` and on K_CHAN for an odd ``c``: as
  decode's V(c), SPAD = V region ``+ c*RC*E``. The chunks alternate
  between the two channels so that two descriptors are in flight (a
  channel runs its descriptors one at a time, each with a memory round
  trip at its start and end).
* QK(j), ARRAY MATMUL (plain, not GROUPED), rows = keys, columns = queries:
  ``w2`` A_SIGNED, B_SIGNED, OUT_FMT INT32, IN_FMT INT8, A_ZP = K_ZP; ``w4``
  A = K region ``+ h*DK`` (row-major: ``a(t, d)`` is key element ``d`` of
  head ``h`` of position ``t``); ``w8`` A stride ``KS``; ``w5`` B = ``Q +
  q0*QS + h*D`` (``b(d, q)`` the query element, K contiguous), ``w9`` B
  stride ``QS``; ``w7`` P = the QK^T records (column ``q`` uses record
  ``q``: zero point Q_ZP); ``w6`` C = score slot ``s``, ``w10`` C stride
  ``4*TP``; ``w11`` M = ``n_b``, N = ``QB_b``; ``w12`` K = D; ``w13``
  C_TRANS (score ``(t, q)`` at ``C + q*4*TP + 4t``: the buffer is
  ``[q][t]``), with NIBBLE also A_PLANE 1 (the stored scores are ``16*hi``).
  The keys are the A operand so that K_ZP is the per-tensor A zero point
  and the high plane is the A side's nibble plane; the array does the same
  MACs as with queries as rows.
* Row groups of the passes: the VEC operations take at most MAX_HEADS rows
  (the vector unit's row state), so the passes of a pair run per row group
  of ``VR`` rows, ``VR`` the largest power of two of at most
  ``min(ARRAY_ROWS, MAX_HEADS)`` (4 in the smallcell, 16 in the
  macrocell): group ``g`` holds rows ``r0 = g*VR`` to ``r0 + VR_g - 1``,
  ``VR_g = min(VR, QB_b - r0)``, ``G_j = ceil(QB_b / VR)`` groups. The
  offsets of group ``g`` are counters (``r0*4*TP`` and ``r0*TP`` add
  ``VR*4*TP`` and ``VR*TP`` per group).
* P1(j, g), VEC ATT_P1: ROWS = ``VR_g``, COLS = ``n_b``, A = score slot
  ``s`` ``+ r0*4*TP``, A stride ``4*TP``, P = state slot ``s`` ``+ 8*r0``,
  SCALE, ATT_INIT, ROW_MASK the ``VR_g`` rows (bits ``0..VR_g-1``), with
  CAUSAL the MANY bit, CAUSAL and QPOS = ``QP_b + r0``; without CAUSAL
  the operation is the decode one over ``VR_g`` rows (MANY clear: the
  sequencer sets MANY only on an operation that uses a MANY field).
* FLAG(j, g) (NIBBLE), VEC ATT_FLAG: ROWS = ``VR_g``, P as P1(j, g),
  SCALE = L_THR; the flags of the group (bit ``r - r0``) come back on
  ``att_flag``; ``F_j`` collects the groups' flags. Without NIBBLE ``F_j =
  0``.
* P2(j, g), VEC ATT_P2: ROWS = ``VR_g``, COLS = ``n_b``, A and P as P1(j,
  g), C = P slot ``s`` ``+ r0*TP``, C stride ``TP``, SCALE, CAUSAL and QPOS
  as P1(j, g), ROW_MASK the group's rows outside ``F_j``; with a flagged
  row the MANY bit is set and a row outside ROW_MASK has ``pq = 0``
  written at its ``n_b`` positions, so its PV output is zero.
* PV(j), ARRAY MATMUL (plain), rows = queries, columns = dimensions:
  ``w2`` A_SIGNED 0 (P is u8), A_ZP 0, B_SIGNED 1, B_KMAJOR, IN_FMT INT8,
  the ATTN's OUT_FMT, OUT_SIGNED and OUT_ZP; ``w4`` A = P slot ``s``, ``w8``
  A stride ``TP``; ``w5`` B = V region ``+ h*D``, ``w9`` B stride ``E``
  (``b(t, d) = v(t, h, d)``); ``w7`` P = the MANY PV records (zero point
  V_ZP, scale OUT_SCALE); ``w6`` C = ``O + q0*O_STRIDE + h*D*size``, ``w10``
  C stride O_STRIDE; ``w11`` M = ``QB_b``, N = D; ``w12`` K = ``n_b``;
  ``w13`` FP_PATH and, with IMP_EN, IMP_HEAD with ``w14`` IMP_HIDX = ``h``
  (section "Extensions of other units").
* IMP(j) (IMP_EN), VEC ATT_IMP with DELTA: ROWS = ``QB_b``, COLS =
  ``n_b``, A = score slot ``s``, A stride ``4*TP``, P = state slot ``s``,
  SCALE, ROW_MASK the ``QB_b`` rows, MANY, CAUSAL, QPOS = ``QP_b``, ``w15``
  the delta buffer, INIT_FROM
  = ``n_(b-1)`` for the first kept head of block ``b`` (0 for ``b = 0``),
  ``n_b`` for the others (positions never accumulated before start from
  ``+0``).
* TS (IMP_EN), VEC ATT_IMP with STREAM, once after the last IMP: ROWS 1
  (ROW_MASK bit 0 set; STREAM does not use it),
  COLS = ``T'``, A = the delta buffer, A stride ``4*TP`` (one row: not
  used), VALID = ``n_max``; with KL_TOKENS
  ATT_KLIST and B = ``SLOT + 8``. Every kept token gets one update per
  command, ``+0`` for the positions no block reached.

Issue rules (each a compare of counters of issued and completed
sub-commands; "pair ``j - 2`` done" means its PV, its IMP and every
sub-command of its refetch rows completed):

* K(c) in order, from the command's start; V(c) in order once every K
  chunk has been issued, so K's bursts come first on the shared AXI read
  bus (the first QK^T needs the block's keys; the first PV follows the
  pair's passes, which hide V's fetch). No buffer is
  reused, so fetches need no other condition. Each channel completes its
  chunks in order, so with ``e`` even and ``o`` odd chunks of a stream
  completed, its first ``min(2e, 2o + 1)`` chunks have completed; the
  rules below count chunks that way.
* QK(j) when the first ``ceil(n_b / RC)`` K chunks have completed and,
  for ``j >= 2``, pair ``j - 2`` is done (slot ``s`` free). So QK(j+1)
  runs on the array while the vector unit runs the passes of pair j, and
  the array and the vector unit work on different pairs.
* P1(j, g) when QK(j) completed; FLAG(j, g) when P1(j, g) completed;
  P2(j, g) when FLAG(j, g) completed (without NIBBLE: when P1(j, g)
  completed). ATT_P2 takes the groups in the order of ATT_P1, so this is a
  compare of the two operations' counts.
* PV(j) when the ``G_j`` P2 groups of pair ``j`` completed (the P2
  completions reach the sum of ``G`` over the pairs up to ``j``) and
  the first ``ceil(n_b / RC)`` V chunks completed.
* IMP(j) when the P2 groups of pair ``j`` completed, every refetch row of pair ``j`` has its R1
  completed, and IMP(j-1) completed (the delta buffer is updated in pair
  order). TS when the last pair's IMP completed.
* The command completes when every issued sub-command completed; with
  IMP_EN and OK it pulses ``imp_layer_done``.

Pick order of the scheduler: K, V, QK, PV, P1, FLAG, P2, the refetch
sub-commands (KL, LA, R1, P2R, PVR), IMP, TS; one sub-command per pick, as
in decode.

Progressive precision per row (NIBBLE). A flagged row ``(j, r)`` (bit ``r``
of ``F_j``, query ``q0 + r`` of head ``h``) is recomputed on its own; the
refetch queue takes the flagged rows in pair order and, within a pair, row
order, one row at a time, while the main stream goes on with the other
rows of the pair (P2 and PV without the flagged rows) and with later pairs:

* KL(j), DMA on K_CHAN, once per pair with ``F_j`` nonzero: head ``h``'s
  low plane of positions ``[0, n_b)`` into the low-plane buffer (MEM =
  ``K_LO + h*D/2``, ROW_BYTES ``D/2``, PLANES 1, SPAD row stride ``D/2``,
  ``n_b`` rows in chunks of ``RC`` as K(c), one DMA sub-command per chunk,
  with KL_TOKENS the gather window FIRST = ``c*RC``, NUM = ``n_c``), once
  the flags of every row group of pair ``j`` have arrived on ``att_flag``
  (each pulse precedes its FLAG's completion) and every LA of the previous
  flagged pair completed (one low-plane buffer).
* LA(j, r), ARRAY MATMUL as decode's LA with A = the low-plane buffer, B =
  ``Q + (q0 + r)*QS + h*D``, C = the low-score buffer, M = ``n_b``, when
  KL(j) completed and the previous refetch row's R1 completed.
* R1(j, r), VEC ATT_P1 rerun of row ``r``: ROWS 1, COLS ``n_b``, A = C =
  score slot ``s`` ``+ r*4*TP`` (OUT_FMT INT32: the scores ``16*hi + lo``
  replace ``16*hi``), B_MODE 1 with B = the low-score buffer, A, B and C
  strides ``4*TP`` (one row: not used), P = state slot
  ``s`` ``+ 8r``, ATT_INIT, MANY, CAUSAL, QPOS = ``QP_b + r``, when LA(j, r)
  completed.
* P2R(j, r), VEC ATT_P2 of the row: ROWS 1, A as R1, P = state slot ``s``
  ``+ 8r``, C = P slot ``s`` ``+ r*TP``, MANY, CAUSAL, QPOS = ``QP_b + r``,
  when R1(j, r) completed and PV(j) completed (P2R writes the row's
  ``pq``, which PV(j) must read as the zeros of P2(j, g)).
* PVR(j, r), ARRAY MATMUL, the row's output through the grouped form of
  decode's PV with one computed column: GROUPED, GROUP_K = ``n_b``, N =
  ``h + 1`` with GROUP_SKIP = the heads below ``h`` (column ``h`` is the
  row), C_TRANS, A_GKMAJOR (A = V region, A stride ``E``, A_GSTRIDE ``D``,
  A_ZP = V_ZP, A_SIGNED), B_GSTRIDE with B = P slot ``s`` ``+ r*TP`` and B
  stride 0, M = D, K = ``(h + 1)*n_b``, P = the decode PV records, C = ``O +
  (q0 + r)*O_STRIDE``, C stride ``D*size``, the ATTN's output format,
  FP_PATH and, with IMP_EN, IMP_HEAD (its one column is head ``h``), when
  P2R(j, r) completed (PV(j) has completed before it, so the row's zero
  output from PV(j) is written first and replaced). With NIBBLE, ``H *
  T'`` above 65535 is a descriptor error (K of PVR).
* Head order: with one kept head (``H' = 1``, consecutive pairs are blocks
  of the same head), PV(j) also waits until every PVR of pair ``j - 1``
  has been issued; with more kept heads the next pair of the same head,
  ``j + H' >= j + 2``, waits for pair ``j`` through the slot rule. So the
  ARRAY engine, which drains its sub-commands in issue order, gives each
  head's table updates the order of "Numerics of MANY" whatever the timing.

A refetch sub-command that fails ends the command as in decode: a failing
KL (the low-plane read) raises the REFETCH event with ``flt_info = K_LO +
h*D/2`` beside the DMA's own event; a failing LA, R1, P2R or PVR ends it
with that engine's status and event only. A flagged row holds no other row,
block or head of another pair but pair ``j + 2``, which waits for it
through slot ``s``, and with one kept head PV(j + 1).

Numerics of MANY. Section "Numerics" applies per row ``(q, h)`` with the
row's positions ``[0, n_b)`` of its block in numeric chunks of ``R``
positions from position 0 (a masked position inside ``[0, n_b)`` takes part
with ``s = -inf``; positions at or after ``n_b`` do not exist for the row).
The flag of a row uses its own ``l``. The orders of the importance updates:

* Token importance: ``delta(t)`` starts at ``+0`` and adds ``P(q, h, t)``
  (pass 2's values; ``+0`` for a masked position) for the pairs in walk
  order (blocks ascending, within a block kept heads ascending) and, within
  a pair, the block's queries ascending, over the pairs whose ``n_b`` is
  above ``t``, each add ``fl``; then ``s_t[token(t)] = fl(s_t[token(t)] +
  delta(t))`` once per kept position per command (``delta = +0`` where no
  block reached ``t``).
* Head importance: for each pair in walk order and each dimension ``d``
  ascending, ``cs = `` the sum from ``+0`` of ``|o(q, h, d)|`` over the
  block's queries ascending, each add ``fl``, and ``s_h[h] = fl(s_h[h] +
  cs)`` (``D`` table updates per pair). With NIBBLE a flagged row adds
  ``+0`` in its pair's sums (its PV output is zero) and, when its PVR
  drains, one more update ``s_h[h] = fl(s_h[h] + cs_r)`` with ``cs_r`` the
  sum from ``+0`` of ``|o(q, h, d)|`` over ``d`` ascending. Per head, the
  updates of a pair's flagged rows (rows ascending) follow that pair's
  ``D`` updates and come before the next pair of the same head (the head
  order rule of "Progressive precision per row"); updates of different
  heads may interleave, which the tables do not see.

The reference model follows these definitions bit for bit.

Faults of MANY: as decode (descriptor errors before any sub-command, FTAB,
POISON, the owned engines' failures, REFETCH); after a failing completion
nothing more is issued and the command completes with the first nonzero
status once the issued sub-commands completed. O rows and importance
updates of pairs not yet run are not written.

Cycles of the prefill target (macrocell, 64 queries, 256 tokens, 4 heads,
D = 64, INT8 keys, latency 100, CAUSAL clear: 8 pairs, each one QK^T and
one PV of ``32*256*64`` MACs, 1,024 array cycles at the peak rate, and two
ATT_P1 and two ATT_P2 of 16 rows of 256 positions). In the suite on this
design (the CI rehearsal of ff07400) ``test_attn_prefill_util`` measures
47,967 cycles, MAC utilization 34.2%, and ``test_attn_prefill_target``
the causal command at 24,559 cycles with Q_POS0 = 64 (51.2% of it, limit
60%) and 15,083 with Q_POS0 = 0. The phases below were taken on an earlier
design of this release (before the alternation of the fetch channels, the
vector unit's shared lane units and ATT_P1's three lane cycles) by a run of
the target's command (the operands and seed of ``test_attn_prefill_util``)
in the top-level test environment outside the suite, from the engine-port
issue and completion cycles of the ATTN and its sub-commands (cycles from
the ATTN's issue): 48,634 cycles, 33.7%. They were not taken again.

============ ============== ===============================================
Phase        cycles         what runs
============ ============== ===============================================
start        0 - 418        slot and parameter reads, region sizes, the
                            ``2*(QB + D)`` record words
K fetch      418 - 4,045    eight K chunks of 8 KiB on K_CHAN, one
                            descriptor at a time (406 to 631 cycles each,
                            the read bus about 56% busy); V follows on
                            V_CHAN from 2,861 to 8,043
QK(0)        4,048 - 6,416  the first QK^T (2,368 cycles)
passes       6,419 - 47,123 the vector unit without a gap: 16 ATT_P1
                            (1,152 to 1,736 cycles, mean 1,362) and 16
                            ATT_P2 (877 to 1,655, mean 1,177), each issued
                            two cycles after the previous one completed;
                            the array beside it: QK^T 2,928 cycles on
                            average (35% of its peak), PV 1,474 (69%),
                            busy 35,223 cycles in all
end          47,126 - 48,634 the last PV (1,504 cycles), completion
============ ============== ===============================================

The vector unit is the bound: 40,642 of the command's cycles are its
passes, about 5,080 per pair against the array's 4,400. An ATT_P1 of 16
rows of 256 positions takes 823 cycles alone in ``test_vec_rate`` on this
design (against its bound of 671, a listed known failure of the vector
unit; 1,133 on the design of the table), and both passes take up
to 780 cycles more while the next pair's QK^T drains into the same vector
unit (the drain has priority) and shares the scratchpad. Below the vector
unit the QK^T rate is the next bound: 16 tiles of 64 k-steps each, about
183 cycles per tile for 64 of MACs. The target (at most 32,768 cycles)
needs the passes near their bound and QK^T near the PV's rate: with the
passes at their bound (about 2,750 cycles per pair) the array's 4,400 per
pair give about 43,000 cycles (38%); only with both does the command reach
about 50%. Neither is in the sequencer. One sequencer change was built
(a split slot rule, QK(j+2) once PV(j) is issued and ATT_P2 of pair ``j +
2`` once PV(j) completed, with the older pair's ATT_P2 picked before
ATT_P1), which adds array-side overlap; with the vector unit busy from the
first pass to the last it cannot shorten this command, and it was taken
out again (it was not measured on the macrocell; in the smallcell suite it
stopped ``test_attn_many_abort`` on the vector unit's checker
``a_ord_due``). A second change is built: the K and V chunks alternate
between K_CHAN and V_CHAN (section "Sub-commands of MANY"), so that two
descriptors are in flight and the start shrinks. It was measured on the
smallcell only, on a command of the same form scaled to it (4 heads of
dimension 16, 32 tokens, 8 queries: 8 pairs, latency 100, the same
measurement outside the suite, O checked against the model): 6,659
cycles before, 6,271 with it, the first QK^T issued at cycle 1,098
instead of 1,501; on the macrocell it is part of the design that the
suite's figures above measure. Not built, estimated from the table: ATT_P1
and ATT_P2 over the 32 rows of a block with MANY (one operation per pass
and pair instead of two) would take about 2,000 cycles of the passes'
setups off.

Streamed keys and values (KV_STREAM)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With KV_STREAM (``w2`` bit 12, MANY only) the command computes exactly
the MANY command above without it (every byte written outside the work
area, the status and every fault event; section "Numerics of MANY"), but
no key or value stays resident: each pair reads the chunks of K and V of
its head that its block needs into per-chunk buffers, K once per pass
(pass 1 over the scores for ``m`` and ``l``, pass 2 over the scores
again for ``P`` and the PV) and V once, so the work area does not depend
on ``T'`` and ``T'`` up to MAX_TOKENS fits the scratchpad. Queries,
positions, the causal rule, blocks ``b``, ``QB_b``, ``QP_b``, ``n_b``,
row groups ``VR`` and ``G_j`` and the pairs ``(b, h)`` in walk order are
those of section "Many queries (prefill)"; the slot bit is not used.

Not built in the streamed form (descriptor errors, found before any
sub-command): KV_STREAM with NIBBLE, KV_STREAM with IMP_EN. The head
importance of MANY sums ``|o(q, h, d)|`` over the block's queries per
dimension, which needs the PV with rows = queries and the INT32 partial
of the earlier chunks added in its drain; the MATMUL adds a partial
(ACC_C) only in the grouped form, whose rows are the dimensions. The
streamed form below uses the grouped form for its PV and so has no head
sums in the order of MANY.

Terms of the streamed form (per pair ``j = (b, h)``):

* ``N_b = ceil(n_b / RC)`` chunks, chunk ``c`` holding positions
  ``[c*RC, c*RC + n_c)``, ``n_c = min(RC, n_b - c*RC)`` (counted by
  subtracting ``RC``); the chunks at or after ``n_b`` are not read for
  the block.
* Steps of a pass: the VEC operations of a pass run per step; step ``i``
  is chunk ``i``, except that with CAUSAL, ``N_b >= 2`` and ``(N_b -
  1)*RC > QP_b`` (merge) the last step holds the last two chunks
  ``N_b - 2`` and ``N_b - 1``. ``NS_b = N_b - merge`` steps per pass.
  Every step starts at a position ``cs*RC`` (``cs`` its first chunk) at
  or below ``QP_b``, so the VEC operation's ``QPOS = QP_b + r0 - cs*RC``
  is never negative; a step is a whole number of numeric chunks of ``R``
  positions from position 0 (``RC`` is a multiple of ``R``), so ATT_P1
  over the steps in order, each from the state the previous one stored,
  runs the same numeric chunks in the same order as the resident ATT_P1
  over ``[0, n_b)``, and ATT_P2 computes each position on its own.
  ``L_i`` is the step's length (``RC``, the last chunk's ``n_c``, or
  ``RC + n_c`` of the last chunk for a merged step).
* Chunk sequence of a pair: ``u = 0 .. 2*N_b - 1``, ``u = c`` in pass 1
  and ``u = N_b + c`` in pass 2 (chunk ``c``).
* Score offset of ``u`` (positions): ``o(u) = (u mod 2)*RC``, except
  ``2*RC`` for the last chunk of a pass in a merged step when ``u`` is
  even; so a merged step's two chunks are adjacent in ascending order
  (``[RC, 3*RC)`` or ``[0, 2*RC)``). A step's offset is that of its first
  chunk.
* ``SW = 3*RC``: positions per row of the score and P buffers; ``KR = D
  + 8``: row stride of the K buffers (one scratchpad word more than a
  row, as ``KS``).

Streamed work area (regions in this order, each starting at the next
multiple of 64 bytes from WORK; sizes in bytes):

================ ================================= ==============================
Region           Size (bytes)                      Use
================ ================================= ==============================
K buffers        ``2*RC*KR``                       K chunks of one head
                                                   ``[t][d]``, rows ``KR`` apart,
                                                   buffer ``u mod 2`` at
                                                   ``(u mod 2)*RC*KR``
V buffers        ``2*RC*D``                        V chunks of one head
                                                   ``[t][d]``, rows ``D`` apart,
                                                   buffer ``c mod 2`` at
                                                   ``(c mod 2)*RC*D``
score buffer     ``4*QB*SW``                       INT32 scores ``[q][o]`` of
                                                   the pair's chunks in flight,
                                                   rows ``4*SW`` apart
state buffer     ``8*QB``                          ``m``, ``l`` of row ``r`` at
                                                   ``8r``
P buffer         ``QB*SW``                         u8 ``pq`` ``[q][o]``, rows
                                                   ``SW`` apart
records          ``32*QB``                         QK^T records (``QB``), then
                                                   PV records (``QB``)
O partial        ``4*QB*D``                        INT32 PV sums ``[q][d]`` of
                                                   the chunks so far, rows
                                                   ``4*D`` apart
================ ================================= ==============================

So the work area ends ``W_s = 2*RC*KR + 2*RC*D + 12*QB*RC + 8*QB +
3*QB*RC + 32*QB + 4*QB*D`` bytes from WORK, each term but the last
rounded up to a multiple of 64 (it depends on ``D``, ``RC`` and ``QB``
only: not on ``H``, ``T'`` or NQ; NIBBLE and IMP_EN are not built). With
D = 64 it is 33,536 bytes in the macrocell and 3,904 in the smallcell,
and with D = 128 49,920 and 6,976. The bound is that of MANY with ``W_s``
in place of the MANY work area (WORK + ``W_s`` at or below the
scratchpad's end; Q, O and PARAM as for MANY). Records (written before
the first sub-command, two scratchpad words each): each QK^T record as
in MANY (B zero point Q_ZP), each PV record bias 0, bytes 4..7
OUT_SCALE, B zero point 0 (the decode PV record; in the grouped PV the
record of column ``n`` is that of query ``n``). The work area's contents
after the command are not specified.

Sub-commands of pair ``j = (b, h)`` (``QS = H*D``; the fields not listed
are zero; job id, tag and no semaphore fields as in MANY):

* K(j, u), DMA on K_CHAN, chunk ``c`` of head ``h``'s keys for the
  sequence entry ``u`` (``c = u`` in pass 1, ``u - N_b`` in pass 2): ``w2``
  CHAN = K_CHAN, DIR 0, MAX_LEN 255; ROW_BYTES = ``D``, PLANES 1, MEM row
  stride K_TSTRIDE, SPAD = K buffer ``u mod 2``, SPAD row stride ``KR``
  (the last 8 bytes of each row are not written); without KL_TOKENS MEM
  = ``K + h*D + c*RC*K_TSTRIDE`` and ROWS = ``n_c``; with KL_TOKENS
  GATHER and WINDOW (``w14`` FIRST = ``c*RC``, NUM = ``n_c``; ``w1``
  KL_EN, KL_TOKENS, KL_SLOT), MEM = ``K + h*D`` and ROWS = T.
* V(j, c), DMA on V_CHAN, chunk ``c`` of head ``h``'s values: as K(j, u)
  with V, V_TSTRIDE, SPAD = V buffer ``c mod 2``, SPAD row stride ``D``.
* QK(j, u), ARRAY MATMUL (plain), rows = the chunk's keys, columns =
  queries: ``w2`` A_SIGNED, B_SIGNED, OUT_FMT INT32, IN_FMT INT8, A_ZP =
  K_ZP; ``w4`` A = K buffer ``u mod 2``, ``w8`` A stride ``KR``; ``w5``
  B = ``Q + q0*QS + h*D``, ``w9`` B stride ``QS``; ``w7`` P = the QK^T
  records; ``w6`` C = score buffer ``+ 4*o(u)``, ``w10`` C stride
  ``4*SW``; ``w11`` M = ``n_c``, N = ``QB_b``; ``w12`` K = ``D``; ``w13``
  C_TRANS (score ``(t, q)`` at ``C + q*4*SW + 4t``). The same scores as
  the resident QK(j) for these positions.
* P1(j, i, g), VEC ATT_P1 of step ``i`` of pass 1 and row group ``g``:
  ROWS = ``VR_g``, COLS = ``L_i``, A = score buffer ``+ r0*4*SW +
  4*o``, A stride ``4*SW``, P = state buffer ``+ 8*r0``, SCALE, ATT_INIT
  for ``i = 0`` only, ROW_MASK the ``VR_g`` rows; with CAUSAL the MANY
  bit, CAUSAL and QPOS = ``QP_b + r0 - cs*RC``; without CAUSAL the decode
  form (MANY clear).
* P2(j, i, g), VEC ATT_P2 of step ``i`` of pass 2: ROWS = ``VR_g``, COLS =
  ``L_i``, A and P as P1, C = P buffer ``+ r0*SW + o``, C stride ``SW``,
  SCALE, ROW_MASK the group's rows; CAUSAL, MANY and QPOS as P1.
* PV(j, c), ARRAY MATMUL, the grouped form with one group per query
  (rows = dimensions, column ``n`` = query ``q0 + n``): ``w2`` A_SIGNED,
  A_ZP = V_ZP, B_SIGNED 0 (``pq`` is u8), IN_FMT INT8; ``w13`` GROUPED,
  GROUP_K = ``n_c``, C_TRANS, A_GKMAJOR, B_GSTRIDE, ACC_C for ``c > 0``;
  ``w4`` A = V buffer ``c mod 2``, ``w8`` A stride ``D``, ``w14``
  A_GSTRIDE 0 (every group reads the same V rows: ``a(d, n*n_c + t) =
  v(c*RC + t, h, d)``) and GROUP_SKIP 0; ``w5`` B = P buffer ``+ o(N_b +
  c)``, ``w9`` B stride ``SW`` (``b(n*n_c + t, n) = pq(q0 + n, c*RC +
  t)``; B starts at the P buffer's row 0, the block's first query, for
  every PV: the row group ``r0`` offsets only the VEC operations' A, P
  and C, whichever group the VEC walk of the pair is at when the PV
  issues); ``w7`` P = the PV records; ``w11`` M = ``D``, N = ``QB_b``;
  ``w12`` K = ``QB_b*n_c``; with ACC_C (``c > 0``) ``w15`` ACC = the O
  partial and ``w3`` ACC_STRIDE ``4*D`` (C_TRANS: the partial of ``(d,
  n)`` at ``ACC + n*4*D + 4d``), both zero for ``c = 0``. For ``c < N_b - 1``: OUT_FMT INT32 (the integer path:
  the INT32 sum plus bias 0), C = the O partial, C stride ``4*D``; for
  ``c = N_b - 1``: the ATTN's OUT_FMT, OUT_SIGNED and OUT_ZP, FP_PATH, C
  = ``O + q0*O_STRIDE + h*D*size``, C stride O_STRIDE (element ``(d,
  n)`` at ``C + n*O_STRIDE + d*size``). So ``oi`` is the exact (wrapping)
  INT32 sum over all ``n_b`` positions, as the resident PV's, and the
  last chunk applies OUT_SCALE and the output format as it does.

Issue rules within a pair (counters of the pair's issued and completed
sub-commands of each type; every condition is a compare):

* K(j, u) in order, when ``u < 2`` or QK(j, u-2) completed (K buffer
  free).
* V(j, c) in order, when ``c < 2`` or PV(j, c-2) completed (V buffer
  free).
* QK(j, u) in order, when K(j, u) completed and, for ``u >= 2``, every
  VEC operation of the step holding ``u - 2`` completed (its score
  offset free; ``o(u) = o(u-2)`` or the otherwise unused ``2*RC``).
* The VEC operations in order (the steps of pass 1, then those of pass
  2, each step's groups ascending): P1(j, i, g) when every QK of step
  ``i``'s chunks completed; P2(j, i, g) when every QK of its chunks
  completed, every P1 of the pair completed (the state is final), and
  PV(j, c) completed for the chunks ``c`` up to ``c_l - 2`` (``c_l`` the
  step's last chunk: the P buffer offsets it writes are free). P1(j, i,
  g) needs no compare with P1(j, i-1, g), whose stored ``m`` and ``l``
  it reads: the VEC operations go to the vector unit in order, which
  holds one VEC at a time and completes it only once every store of it
  has been granted (vector unit page, sections "VECTOR commands" and
  "Completion"), so the state read of a later VEC sees the state that
  an earlier one stored, whatever the row group between them.
* PV(j, c) in order, when V(j, c) completed, the P2 operations of the
  step holding ``c`` completed, and PV(j, c-1) completed (the ACC_C read
  of chunk ``c`` sees the partial of chunk ``c - 1``).
* Pair ``j + 1`` issues its first sub-command once every sub-command of
  pair ``j`` completed (pairs run one after the other; with no kept head
  there is no pair). The command completes when the last pair's
  sub-commands completed.
* Pick order within a pair: K, V, QK, PV, VEC; one sub-command per pick,
  at most one every three cycles, as in MANY.

Traffic (what the DMA reads): for each pair ``(b, h)`` and each chunk
``c < N_b``, the rows of head ``h`` of the positions ``[c*RC, c*RC +
n_c)`` of K twice (pass 1 and pass 2) and of V once; each row is ``D``
bytes at ``K + token*K_TSTRIDE + h*D`` (V: ``V + token*V_TSTRIDE +
h*D``), ``token`` the position (KL_TOKENS: the list entry ``i_t``). So
the command reads ``2*D*H'*S`` bytes of K and ``D*H'*S`` of V, with
``H'`` the kept heads and ``S`` the sum of ``n_b`` over the blocks: each
block reads every key of its kept heads below ``n_b`` twice and every
value once, and with CAUSAL no position at or after ``n_b`` for that
block (the AXI bursts carry these rows; a row that does not start or
end on a bus-beat boundary is carried by whole beats).

Faults and abort of the streamed form: as MANY. A chunk fetch (K or V)
that completes with SLVERR, DECERR or TIMEOUT fails the command with
that status, the DMA raising its own event; a failing QK, VEC or PV
likewise; after a failing completion nothing more is issued and the
command completes with the first nonzero status once the issued
sub-commands completed; a poisoned word of the work area read by a
sub-command ends it with POISON and that engine's event. O rows of pairs
whose last PV has not drained are not written (a pair's earlier PVs
write only the O partial). Abort and deadline expiry as in "Abort,
faults and watchdog": nothing is issued or written after the abort and
the sequencer returns to idle.

Cycles of the streamed form: not a target of this page. Its PV runs in
the grouped mode (``ARRAY_ROWS`` MACs per cycle, :doc:`opseq`, section
"Grouped MATMUL, nibble-plane A, transposed output"), so a pair's PV takes about
``QB_b * n_b * D / ARRAY_ROWS`` array cycles instead of the resident
plain PV's ``QB_b * n_b * D / (ARRAY_ROWS * ARRAY_COLS)``, its QK^T runs
twice, and pairs do not overlap; the measured figures are in the README's
"Measured results".

What was run (smallcell, every checker bound, the streamed scheduler's
``nh_attn_kvs_chk`` included): ``test_attn_many_stream_random``,
``test_attn_many_stream_both``, ``test_attn_many_stream_slverr``,
``test_attn_many_stream_abort`` and ``test_attn_many_stream_desc_errors``
pass, and so do the earlier attention tests (``-k attn``, the sequencer's
unit bench included) and ``test_pruned_layers``; the resident form's
``test_attn_many_random``, ``test_attn_many_nibble_imp`` and
``test_attn_cascade_job`` end in the same simulated cycle as on the
design before the streamed form (a build of that design's RTL with the
same tests). The sequencer's unit bench (its ten tests, which check the
resident MANY and the decode sub-commands word for word) passes in both
configurations; it has no expansion model of the streamed sub-commands.
On the macrocell: ``test_attn_many_stream_macro`` (8 queries) and
``test_attn_many_stream_macro_cols`` (24 queries: two column tiles of
QK^T, two column blocks of the grouped PV, two row groups of the passes,
7 chunks with the causal merge) pass, O bit for bit against the model
(26,757 cycles for the 24 queries, 22,330 for the 8, "STREAM MACRO");
grouped ACC_C chains of the streamed PV's shape (one V chunk read by
every group, C_TRANS, INT32 partials, BF16 last chunk) with 24 queries
over two chunks and 16 over two, and 24 queries in one chunk, matched the
model in a run outside the suite; the resident form's
``test_attn_many_random`` and ``test_attn_prefill_target`` passed and
``test_attn_prefill_util`` measured 49,720 cycles (the listed known
failure's figure) on the design before the correction below, and were not
rerun after it. The correction: the streamed O was wrong on the
macrocell when a block had more than 16 queries and two or more chunks,
because the P register took the VEC walk's row group ``r0`` with every
pick and a PV picked while the walk stood at the second group read its B
at ``16*SW`` bytes into the P buffer (a record of the engine-port
descriptors of ``test_attn_many_stream_macro_cols``: the PVs of chunks 0
and 1 at P buffer ``+ 16*SW + o``); the row group now goes only with a
VEC pick (``nh_attn_kvs``, and ``nh_attn_kvs_chk`` asserts it). With one
group ``r0`` is always 0, and with one chunk the PV is picked after the
walk's end, which is why those commands matched. The ATT_P1 state chain
was not the cause: the same record shows each VEC operation issued only
after the previous one completed. After the correction, on the
smallcell, ``test_attn_many_stream_random``, ``_both``, ``_slverr``,
``_abort``, ``_desc_errors``, ``test_attn_many_random`` and the
sequencer's unit bench (its ten tests) pass; the runs outside the suite
with NQ = 17, 32 and the prefill target's 64 queries streamed were not
repeated.

Ports
-----

``nh_attn`` (all in the core clock domain):

=================== ============== ======= ====================================
Signal              Width          Dir     Meaning
=================== ============== ======= ====================================
clk, rst            1              in      clock, synchronous active-high reset
cmd_* cpl_* busy    (issue port)   both    the ATTN engine issue port
progress quiesced                          (:doc:`../interfaces`, "Engine issue
abort_req                                  ports"); ``progress`` pulses for
                                           each sub-command issued or completed
att_own             6              out     bit ``e`` (DMA0..DMA3, ARRAY,
                                           VECTOR): the engine's issue port is
                                           the sequencer's (from the command's
                                           acceptance to its completion; low
                                           from the cycle after ``abort_req``)
att_cmd_valid       6              out     offer of a sub-command to engine
                                           ``e`` (at most one bit high)
att_cmd_ready       6              in      ``cmd_ready`` of engine ``e``
att_cmd_desc        512            out     the sub-command, shared
att_cmd_tag         4              out     the ATTN's ``cmd_tag``
att_cpl_valid       6              in      ``cpl_valid`` of engine ``e``
att_cpl_status      6*8            in      ``cpl_status`` of engine ``e``
att_req_*           (client)       out     one scratchpad lane: slot header and
att_rsp_*                          in      parameter reads, record writes
flt_*               (event port)   out     DESC, FTAB, POISON, REFETCH
att_flag_valid      1              in      pulse from the vector unit: flags of
                                           the ATT_FLAG in progress
att_flag            MAX_HEADS      in      row ``r`` flagged in bit ``r``
ftab_loaded         4              in      the vector unit's loaded regions
                                           (level, registered)
imp_cleared         1              in      from the SELECT engine
imp_layer_done      1              out     pulse to the SELECT engine
kl_base, kl_shift   (registers)    in      KL_BASE and KL_SHIFT
=================== ============== ======= ====================================

Top-level routing (``nh_npu_top``): for each owned engine ``e``, the
engine's ``cmd_valid`` and ``cmd_desc`` are the sequencer's while
``att_own[e]``, else the command processor's; the command processor sees
``cmd_ready[e] & ~att_own[e]`` and ``cpl_valid[e] & ~att_own[e]``; the
sequencer sees ``cmd_ready[e] & att_own[e]`` and ``cpl_valid[e] &
att_own[e]``. ``att_own`` is a register of the sequencer, so the selects
add one gate after flops. The sequencer's scratchpad lane shares the SELECT
engine's client port ``sel`` through ``nh_attn_spmux``: a pending request of
the sequencer (at most three reads and ``4*H + H`` writes per command) is
presented instead of the selector's, whose ready is low in that cycle, and a
shift register of ``NH_SPAD_RD_LAT`` owner bits returns each response to
its requester. The sequencer has a fault event port of its own on the fault
manager (port 6).

Abort, faults and watchdog
--------------------------

On ``abort_req`` the sequencer withdraws its offer in the same cycle (the
valid is gated by ``abort_req``, as the command processor's), issues
nothing more, drops its state, and the owned engines drop their work in
flight (their own abort behavior); nothing more is written. The
sequencer's ``quiesced`` is a register that rises the cycle after
``abort_req`` once its scratchpad reads are answered (at most
``NH_SPAD_RD_LAT + 1`` cycles) and the POISON event below has left; the
command processor waits for every engine's ``quiesced``. A poisoned slot
header or parameter record word whose response came back before the abort
(single query and MANY, which share these reads), in a command that the
abort drops before its POISON event is out (in the header reads, the check
after them or the end state), raises that event in the cycle after the
abort's first, with the first poisoned word's scratchpad byte address: the
command's only POISON event, as it would have been at its end. A response
in the abort's first cycle or later is not taken. ``progress`` pulses for each sub-command issued or
completed and each scratchpad access of the command's start. Faults:
descriptor errors (``NH_FLT_DESC``), FTAB (``NH_FLT_FTAB``), a poisoned
slot header or parameter word (``NH_FLT_POISON``), ``NH_FLT_REFETCH``
(low-plane refetch error), and the faults of the owned engines'
sub-commands with the ATTN command's job id.

Extensions of other units
-------------------------

The sequencer needs these fields; every one is zero in today's commands, so
today's behavior is unchanged.

* DMA: the gather/scatter window (``w2`` bit 6 WINDOW, ``w14`` FIRST and
  NUM), as specified for the DMA; nothing else.
* ARRAY (MATMUL), on top of the mode word ``w13`` of the grouped MATMUL
  (GROUPED, GROUP_K, A_PLANE, C_TRANS):

  * ``w13`` bit 4 A_GKMAJOR (GROUPED only): ``a(m, n*GROUP_K + j) = A[j*A_stride
    + n*A_GSTRIDE + m]`` (a K-major A whose group ``n`` starts ``A_GSTRIDE``
    bytes further); ``w14`` bits 31:16 A_GSTRIDE (bytes, zero without
    A_GKMAJOR). A_PLANE nonzero with A_GKMAJOR is a descriptor error.
  * ``w13`` bit 5 B_GSTRIDE (GROUPED only): ``b(n*GROUP_K + j, n) =
    B[n*B_stride + j]`` (group ``n`` of B starts ``B_stride`` bytes
    further; clear: ``B[k]`` as the grouped MATMUL defines).
  * ``w13`` bit 6 ACC_C (GROUPED only, INT8): the drain adds the INT32
    partial at ``ACC + n*ACC_STRIDE + 4m`` (C_TRANS) or ``ACC + m*ACC_STRIDE +
    4n`` to ``acc`` (``acc' = wrap32(acc + partial)``) before the output
    path; ``w15`` ACC (scratchpad byte address), ``w3`` bits 31:16
    ACC_STRIDE (bytes), both multiples of 8. The drain's partial reads of a
    tile are ordered after the stores of every earlier tile of the unit.
  * ``w13`` bit 7 FP_PATH: an INT8 or INT32 output takes the floating-point
    output path (record bytes 4..7 an FP32 scale) instead of the integer
    path.
  * ``w13`` bit 8 IMP_HEAD (GROUPED only): the vector unit sums ``|v|`` (the
    FP32 ``v`` of the floating-point output path, before the output
    conversion) of each column that is not skipped, over the rows in
    ascending order (tiles in row order), each add ``fl`` from ``+0``, and
    sends ``(n, sum)`` on ``imp_head_*`` once the column's last row tile has
    drained; the command completes after the last beat is accepted.
  * ``w14`` bits 15:0 GROUP_SKIP (GROUPED only): group ``n < 16`` with bit
    ``n`` set is skipped as a pruned head (k-steps not run, column not
    written), in addition to KL_HEADS.
  * Tile information (operand sequencer to vector unit): ``ti_c_trans``,
    ``ti_acc_en``, ``ti_acc_addr``, ``ti_acc_stride``, ``ti_fp_path``,
    ``ti_imp_head`` and ``ti_col0`` (the tile's first column, for the head
    index).
  * ``w13`` bit 8 IMP_HEAD without GROUPED (the PV of MANY): ``w14`` bits
    7:0 IMP_HIDX, bits 31:8 zero, HM_N and HM_K clear and IN_FMT not INT4
    (descriptor errors otherwise); every column's sum (over the rows of its
    column block in ascending order, each add ``fl`` from ``+0``) is sent
    as an update of head IMP_HIDX, columns in ascending order, and the
    command completes after the last update is accepted, as for the grouped
    form; tile information ``ti_imp_hidx`` and ``ti_imp_one`` (every column
    to one head); the sequencer issues it for the PV of MANY with IMP_EN.
  * MANY needs no other MATMUL field: its QK^T is a plain MATMUL with
    A_PLANE (NIBBLE) and C_TRANS, its PV a plain MATMUL with B_KMAJOR and
    FP_PATH, its row recompute the grouped forms of decode (GROUP_SKIP
    below the row's head, B_GSTRIDE with B stride 0).
  * ``w13`` bits 15:9 stay reserved.
* VECTOR: the four VEC operations of section "VEC sub-operations" with
  their MANY fields, the ``att_flag_valid``/``att_flag`` port, the ``ftab_loaded`` output, the
  token stream on ``imp_tok_*`` (ATT_IMP) and the head stream on
  ``imp_head_*`` (IMP_HEAD tiles).
* Command processor: the reservation (built).

VEC sub-operations
------------------

VEC descriptors (``w0`` OPCODE 0x30) with OP 0x20..0x23. Fields common to
the four: ``w3`` ROWS (1..MAX_HEADS) and COLS; ``w4``/``w5`` A and its row
stride; ``w10`` P = the state buffer of row 0 (``m`` of row ``r`` at ``P +
8r``, ``l`` at ``P + 8r + 4``, FP32); ``w11`` SCALE (FP32); ``w13`` bits 15:0
ROW_MASK (row ``r < 16`` with a clear bit is neither read nor written and
takes no part in sums and flags; rows at or above 16 always take part) and
bits 31:16 zero (without MANY); ``w12``, ``w14``, ``w15`` zero without
MANY (below); ``w2`` bit 22 ATT_INIT and bit 23 ATT_KLIST (only where listed; zero
otherwise); A_FMT INT32 (``NH_VF_INT32``) for ATT_P1, ATT_P2 and ATT_IMP;
addresses and strides multiples of 8. Any other value is a descriptor error
of the vector unit. Regions used: ATT_P1 EXP2; ATT_P2 and ATT_IMP EXP2 and
RECIP; ATT_FLAG none (FTAB status as a VEC).

* ATT_P1 (0x20): pass 1 over COLS positions of each row in the numeric
  chunks of ``R`` positions in order (positions past COLS in the last chunk
  contribute ``+0``), as section "Numerics" defines. Element ``(r, t)`` of A
  is the INT32 score; with B_MODE 1 (B_FMT INT32, ``w6``/``w7`` B and its
  stride) the integer score is ``a + b`` (wrapping; A holds ``16*hi`` and B
  ``lo``), and it is stored at
  ``C + r*C_STRIDE + 4t`` (``w8``/``w9``, OUT_FMT INT32; C = A is allowed);
  without B, OUT_FMT is 0 and nothing but the state is written. ATT_INIT:
  the rows start from ``m = -inf``, ``l = +0`` instead of the stored state.
  The state of each row is written back once, after its last chunk.
* ATT_FLAG (0x21): ``flag(r) = ROW_MASK(r) & (l(r) > L_THR)`` (FP32 compare,
  false with a NaN; L_THR in SCALE); ``att_flag_valid`` pulses once with
  ``att_flag`` (bit ``r``) before the command's ``cpl_valid``; COLS is 1;
  nothing is written.
* ATT_P2 (0x22): ``r = recip(l)``, ``P(t) = fl(exp(fl(s - m)) * r)``,
  ``pq = u8(fl(P * 255))`` with ``s = fl(fp32(a) * SCALE)``, stored as u8 at
  ``C + r*C_STRIDE + t`` (OUT_FMT INT8, OUT_SIGNED 0); a row with ``m =
  -inf`` gives ``pq = 0``.
* ATT_IMP (0x23): recomputes ``P`` as ATT_P2 and sums it per position over
  the rows in ascending order, each add ``fl`` from ``+0``; position ``t``
  updates token ``t``, or with ATT_KLIST token ``B[t]`` (u16 list at ``w6``
  B). The updates go out on ``imp_tok_*`` as beats of aligned pairs: two
  consecutive positions whose tokens are ``2p`` and ``2p+1`` form one beat
  with mask ``2'b11``, any other token a beat of its own with one mask bit;
  tokens in position order. The command completes after its last beat is
  accepted.

MANY fields of the four operations (``w14`` bit 0 MANY; every field below
zero without it, a descriptor error of the vector unit otherwise; the
sequencer sets MANY only on the operations that use one of the fields, so
a MANY command without CAUSAL, NIBBLE and IMP_EN issues decode-form
operations):

* ``w14`` bit 0 MANY: rows are queries of one head (ROWS 1..ARRAY_ROWS,
  ATT_FLAG 1..MAX_HEADS, the width of ``att_flag``; ROW_MASK 32 bits,
  rows 16 to 31 in ``w13`` bits 31:16). ATT_P2 with MANY writes ``pq = 0`` at the
  COLS positions of a row below ROWS that is outside ROW_MASK (its state
  is not read); the other operations leave such a row alone, as without
  MANY.
* ``w14`` bit 1 CAUSAL (MANY only): position ``t`` of row ``r`` is masked
  when ``t > QPOS + r`` (17-bit unsigned compare), ``QPOS`` = ``w12`` bits
  16:0 (``w12`` bits 31:17 zero; ``w12`` zero without CAUSAL). A masked
  position has ``s = -inf`` in every operation: in ATT_P1 it takes part in
  its chunk's maximum and sum as ``-inf`` and ``exp(-inf) = +0`` (ATT_P1
  with B_MODE 1 still stores ``a + b`` at it), in ATT_P2 ``pq = 0``, in
  ATT_IMP ``P = +0``, which is added like any ``P``.
* ``w14`` bit 2 DELTA (ATT_IMP with MANY): the per-position sum over the
  rows in ascending order starts, for position ``t < INIT_FROM`` (``w14``
  bits 31:16), from the FP32 word at ``w15 + 4t`` (the delta buffer, a
  multiple of 8) and for ``t >= INIT_FROM`` from ``+0``; each add ``fl``;
  the result is written to ``w15 + 4t``; no beat goes out on ``imp_tok_*``.
  ATT_KLIST must be clear. Two positions share a word: the operation
  writes whole words (both positions of a pair, the odd position of a
  last odd COLS written as ``+0`` in the upper half), so COLS rounds up to
  an even number of words written. Only the words of the positions below
  ``min(INIT_FROM, COLS)`` are read. With no row taking part (every row
  below ROWS outside ROW_MASK) the result of each position is its start
  value: the words below INIT_FROM are written back unchanged and the
  others become ``+0``.
* ``w14`` bit 3 STREAM (ATT_IMP with MANY, DELTA clear, ROWS 1, CAUSAL
  clear, SCALE and P zero): no exp, no reciprocal; the value of position
  ``t`` is the FP32 word at ``A + 4t`` for ``t < VALID`` (``w14`` bits
  31:16) and ``+0`` (not read) for ``t >= VALID``; the values go out on
  ``imp_tok_*`` as ATT_IMP's sums do (pairs, ATT_KLIST tokens), and the
  command completes after its last beat is accepted. ROW_MASK is not used
  (any value; TS leaves it zero), and only the words of the positions below
  ``min(VALID, COLS)`` are read.
* ``w15`` is zero except with DELTA; ``w14`` bits 15:4 are zero, bits
  31:16 zero except with DELTA or STREAM. DELTA and STREAM together are a
  descriptor error. Regions used are those of the operation (STREAM:
  none).

The importance ports of the SELECT engine (:doc:`../interfaces`,
"Importance update streams") are driven by the vector unit; the sequencer
drives only ``imp_layer_done`` and reads ``imp_cleared``.

Implementation
--------------

================= =============================================================
Module            Function
================= =============================================================
nh_attn           ATTN issue port, command fields, static checks, command
                  states, status, fault events, ownership, completion and
                  ``imp_layer_done``
nh_attn_setup     the setup steps of a command: slot header and parameter
                  reads through the scratchpad lane (one request register,
                  the first poisoned word), the checks that depend on them,
                  the chunk shape, the products on one multiplier, region
                  sizes and bases, the work-area, MANY and function-table
                  checks, column record writes
nh_attn_sched     issue of the sub-commands: the decode scheduler with its
                  descriptor builder, the MANY schedulers (``nh_attn_mq``),
                  and the parts they share: one ``nh_attn_cpl``, one ``nh_attn_fetch``, one
                  ``nh_attn_status`` and one ``nh_attn_offer``
nh_attn_cpl       completion tracking: FIFOs of the issued types
                  (``nh_fifo_flop``, four entries per owned engine), completion
                  counters, first failing status
nh_attn_fetch     the K and V fetch streams' chunk counters and memory
                  addresses (the running address adds ``TSTRIDE << log2(RC)``
                  per chunk)
nh_attn_status    error state and end of the running scheduler's command:
                  first failing status, ``done``, the REFETCH fault's
                  address, ``progress``
nh_attn_offer     the offer register: the descriptor and engine of the
                  running scheduler's P register stage, offered one-hot and
                  held until taken
nh_attn_seq       decode sub-command scheduler: issue counters of each stream
                  and the issue rules, head sets of the refetch queue, pick,
                  P register, run state
nh_attn_desc      decode descriptor builder (combinational, between the P
                  register and the offer register)
nh_attn_many      MANY scheduler: setup (``n_max``, ``NF``), the K, V, QK^T,
                  PV, IMP and TS streams, issue counters and rules, run state
nh_attn_many_pick pick of the MANY scheduler: the page's order, the fields of
                  the picked sub-command, the row-group walks of the passes
nh_attn_many_pair pair walk of the QK^T stream, its pipelined block fields
                  and the two-entry slot table
nh_attn_many_gw   row-group walk of one pass (ATT_P1, ATT_FLAG, ATT_P2),
                  three instances
nh_attn_many_rfq  refetch queue of the flagged rows (NIBBLE): flag masks
                  per slot, the KL chunk walk, four row walkers, the
                  refetch issue rules and the rules they add to the main
                  stream
nh_attn_many_rw   row walker of one refetch stage (LA, R1, P2R, PVR)
nh_attn_many_desc P register and descriptor builder of the MANY
                  sub-commands
nh_attn_mq        the two MANY schedulers (resident ``nh_attn_many`` with
                  ``nh_attn_many_desc``; with KV_STREAM ``nh_attn_kvs``
                  with ``nh_attn_kvs_desc``) and the select of the running
                  one's pushes, P register stage, pick, run and end
nh_attn_kvs       scheduler of MANY with KV_STREAM: the pair walk
                  (``nh_attn_many_pair``, one pair at a time), per pair the
                  chunk sequence of K, QK^T, V and PV, the VEC steps with
                  the causal merge, completion counts of the pair, the
                  issue rules, pick
nh_attn_kvs_desc  P register and descriptor builder of the KV_STREAM
                  sub-commands
nh_attn_spmux     merge of the sequencer's scratchpad lane into the selector's
                  client port ``sel``, response owner shift register
================= =============================================================

Command steps (one command at a time; these run once per command, so they
are sequential): accept; static checks (one cycle, registered); up to three
reads (slot header with KL_TOKENS or KL_HEADS, the two words of the
parameter record), one request register, responses in order; the checks on
COUNT, K_ZP, IMP_EN and MANY with the chunk shape (``T'``, ``NC``, the last
chunk's length, ``TP``, ``KM``, pruned form) in one cycle; the region bases,
one region per cycle with one adder (``H*TP`` in the first cycle and, for
the NIBBLE bound of MANY, ``H*T'`` in the second, on the multiplier of the
MANY products); the work-area bound and the function-table check; ``4*H``
record words (and ``H`` zero words with ``T' = 0``); then the scheduler.
From acceptance to the first sub-command offer: about ``22 + 4*H`` cycles
with every scratchpad access granted at once. A MANY command adds four
cycles of products (``TP*KS``, ``TP*E``, ``NQ*E`` and ``(NQ-1)*O_STRIDE``
on one 20 x 17 multiplier, for the K and V regions and the Q and O bounds)
and writes ``2*(QB + D)`` record words instead of ``4*H``; its scheduler
then spends three setup cycles (``n_max``, ``NF``) before the first pick.
The region bases, the second buffers and slots, and the scratchpad
addresses that the schedulers keep (the Q and O rows of the pair walk and
the slot table, the offsets of the row-group walks and of the row walkers,
the running scratchpad addresses of the fetches) are ``BADDR_W + 1`` bits
wide (the scratchpad's end included), and ``T'``, ``NC`` and ``TP`` are as
wide as ``MAX_TOKENS`` needs: they are read only by a command that has
passed the bounds and range checks, whose every such address and count
fits. The descriptors carry them zero-extended to their 32-bit fields.

MANY scheduler (``nh_attn_many``): the pair walk (``nh_attn_many_pair``)
holds the head, the remaining queries, ``QP_b`` and the Q and O row
addresses of the block (each block step adds ``QB*H*D`` and
``QB*O_STRIDE``, no multiply); the block's ``QB_b``, ``QP_b + QB_b``,
``n_b`` and its chunk count follow in four register stages, and QK^T is
not picked in the four cycles after a block step. At the pick of QK(j) the
pair's fields go into entry ``j mod 2`` of the slot table (with INIT_FROM
and the PVR's K ``(h + 1)*n_b``, a 5 x 16 product of registers), which
every later sub-command of the pair reads; the entry is rewritten only by
QK(j+2), which waits for pair ``j`` to be done. The three passes walk the
row groups with offset counters (``nh_attn_many_gw``); ``nh_attn_cpl``
counts the completions of every type in 16 bits, the K chunks completed on
V_CHAN and the V chunks completed on K_CHAN (the odd chunks) apart. The refetch queue
(``nh_attn_many_rfq``) ORs the ``att_flag`` pulses, one per FLAG in issue
order, into the flag mask of the pair's slot (cleared at its QK) and marks
a pair's flags final after its last row group's pulse. Each of the four
row stages has a row walker (``nh_attn_many_rw``): at a pair whose flags
are final it passes the pair in one cycle when no row is flagged, else
scans the pair's rows one per cycle from row 0 (at most ``QB_b`` cycles
per pair, against sub-commands of hundreds of cycles) and stops at each
flagged row until it is picked, its offsets (the LA's Q row, ``r*4*TP``,
``r*TP``, the PVR's O row) stepping by an add per row, no multiply. The
KL chunks follow the LA walker's pair with a chunk counter and running
memory and scratchpad addresses. For the slot rule the queue keeps, per
slot, the count of PVRs picked when the PVR walker left the pair. The
pick (``nh_attn_many_pick``) and the P register (``nh_attn_many_desc``)
are MANY's own. The two schedulers never run at once and share, in
``nh_attn_sched``, one completion tracking (``nh_attn_cpl``: the running
scheduler pushes the types it issues and reads its counters), the K and V
chunk counters and memory addresses (``nh_attn_fetch``: both schedulers
fetch the chunks of K and of V in order; the MANY scheduler keeps the
scratchpad addresses of its resident regions and the decode scheduler the
late V and the low-plane addresses), one error state and end of the
command (``nh_attn_status``) and one offer register (``nh_attn_offer``),
which takes the descriptor of the running scheduler's P register stage.

Scheduler: each cycle in which nothing is in the P or offer register, the
first eligible sub-command in the order K, KL, V, VL, A, LA, PV, PVL, P1,
FLAG, R1, P2H, P2U, IMP whose engine shows ``cmd_ready`` and whose
completion FIFO has room is picked (the rules of "Order and overlap" and
"Progressive precision", each a compare of 16-bit counters); the P register
holds its chunk, head, buffer, length, memory address (the dense fetches
keep a running address that adds ``TSTRIDE << log2(RC)`` per chunk) and
head offsets (``h*D`` by a shift, ``4*h*TP`` as four shifted terms); the
builder forms the descriptor into the offer register. One sub-command
leaves every three cycles at most; each runs hundreds of cycles in the
target, so the issue rate never limits the DMA or the array. Up to four
sub-commands are outstanding per owned engine.

Fault events: DESC (``flt_info`` 7:0 opcode, 11:8 queue slot), FTAB, POISON
(the word's scratchpad byte address), REFETCH (``K_LO + h*D/2``), one per
command except REFETCH, which is raised when the failing completion
arrives; the command's own event leaves in the cycle of its ``cpl_valid``.
The sequencer has fault port 6 of the fault manager (``FLT_PORTS`` is 7).

``ATTN_PRESENT`` is 1 in both configuration wrappers; with 0 the command
processor completes ATTN with NO_ENGINE and a descriptor fault, and the
reference model's configuration (``attn_engine``) must then be off too.

Verification: the checkers ``nh_attn_chk`` (issue port, one offer at a time
and only to an owned engine, offers and scratchpad requests held until taken
and withdrawn while ``abort_req`` is high, ownership only while busy, fault
sources) and ``nh_attn_route_chk`` (the command processor offers nothing to
an owned engine, and an engine becomes owned only when every command the
command processor gave it has completed) are bound in every top-level build;
the properties of both hold with ``ATTN_PRESENT`` 1. Top-level tests
(written from this page, the model giving every expected value, on the
smallcell): ``test_attn_decode_random`` (dense, keep lists, head masks, both
output formats), ``test_attn_nibble`` (progressive precision with flagged
heads), ``test_attn_refetch_slverr`` (a low-plane refetch that returns
SLVERR: REFETCH and DMA records, nothing written after the abort),
``test_attn_refetch_overlap`` (low-plane bursts delayed by thousands of
cycles while the array computes other heads), ``test_attn_abort``
(software abort and deadline expiry in each phase),
``test_attn_layers`` (importance streams over two layers, then SELECT and
a pruned layer) and ``test_attn_keep_order`` (a list descending across two chunks ends
with the DMA's DESC_ERR); ``test_attn_target`` on the macrocell (below).
All pass in this release's suite. The sequencer's unit bench
(``dv/tests/unit/attn``, engine stubs and an independent expansion model
of the sub-commands, ``KS`` included, decode and MANY with NIBBLE and
IMP_EN) passes its ten tests in both configurations, among them
``test_attn_seq_many_nibble_imp`` (the MANY sub-commands word for word and
their issue rules with no, one, every and several flagged rows, one kept
head, a held, a failing and an aborted low-plane fetch) and
``test_attn_seq_many_random`` (random MANY commands); the readings it
takes where this page leaves a field open are listed in
:doc:`../testplan_units` ("Attention sequencer bench").

MANY, what was run (smallcell, every checker and the MANY cover points
``nh_attn_many_cov`` bound): ``test_attn_many_random`` matches the model
bit for bit on its MANY jobs (dense and keep-list keys, Q_POS0, CAUSAL on
and off, head masks, partial blocks, INT8 and BF16), and
``test_attn_many_abort`` (software abort and deadline expiry of a CAUSAL
command over a keep list in the fetch, QK^T, PV and the tail, with K or V
read bursts outstanding at the fetch's aborts) passes; the NIBBLE-only
jobs of ``test_attn_many_nibble_imp`` (no, some and every row flagged)
match the model bit for bit; with IMP_EN (the vector unit's ATT_IMP
DELTA and STREAM and the non-grouped IMP_HEAD), ``test_attn_many_nibble_imp``,
``test_attn_many_abort_nibble_imp``, ``test_attn_many_refetch_slverr`` and
``test_attn_cascade_job`` match the model too, and
``test_attn_cascade_decode`` and the decode tests above pass. The
macrocell (``VR = 16``: two row groups per block) runs the prefill target
in ``test_attn_prefill_target`` (O and the causal runs) and
``test_attn_prefill_util`` (the MAC utilization, a known failure).
``make lint`` and ``make elab`` check the unit in both configurations;
``make syn-block-attn`` synthesizes it alone with the smallcell parameters
(flattened). With the streamed form (``nh_attn_mq``, ``nh_attn_kvs``,
``nh_attn_kvs_desc``), after the row-group correction (section "Streamed
keys and values (KV_STREAM)"): 37,358 cells, 5,040 um2, worst slack
+289.4 ps (in2reg, a DMA channel's ``cmd_ready`` into the MANY
scheduler's pass-2 count; reg2reg +867.5 ps, reg2out +1,227.0 ps, in2out
+376.7 ps; 4,735 flops). Its first run: 37,483 cells, 5,040 um2, worst
slack +301.3 ps at
2,500 ps (in2reg, an owned engine's ``cmd_ready`` through the decode pick
into the decode P register's head offset; reg2reg +605.1 ps, a command
field through the MANY products' multiplier; reg2out +1,224.4 ps; in2out
+376.7 ps; 4,735 flops); the same design without the reset of the
streamed pair's counters gave 37,602 cells and +254.1 ps, and with its
chunk and operation counters 16 bits wide instead of the widths
MAX_TOKENS needs 40,065 cells and +187.8 ps. Before the streamed form: 31,278 cells, 4,230 um2, worst slack +252.8 ps at 2,500 ps
(in2reg, an owned engine's ``cmd_ready`` through the decode pick into a
head set of the refetch queue; reg2reg +676.0 ps, a command field through
the MANY products' multiplier into a product register; reg2out +1,224.2
ps, the scratchpad request; in2out +374.7 ps, ``abort_req`` to
``att_cmd_valid``; 4,042 flops), below the about 40,000 cells per
smallcell unit of the coding standard. The same command on this release's design before the split into
the modules above gave 42,355 cells, 5,790 um2 and +104.2 ps on the same
machine (42,385 cells and +79.3 ps in the release's own run; 32,695 cells
for the MANY of the earlier release, before NIBBLE, IMP_EN and the
alternating fetch channels; single query only 17,336 cells, 2,420 um2,
+160.8 ps; :doc:`../synthesis`). Where the cells went, each run with
everything before it: one completion tracking and one offer register for
the two schedulers instead of one each (the second copies of
``nh_attn_cpl`` and of the 512-bit offer register, and the scheduler
select of ``att_cmd_desc``), ``H*TP`` and ``H*T'`` on the
multiplier of the MANY products instead of a 17 x 8 multiplier of their
own, the region bases, second buffers and slots and the schedulers'
scratchpad addresses and offsets at ``BADDR_W + 1`` bits instead of 32 and
``T'``, ``NC``, ``TP`` at the widths ``MAX_TOKENS`` needs: 32,512 cells,
4,410 um2, +183.5 ps (flops 5,622 to 4,214); one error state and end of
the command (``nh_attn_status``) and the K and V chunk counters and
running memory addresses shared by the two schedulers: 31,752 cells,
4,280 um2, +7.8 ps (in2reg, an owned engine's ``cmd_ready`` through the
decode pick into the running low-plane address); that address formed from
the low-plane chunk's own address instead of the picked one (the same
value, off the pick's path): 31,842 cells, 4,300 um2, +295.5 ps; the offer
register in a module of its own (the same logic): the figures above. With the hierarchy kept
(``FLATTEN=0``, no constant propagated across module ports, so larger) the
design before the split gave 53,810 cells and the design with the shared
chunk streams 43,869; each module's own cells there: ``nh_attn`` 2,843,
``nh_attn_setup`` 7,898, ``nh_attn_sched`` 2,874 (the offer register,
since then ``nh_attn_offer``),
``nh_attn_cpl`` 1,542 and four FIFOs of 247, ``nh_attn_fetch`` 948,
``nh_attn_status`` 452, ``nh_attn_seq`` 5,131, ``nh_attn_desc`` 3,573,
``nh_attn_many`` 2,128, ``nh_attn_many_pick`` 1,795 and three row-group
walks of 533, ``nh_attn_many_pair`` 2,133, ``nh_attn_many_rfq`` 2,903 and
four row walkers of 513, ``nh_attn_many_desc`` 5,010.

Release scope
-------------

Built first: single query, dense or with a keep list (KL_TOKENS), with or
without the head mask (KL_HEADS), IMP_EN, and NIBBLE with the refetch queue
that never stalls other heads. MANY (prefill), section "Many queries
(prefill)": built in the sequencer (``nh_attn_many``) for dense keys, keep
lists (KL_TOKENS), head masks (KL_HEADS), CAUSAL with the chunk skipping,
any NQ (partial last block) and INT8 or BF16 output: the MANY work area,
records and bounds, the K and V fetches, QK^T, ATT_P1, ATT_P2 and PV with
their issue rules; NIBBLE with the per-row refetch queue (FLAG, KL, LA, R1,
P2R, PVR) and IMP_EN (IMP into the delta buffer, the final stream TS and
the PV's IMP_HEAD with IMP_HIDX). MANY with KV_STREAM (section "Streamed
keys and values (KV_STREAM)"): dense keys, keep lists, head masks, CAUSAL,
any NQ and both output formats, with its work area, records and bound, the
per-pair K and V chunk fetches, QK^T per chunk, ATT_P1 and ATT_P2 per step
and row group, and the grouped PV per chunk with ACC_C; NIBBLE and IMP_EN
with KV_STREAM are not built (descriptor errors). The vector unit's ATT_IMP fields DELTA
and STREAM and the non-grouped IMP_HEAD are the vector unit's and the
operand sequencer's (their pages say what they build). The VEC
operations' MANY fields belong to the vector unit (its page says what it
builds); without them a VEC that carries one (CAUSAL) fails with the
vector unit's DESC_ERR,
which ends the ATTN with that status. Section "Implementation" states what
the RTL of this release does.

Targets (macrocell)
-------------------

Single query, 2,048 tokens, 16 heads of dimension 64, INT8 keys, memory
latency 100 cycles: a keep list of 1,024 random tokens reads at most 52% of
the dense run's AXI read bytes in at most 60% of the dense run's cycles; the
dense run should keep the AXI read data bus at least 80% busy. Measured by
``test_attn_target`` (macrocell, in ``make test``): the dense run takes
222,173 cycles and reads 4,325,376 bytes (read-bus occupancy 60.8%, below
the 80% asked of it: pass 1 over K and pass 2 with PV over V run one after
the other, only V's first chunks prefetched); the keep-list run takes
113,597 cycles (51.1% of dense; 113,607 in the earlier release's run) and
reads 2,162,688 bytes (50.0%): both targets met.

Cycle breakdown of the dense command of this release's schedule. Phases,
from the engine-port issue and completion cycles of the sub-commands:
start (ATTN issue to the first K issue), pass 1 (to the completion of the
last QK^T), the turn (to the first PV issue: P1 of the last chunk, FLAG,
P2 over the whole row), pass 2 (to the last PV's completion) and the end;
idle read cycles are the cycles of a phase without an R handshake at the
AXI port. Measured on the smallcell only (4 heads of 16, 256 tokens, the
same memory latency and seed scheme, the dense command as
``test_attn_target`` builds it, in a measurement run of the top-level test
environment outside the suite that checks O against the model; the bus is
64 bits wide with 4 read bursts in flight, so each 64-byte K or V row is
one short burst and the smallcell is bound by the read latency, not by the
array):

========== ================== ========================================
Phase      cycles / R beats   where the idle read cycles are
========== ================== ========================================
start      59 / 0             slot and parameter reads, records
pass 1     9,439 / 2,160      K latency: 4 bursts of 8 beats in flight
turn       1,119 / 16         P1 of the last chunk and P2 of the whole
                              row before the first PV
pass 2     9,800 / 1,920      V latency, as pass 1
end        4 / 0              completion
whole      20,421 / 4,096     read-bus occupancy 20.1%
========== ================== ========================================

The macrocell breakdown was not measured. Its 87,005 idle read cycles of
222,173 come, by the page's rates, from pass 2 not overlapping pass 1
beyond the two V buffers, from P2 running over the whole row before the
first PV, and from each PV chunk waiting for the previous one's completion
(a PV start, drain and completion round trip per chunk). A schedule with P2
per chunk and each PV issued once the previous one is issued (the vector
unit orders the ACC_C reads), together with a second keep-list reader in
the DMA, was built and is not part of this release: with it the
sequencer's unit bench (whose expansion model follows the order above),
``test_attn_abort`` (a vector-unit checker fired at a deadline expiry in the
refetch phase) and ``test_gather_abort`` (a W beat presented before the
abort was accepted one cycle after it) failed. It did not reach the bus
rate either: a reduced dense command of the same shape on the macrocell
(512 tokens, measured outside the suite) kept the read bus 60.1% busy
(55,395 cycles, 33,280 R beats; pass 1 28,471 cycles with 10,001 idle read
cycles, pass 2 26,186 with 11,402). A 1,024-beat K chunk took about 1,950
cycles to arrive and a V chunk about 2,230, about half a beat per cycle per
channel, and the array waited for the next chunk between QK^T and between
PV sub-commands; the cause (bank contention between the DMA's scratchpad
writes and the array's operand reads, one descriptor at a time per
channel) is not analysed. Reaching 80% needs at least a third K and V
buffer or a channel that overlaps consecutive descriptors.

Prefill (MANY), 64 queries over 256 tokens, 4 heads of dimension 64, INT8
keys, dense, NIBBLE and IMP_EN clear, memory latency 100 cycles: with
CAUSAL clear the MAC array utilization over the command (the MACs of QK^T
and PV, ``2 * 64*256*64*4``, divided by 512 times the cycles from the
ATTN's issue to its completion) is at least 50%; the same command with
CAUSAL set and Q_POS0 = 64 (the second 64-query command of a 256-token
prompt, queries at positions 64 to 127: ``n_0 = 96``, ``n_1 = 128``) takes
at most 60% of the cycles of the run without it. ``test_attn_prefill_util``
measures the utilization, ``test_attn_prefill_target`` the causal run (and
reports Q_POS0 = 0 against the same limit), and both compare O with the
model. Section "Many queries (prefill)" gives the computed figures, the
README's "Measured results" the measured ones.
