MAC array (``rtl/array``)
=========================

The MAC array is an output-stationary systolic array of ``ARRAY_ROWS x
ARRAY_COLS`` processing elements (32 x 16 in macrocell, 4 x 4 in smallcell).
PE (r, c) accumulates output (m0+r, n0+c) of the current tile. Operands come
from the operand sequencer (:doc:`opseq`), already skewed and with their zero
points subtracted; finished sums leave through the drain chain to the
accumulator drain control (:doc:`accum`).

Blocks
------

=============== ===============================================================
Module          Function
=============== ===============================================================
nh_mac_array    Generate over rows and columns of nh_pe, edge wiring, drain
                chain wiring, the drain output vector and the tile
                completion pulse.
nh_pe           One PE: operand links, 9x9 signed multiply, two 32-bit
                accumulator banks, one drain shift step.
=============== ===============================================================

Dataflow and mapping
--------------------

* Rows are output rows (M: output pixels or matrix rows), columns are output
  channels (N). In DWCONV the columns are the channels; only one column has a
  valid B operand per k-step.
* The A operand of row r and the k-step flags (valid, first, last, bank)
  enter at the left edge and move one column to the right per cycle. The B
  operand of column c enters at the top and moves one row down per cycle.
  The sequencer delays row r by r cycles and column c by c cycles, so A and B
  of the same k-step meet in PE (r, c) at cycle t+r+c.
* The array never stalls. A k-step without a valid A and B at a PE is a
  bubble there; the PE still sees the k-step's flags.

PE pipeline
-----------

========= =================================================================
Stage     Registers
========= =================================================================
1 (link)  ``a_reg`` (9), ``b_reg`` (9), valids, flags: the systolic links to
          the right and lower neighbours
2         ``prod_reg`` = a x b (18-bit signed), product valid, flags
3         the bank's 32-bit sum: on the tile's first k-step ``sum = prod``
          (or 0 without a valid product), else ``sum = sum + prod`` modulo
          2^32
========= =================================================================

One multiplier in stage 2, one 32-bit adder in stage 3 (400 MHz on ASAP7:
9x9 multiply well under the 1.5 ns of a 16x16, 32-bit add about 1.1 ns).
Valids are reset; operands, products, flags and sums are datapath registers
with enables (no reset).

Two accumulator banks
---------------------

Each PE has two 32-bit banks. Tiles alternate banks; while tile t+1
accumulates in one bank, tile t is shifted out of the other. The drain chain
connects bank ``dr_bank`` of PE (r, c) to PE (r - DR_ROWS, c); with
``dr_shift`` every PE takes the sum of the PE DR_ROWS rows below, and rows
0..DR_ROWS-1 form the drained vector (``DR_ROWS = VEC_LANES/ARRAY_COLS``,
two rows in macrocell, one in smallcell). The operand sequencer's credits
guarantee that a bank being shifted receives no k-step (checked by
``nh_array_chk``). ``dr_shift`` comes as one register copy per column from
the drain control, which keeps its fan-out per copy at ``ARRAY_ROWS``.

Tile completion
---------------

The last k-step of a tile reaches PE (ROWS-1, COLS-1) last. Its flags leave
that PE's stage 1 at the right edge of the last row; ``tile_done`` is that
signal delayed by two registers, so it pulses (with the bank) in the cycle
after the last sum of the tile was written anywhere in the array.

Latency
-------

A k-step at the row edge in cycle t updates the sum of PE (r, c) at the edge
ending cycle t+c+2 (row r's own skew is in the sequencer); ``tile_done`` is
high in cycle t + COLS + 2 for the last k-step entering row ROWS-1 in cycle t.

Room for BF16
-------------

BF16 (256 MACs per cycle in macrocell) pairs PE (r, 2j) and PE (r, 2j+1)
into one output. The left PE's 9x9 multiplier forms the 8x8 mantissa
product (hidden bit included, sign bits cleared; a 9x9 signed multiplier
covers it); sign and exponent sum are a few gates beside it. The pair shares
one FP32 aligner and adder, two pipeline stages long, in place of the two
32-bit adders. Because the FP32 loop takes two cycles, consecutive k-steps
alternate between two FP32 partial sums, held in the pair's two registers of
the active bank (the left and right PE's), and the drain combines them in the
defined order (even partial sum plus odd partial sum, rounded to nearest
even) in the drain path before the FIFO. The operand links, flags, banks and
drain chain stay as they are; the B link of the right PE carries the second
half of the pair's column operand. Not built in this release.

Room for INT4 weights
---------------------

Two MACs per PE per cycle with INT4 weights: B carries two 5-bit signed
weights (after the zero point) of k-steps k and k+1 in its 9-bit link plus
one more bit, and A carries the two activations of k and k+1 (the A link
widened to two 9-bit values, taken from bytes 2j and 2j+1 of the
corner-turn word). The multiplier becomes two 9x5 partial-product arrays (the
9x9 array split along the B bits), whose sum enters the same 32-bit adder.
The accumulator, banks, drain and flags are unchanged. Full double rate also
needs twice the A words per cycle (eight instead of four words per cycle in
macrocell), that is twice the OPA lanes or A reuse across column blocks; this
is a sizing decision of the next release.

Checksum taps
-------------

The operand sums of the checksum unit are taken in the sequencer before the
skew (:doc:`opseq`, "Checksum taps"); the array needs no tap.

Timing
------

Yosys synthesis to ASAP7 RVT cells and OpenSTA at the slow corner, 2.5 ns,
before placement, with the block flow (``make -f syn/block.mk
syn-block-pe``, port delays 10% of the period): ``nh_pe`` has a worst setup
slack of +1,583 ps (flop to flop) and 176 um^2 of cells. The whole array was
not synthesized on its own.

Verification status
-------------------

Exercised by the designer's bench through the operand sequencer and the
drain (see :doc:`opseq`, "Verification status"), with ``nh_array_chk``
bound (edge skew of the flags, operand valids inside k-steps, drain shift
copies equal, no k-step into a bank being drained).
