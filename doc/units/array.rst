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
nh_mac_array    Generate over ``ARRAY_ROWS`` rows and ``ARRAY_COLS/2``
                columns of PE pairs, edge wiring, drain chain wiring, the
                drain output vector and the tile completion pulse.
nh_pe_pair      PE (r, 2j) and PE (r, 2j+1): the A link from the left PE to
                the right PE, and per PE one multiplier and one accumulator
                joined by the product path. The BF16 boundary (below).
nh_pe_mul       Stages 1 and 2 of one PE: operand and flag links, 9x9 signed
                multiply, the product register with its valid and flags.
nh_pe_acc       Stage 3 of one PE: two 32-bit accumulator banks, the 32-bit
                adder, one drain shift step.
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

========= ========== ======================================================
Stage     Module     Registers
========= ========== ======================================================
1 (link)  nh_pe_mul  ``a_reg`` (9), ``b_reg`` (9), valids, flags: the
                     systolic links to the right and lower neighbours
2         nh_pe_mul  ``prod_reg`` = a x b (18-bit signed), product valid,
                     k-step valid, first and bank flags
3         nh_pe_acc  the bank's 32-bit sum: on the tile's first k-step
                     ``sum = prod`` (or 0 without a valid product), else
                     ``sum = sum + prod`` modulo 2^32
========= ========== ======================================================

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

BF16 and the PE pair
--------------------

The array is built of PE pairs: ``nh_mac_array`` instantiates one
``nh_pe_pair`` per row and pair of columns (2j, 2j+1) and sees only the
pair's ports, which are those of two PEs side by side: one A link and one set
of k-step flags in and out, two B links, two drain shift copies, two drain
chain inputs and outputs, and the shared ``dr_bank``. Inside the pair, each
PE is a multiplier (``nh_pe_mul``, stages 1 and 2) and an accumulator
(``nh_pe_acc``, stage 3), and the product path between them (product,
product valid, k-step valid, first, bank) is wired in the pair. In INT8 mode
each product goes to its own PE's accumulator.

BF16 (256 MACs per cycle in macrocell, one per pair) is to be added inside
``nh_pe_pair`` only:

* The pair computes one output. The left multiplier forms the 8x8 mantissa
  product (hidden bit included, sign bits cleared; its 9x9 signed
  multiplier covers it); the sign and the exponent sum are a few gates beside
  it, on the same A and B links.
* One FP32 aligner and adder, two pipeline stages long, takes the product
  path of the pair in place of the two 32-bit adders of the two
  ``nh_pe_acc``. Because its loop takes two cycles, consecutive k-steps
  alternate between two FP32 partial sums, held in the active bank's two
  registers of the pair (the left and the right PE's), so the four bank
  registers of the pair keep their meaning of two banks.
* The drain chain, ``dr_bank``, the per-column shift copies and the k-step
  flags are unchanged; the drained tile carries both partial sums, and the
  drain path combines them in the defined order (even partial sum plus odd
  partial sum, rounded to nearest even) before the FIFO.
* The B link of the right PE carries the second half of the pair's column
  operand, so the operand sequencer keeps its edge ports.

``nh_mac_array``, the skew, the credits and the drain control need no change
for this; the pair's ports stay as they are. The BF16 datapath itself is not
built in this release.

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
skew (:doc:`opseq`, "Checksum") and the drained sums in the drain control
(:doc:`accum`, "Checksum"); the array needs no tap. A single wrong bit of
any accumulator bank of a tile changes the drained sum by a power of two
below 2^32 and is detected.

Timing
------

Per PE, stage 2 holds one 9x9 multiplier and stage 3 one 32-bit adder with
its bank multiplexer. The synthesis flow times ``nh_pe_mul``, ``nh_pe_acc``
and ``nh_pe_pair`` as blocks of their own (``make syn-blocks``, port delays
10% of the period); their results and the whole-configuration runs
are in :doc:`../synthesis`. The array is not a block of its own there.

Verification status
-------------------

Tested at the top level through the operand sequencer and the drain (see
:doc:`opseq`, "Verification status": random GEMM, convolution and depthwise
convolution in smallcell, GEMM, convolution and the matmul target in
macrocell, results checked against the model and onnxruntime), with
``nh_array_chk`` bound (edge skew of the flags, operand valids inside
k-steps, drain shift copies equal, no k-step into a bank being drained).
The array has no unit test bench of its own.
