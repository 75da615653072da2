Attention sequencer
===================

Status: specified; not built in this release. ATTN descriptors complete with
NO_ENGINE and a descriptor fault (``ENG_PRESENT`` of the command processor).
This page fixes the command, the sub-command sequence, the scratchpad work
area, the numerics and the interfaces that the attention sequencer
(``rtl/attn``, ``nh_attn``) needs from the other units, so that those units
are built to them. Items marked *needs* are extensions of other units that do
not exist yet.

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

Reservation (command processor, *needs*): an ATTN command issues only when
every older command of ARRAY, VECTOR and the two DMA channels it names
(K_CHAN, V_CHAN) has completed, and every younger command of those engines
waits until the ATTN completes (implicit resource hazard, derived from the
opcode and the channel fields). While it runs, the top level routes those
engines' issue ports (``cmd_*``, ``cpl_*``) to the sequencer instead of the
command processor; ``busy``, ``progress`` and ``quiesced`` of the ATTN
engine are the sequencer's, ORed with the owned engines' where they hold
sub-commands.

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
w3   7:0     H: heads, 1..MAX_HEADS
w3   15:8    D: head dimension, 16, 32, 64 or 128
w3   31:16   T: tokens of the sequence, 1..MAX_TOKENS
w4   15:0    NQ: queries (1 without MANY)
w4   31:16   Q_POS0: token position of query 0 (CAUSAL)
w5           Q: scratchpad byte address of Q, ``[q][h][d]`` INT8, rows of
             ``H*D`` bytes
