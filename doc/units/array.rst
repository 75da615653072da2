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
                multiply, the 9x5 multiply of the second INT4 weight, the
                product registers with their valid and flags.
nh_pe_acc       Stage 3 of one PE: two 32-bit accumulator banks, the 32-bit
                adder, one drain shift step per bank chain; the two
                odd bank registers (BF16 odd partial sums, INT4 second
                outputs) and their drain chains, the second 32-bit adder
                of INT4; the partial-sum read and write; checksum
                injection.
nh_pe_bf16      BF16 datapath of a pair: product former, the pair's product
                register, partial-sum read and write, parity per output.
nh_fp32_add     FP32 adder, four logic stages with a parameter choosing the
                registers after stages 1 to 3 (the last stage combinational
                into the caller's register): DAZ, FTZ, round to nearest
                even, canonical NaN. The drain uses all three registers, the
                pair one.
nh_mul_csa      Signed W x WB multiplier of a PE (9x9, and 9x5 for the second
                INT4 weight): modified Baugh-Wooley partial products, a
                carry-save tree of 3:2 compressors and one ``nh_add_bk``.
nh_add_bk       Adder with a Brent-Kung carry network (about 2W prefix cells
                in 2 log2(W) - 1 levels): the multiplier's final add, the
                PE's 32-bit accumulator add, the FP32 significand add and
                rounding increment, the product exponent add.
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
with enables (no reset). The enables of the operand, flag and product
registers of stages 1 and 2, of the BF16 low-beat bits and of every bank
register are clock gates (``nh_cg_reg``, a register on its own gated
clock), so these registers have no hold multiplexer.

Two accumulator banks
---------------------

Each PE has two 32-bit banks. Tiles alternate banks; while tile t+1
accumulates in one bank, tile t is shifted out of the other. Each bank has
its own drain chain, from bank b of PE (r, c) to bank b of PE
(r - DR_ROWS, c); with ``dr_shift`` every PE takes bank ``dr_bank`` of the
PE DR_ROWS rows below into its bank ``dr_bank``, and bank ``dr_bank`` of
rows 0..DR_ROWS-1 forms the drained vector (``DR_ROWS =
VEC_LANES/ARRAY_COLS``, two rows in macrocell, one in smallcell). The bank
select of the drained vector is in the array at those rows (column c's
copy of ``dr_bank``), so no PE has a bank multiplexer on its drain
output. The operand sequencer's credits
guarantee that a bank being shifted receives no k-step (checked by
``nh_array_chk``). ``dr_shift`` and ``dr_bank`` come as one register copy
per column from the drain control, each copy a flop of its own
(``nh_dup_reg``, which synthesis does not merge with the equal copies of
the other columns): a copy drives the bank registers' clock-gate enables
of the ``ARRAY_ROWS`` PEs of its column and, for ``dr_bank``, that
column's ``2*DR_ROWS`` words of the drained-vector select, so no drain
signal reaches the whole array from one flop. Both are registered in the
cycle before the step they apply, so the enables reach the clock gates'
latches early in the cycle of the step.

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

BF16 inputs (IN_FMT = 1) run on the same array, links and edge ports as
INT8. FP8 inputs (IN_FMT 3 and 4) reach the array as BF16: the operand
sequencer widens each element to BF16 and emits the two beats below
(:doc:`opseq`, "FP8"), so the array is unchanged for FP8. Each PE pair shares one FP32 product former and one FP32 adder, so the
array does one BF16 multiply-accumulate per pair per cycle: 256 per cycle in
macrocell, 8 in smallcell. The numerics are those of :doc:`../descriptors`
("Floating-point conventions", "BF16 accumulation"): exact product rounded to
FP32 (only overflow and flush to zero change it), inputs with a zero exponent
taken as zero (DAZ), results below ``2^-126`` flushed to zero of their sign,
canonical NaN ``0x7FC00000``, two partial sums ``E`` (even k) and ``O`` (odd
k) per output, each from ``+0`` in increasing k, and the drained value
``fl(E + O)``.

Beats. The 9-bit links carry a BF16 element as two bytes: a BF16 k-step is
two beats at the array edge, the low byte first (``{e[0], m[6:0]}``, beat
flag ``k_hi`` = 0) and the high byte second (``{s, e[7:1]}``, ``k_hi`` = 1),
both with ``k_fp`` = 1. The operand sequencer emits them in consecutive
k-step slots; a bubble (no ``k_valid``) may separate the two beats of one
k-step but nothing else does. ``k_first`` is set on the low beat of the
tile's first k-step and ``k_last`` on the high beat of its last, so both
flags mean what they mean for INT8 byte steps. Row r's A byte and column
c's B byte meet in PE (r, c) as for INT8; the tile keeps its ``ARRAY_ROWS x
ARRAY_COLS`` outputs, PE (r, c) holding output (m0+r, n0+c).

Schedule. Each PE sees one k-step every two cycles, and the right PE of a
pair sees every beat one cycle after the left PE, so their high beats never
fall in the same cycle: the shared product former and adder take the left
PE's k-step in one cycle and the right PE's in the next. With back-to-back
k-steps the adder works in every cycle, and each of the four partial sums
of the active bank (E and O of the two outputs) is updated at most every
fourth cycle. The accumulation loop (read, add, write back) takes two
cycles, so a partial sum is written before it is read again, without a
bypass.

Pipeline of one BF16 k-step of PE p (cycle numbers from the low beat in
stage 1):

====== ============ ==========================================================
Cycle  Module       Work
====== ============ ==========================================================
0      nh_pe_mul    low bytes in ``a_reg``/``b_reg``; the 9x9 multiplier forms
                    ``{1, ma} x {1, mb}`` (16 bits, both hidden bits set); the
                    low-beat bits ``e[0]``, mantissa-nonzero and ``k_first``
                    of A and B are registered beside the product
1+     nh_pe_mul    high bytes in ``a_reg``/``b_reg`` (one or more cycles
                    later), ``prod_reg`` holds the mantissa product
1+     nh_pe_bf16   product former: sign, exponent ``ea + eb - 127`` plus the
                    product's carry, zero, infinity and NaN classes, overflow
                    to infinity and flush to zero; the FP32 product ``p`` of
                    the PE whose high beat is in stage 1 enters the pair's
                    product register with its bank, parity and first flags
2+     nh_fp32_add  stages 1 and 2: read the partial sum (``+0`` on the first
                    k-step), decode, magnitude compare, swap, exponent
                    difference, alignment shift with guard, round and sticky
                    bits, 27-bit add or subtract; the adder's one stage
                    register
3+     nh_fp32_add  stages 3 and 4: leading-zero count and normalisation
                    shift, round to nearest even, exponent range (overflow to
                    infinity, flush to zero), NaN and infinity cases; the
                    result is written into the partial-sum register at the
                    end of the cycle
====== ============ ==========================================================

The same partial sum is read again no earlier than four cycles after it was
read (its next k-step of the same parity is two k-steps, four beats, later),
and it is written two cycles after it was read, so the register always
holds the previous result.

Partial sums and parity. ``E`` of each output is held in the PE's INT8 bank
register of the tile's bank (``nh_pe_acc``), ``O`` in a second register per
bank that ``nh_pe_acc`` has for BF16 (the odd bank registers). Per output the
pair keeps a parity bit: the tile's first k-step writes ``E = fl(+0 + p)``
through the adder, clears ``O`` to ``+0`` in the cycle after its high beat
and sets the parity to odd; without valid operands it clears both ``E`` and
``O`` directly (no addition, so a k-step of the same parity two beats later,
as a DWCONV column can have, reads the cleared ``E``) and leaves the parity
even; every later k-step with valid A and B
operands at that PE updates the partial sum of its parity and toggles it;
a k-step without valid operands changes nothing. MATMUL and CONV k-steps of
an output are all valid, so the parity is that of k; in DWCONV the valid
k-steps of a column are its own channel's, so the parity is that of the
kernel position. Terms skipped by a head mask (HM_K) are not emitted; their
ranges have a length that is a multiple of 8, so the parity still follows k.

Drain. The odd bank registers form a second pair of drain chains (one per
bank) beside the INT8 ones, shifted by the same ``dr_shift`` and
``dr_bank``; the array's ``dr_data_odd`` output is bank ``dr_bank`` of rows
0..DR_ROWS-1 of those chains. The accumulator
drain adds the two, ``fl(E + O)``, per lane (:doc:`accum`, "BF16 tiles"),
so the vector unit receives FP32 bit patterns with the ``dr_fp`` flag.

Tile completion. The right edge of the last row carries the k-step flags
with ``k_fp``; the last BF16 k-step's sum is written two cycles after its
high beat left the last PE's stage 1 (product register, the adder's stage
register). ``tile_done`` of a BF16 tile comes five cycles after that high
beat left (three cycles later than that of an INT8 tile, two cycles after
the sums are final), with ``tile_done_fp`` high. An INT8 and a BF16
completion can never fall in the same cycle: the format changes only between
commands, and the sequencer does not overlap the k-steps of two commands.

