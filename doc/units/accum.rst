Accumulator and drain (``rtl/accum``)
=====================================

``nh_accum`` controls the drain of the MAC array's accumulator banks
(:doc:`array`): it shifts each finished tile out as vectors of
``VEC_LANES`` INT32 sums, delivers them on the ``dr_*`` port to the vector
unit (:doc:`../interfaces`, "Compute path") and returns the bank credit to
the operand sequencer (:doc:`opseq`).

Ports
-----

``dr_valid``, ``dr_ready``, ``dr_data``, ``dr_row0`` and ``dr_last`` as in
:doc:`../interfaces`; ``abort_req`` in and ``quiesced`` out (the ARRAY
engine's ``quiesced`` is the AND of the sequencer's, this unit's and the
vector unit's). Toward the array and the sequencer:

================ =============== ==============================================
Signal           Width           Meaning
================ =============== ==============================================
tile_done        1               pulse from the array: a tile's sums are final
tile_done_bank   1               its bank
arr_dr_shift     ARRAY_COLS      one register copy per column: shift one step
arr_dr_bank      1               bank being shifted
arr_dr_data      VEC_LANES*32    rows 0..DR_ROWS-1 of that bank
credit_ret       1               pulse to the sequencer: one bank drained
================ =============== ==============================================

Operation
---------

* Completions arrive in tile order with banks alternating from bank 0 (after
  reset or abort). At most two tiles are held, one per bank; a counter keeps
  the tiles waiting to be shifted.
* A shift step is issued (``shift_next``) when a tile waits and the output
  FIFO has a free entry; the step is registered into the per-column
  ``arr_dr_shift`` copies and applied at the next edge, when the same edge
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

Latency
-------

``tile_done`` in cycle t: first step issued in t+1 and applied in t+2,
first vector valid on ``dr_*`` in t+3; at full rate the last vector is valid
and ``credit_ret`` pulses in t+2+ARRAY_ROWS/DR_ROWS.

Abort
-----

With ``abort_req`` the unit clears its counters and the FIFO (no vector is
offered during the abort), ignores completions and raises ``quiesced`` after
``ARRAY_ROWS + ARRAY_COLS + 8`` cycles, which covers the k-steps still in
the sequencer's skew registers and in the array. When ``abort_req`` falls
the drain is idle with bank 0 next, matching the sequencer.

Timing
------

Yosys synthesis to ASAP7 RVT cells and OpenSTA at the slow corner, 2.5 ns,
before placement, with the block flow (``syn/block.mk`` with ``nh_accum`` and
the smallcell parameters, port delays 40% of the period): worst setup slack
+1,154 ps, flop to flop +2,112 ps.

Verification status
-------------------

Run at the top level (see :doc:`opseq`, "Verification status") with
``nh_accum_chk`` bound (drain handshake stability, row order and last flag,
bank order of completions, at most two tiles held, credits only for held
tiles, ``quiesced`` only in the cycle after an ``abort_req`` cycle, no vector
while quiesced). Random ``dr_ready`` back-pressure and aborts during a
drain were not among these runs.
