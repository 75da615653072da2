Accumulator and drain (``rtl/accum``)
=====================================

``nh_accum`` controls the drain of the MAC array's accumulator banks
(:doc:`array`): it shifts each finished tile out as vectors of
``VEC_LANES`` INT32 sums, delivers them on the ``dr_*`` port to the vector
unit (:doc:`../interfaces`, "Compute path") and returns the bank credit to
the operand sequencer (:doc:`opseq`). It also forms the drain side of the
checksum unit: the sum of each drained tile, which the operand sequencer
compares with the sum it collected from the tile's operands (section
"Checksum").

=============== ===============================================================
Module          Function
=============== ===============================================================
nh_accum        Drain control, output FIFO, credits, abort; the drained-tile
                sum.
nh_csum_tree    Pipelined adder tree of the checksum unit: N values summed
                modulo 2^W in log2(N) levels with a register every LPS levels
                (here one 32-bit adder per stage; the operand sums in
                nh_opseq_csum use it with three narrow levels per stage).
nh_fp32_add     FP32 adder of ``rtl/array`` (:doc:`array`), one per lane: the
                ``fl(E + O)`` of BF16 tiles (section "BF16 tiles").
=============== ===============================================================

Ports
-----

``dr_valid``, ``dr_ready``, ``dr_data``, ``dr_row0``, ``dr_last`` and
``dr_fp`` as in
:doc:`../interfaces`; ``abort_req`` in and ``quiesced`` out (the ARRAY
engine's ``quiesced`` is the AND of the sequencer's, this unit's and the
vector unit's). Toward the array and the sequencer:

================ =============== ==============================================
Signal           Width           Meaning
================ =============== ==============================================
tile_done        1               pulse from the array: a tile's sums are final
tile_done_bank   1               its bank
tile_done_fp     1               that tile is BF16 (two FP32 partial sums)
tile_done_i4     1               that tile is INT4 (two outputs per PE)
tile_done_wide   1               INT4: the tile's upper half holds outputs
arr_dr_shift     ARRAY_COLS      one register copy per column: shift one step
arr_dr_bank      ARRAY_COLS      one register copy per column: bank being
                                 shifted (each copy of both a flop of its own)
arr_dr_data      VEC_LANES*32    rows 0..DR_ROWS-1 of that bank
arr_dr_data_odd  VEC_LANES*32    BF16: the odd partial sums of those rows
credit_ret       1               pulse to the sequencer: one bank drained
dr_sum_valid     1               pulse to the sequencer: a tile's drained sum
dr_sum           32              the sum of the tile's ARRAY_ROWS x ARRAY_COLS
                                 INT32 accumulators (INT4: of both halves)
                                 modulo 2^32
================ =============== ==============================================

Operation
---------

* Completions arrive in tile order with banks alternating from bank 0 (after
  reset or abort). At most two tiles are held, one per bank; a counter keeps
  the tiles waiting to be shifted.
* A shift step is issued (``shift_next``) when a tile waits and the output
  FIFO has a free entry; the step and its bank are registered into the
  per-column ``arr_dr_shift`` and ``arr_dr_bank`` copies (``nh_dup_reg``:
  one flop per copy, kept apart in synthesis, so each drives one column of
  the array and not the whole array) and applied at the next edge, when
  the same edge
  writes rows 0..DR_ROWS-1 (the vector) into the FIFO with its ``dr_row0``
  and ``dr_last``. A tile takes ``ARRAY_ROWS/DR_ROWS`` steps (16 in
  macrocell, 4 in smallcell), in row order.
* Free FIFO entries are counted at issue and returned at each pop, so a
  vector always has room. Back-pressure (``dr_ready`` low) stops the issue of
  steps through this registered count only; it never reaches the array's
  accumulation, and a bank waiting to be drained simply holds its sums.
* When the tile's last vector enters the FIFO, ``credit_ret`` pulses in the
  next cycle; the shift that moved it was applied at the same edge, so the
  sequencer may start the bank's next tile.

The output FIFO is an ``nh_fifo_flop`` of four entries (``VEC_LANES*32 +
clog2(ARRAY_ROWS) + 1`` bits); ``dr_*`` come from its registers. The loop
from a pop to the next step is two registers long, so four entries keep one
vector per cycle when ``dr_ready`` stays high.

Credit scheme
-------------

The sequencer starts with two credits (banks 0 and 1), takes one when a
tile's first k-step enters the array and gets one back per ``credit_ret``.
Tile t+2 (the same bank as tile t) can therefore enter only after the last
shift of tile t, and the drain of tile t overlaps the accumulation of tile
t+1. With ``ARRAY_ROWS + ARRAY_COLS + 3`` cycles from a tile's last k-step to
``tile_done`` and 16 cycles of drain, a tile of more than about 70 k-steps
(macrocell) never waits for a credit while the vector unit takes one vector
per cycle.

Checksum
--------

The requirements ("Units", accumulator and drain) and the architecture of the
compute path ask that the sum of each output tile be compared with the product
of the operand sums collected on the way in. With ``a(r,k)`` and ``b(c,k)``
the 9-bit operands after the zero points, and ``va``, ``vb`` their valids, PE
(r, c) accumulates ``sum over k of va(r,k) vb(c,k) a(r,k) b(c,k)`` modulo 2^32
(:doc:`array`: a product without both valids is a bubble, and the first k-step
starts the sum from zero). Summed over the tile's PEs this is exactly

    ``sum over k of (sum over r of va(r,k) a(r,k)) x (sum over c of
    vb(c,k) b(c,k))``  modulo 2^32,

so the check holds with every mask: rows past ``ti_rows`` and columns past
``ti_cols`` of edge tiles (their operands are masked and their PEs hold 0),
CONV channels at or above C (never emitted), and DWCONV, where one column is
valid per k-step. It does not depend on the order in which the vectors
leave the array.

* Operand side (:doc:`opseq`, "Checksum"): per k-step, at the emitter's E2
  registers, the sum of the valid A operands (ROWS values, 14 bits in
  macrocell) and of the valid B operands (COLS values, 13 bits), two
  adder-tree stages; their product (one multiplier stage); the tile's sum of
  products (one 32-bit adder). The tile's expected sum, output address, bank
  and job enter a four-entry FIFO in tile order.
* Drain side (this unit): every vector that the output FIFO takes (the
  applied shift's rows 0..DR_ROWS-1) is registered and then enters
  ``nh_csum_tree`` (``VEC_LANES`` values, one 32-bit adder per stage: five
  stages in macrocell, two in smallcell); a 32-bit adder sums the tile's
  vectors, restarting at row 0. The input register keeps the drained data,
  which arrive late in the cycle through the array's bank select and row
  shift, away from the tree's first adders. With the tile's last vector the
  sum goes out on ``dr_sum`` with ``dr_sum_valid``, ``log2(VEC_LANES) + 2``
  cycles after the cycle in which that vector entered the FIFO. The tap is at the FIFO input, so
  back-pressure on ``dr_*`` does not delay the check.
* Compare (in the operand sequencer): ``dr_sum_valid`` pops the FIFO head; a
  difference is an ``NH_FLT_CHECKSUM`` event on the sequencer's fault port,
  one per mismatching tile. Info: bits 31:0 the scratchpad byte address of
  the tile's first output element (its tile information ``ti_c_addr``, that
  is ``C + m0*C_stride + n0``, or ``4*n0`` for INT32 output), bit 32 the
  accumulator bank, bits 39:33 zero; the job is the command's. The default
  severity (abort) aborts the job.

Detection: a single wrong accumulator bit j changes the tile's sum by
``+-2^j`` with ``j < 32``, never 0 modulo 2^32, so it is always detected;
so is a single wrong bit of a drained vector or of a product register. An
error in the operands before E2 (the corner-turn registers, the zero
points) reaches the array and the checksum alike and is not detected here;
the scratchpad's SECDED and the poison flags cover the operand words.
Errors that cancel in the sum (two equal and opposite changes) are not
detected.

Timing of the event: the compare follows the tile's last drained vector by
``log2(VEC_LANES) + 2`` cycles. The vector unit may already have written
some rows of that tile by then. With the default severity the event aborts
the job, and an aborted job writes no completion record, so software sees
the fault record, not a completed job; the command processor's boundary
window (:doc:`cmdproc`, "Fault events") holds the JOB_END's record write
for events that engines raise with their completions. No committed test
shows the order of a CHECKSUM abort and a JOB_END.

FIFO depth: a tile's expected sum is queued a few cycles after its last
k-step and popped a few cycles after its drain. With one credit per bank,
tile t+3 cannot start before tile t+1 has drained, and tile t's compare
comes before that, so at most three expected sums are queued; the checker
asserts that the FIFO never refuses a push and that every drained sum finds
an expected one.

Abort: the tree's valids, the tile sum's valid and (in the sequencer) the
FIFO are cleared while ``abort_req`` is high, so no stale sum meets the
next command's tiles.

BF16 tiles
----------

The array reports a BF16 tile with ``tile_done_fp``; the flag is kept per
bank and travels with every shift step of that bank. A BF16 bank has two
partial sums per output, ``E`` on ``arr_dr_data`` and ``O`` on
``arr_dr_data_odd`` (:doc:`array`, "BF16 and the PE pair"). For a BF16 step
the applied shift registers both vectors, and one ``nh_fp32_add`` per lane
(``VEC_LANES`` adders: 32 in macrocell, 4 in smallcell) forms ``fl(E + O)``
in the order of :doc:`../descriptors` ("BF16 accumulation"): even partial
sum plus odd partial sum, round to nearest even, DAZ, flush to zero,
canonical NaN. Its result is pushed into the output FIFO four cycles after
the applied shift (input register and the adder's three registers), with ``dr_fp`` = 1; an INT8 vector is
pushed in the cycle of its shift as before (``dr_fp`` = 0), so INT8 tiles
keep their latency.

Ordering: a step of a different format than the previous step is issued
only when the FP32 pipeline is empty (five cycles after the last BF16 step's
issue),
so vectors enter the FIFO in issue order and never in the same cycle. The
free-entry count is reserved at issue as for INT8, so the FIFO never refuses
a push. The drain-side checksum sums the vectors the FIFO takes (FP32 bit
patterns for a BF16 tile); the sequencer does not compare a BF16 tile's sum.

Abort clears the FP32 pipeline's valids with the rest of the unit; the
quiesce wait (``ARRAY_ROWS + ARRAY_COLS + 12`` cycles) also covers the
BF16 pipelines of the array.

INT4 tiles
----------

An INT4 tile (``tile_done_i4``) is ``ARRAY_ROWS x 2*ARRAY_COLS`` outputs:
PE (r, c) holds channel ``n0+2c`` in its bank register ``E`` and
``n0+2c+1`` in its odd bank register ``O`` (:doc:`array`, "INT4 weights at
double rate"). The drain delivers it to the vector unit as two ordinary
tiles of ``ARRAY_COLS`` channels, the lower half (channels ``n0 ..
n0+ARRAY_COLS-1``) and then, when ``tile_done_wide`` is set, the upper half
(channels ``n0+ARRAY_COLS ..``), each with its own tile information entry
(:doc:`opseq`, "INT4 weights"), so the vector unit's interface, its
per-column parameter records and its stores are those of INT8 tiles.

* Steps: ``ARRAY_ROWS/DR_ROWS`` steps of the lower half, in row order,
  then (wide tiles) as many of the upper half: 32 steps per wide tile in
  macrocell, 8 in smallcell. A step of half h drives ``arr_dr_shift`` of
  columns ``c`` with ``c >= ARRAY_COLS/2`` equal to h only; the other
  columns hold their sums.
* Vector: lane ``(d, j)`` (row d of the step, channel ``j`` of the half,
  ``lane = d*ARRAY_COLS + j``) takes, of column ``h*ARRAY_COLS/2 + j/2``
  at row d, ``E`` for even ``j`` and ``O`` for odd ``j`` (``arr_dr_data``
  and ``arr_dr_data_odd``). The vector is pushed into the output FIFO in
  the cycle of its shift with ``dr_fp`` = 0, as an INT8 vector, and
  ``dr_row0`` and ``dr_last`` mark row 0 and the last row of each half.
* Credit: ``credit_ret`` pulses once, after the tile's last vector (the
  last of the upper half, or of the lower half of a tile without one).
* Checksum: the drained-tile sum restarts at the first vector of the lower
  half and covers every vector of both halves; one ``dr_sum_valid`` per
  INT4 tile, after its last vector, compared with the expected sum of the
  whole tile (:doc:`opseq`, "INT4 weights"). The upper half of a tile
  without one is never shifted or summed; its PEs hold zero sums (masked
  operands).
* Checker: ``nh_accum_chk`` counts two drained tiles (halves) for a wide
  INT4 completion and compares the unit's drained sum with its own sum of
  both halves' vectors at the drain port. Tested at the top level by the
  INT4 tests of the operand sequencer page ("INT4 weights"), among them
  an abort during an INT4 drain (``test_int4_abort_drain``).
* Drain time: a wide INT4 tile takes twice the drain steps of an INT8 tile
  (32 cycles in macrocell against 256 k-step cycles per tile of the
  256x256x256 target). The credit analysis above holds with
  ``2*ARRAY_ROWS/DR_ROWS`` drain cycles: a tile of more than about 90
  k-steps (macrocell) never waits for a credit while the vector unit takes
  one vector per cycle. The target's 64 tiles give the vector unit 2,048
  vectors in about 16,400 cycles (INT8: 2,048 in about 32,800).

Latency
-------

``tile_done`` in cycle t: first step issued in t+1 and applied in t+2,
first vector valid on ``dr_*`` in t+3; at full rate the last vector is valid
and ``credit_ret`` pulses in t+2+ARRAY_ROWS/DR_ROWS.

Abort
-----

With ``abort_req`` the unit clears its counters and the FIFO (no vector is
offered during the abort), ignores completions and raises ``quiesced`` after
``ARRAY_ROWS + ARRAY_COLS + 12`` cycles, which covers the k-steps still in
the sequencer's skew registers and in the array. When ``abort_req`` falls
the drain is idle with bank 0 next, matching the sequencer.

Timing
------

One 32-bit adder per stage in the drain-side tree and in the tile sum. The
unit has no block of its own in the synthesis flow; with the macrocell's
MAC array it is the block ``array_macro`` (``make syn-block-array_macro``,
the drain select's path from the per-column copies through the array into
the output FIFO and the checksum input register), and it is timed inside
the whole configurations (:doc:`../synthesis`, "Drain select of the
macrocell array").

Verification status
-------------------

Tested at the top level (see :doc:`opseq`, "Verification status") with
``nh_accum_chk`` bound (drain handshake stability, row order and last flag,
bank order of completions, at most two tiles held, credits only for held
tiles, ``quiesced`` only in the cycle after an ``abort_req`` cycle, no vector
while quiesced, and each drained sum equal to an independent sum of the
tile's vectors taken at the drain port). A false CHECKSUM event fails those
tests (the model raises none); no test makes a drained value wrong, so the
suite does not show the CHECKSUM fault being raised. Drain back-pressure
comes only from the vector unit's own credits (INT32 output, store bank
conflicts); no test drives ``dr_ready`` at random or aborts during a drain
on purpose, and the unit has no test bench of its own.