w6           O: scratchpad byte address of O, ``[q][h][d]``
w7           O_STRIDE: bytes between query rows of O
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
nonzero reserved bit (word 2 bits 7 and 31:12, word 11 bits 31:24, word 15);
KL_TOKENS or KL_HEADS without KL_EN; WORK not 64-byte or PARAM not 8-byte
aligned; a work area, Q, O or PARAM outside the scratchpad (Q ends at ``Q +
NQ*H*D``, O at ``O + (NQ-1)*O_STRIDE + H*D*size``, PARAM at ``PARAM + 16``,
the work area at ``WORK`` plus the size of section "Work area"); IMP_EN
before IMP_CLEAR or IMP_LOAD in the job; a slot COUNT above T (the slot
header, COUNT and HEAD_MASK, is read before any sub-command: the work-area
size depends on them). Indices not strictly ascending or at or above T are
found when the list is read: fetches of earlier chunks may have been issued,
so the work area is not determined; nothing else is written. A command whose
exp or recip region of the function table was never loaded completes with
FTAB and an ``NH_FLT_FTAB`` event before any sub-command, as a VEC does.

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
  list order (``R = ARRAY_ROWS`` for one query, ``ARRAY_COLS`` for many):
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
  (pass 2's values) over the kept heads in ascending order and, within a
  head, over the queries in ascending order, each add ``fl``; the table
  update is ``s_t[t] = fl(s_t[t] + delta(t))``, one update per kept token
  per command (also for a token at or above the tables' ``T``).
* Head importance (IMP_EN): for each kept head ``h``, ``delta_h`` = the sum,
  from ``+0``, of ``|o(q,h,d)|`` (the FP32 ``o`` before the output
  conversion) over ``q`` ascending and, within a query, ``d`` ascending,
  each add ``fl``; ``s_h[h] = fl(s_h[h] + delta_h)``.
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

Single query (decode)
---------------------

Per chunk ``c`` of ``R = ARRAY_ROWS`` kept tokens (32 in the macrocell):

1. DMA on K_CHAN: gather the chunk's K rows (all kept heads: the head mask
   skips pruned heads' ``D``-byte blocks) into K buffer ``c mod 2`` of the work
   area, ``[row][h][d]``. *Needs* the DMA gather window: list entries
   ``[FIRST, FIRST + N)`` of a slot (descriptor word 14 of DMA).
2. ARRAY, grouped mode: rows = the chunk's tokens, column = head, k-steps of
   group ``h`` = the ``D`` elements of head ``h``; B is the query's ``H*D``
   bytes, scalar per k-step, steered to column ``h``. *Needs* a grouped MATMUL
   whose group length is ``D`` with the group's elements contiguous in the A
   row (DWCONV has the channel innermost), and a 4-bit A operand for the
   nibble planes. The INT32 scores are stored transposed into the score buffer
   ``[h][t]`` (the vector unit's transposed store).
3. VEC pass-1 update over the chunk's columns of the score buffer, per head:
   read ``m, l`` of the row from the state buffer, update, write back.
   *Needs* the VEC operation with two INT32 sources (hi, lo) and SCALE, and its
   state layout.

The fetch of chunk ``c + 1`` overlaps steps 2 and 3 of chunk ``c`` (double
buffers); the array and the DMA both run near one 32-byte beat per cycle in
the macrocell (``R*H*D`` bytes and MACs per chunk at 32 grouped-mode MACs per
cycle), so the dense single-query command is memory bound with both K and V
read once. V is prefetched into the V buffers on V_CHAN during the last
chunks of pass 1.

End of pass 1: the VEC flag operation compares every row's ``l`` with
``L_THR`` and returns the flag bits to the sequencer on the vector unit's
attention port (*needs*, see :doc:`vector`). For each flagged head the
sequencer queues, on K_CHAN, a gather of the low plane of that head only and
the grouped low-plane QK^T into the low-score buffer, then a pass-1 rerun of
the head's row; meanwhile it runs pass 2 and PV of the unflagged heads: other
heads never wait for a refetch. A flagged head's pass 2 runs once its
recompute is done. A refetch that ends with SLVERR, DECERR or a time-out
fails the command: the DMA fault record carries the burst address, the
sequencer raises ``NH_FLT_REFETCH`` with the head and the plane address,
writes nothing more and completes with the DMA's status; the job aborts by
the severity of both sources.

Pass 2 and PV per kept head, in ascending head order among the heads that
are ready: the VEC pass-2 operation forms ``pq`` into the P buffer ``[h][t]``,
and the grouped PV runs with rows = dimensions (``D / ARRAY_ROWS`` row
blocks), column = head, k = kept tokens, A = V from the V buffers (transposed
access: *needs* the K-major A side of grouped mode), B = ``pq``. The drain's
float path writes O and, with IMP_EN, the vector unit sums ``|o|`` per head
into the head stream. After the last head, with IMP_EN, a VEC importance pass
recomputes ``P`` from the score and state buffers and sums it over the heads
in ascending order into the token stream, so that the update order never
depends on which head finished first.

Many queries (prefill)
----------------------

Per kept head and block of ``ARRAY_ROWS`` queries: QK^T as a MATMUL with
rows = queries and columns = ``ARRAY_COLS`` keys (B from the K rows through
the corner-turn), the same two passes per query row over key chunks of
``ARRAY_COLS``, the causal mask applied by the pass-1 and pass-2 operations
from Q_POS0, and PV with rows = queries and columns = dimensions. Token
importance accumulates per token into a delta buffer of the work area in the
order above and is streamed once at the end.

Work area
---------

Byte offsets from WORK, each region 64-byte aligned, with ``T'`` the kept
token count rounded up to ``R``, ``H'`` the kept heads, ``E = H*D`` bytes per
token row (half with NIBBLE), ``Q'`` = NQ rounded up to ``ARRAY_ROWS``:

================ ================================= ==============================
Region           Size (bytes)                      Use
================ ================================= ==============================
K buffers        ``2*R*E``                         double-buffered K chunks
V buffers        ``2*R*H*D``                       double-buffered V chunks
score buffer     ``4*H'*Q'*T'``                    INT32 scores (INT8 keys or high plane)
low-score buffer ``4*R*T'`` (NIBBLE)               one refetched head at a time
state buffer     ``8*H'*Q'``                       ``m`` and ``l`` per row (FP32)
P buffer         ``H'*Q'*T'``                      ``pq`` per row (u8)
delta buffer     ``4*T`` (MANY with IMP_EN)        token importance partial sums
================ ================================= ==============================

Regions follow one another in the order of the table, each starting at the
next multiple of 64 bytes after the previous one; a region of size zero
takes no space. ``T'`` and ``H'`` come from the slot header (COUNT,
HEAD_MASK) when KL_TOKENS or KL_HEADS is set, else ``T`` and ``H``. The
sequencer checks that the work area lies inside the scratchpad. The work
area's contents after the command are not specified.

Abort, faults and watchdog
--------------------------

Like every engine: on ``abort_req`` the sequencer stops issuing
sub-commands, the owned engines drop their work in flight (their own abort
behavior), nothing more is written, and ``quiesced`` rises when the
sequencer and every owned engine are quiesced. The sequencer has a watchdog
progress pulse (a sub-command issued or completed). Faults: descriptor
errors (``NH_FLT_DESC``), ``NH_FLT_REFETCH`` (low-plane refetch error),
and the faults of the owned engines' sub-commands with the ATTN command's
job id.

Targets (macrocell)
-------------------

Single query, 2,048 tokens, 16 heads of dimension 64, INT8 keys, memory
latency 100 cycles: a keep list of 1,024 random tokens reads at most 52% of
the dense run's AXI read bytes in at most 60% of the dense run's cycles; the
dense run should keep the AXI read data bus at least 80% busy. Not measured
in this release.