INT8 k-steps. In INT8 k-steps (``k_fp`` = 0) the multiplier, the INT8
adder, the banks and ``tile_done`` work as in the PE pipeline above; the
product former and FP32 adder are idle, and the INT8 adder ignores BF16
beats. One bank read select (an AND-OR of the four bank registers with
one-hot terms) serves both: the INT8 adder's bank in an INT8 step (none on
the tile's first k-step, whose base is zero), the FP32 adder's partial sum
otherwise. Each PE writes one value per
cycle into its banks (the INT8 sum, an FP32 adder result, or ``+0`` for the
first k-step's clear): a PE's clear and an adder result for the same PE
never fall in one cycle, since its high beats are at least two cycles
apart (checked by ``nh_pe_bf16_chk``).

Checksum. The checksum unit covers INT8 and INT4 tiles only: the drained
sums of a BF16 tile are FP32 bit patterns, so the sequencer skips its
compare (:doc:`opseq`, "BF16").

INT4 weights at double rate
---------------------------

With INT4 weights (IN_FMT = 2, :doc:`../descriptors`, "INT4 weights") each
PE forms two products per cycle from one activation and accumulates them
into two outputs: the array does ``2 x ARRAY_ROWS x ARRAY_COLS``
multiply-accumulates per cycle, 1,024 in macrocell and 32 in smallcell.

Mapping. An INT4 tile is ``ARRAY_ROWS`` output rows by ``2*ARRAY_COLS``
output channels ``n0 .. n0 + 2*ARRAY_COLS - 1``. PE (r, c) holds outputs
(m0+r, n0+2c) and (m0+r, n0+2c+1): the two channels of packed column
``n0/2 + c``, that is of one weight byte. The A side is unchanged (row r
carries ``a(m0+r, k)``, one 9-bit operand per k-step); column c's B link
carries both weights of k-step k after their zero points,
``w0 = b(k, n0+2c) - zb(n0+2c)`` and ``w1 = b(k, n0+2c+1) - zb(n0+2c+1)``,
each a 5-bit signed value, as ``{w1, w0}`` in the link's ten bits.

Why two output columns per PE and not two k-steps per PE: two k-steps per
PE and cycle would need two activations per row and cycle, that is twice
the A words per cycle (eight instead of four in macrocell, more than the
four OPA lanes and the scratchpad's six operand words per cycle), an A link
of two operands and a corner turn emitting two byte columns per cycle. Two
output columns per PE reuse each activation for both weights of a byte:
the operand sides read the same words per cycle as for INT8 (A
``ARRAY_ROWS/8`` words, B ``ARRAY_COLS/8`` words: ``ARRAY_COLS`` bytes carry
``2*ARRAY_COLS`` weights), the A link and the A side are unchanged, and the
B link grows by one bit. The cost is on the output side: twice the
accumulators (the BF16 odd bank registers serve as the second accumulator,
so no register is added), a second 32-bit adder per PE, and twice the drain
steps per tile (:doc:`accum`, "INT4 tiles").

Links and flags. ``arr_b`` is ``ARRAY_COLS`` x 10 bits (``BOPD_W = 10``);
INT8 and BF16 k-steps use bits 8:0 (bit 9 is zero and ignored). A new
k-step flag ``k_i4`` travels with the other flags (``arr_k_i4``, one per
row, skewed as they are, and one flag register more per PE). In an INT4
k-step ``k_fp`` is 0 and ``k_hi`` has a meaning of its own: it is set on
every k-step of a tile whose upper half (channels ``n0 + ARRAY_COLS`` and
above) holds at least one output channel (``N > n0 + ARRAY_COLS``), which
the array reports with the tile's completion (below). ``b_valid`` of
column c is set when channel ``n0+2c`` exists; a missing channel
``n0+2c+1`` (N odd) arrives with ``w1 = 0``, and masked rows and columns as
for INT8.

PE datapath (INT4 k-step, ``k_valid``, ``k_i4``):

========= ========== ======================================================
Stage     Module     Work
========= ========== ======================================================
1 (link)  nh_pe_mul  ``a_reg`` (9 bits), ``b_reg`` (10 bits), flags with
                     ``k_i4``, as for INT8
2         nh_pe_mul  ``prod_reg = a x sext(w0)`` in the PE's 9x9 multiplier
                     (its B operand is ``w0`` sign-extended to 9 bits
                     instead of ``b``, one more input of its operand
                     multiplexer); ``prod1_reg = a x w1`` (14-bit signed)
                     in a 9x5 multiplier (``nh_mul_csa`` with a 5-bit B
                     operand); both with the product valid of the PE
3         nh_pe_acc  bank register ``E`` (the INT8 bank register of the
                     tile's bank): ``E = prod`` on the tile's first k-step,
                     else ``E + prod``; bank register ``O`` (the odd bank
                     register that BF16 uses): ``O = prod1`` or
                     ``O + prod1``, through a second 32-bit adder; both
                     modulo 2^32, in the same cycle
========= ========== ======================================================

A k-step without a valid product at the PE adds nothing to either sum;
on the tile's first k-step it writes 0 into both. INT8 and BF16 k-steps do
not use the 9x5 multiplier or the second adder, so their datapath, timing
and results are unchanged (BF16 bit exact: the product former, the FP32
adder and the partial-sum order are not touched). The stage-2 and stage-3
registers added (``prod1_reg``, 14 bits) are clock-gated like the others.
One multiplier per product in stage 2 and one 32-bit adder per sum in
stage 3, so the 400 MHz budget of the INT8 stages holds (:doc:`../synthesis`,
"MAC array area", INT4 rows).

Accumulation and wrap: ``E`` of PE (r, c) is ``acc(m0+r, n0+2c)`` and ``O``
is ``acc(m0+r, n0+2c+1)``, each ``sum over k of a * w`` modulo 2^32, the
INT8 rule (:doc:`../descriptors`, "INT4 weights").

Drain. The ``E`` and ``O`` registers of a bank shift up their two chains
(the INT8 chain and the odd chain of BF16) with ``dr_shift`` and
``dr_bank``. For an INT4 tile the drain control shifts the left half of
the columns (``c < ARRAY_COLS/2``: channels ``n0 .. n0 + ARRAY_COLS - 1``)
for the tile's first ``ARRAY_ROWS/DR_ROWS`` steps and the right half
(channels ``n0 + ARRAY_COLS`` and above) for the next ones, through the
per-column ``dr_shift`` copies, which for INT4 are no longer all equal;
the other half holds its sums. ``dr_data`` and ``dr_data_odd`` are the E
and O of rows 0..DR_ROWS-1 of every column as before; the drain control
interleaves them into lanes (:doc:`accum`, "INT4 tiles").

Tile completion. ``tile_done`` of an INT4 tile comes as for INT8 (two
registers after the last k-step left the last PE's stage 1; both sums are
written then) with ``tile_done_i4`` high and ``tile_done_wide`` equal to
that k-step's ``k_hi`` (the tile has an upper half to drain).

Checksum. An INT4 tile is covered as an INT8 one: the expected sum is
formed from the A operands and the sums ``w0 + w1`` of each column
(:doc:`opseq`, "INT4 weights"), and the drain side sums both halves. A
single wrong bit of any ``E`` or ``O`` register of the tile is detected.
Checksum injection on an INT4 tile corrupts the chosen PE's ``E`` (product
``prod`` of the first k-step, or the last k-step's ``E`` sum), that is
output channel ``n0 + 2*inj_col``; ``O`` is never injected.

Rates of the modes (``2*ARRAY_ROWS*ARRAY_COLS`` at most) and the operand
layouts are in :doc:`opseq` ("INT4 weights"). DWCONV does not double: each
output channel needs an activation of its own channel, and the row carries
one activation per cycle, so an INT4 DWCONV k-step feeds one of the two
sums of one PE column (``ARRAY_ROWS`` MACs per cycle, the INT8 rate).

Area and verification of the INT4 datapath. ``make syn-block-pe_pair``
and ``make syn-block-array_small`` before and after are in
:doc:`../synthesis` ("INT4 weights at double rate"): the pair grows from
4,902 to 5,942 cells and keeps positive slack; the smallcell array grows
from 37,738 to 46,715 cells, above the 40,000 of the layout rule. The
generalized ``nh_mul_csa`` (W x WB) was compared with the signed product
for all 9x5 and 9x9 operand pairs in a stand-alone Icarus bench that is not
part of the repository: no difference. The INT8 and BF16 tests of the
array (operand sequencer page, "Verification status") pass with the INT4
datapath in place; the INT4 tests are listed on the operand sequencer
page ("INT4 weights").

Checksum taps
-------------

The operand sums of the checksum unit are taken in the sequencer before the
skew (:doc:`opseq`, "Checksum") and the drained sums in the drain control
(:doc:`accum`, "Checksum"); the array needs no tap. A single wrong bit of
any accumulator bank of a tile changes the drained sum by a power of two
below 2^32 and is detected.

Checksum fault injection
------------------------

A diagnostic of the checksum unit (registers CSUM_INJ and CSUM_INJ_MASK,
:doc:`../registers`): the operand sequencer marks the first and the last
k-step of one INT8 tile with ``k_inj``, on the edge of the chosen PE row
only, and drives the chosen column, target and mask (``inj_col``,
``inj_tgt``, ``inj_mask``, held from that tile's start) to every PE. The PE
whose column matches and whose row sees ``k_inj``:

* target 0 (product): on the tile's first k-step, XORs the mask into the
  32-bit sign-extended product term (zero without a valid product) before
  the add, so the bank starts from a wrong product;
* target 1 (accumulator): on the tile's last k-step, XORs the mask into the
  sum written to the bank, so the final accumulator is wrong.

Both are one XOR of the mask into the sum the k-step writes: the first
k-step's base is zero, so ``0 + (term ^ mask)`` equals ``(0 + term) ^
mask``, and the PE has one injection XOR after its adder.

Either way the drained tile's sum differs from the operand checksum by a
nonzero amount modulo 2^32 (a nonzero XOR mask changes the value), and the
unchanged checksum compare raises CHECKSUM for that tile. The array decodes
``inj_col`` once per column and gives each PE of that column the select
(the pairs carry no column parameter, so one pair module serves every
position), and gates the target and mask once per pair column, so that each
gated copy drives the PEs of one pair column rather than one net reaching
all of them; the row is decoded in the sequencer. BF16 k-steps never carry ``k_inj``.

Timing
------

Per PE, stage 2 holds one 9x9 multiplier (``nh_mul_csa``: Baugh-Wooley
partial products, a carry-save tree and a Brent-Kung adder, with a 2:1
operand multiplexer for the BF16 significands) and stage 3 one 32-bit
adder (``nh_add_bk``) with its bank multiplexer and the injection XOR. Per
pair, the product former (an 8-bit exponent add, constant compares and the
class logic) fills one stage; the FP32 adder's first clock stage holds the
partial-sum read, the 31-bit compare and swap, the alignment shifter and
the 28-bit add, and its second the leading-zero count, the normaliser, the
24-bit rounding increment and the write multiplexer (:doc:`../synthesis`,
"MAC array area", for the figures). The adders of the PE are Brent-Kung
networks rather than the Kogge-Stone map the flow gives to ``+``: each of
these stages has the slack for the deeper network, and it has about half
the cells. The synthesis flow times ``nh_pe_mul``, ``nh_pe_acc`` and
``nh_pe_pair`` as blocks of their own, and the smallcell array as
``array_small`` (``make syn-blocks``, port delays 10% of the period); the
macrocell array with the drain control is ``array_macro`` (``make
syn-block-array_macro``, hierarchy kept, run on its own); their results
and the whole-configuration runs are in :doc:`../synthesis`.

Verification status
-------------------

Tested at the top level through the operand sequencer and the drain (see
:doc:`opseq`, "Verification status": random GEMM, convolution and depthwise
convolution in smallcell, GEMM, convolution and the matmul target in
macrocell, results checked against the model and onnxruntime), with
``nh_array_chk`` bound (edge skew of the flags with ``k_i4``, operand
valids inside k-steps, drain shift copies equal or, for an INT4 half, equal
within each half of the columns, no k-step into a bank being drained, no
INT4 k-step marked BF16).
The array has no unit test bench of its own.

Simulation cost of the rework: a stand-alone Verilator model of the 32x16
array (the suite's build options, driven by a C++ loop for 20,000 cycles of
INT8 and BF16 beats) took 8.0 s of CPU against 2.8 s for the design before
it. It was measured on a step of the rework with eight clock gates per PE
(the final design has ten, and the carry-save multiplier); each
clock-gated register is a clock domain of its own for Verilator, the likely
cause. The macrocell tests were not timed on the final design.

Area rework of the pair (two-stage FP32 accumulation, one bank write per
PE and cycle, one bank read select, per-bank drain chains, clock-gated
registers, Brent-Kung adders, the carry-save multiplier, one injection
XOR, the FP32 adder's compare on the raw magnitudes): run on the
smallcell with ``python3 dv/run_tests.py --config smallcell -k NAME
--jobs 2 --no-units --no-pytest`` for each of ``test_bf16_gemm_random``,
``test_bf16_conv_random``, ``test_bf16_dwconv_random``,
``test_bf16_order``, ``test_bf16_special``, ``test_bf16_kmajor``,
``test_bf16_abort_drain``, ``test_checksum_inj``, ``test_gemm_random``,
``test_gemm_layouts``, ``test_conv_random``, ``test_dwconv_random``,
``test_array_block_switch``, ``test_array_contention``,
``test_array_ecc_swap``, ``test_array_no_bubble``, ``test_matmul_keep``,
``test_pruned_layers`` and ``test_pruned_tokens`` (results in
:doc:`../synthesis`, "MAC array area"). The macrocell tests were not run
on it. The restructured ``nh_fp32_add`` (both register settings) was
compared cycle by cycle (results, tags and valids) with the adder it
replaces over 96,229 random operations (random, close exponents,
cancellations, infinities, NaNs, zero exponents) in a stand-alone Icarus
bench: no difference; ``nh_mul_csa`` with the
signed product for all 2^18 operand pairs and ``nh_add_bk`` with ``+`` for
200,000 random operands at widths 3, 25, 28 and 32, both without a
difference; the benches are not part of the repository.

BF16 and checksum injection: the INT8 tests above run with the BF16
datapath and the injection logic in place (and pass); the bound checkers
add the BF16 beat order, one injection row, INT8 and BF16 completions
apart (``nh_array_chk``) and, per pair, high beats of the two PEs apart,
one adder result per product and one O clear at a time
(``nh_pe_bf16_chk``). The suite of this release has no BF16 or injection
test of its own. ``nh_fp32_add`` alone was compared with NumPy float32
addition (DAZ on the inputs, flush to zero and the canonical NaN on the
result) over 200,000 operand pairs (random, close exponents, exact
cancellations, infinities, NaNs and subnormals) in a stand-alone Icarus
bench that is not part of the repository: no difference.
