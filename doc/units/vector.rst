Vector unit (drain post-processing)
===================================

``nh_vector`` (``rtl/vector``) turns the accumulator's drained tiles into the
stored outputs of ARRAY commands (MATMUL, CONV, DWCONV). Its lanes have two
paths: the integer path (bias, fixed-point requantization with rounding and
saturation, clip, INT8 or INT32 output) and the floating-point output path
(bias INT32 or FP32, FP32 scale, BF16, FP32, INT32, INT8, FP8 E4M3 or FP8
E5M2 output, from INT32 sums of INT8 layers and FP32 sums of BF16 layers). It stores the results
row-major into the scratchpad, completes ARRAY commands and owns the VECTOR
engine issue port. The numerics are those of "Numerics" and "Floating-point
output path" in :doc:`../descriptors`; the ports are those of
:doc:`../interfaces` (engine issue ports, scratchpad client ports, fault
event ports, "Compute path"), with the tile information's input format
``ti_in_fmt`` added (below).

Built for the standalone vector commands (specified in "VECTOR commands",
"Function table" and "Vector numerics" of :doc:`../descriptors`): the
function table RAM with FTAB_LOAD, its loaded bits and poison handling, the
descriptor checks of VEC and FTAB_LOAD, the not-loaded check of a VEC
(status ``NH_ST_FTAB`` with an ``NH_FLT_FTAB`` event), and the VEC stream
engine with the elementwise operations CVT, ADD, MUL, AFFINE (with and
without PCOL), REQUANT, EXP, RECIP, RSQRT, SILU and GELU (through the
function evaluation unit, SILU and GELU as multi-pass items), the row
reductions RMAX and RSUM (through the row-reduction
unit), the row operations SOFTMAX and LAYERNORM (three row passes over A,
``nh_vec_rowp``), the FP32 clip, the output stage and row-major and
transposed stores; see "Function table", "VECTOR commands", "VEC stream
engine", "Function evaluation and row reductions" and "Row operations:
SOFTMAX and LAYERNORM" below.

The attention sequencer's VEC operations ATT_P1, ATT_FLAG, ATT_P2 and
ATT_IMP, the ``att_flag`` port, ``ftab_loaded`` and the token stream on
``imp_tok_*`` are built (``nh_vec_att``, section "Attention VEC
operations"), as are the MATMUL mode fields of the drain (C_TRANS, the
column mask, ACC_C, FP_PATH and the IMP_HEAD head sums on ``imp_head_*``):
section "MATMUL mode fields of the drain".


Modules
-------

================ ==============================================================
Module           Function
================ ==============================================================
nh_vector        top: ``nh_vec_seq`` and ``nh_vec_core``, the abort's boundary
                 register ``abort_q``, the boundary gates and ``quiesced``
nh_vec_seq       VECTOR command side: ``nh_vec_cmd``, ``nh_vec_vops``,
                 ``nh_vec_ftab``, the word address of each operand read
                 response; the metadata word of a VEC item
nh_vec_vops      VEC operations: ``nh_vec_eng``, ``nh_vec_att`` and the
                 select between their items, operand reads, working-set
                 and row-path requests and poison address (wiring and
                 selects only)
nh_vec_core      drain path and pipeline: ``nh_vec_intake``,
                 ``nh_vec_pipe``, ``nh_vec_out``; busy, progress and the
                 idle terms of quiesce
nh_vec_intake    the drain path's intake: ``nh_vec_param`` and
                 ``nh_vec_issue`` (wiring only)
nh_vec_issue     pipeline sources and credits, the VECTOR window and the
                 first item's reservation, tile walk (row addresses), ACC_C
                 reads (``nh_vec_acc``), C_TRANS row groups, the metadata
                 word of a drain vector
nh_vec_pipe      metadata pipeline (field offsets in ``nh_vec_meta.vh``),
                 register 1's data selects, lane instances, the function
                 loop (``nh_vec_mpass``, ``nh_vec_fnu``), row-pass results
nh_vec_out       output stage: ``nh_vec_imph``, ``nh_vec_ctbuf``,
                 ``nh_vec_store``
nh_vec_cmd       VECTOR engine issue port (descriptor checks of VEC and
                 FTAB_LOAD, held command, token delay line, table load
                 start, completion, busy) and the unit's fault event port
nh_vec_ftab      function table RAM, loaded bits, FTAB_LOAD engine (image
                 reads through scratchpad lane 0, delay line, RAM writes)
nh_vec_param     tile information intake, two parameter buffers, per-tile
                 output constants, parameter record reads and their response
                 tracking
nh_vec_lane      one lane's datapath, registers 1 to 10 and the output stage
                 (``VEC_LANES`` instances): integer path, one FP32 multiplier
                 and one adder shared in AM and MA order, FP32 clip, output
                 conversion
nh_vec_fpadd     FP32 adder of the lane, also INT32 to FP32 conversion (four
                 registers)
nh_vec_fpmul     FP32 multiplier of the lane (three registers)
nh_vec_fpcvt     output conversion of an FP32 value to FP32, BF16, INT32,
                 FP8 E4M3 or FP8 E5M2 or the INT8 pre-value (two registers;
                 the FP8 rounding shares the INT32 conversion's shifter,
                 guard and sticky logic and its rounding add)
nh_vec_store     output slots, store packing and byte masks (row-major and
                 transposed, column mask), VEC scratchpad request registers,
                 slot credits, ARRAY and VEC completion
nh_vec_ctbuf     corner-turn buffer of transposed (C_TRANS) tiles and of the
                 transposed VEC store of whole words: column words of a row
                 group and their addresses
nh_vec_acc       ACC_C partial reads (ordered after earlier tiles' stores),
                 their FIFO and the bias add
nh_vec_imph      IMP_HEAD head sums (one FP32 adder per column), send
                 buffer and the ``imp_head_*`` stream
nh_vec_eng       VEC stream engine: join, stream 1 of the row passes,
                 run and poison control, the items' pass codes and
                 completion; holds ``nh_vec_eng_kfld``,
                 ``nh_vec_eng_walk``, ``nh_vec_rowp``, ``nh_vec_eng_rred``
                 and ``nh_vec_eng_item``
nh_vec_eng_kfld  a VEC's command fields sampled at acceptance (operand
                 formats, addresses, strides, sizes, scale and bias) and the
                 command constants (path, output format, function and
                 operation flags); holds ``nh_vec_eng_ocfg``
nh_vec_eng_rred  row reductions of the stream engine: ``nh_vec_red``, the
                 select of its input (pipeline results first, then A's or
                 B's vectors), the row sets and first flags, the counts of
                 rows fed and results taken, the poisoned row and the gate
                 of the POISON item
nh_vec_eng_walk  the walks of A, B and P (``nh_vec_src``, ``nh_vec_unpack``,
                 ``nh_vec_incvt``), their read port sharing, P gather
nh_vec_eng_ocfg  a VEC's output configuration: the output stage's constants,
                 the FP32 clip bounds, the transposed store's mode, the
                 FP8 output format (OUT_F8)
nh_vec_eng_item  lane operands and store addresses of VEC items (row
                 groups of the transposed store of whole words)
nh_vec_rowp      row-pass controller of SOFTMAX and LAYERNORM (in
                 ``nh_vec_eng``): rows of the two streams, two sets of row
                 scalars from the row results, the fnu's row-path requests
nh_vec_mpass     pass sequencing of the multi-pass items (SILU, GELU, the
                 row passes): fnu function per pass, re-entry operands,
                 operand FIFOs
nh_vec_src       VEC operand reader (three in ``nh_vec_eng_walk``): row walk of
                 one operand through the VEC scratchpad lanes, tag delay
                 lines, response FIFOs, beat output
nh_vec_unpack    VEC beats to lane vectors (three in ``nh_vec_eng_walk``):
                 gathers or cuts beats into vectors of ``VEC_LANES`` raw
                 elements with element enables
nh_vec_incvt     VEC input conversion (A and B in ``nh_vec_eng_walk``): INT8,
                 BF16 and FP32 elements to FP32 operands, INT32 to FP32 or
                 the integer (REQUANT)
nh_vec_att       the attention VEC operations ATT_P1, ATT_FLAG, ATT_P2 and
                 ATT_IMP (with ``nh_vec_att_ctl``, ``nh_vec_att_rows``,
                 ``nh_vec_att_scl``, ``nh_vec_att_adm``, ``nh_vec_att_rd``,
                 ``nh_vec_att_walk``, ``nh_vec_att_dp``, ``nh_vec_att_lane``,
                 ``nh_vec_att_p1w``, ``nh_vec_att_out``, ``nh_vec_att_isrc``,
                 ``nh_vec_att_item``, ``nh_vec_att_imp`` and
                 ``nh_vec_att_tok``; section "Attention VEC operations"):
                 control only, their arithmetic on the lanes,
                 ``nh_vec_red`` and ``nh_vec_rowp``
================ ==============================================================

Parameters
----------

``ARRAY_ROWS``, ``ARRAY_COLS``, ``VEC_LANES``, ``SPAD_KB`` and
``VEC_SP_LANES`` come from ``nh_npu_top``; the derived widths (``WADDR_W``,
``BADDR_W``, ``ROWS_W``, ``COLS_W``, ``ROW0_W``, ``L``) are parameters too and
are checked against their formulas. Elaboration stops (``$fatal``) unless:

* ``ARRAY_ROWS`` and ``ARRAY_COLS`` are multiples of 4;
* ``VEC_LANES`` is a multiple of ``ARRAY_COLS`` and the rows per vector
  ``RPV = VEC_LANES / ARRAY_COLS`` is a power of two dividing ``ARRAY_ROWS``;
* ``VEC_LANES`` is a multiple of 8, or equals 4 (then ``RPV`` is 1);
* ``ARRAY_COLS`` is a multiple of 8 when ``RPV`` is above 1 (an INT8 output row
  is then whole words);
* ``VEC_SP_LANES = max(1, VEC_LANES / 8)``.
* ``RPV`` is 1 or 2, ``ARRAY_ROWS`` at most 128, ``WADDR_W`` at least 8
  (the transposed store, the ACC_C reader and the head sums), and
  ``HI_W`` matches ``MAX_HEADS`` (the head table's entries, from
  ``nh_npu_top``).

Derived values:

============================= ========= ========= ===============================
Value                         macrocell smallcell Meaning
============================= ========= ========= ===============================
RPV                           2         1         output rows per drain vector
vectors per tile              16        4         ``ARRAY_ROWS / RPV``
L (``VEC_SP_LANES``)          4         1         scratchpad lanes, one word each
beat                          4 words   1 word    ``L`` words, one per lane
INT8 vector                   1 beat    1 beat    ``VEC_LANES`` bytes
NB32 (INT32 or FP32 vector)   4 beats   2 beats   ``4 * VEC_LANES`` bytes
NB16 (BF16 vector)            2 beats   1 beat    ``2 * VEC_LANES`` bytes
SLOTS                         16        16        output slots of one beat each
parameter words per tile      32        8         two per column
============================= ========= ========= ===============================

Ports
-----

* Clock and reset: ``clk``, ``rst`` (synchronous, active high).
* VECTOR engine issue port: ``cmd_valid``, ``cmd_ready``, ``cmd_desc``,
  ``cmd_tag``, ``cpl_valid``, ``cpl_status``, ``busy``, ``progress``,
  ``abort_req``, ``quiesced``. Of the descriptor the header, ``w1`` bits 7:5
  (OUT_F8, KL_TOKENS, KL_HEADS) and the VEC or FTAB_LOAD body are used; ``cmd_tag``
  only goes into the fault detail (completions are in order).
* ARRAY completion and status: ``array_cpl_valid``, ``array_cpl_status``,
  ``array_busy``, ``array_progress`` (the last two are ORed with the operand
  sequencer's ARRAY ``busy`` and ``progress`` at the top level).
* Tile information: ``ti_valid``, ``ti_ready`` and the ``ti_*`` fields
  (the MATMUL mode fields ``ti_c_trans``, ``ti_col_mask``, ``ti_acc_en``,
  ``ti_acc_addr``, ``ti_acc_stride``, ``ti_fp_path``, ``ti_imp_head``,
  ``ti_imp_one``, ``ti_imp_hidx`` and ``ti_col0`` included), with
  ``ti_in_fmt`` (4 bits, the command's IN_FMT, ``NH_FMT_*``) added to
  the fields of :doc:`../interfaces` (``ti_out_f8`` and ``ti_out_e5``, the
  FP8 output format, are among those fields): ``NH_FMT_BF16`` says that the tile's
  drained sums are FP32 values (the BF16 accumulation's ``acc = fl(E + O)``
  bit patterns), any other code that they are INT32 sums. The operand
  sequencer carries it in its tile information FIFO beside ``ti_out_fmt``.
* Drain: ``dr_valid``, ``dr_ready``, ``dr_data``, ``dr_row0``, ``dr_last``
  and ``dr_fp`` (the vector holds FP32 sums). ``dr_data`` lane ``l`` holds
  the INT32 sum or, for a BF16 layer, the FP32 sum of its element. The path
  follows the tile's ``ti_in_fmt``; ``dr_fp`` is only compared with it by the
  checker (``nh_npu_top`` of this release ties ``dr_fp`` to 0 and
  ``ti_in_fmt`` to INT8).
* Scratchpad client ``vec``: ``vec_req_*`` and ``vec_rsp_*`` with ``L`` lanes.
* Head stream (IMP_HEAD): ``imp_head_valid``, ``imp_head_ready``,
  ``imp_head_index`` (``HI_W`` bits, from the parameter ``MAX_HEADS``),
  ``imp_head_data`` (FP32), to the importance tables' head port
  (:doc:`../interfaces`, "Importance update streams").
* Fault event port: ``flt_valid``, ``flt_src``, ``flt_job``, ``flt_info``.

``abort_req`` is registered at the unit's boundary: ``nh_vector`` holds
``abort_q``, ``abort_req`` one cycle later (reset low), and every sub-unit
takes ``abort_q`` as its abort (section "Abort, busy and quiesce"). Every
output is driven from a flop, with these exceptions, none of which an input
other than ``abort_req`` reaches: ``vec_req_valid`` is the lane's request
register valid ANDed with the inverse of ``abort_req``, so that no request
is presented in the cycle abort rises; ``ti_ready``, ``dr_ready``,
``cmd_ready``, ``cpl_valid`` and ``array_cpl_valid`` are their flops ANDed
with the inverse of ``abort_q``.

Dataflow
--------

::

   ti_* --> nh_vec_param: buffer 0 | buffer 1 --(bias, mult, shift per column,
              |   ^ record words                 output constants per tile)--+
              v   | (vec_rsp)                                                 v
   cmd_* --> nh_vec_cmd: hold --+                             registers 1 .. 10
                                +--> source select --> metadata --> lanes 0..VEC_LANES-1
   dr_* -------------------- ^      (drain first)      pipeline          | output stage
                             |                                           v
                credits <-- slot_free -- nh_vec_store: 16 slots --> lane request
                                           | completion             registers --> vec_req_*
                                           v                  (parameter reads first)
                                  array_cpl_valid/status

Lane datapath, reduction tree and operation classes
---------------------------------------------------

This section is the unit's arithmetic structure: every operation of the
unit (the drain's post-processing, every VEC operation and the four
attention VEC operations) is a sequence of control words through the same
lane pipeline, the same reduction tree and the same row-scalar path.
Sections below describe each operation's control; where a section still
names arithmetic of its own, "Status in this release" at the end of this
section says what is built.

Lane pipeline. Each of the ``VEC_LANES`` lanes has one pipeline of six
stages; a stage is one or more registers, one multiplier or one wide adder
per register (ten registers in all, so every item leaves in entry order):

===== ============================== ============ ================================
Stage Function                       Registers    Unit
===== ============================== ============ ================================
1     operand select; INT32 bias add 1            two 32-bit adders (drain, VEC)
      (drain, REQUANT)
2     FP32 multiply ``fl(x * m)``    3            one ``nh_vec_fpmul``
3     FP32 add ``fl(u + a)``, also   4            one ``nh_vec_fpadd``
      INT32 to FP32
4     compare and select: FP32 clip, --           two 32-bit key compares
      maximum against a row scalar   (in front of
                                     stage 5)
5     output conversion: FP32,       2            ``nh_vec_fpcvt``
      BF16, INT32, FP8, INT8
      pre-value
6     output stage: INT8 byte,       --           8-bit add, two 11-bit compares
      zero point, saturation         (output)
===== ============================== ============ ================================

Stages 2 and 3 are the lane's only FP32 multiplier and adder. Each control
word names the order of the two: MA, ``t = fl(fl(x * m) + a)`` (the
multiplier in registers 2 to 4, the adder in 5 to 8: every VEC and
attention item), or AM, ``t = fl(fl(x + a) * m)`` (the adder in registers 2
to 5, the multiplier in 6 to 8: the drain's floating-point path, ``f =
fl(v + bias)`` then ``fl(f * scale)``). Both orders end in register 8, so
the latency is one. Each operation is one ``fl`` of its own, so the
specified roundings stay: no fused multiply-add. ``x * 1.0``, ``z + (-0)``
and ``z * 1.0`` are exact (only NaN payloads change to the canonical NaN),
so a control word that needs only one of the two passes the other.

Order hazard: an MA item entering register 1 in cycle ``c`` has the adder's
first register in ``c + 4``, an AM item entering in ``c'`` in ``c' + 1``,
and the multiplier's in ``c + 1`` and ``c' + 5``. So an AM item must not
enter in ``c + 3`` after an MA item (the adder), nor an MA item in ``c' +
4`` after an AM item (the multiplier); each unit's later registers follow
its first, and the second operand (``m`` of AM, ``a`` of MA) travels in
four registers beside the first unit. The source select (``nh_vec_issue``)
keeps the orders of the last four entries (four bits of AM entries, three
of MA entries): an MA item (a VEC or attention item of the floating-point
path) is not taken four cycles after an AM entry, and an AM entry (a
floating-point drain vector, a VEC item in AM order) is not taken three
cycles after an MA entry nor four cycles before a re-entry (re-entries are
MA and cannot move; the function loop's delay line says four and five
cycles ahead that one is due). ``dr_ready`` is computed a cycle ahead from
the history, the next tile's path and the re-entries, as for the re-entry
cycles, and it is also low four cycles before the VECTOR slot while an MA
item waits, so that the item enters in its slot. The integer path's drain
vectors, the ARRAY and VECTOR tokens and the integer path's VEC items
(REQUANT, the raw CVT word) use neither unit and are not held. Cost: an MA
item beside a streaming floating-point drain takes three drain cycles
instead of one (its own, the one four before it and the one three after
it).

INT8 requantization. The integer path (stage 1's bias add, the four 16 x
16 partial products, the 48-bit product add, the rounding shifter and the
output stage) stays beside the floating-point units: the INT32 x Q31
product needs 64 exact bits, which the FP32 multiplier (24 x 24
significands) does not give, and its partial products are 16 x 16 (about
1,500 cells per lane of the smallcell's 16,795, against about 6,600 for
one FP32 multiplier and adder: ``make syn-block-vec_lane``, "Timing"). The
integer path's registers hold their contents for floating-point items and
the floating-point registers for integer items (enables from the item's
path bit).

Loops. An operation that needs more than one multiply or add per element
re-enters register 1 through the function evaluation unit's lane path
(``FNU_LAT`` = 11 cycles, with PASS where no function is evaluated), as
"Function evaluation and row reductions" describes: a loop costs one lane
cycle (one entry into register 1) and ``8 + FNU_LAT`` = 19 cycles of
latency; a loop whose result is the item's result (EXP, RECIP, RSQRT)
goes to stage 4 without an entry, ``FNU_LAT`` cycles of latency. The lane
cycles per vector of each operation below are its entries into register
1; the re-entry cycles are kept free of other sources.

Reduction tree. ``nh_vec_red`` is the unit's only reduction: RMAX, RSUM,
SOFTMAX (maximum, sum), LAYERNORM (both sums) and the attention chunk
maximum ``cm`` and chunk sum ``cs`` of ATT_P1. Its adders are ``LANES``
accumulation adders (one per lane), ``LANES / 2`` pair adders (a row's
partial combination ``S_j = fl(fl(P_j + P_{j+N}) + fl(P_{j+2N} +
P_{j+3N}))``, and level 1 of the pairwise tree) and ``LANES / 2 - 1`` tree
adders (levels 2 to ``log2 N``, one register stage group per level,
pipelined), ``2 LANES - 1`` FP32 adders in all. The maximum has one
comparator per lane pair and the tree's levels as comparators. The order
of every add is that of "Vector numerics" (row sums) and of the attention
sequencer page (chunk sum: position ``2i`` left of ``2i + 1`` at every
level). A row of one vector (an attention chunk, ``R = ARRAY_ROWS =
VEC_LANES``) skips the partial combination: its partials 1 to 3 are
``+0`` and ``P_0 = fl(+0 + x)`` is ``x`` for every ``x`` but ``-0`` and
subnormals (made ``+0``), so ``S_j = P_0`` and the tree is the pairwise
tree of the page exactly for the chunk's ``e`` values, which the function
unit returns flushed and never ``-0``; one-vector rows enter the tree at
one per cycle. A row of more vectors takes the pair adders for 8 cycles
(the steps of "Row reduction unit"); a command's rows are all one-vector
rows or all take the pair steps (a command starts with the unit idle).

Row scalars. One scalar FP32 multiplier and adder (``nh_vec_rowp``) form
every row scalar: LAYERNORM's ``mu``, ``var`` and ``fl(var + EPS)``,
ATT_P1's ``fl(fl(m + (-m')) * LOG2E)`` and ``l = fl(fl(l * exp(...)) +
cs)``; ``max(m, cm)`` is its compare; ``recip``, ``rsqrt`` and the
rescale ``exp`` take the function unit's row path. Two rows' scalars are
held (the current row's and the next row's), so the next row's first pass
runs while the current row's later passes wait for or use their scalars.

Operation classes and their control (one row of a table is one entry into
register 1; ``s``, ``m``, ``l``, ``r = recip(l)``, ``rl``, ``rs``, ``mu``
as in "Row operations" and the attention sequencer page):

============ ============================================== =========== =======
Class        Control words (order MA unless AM is named)    Lane cycles Loops
                                                            per vector
============ ============================================== =========== =======
drain, FP    AM: ``fl(fl(v + bias) * scale)``               1           0
drain, INT   integer path                                   1           0
CVT, ADD,    ``x * m + a`` (table of "VEC stream engine");  1           0
MUL,         REQUANT: the integer path
AFFINE,
REQUANT
EXP, RECIP,  argument, then the unit's result to stage 4    1           1
RSQRT        and the output
SILU, GELU   the pass tables of "Function evaluation and    3, 6        2, 5
             row reductions", the last result to stage 4
RMAX, RSUM   input conversion to the tree (no lane cycle)   0           0
SOFTMAX      1: ``x*SCALE + -0`` to the tree (MAX); 2:      1 + 2 + 3   0, 1, 2
             ``x*SCALE + (-m)``, ``d*LOG2E + -0``, EXP to
             the tree (SUM); 3: as 2, ``e*rl + -0``, output
LAYERNORM    1: to the tree (SUM); 2: AM ``fl(fl(x +        0 + 1 + 2   0, 0, 1
             (-mu)) * d)`` (the multiplier's second
             operand the adder's result) to the tree; 3:
             AM ``fl(fl(x + (-mu)) * rs)``, then ``a*gamma
             + beta``
ATT_P1       1: ``x*SCALE + -0`` to the tree (MAX, one-     1 + 2       0, 1
             vector row: ``cm``); 2: ``x*SCALE + (-m')``,
             ``d*LOG2E + -0``, EXP to the tree (SUM:
             ``cs``); ``a + b`` stored by the integer path
ATT_P2       ``x*SCALE + (-m)``, ``d*LOG2E + -0``, EXP,     4           3
             ``e*r + -0``, PASS, ``P*255 + -0``, u8 output
ATT_IMP      ``x*SCALE + (-m)``, ``d*LOG2E + -0``, EXP,     3           3
             ``e*r + acc``: the position's delta ``fl(acc
             + P)`` (``acc`` the delta buffer's entry)
============ ============================================== =========== =======

``x`` of the attention operations is ``fl(fp32(a))``, the input
conversion's INT32 to FP32 (rounded to nearest even), and a masked or
absent position enters the tree disabled (``-inf`` for MAX, no addend for
SUM) and stores ``P = +0``. ATT_IMP's ``fl(fl(e * r) + acc)`` is the
page's ``fl(acc + P)`` (FP32 addition commutes); ``acc`` is ``+0`` for the
first row taking part, and the position's delta buffer entry is read three
loops after its previous write at the earliest, so rows of one position
are at least ``3 * 19`` cycles apart or wait. A row with ``m = -inf``
gives ``P = +0`` and an ATT_IMP add of ``+0``. ATT_IMP over rows none of
which takes part still sends one ``+0`` update per position (per kept
token with ATT_KLIST), in position order, as the page specifies.

Rates. The specification's rate is one vector per lane cycle for every
elementwise operation, every function operation, every SOFTMAX and
LAYERNORM pass (the next row's first pass overlapping the current row's
later passes) and the attention operations. With one multiplier and one
adder per lane, an element whose specified value needs ``k`` dependent
multiplies (or adds) takes ``k`` entries into register 1, since each
``fl`` is its own rounding; such an operation's rate is ``k`` lane cycles
per vector, for the reason given. The function unit's result of an
operation's last loop, when it is the item's result (EXP, RECIP, RSQRT;
the last loop of SILU, GELU and the row passes is followed by a multiply),
goes to stage 4 (the clip) and the output conversion directly, with its
metadata from the loop's delay line, without another entry into register
1 ("Function evaluation and row reductions"). Target and built rates (lane
cycles per vector; the built design is that of "Status in this release"):

============== ======= ======= ================================================
Class          Target  Built   Reason for a target above 1
============== ======= ======= ================================================
drain, FP, INT 1       1
elementwise    1       1
EXP, RECIP,    1       1
RSQRT
SILU           3       3       two table evaluations, a multiply after the
                               second (``fl(x * recip(d))``)
GELU           6       6       five dependent multiplies (``x * x``, ``q *
                               C2``, ``x * a``, ``z * -LOG2E``, ``r * x``)
RMAX, RSUM     1       1       (no lane cycle: the tree takes the vector)
SOFTMAX pass 1 1       1
SOFTMAX pass 2 2       2       ``fl(x * SCALE)`` and ``fl(d * LOG2E)``
SOFTMAX pass 3 3       3       as pass 2, then ``fl(e * rl)``
LAYERNORM 1    1       1       (no lane cycle)
LAYERNORM 2    1       1       (AM order with the multiplier's second
                               operand the adder's result: pass code 5)
LAYERNORM 3    2       2       ``fl(d * rs)`` then ``fl(a * gamma)`` (AM order:
                               pass code 1)
ATT_P1         3       3       ``fl(x * SCALE)`` before the chunk maximum, then
                               again with ``-m'`` and ``fl(d * LOG2E)``
ATT_P2         4       4       ``SCALE``, ``LOG2E``, ``r`` and 255
ATT_IMP        3       3       ``SCALE``, ``LOG2E``, ``r``
============== ======= ======= ================================================

In the macrocell an INT32 vector is four beats of the scratchpad, so the
attention operations are bound by their reads at 4 (ATT_P1, ATT_IMP) and 5
(ATT_P2, with its u8 write) cycles per vector, at or above their lane
cycles; in the smallcell (two beats) by the lane cycles.

Bounds that a test can check, cycles from a VEC's issue to its
completion, no back-pressure, no abort, no drain (a drain of ``D`` vectors
in that time adds ``D``): ``V`` vectors per row, ``N`` rows, ``k`` the lane
cycles per vector of the operation (the sum over the passes for SOFTMAX and
LAYERNORM), ``W`` the scratchpad words of one vector's reads and writes (A,
B, P and C; INT8 and BF16 vectors are one beat of ``L`` words, INT32 and
FP32 ``NB32`` beats, transposed stores of one element per word ``2 *
NB32``, of whole words as row-major), ``Q = 8 + FNU_LAT`` =
19 a loop's latency, ``T = 18 + 4 log2 VEC_LANES`` the tree's SUM
latency (26 smallcell, 38 macrocell), ``J`` the loops of the operation:

============== ================================================================
Class          Bound (cycles)
============== ================================================================
elementwise    ``max(k N V, W N V / L) + 29 + J Q``: 29 = first item entry
and function   (at most 15 after issue), the ten registers, the store and the
               completion
RMAX, RSUM     ``max(N V, W N V / L, N (8 + 4 log2 VEC_LANES)) + T + 29``
SOFTMAX,       ``max(k N V, W N V / L) + 2 (T + Q) + 2 Q + 29``: with the rows
LAYERNORM      overlapped a row's scalar waits (one ``T + Q`` after pass 1 and
               one after pass 2) count once, not per row
ATT_P1         ``max(k N V, (1 + B) NB32 N V) + 2 T + 2 Q + 29 + S`` with ``B``
               1 for B_MODE 1
ATT_P2,        ``max(k N V, NB32 N V + C) + J Q + 29 + S + R``, ``C`` the u8
ATT_IMP        writes (ATT_P2) or the token beats of the last group (ATT_IMP)
============== ================================================================

``S`` is the start: ``N`` cycles of row bases and, unless ATT_INIT, the
state reads (``N + NH_SPAD_RD_LAT + 4``); ``R`` the recips of ATT_P2 and
ATT_IMP (``N`` row-path requests, 12 cycles each at most, one at a time:
``12 N``). Poison: a poisoned word of row ``r`` stops SOFTMAX and LAYERNORM
in pass 1 of row ``r`` with the rows before ``r`` written and nothing of
row ``r`` or later rows, also with the rows overlapped: a row's pass 3
items, its only writes, enter only after its pass 1 and pass 2 completed
without poison, a later row's pass 1 writes nothing, and a poisoned vector
in row ``r + 1``'s pass 1 stops admissions of row ``r + 1`` only, so that
row ``r``'s later passes complete and are written before the POISON
completion.

Measured on this design (``test_vec_rate``, macrocell, 128 vectors per
class and 64 for SOFTMAX and LAYERNORM, issue to completion, in the CI
rehearsal of ff07400; a listed known failure): EXP to INT8 333 cycles (bound
304), RECIP to BF16 519 (432), RSQRT to BF16 587 (432), SILU 597 (323),
GELU 927 (380), SOFTMAX to BF16 1,729 (501), LAYERNORM to BF16 1,626
(1,013) and ATT_P1 with ATT_INIT 823 (671) above their bounds; CVT 260
(285), ADD 402 (413), MUL 516 (541), AFFINE 260 (285), the transposed CVT
265 (285), ATT_P2 890 (959) and ATT_IMP 888 (959) within them. Figures
given with a change's record further down ("What was run on ...") are of
the design of that change.

Numerics. Every ``fl`` of "Vector numerics" and of the attention
sequencer page's "Numerics" is one operation of the lane's multiplier or
adder, of the tree, of the row-scalar unit or of the function unit, in the
specified order and with the specified operands, so the results are bit for
bit those of the reference model; no order changes.

Status in this release: built are the lane's integer path beside its one
FP32 multiplier and one adder, shared by the drain's floating-point path
(AM) and every VEC item and re-entry (MA) with the order hazard in the
source select; the lane's AM order for a VEC item, with the multiplier's
second operand the adder's result when named, entered by pass code
(LAYERNORM pass 2 as code 5, pass 3 as code 1: "Row operations: SOFTMAX
and LAYERNORM"), which the stream engine uses for those two passes; the
function unit's result of EXP, RECIP and RSQRT to stage 4 directly; the
reduction unit of "Row reduction unit" (the pair adders, the pipelined
tree levels and the one-vector rows, serving RMAX, RSUM, SOFTMAX and
LAYERNORM); the two sets of row scalars with the next row's pass 1
overlapped (rates and the waits that remain in "Row operations": the
SOFTMAX and LAYERNORM bounds above are not met for short rows, since with
two rows in flight the wait for a row's pass 3 scalar is hidden only by
the next row's pass 1); the transposed VEC store of whole words through
the corner-turn buffer where its rows are whole vectors (one element per
word where they are not or its INT8 vectors are less than a beat: "VEC
stream engine"); and the attention operations ATT_P1, ATT_P2 and ATT_IMP
as control words through the lanes ("Attention VEC operations", "Lane
items": the input conversion the stream engine's conversion of B, which
``nh_vec_att_lane`` borrows while an attention VEC is loaded,
ATT_P1's chunk maximum and sum as one-vector rows of the stream engine's
``nh_vec_red``, its rescale argument and update of ``l`` on
``nh_vec_rowp``'s multiplier and adder, ``recip`` and the rescale ``exp`` on
the function unit's row path, ``max(m, cm)`` a compare in
``nh_vec_att_lane``), with ATT_IMP's ``+0`` updates of a command in which no
row takes part. Not built: the rates above that the Built column does not reach; the
figures of :doc:`../synthesis` are those named there. ``nh_vec_att``
(872 lines of logic before) is split by function into
``nh_vec_att_ctl`` (command fields, phases, poison; 400 lines of logic),
``nh_vec_att_adm`` (admission, causal mask, copy form; 332),
``nh_vec_att_out`` (the item select and the token unit; 260) and its own
ports and wiring (591), within the coding standard's 600; its outputs are
those of the design before the split cycle for cycle in the tests named in
"Attention VEC operations".

What was run on the shared multiplier and adder and the direct function
results: Verilator ``-Wall``, slang and the format check on the smallcell;
in the suite (smallcell, every checker bound) the tests named ``test_vec``,
``test_bf16``, ``test_matmul``, ``test_attn``, ``test_gemm``,
``test_conv``, ``test_dwconv``, ``test_int4``, ``test_requant``,
``test_abort``, ``test_pruned``, ``test_poison``, ``test_desc_errors``,
``test_int8_fp_outputs`` and ``test_vector_during_drain`` pass, but for
the listed known failures; the shared units alone (without the direct
results) passed the same ``test_vec``, ``test_bf16``, ``test_matmul`` and
drain tests. The AM entries of LAYERNORM were run outside the suite (not a
verification): a scratch copy of the row-pass controller entering passes 2
and 3 as codes 5 and 1 passed ``test_vec_ops``, ``test_vec_ftab``,
``test_vec_ftab_checks``, ``test_vec_ftab_bounds``, ``test_vec_abort``,
``test_vec_abort_classes``, ``test_vec_softmax_poison`` and
``test_vec_drain_race`` against the model, and with the square select
broken in the lane ``test_vec_ops`` failed, so those entries took the AM
path. Macrocell, under the machine's lock: ``test_matmul_target`` (32,904
cycles, as before), ``test_attn_target`` (222,173 cycles dense, 113,597
with the keep list, as before), ``test_vec_drain_wait`` and
``test_bf16_macro`` pass;
``test_vec_rate`` (a listed known failure) measured on the design of
that change in a CI rehearsal of it, issue to completion against its
bound: EXP to
INT8 333 cycles (374 before the direct function results, bound 304), RECIP
to BF16 519 (647, 432), RSQRT to BF16 587 (715, 432), SILU 597 (323), GELU
927 (380), SOFTMAX 1,729 (2,004 before the row overlap, 501), LAYERNORM
1,891 (2,549, 1,013), ATT_P1 1,133 (671); the transposed CVT 265 (1,423
before the whole-word store) and CVT, ADD, MUL, AFFINE, ATT_P2 and ATT_IMP
within their bounds. The function operations' remaining excess was not
analyzed; their working-set refill at the start (about 69 cycles per
missing region) and, for BF16 outputs, the 16 output slots held over a
function item's longer path (a credit loop of about 14 + ``FNU_LAT`` = 25
cycles for two slots per vector: at most eight vectors in 25 cycles) are
candidates. Not run: Verilator and slang on the macrocell (the one
Verilator attempt was killed for memory), the rest of the suite.

Tile information and parameter prefetch
---------------------------------------

``nh_vec_param`` has two buffers, each in one of four states: EMPTY, WAIT
(entry accepted), LOAD (record words being read) and READY (loaded; presented
to the pipeline when it is the oldest). An entry is accepted only into an
EMPTY buffer (``ti_ready`` is a flop computed from the next state), so the
next tile's parameters load while the current tile drains. Three pointers walk
the buffers in order: fill (accept), load and use (presented to the pipeline).
An entry with ``ti_desc_err`` goes from WAIT to READY without a load. Each
buffer holds the tile's fields, its output constants (below) and, per column,
the bias, the multiplier and the shift. The B zero point (byte 9) is read but
not kept: it is the operand sequencer's.

The floating-point output path reads the same two words: bytes 0..3 (the
``bias`` register) are the INT32 bias of an INT8 layer or the FP32 bias of a
BF16 layer, and bytes 4..7 (the ``mult`` register) are the FP32 scale; the
shift byte is loaded but not used.

The shift is byte 8 of the record, used whole. The specification gives it
the range 0 to 31; a larger byte gives the formula's result with that shift
(the reference model evaluates the same formula), and since a shift of 34 or
more leaves only the product's sign, the byte is stored as 63 when it is 64
or more (6 bits per column).

Record reads: the tile needs ``2 * ti_cols`` words at ``ti_p_addr + 8w``
(``w`` = 0, 1, ...; record ``n`` is words ``2n`` and ``2n + 1``); an entry
with ``ti_cols`` 0 (the operand sequencer's one entry of a command without
output rows) reads none and is ready at once. Lane ``j``
reads the words ``w = j, j + L, j + 2L, ...``, so column ``n``'s first word
always returns on lane ``(2n) mod L`` and its second on ``(2n + 1) mod L``:
each parameter register has one fixed source lane and no crossbar. A lane's
word counter and address counter step by ``L``. A read is taken into the
lane's request register of ``nh_vec_store`` (parameter reads have priority
over output writes there) and issued when that register is granted. At the
grant a tag (the word index) enters a delay line of ``NH_SPAD_RD_LAT`` stages,
whose last stage is valid exactly in the cycle of the response; the response
data is written into the buffer under load. The load completes when every lane
has taken all its words, has no taken read waiting for its grant and has an
empty delay line; the buffer is READY two cycles after the last response.

Poison: a response with ``vec_rsp_poison`` marks the tile; when its load
completes, one ``NH_FLT_POISON`` event is raised with the tile's job id and, as
``flt_info``, the scratchpad byte address of the first poisoned word (the
lowest lane in a cycle); a load that an abort drops raises it too (section
"Fault events"). A poisoned tile (``ti_poison`` or a poisoned record)
still drains through the pipeline but writes nothing, and its command completes
with ``NH_ST_POISON``; tiles of the same command stored before the poisoned
one stay written. The job then aborts (``POISON`` has severity abort by
default).

Output constants: at accept, the tile's zero point ``ZP``, signedness and clip
fields become the constants of the output stage, in 10-bit two's complement in the
output's signedness: the effective bounds ``LO`` and ``HI`` (CLIP_LO and
CLIP_HI when CLIP_EN, else the saturation range [-128, 127] or [0, 255]),
the upper threshold ``2 * (HI - ZP) + 1`` and the lower threshold
``2 * (LO - ZP) - 1``, formed as a difference with a 1 appended. When ``LO``
is above ``HI`` the upper threshold is -1024, so every value yields ``HI``.

Pipeline
--------

Items enter register 1 in the cycle they are accepted and reach the output
stage, which follows register 10, nine cycles later; no stage ever stalls.
Every item takes the same ten registers whatever its path, so items leave in
the order they entered and the output slots see one item per cycle at most.
Each item carries its configuration and store information in a metadata
pipeline aligned with the lane registers: output format (with the FP8
output format, ``M_F8``), path, input format,
the output constants, the row addresses and row enables of its rows,
``ti_cols``, the completion flag and status. The lane of index ``l``
processes row ``r0 + l / ARRAY_COLS`` and column ``l mod ARRAY_COLS`` (a
wiring constant per lane), with that column's parameters.

The path is a per-tile choice: the floating-point path when the tile's
``ti_in_fmt`` is BF16, its ``ti_out_fmt`` is BF16 or FP32, its
``ti_out_f8`` (an FP8 output) or its ``ti_fp_path`` is set, else the
integer path (INT8 layers with INT8 or INT32 output). The architecture's six
stages are those of the integer path; the floating-point path needs ten
(an FP32 add over four registers, a multiply over three, a conversion over
two), and the integer path's result waits in four delay registers so that
both paths have one latency.

Integer path:

==== ======================================== ======================================
1    ``v = acc + bias`` (INT32 wrap) when     ``v`` 32, multiplier 32 (forced to 1
     BIAS_EN, else ``v = acc``                for INT32 output), shift 6
2    four 16 x 16 partial products of ``v``   ``ll`` 32 unsigned, ``lh`` and ``hl``
     and the multiplier (low halves           33 signed, ``hh`` 32 signed, shift
     unsigned, high halves signed)
3    ``mid = lh + hl``; the outer products    ``mid`` 34, ``{hh, ll}`` 64, shift
     do not overlap and are concatenated
4    ``p = {hh, ll} + (mid << 16)``, the      ``p`` 64, shift
     exact 64-bit product (a 48-bit add:
     the low 16 bits pass)
5    ``u = floor(p / 2^(30 + shift))``        11-bit clamped ``u``, or ``p[31:0]``
     (arithmetic shift of ``p[63:30]``),      for INT32 output
     clamped to [-1024, 1023]
6-9  delay                                    32 each
10   the word of register 5 (bypass of        32
     ``nh_vec_fpcvt``'s output register)
out  output byte ``((u >> 1) + ZP + u[0])``   combinational, captured by the
     (an 8-bit add with carry in), ``HI``     output slot
     when ``u`` is at or above the upper
     threshold, ``LO`` when below the lower
==== ======================================== ======================================

Exactness of stage 5 and the output stage: with ``s = 31 + shift``, the specified result is
``q = floor((p + 2^(s-1)) / 2^s)``. Since ``2^(s-1) = 2^(30+shift)``,
``q = floor((floor(p / 2^(30+shift)) + 1) / 2) = (u + 1) >> 1`` (nested floors
of a division by a power of two), and ``(u + 1) >> 1 = (u >> 1) + u[0]``.
``|p| <= 2^62``, so ``p[63:30]`` holds ``floor(p / 2^30)`` exactly. If ``u``
lies outside [-1024, 1023] then ``q`` is at least 512 or at most -512, so
``r = q + ZP`` is at least 384 or at most -257 for every zero point (ZP is in
[-128, 255]) and lies outside every output range; the clamped values 1023 and
-1024 lie beyond both thresholds (whose magnitudes are at most 767) and
select the same bound, so the clamp does not change the stored byte.

Bounds: the specification saturates ``r`` to the output range and then, when
CLIP_EN, takes ``min(max(r, CLIP_LO), CLIP_HI)``. Both clip bounds lie inside
the output range, so the two steps equal one ``min(max(r, LO), HI)`` with the
effective bounds above (``LO`` above ``HI`` yields ``HI``). ``r > HI`` exactly
when ``u >= 2 * (HI - ZP) + 1``, and ``r < LO`` exactly when
``u < 2 * (LO - ZP) - 1``, so the output stage compares ``u`` with the two thresholds
in parallel with the add. Between the thresholds ``r`` lies in [LO, HI] and
its low byte is the sum above. The stored INT8 value is that byte.

INT32 output uses the same registers: the multiplier is forced to 1 in stage 1,
so stage 4 holds ``v`` sign-extended, and stage 5 passes ``p[31:0]``; the
output stage passes it whole.

Register 1 has two 32-bit adders side by side: one forms the drain's
``acc + bias`` (or, for an ACC_C tile, ``acc + (partial + bias)``) from
``dr_data`` and the column's flops, the other a VEC item's REQUANT bias
add; the drain select (``dr_valid`` and the registered ``dr_ready``, late
at the unit's port) follows the adds and drives only the 2:1 selects of
the register inputs, so ``dr_valid`` no longer reaches the adder and its
fan-out buffers no longer sit in front of it.

Timing split: one multiplier or one wide adder per stage. Stage 1 holds the
32-bit bias add, stage 2 the four 16 x 16 partial products side by side,
stage 3 the 34-bit middle sum, stage 4 the 48-bit add of the product, stage 5
a 34-bit arithmetic shifter with a range check and the clamp, and the output
stage an 8-bit add beside two 11-bit compares and a 3-to-1 byte multiplexer
(see "Timing").

Floating-point path (``f`` and ``v`` as in "Floating-point output path" of
:doc:`../descriptors`):

==== ======================================== ======================================
Reg  Operation (per lane)                     Register and width
==== ======================================== ======================================
1    INT8 layer: ``v = wrap32(acc + bias)``   ``v`` 32, FP32 bias 32 (``-0``
     (``bias`` 0 without BIAS_EN); BF16       without BIAS_EN), scale 32
     layer: the FP32 sum passes
2    adder: flush subnormal inputs, order     significands 24 and 27 (guard,
     by magnitude (bits 30:0 compared as      round, sticky), exponent, signs,
     integers), align the smaller with        special flags; the INT32 word
     sticky; or take the INT32 word
3    27-bit significand add or subtract       32-bit magnitude, exponent 10
     (no sign change: the larger is first);
     or the INT32 magnitude (exponent 158)
4    normalize: leading-zero count, left      32-bit normalized word, exponent
     shift, exponent minus the count
5    round to nearest even at bit 8, carry    ``f`` 32
     into the exponent, overflow to
     infinity, flush below ``2^-126``,
     NaN, infinity, signed zero
6    multiplier: two 24 x 12 significand      two 36-bit partial products,
     partial products, exponent sum           exponent 10, sign, flags
7    48-bit product (one add)                 product 48
8    normalize by one bit, round to nearest   ``v`` 32
     even, overflow, flush, specials
9    output: BF16 rounding on bit 16, or      word 32, guard, sticky, sign,
     the significand shifted right by         saturation, NaN (FP8)
     ``158 - e`` into an integer with guard
     and sticky bits (64-bit shifter); FP8:
     the same shifter by the format's shift
     (below), the exponent field beside
10   INT32: ``m + inc`` or ``~m + !inc``      word 32: FP32 ``v``, BF16 in bits
     (negative) in one add, saturation;       15:0, ``int32(v)``, the FP8
     INT8: ``u = 2 * int32(v)`` clamped to    byte in bits 7:0, or the INT8
     [-1024, 1022]; FP8: ``m + inc`` in the   ``u`` sign-extended
     same add, saturation to the largest
     finite value, NaN, sign
out  as the integer path; FP8: the byte       combinational
     passes (as an INT32 or BF16 word)
==== ======================================== ======================================

Without BIAS_EN the FP32 adder adds ``-0`` to the BF16 layer's sum:
``x + (-0) = x`` for every ``x`` (``-0`` included), so ``f = acc`` as
specified, with NaN made canonical. An INT8 layer's sum goes through the
same adder as an INT32 to FP32 conversion: the 32-bit magnitude enters
register 3 with the exponent of bit 31, and registers 4 and 5 normalize and
round it exactly as a sum. The scale travels in four registers beside the
adder to meet ``f`` at the multiplier. The same adder and multiplier serve
the VEC items in the other order (MA: the multiplier in registers 2 to 4,
the adder in 5 to 8, the addend in the scale's registers; "VEC stream
engine"), and the source select keeps the two orders from meeting in a
unit ("Lane datapath, reduction tree and operation classes"). Register 1 is shared; from register
2 on, the registers of the path that a vector does not take keep their
contents (their enables are ANDed with the path bit of the vector entering
them, from the metadata pipeline), so an INT8 layer does not toggle the
floating-point registers and a BF16 layer not the integer ones.

INT8 output of the floating-point path: ``r = int32(v) + OUT_ZP`` is
saturated to the output range and clipped as on the integer path. Register
10 holds ``u = 2 * int32(v)``, with ``int32(v)`` clamped to [-512, 511] (a
clamped value is outside every output range for every zero point, as for
the integer path's ``u``), so ``u[0] = 0`` and the output stage's byte
``(u >> 1) + ZP + u[0]`` is ``int32(v) + ZP``; its thresholds ``2 * (HI - ZP)
+ 1`` and ``2 * (LO - ZP) - 1`` select ``HI`` exactly when ``int32(v) + ZP >
HI`` and ``LO`` exactly when ``int32(v) + ZP < LO``. Both paths share the
output constants and the output stage.

Reading of the conventions: every FP32 result is rounded to 24 significant
bits with an unbounded exponent and then, if its magnitude is below
``2^-126``, replaced by zero of its sign ("flush to zero" of the
specification applied after rounding). A value rounded with subnormal
precision would differ only for exact results in ``[2^-126 - 2^-150,
2^-126 - 2^-151)``, which the adder cannot produce (a sum or difference of
normal numbers below ``2^-126`` is exact) and the multiplier can; the
reference model must round the same way. FP32 to INT32 rounds to nearest
even and saturates at ``2^31`` and above (``-2^31`` itself is exact), NaN
gives 0; BF16 rounding of a value already rounded to FP32 cannot produce a
subnormal, and overflow to infinity falls out of the 16-bit increment.

FP8 output of the floating-point path (``fp8`` of "Floating-point
conventions" in :doc:`../descriptors`; ``e`` the biased FP32 exponent of
``v``, ``M`` the format's mantissa bits, 3 for E4M3 and 2 for E5M2, ``B``
the format's bias, 7 or 15, ``e_min = 127 - B + 1`` the FP32 exponent of the
format's smallest normal, 121 or 113). The conversion is the INT32
conversion's with another shift: register 9 shifts the 32-bit significand
``1.f`` right by ``sh = 31 - M`` (28 or 29) when ``e >= e_min`` and by ``sh = (e_min + 31 -
M) - e`` (149 - e or 142 - e, capped at 63 as the INT32 shift) when ``e <
e_min``, so the integer part
``N`` holds the format's significand in units of its last place (a normal
``1.mmm`` as ``N`` in 8..15 for E4M3, 4..7 for E5M2; a subnormal's
``N`` below those) with the guard bit and the sticky OR of the bits below
it, exactly as the INT32 conversion holds ``int32``'s integer. The word of
register 9 is ``{E_f, N[M-1:0]}`` with ``E_f = e - e_min + 1`` (the format's
exponent field) for a normal and ``N`` itself (``E_f = 0``) for a subnormal.
Register 10 adds the rounding increment (guard and, sticky or the word's
bit 0: nearest even) in the INT32 conversion's add, with the sign kept
apart (the FP8 byte is sign and magnitude); a carry out of the mantissa
field moves the value to the next exponent, and a subnormal that rounds up
to ``2^(M)`` units becomes the smallest normal, both by the same add.
Register 10 then saturates a magnitude above the largest finite code
(E4M3 ``0x7E``, E5M2 ``0x7B``) to it, and so does a value whose exponent is
above the format's largest exponent field (``e >= 136`` for E4M3, ``e >=
143`` for E5M2) or an infinity (register 9's saturation flag); a NaN gives
``0x7F``; the sign is bit 7 (a zero keeps its sign).
Values at or below half the smallest subnormal shift to ``N = 0`` with the
guard at most at the half (``sh`` at least 32), so they round to zero of
their sign; FP32 inputs with a zero exponent field are zeros. The output
stage passes the byte (as it passes an INT32, BF16 or FP32 word); the
store packs FP8 results exactly as INT8 results (one byte per element), so
the tile's element size, credits, transposed row groups and masks are
those of INT8 output. No FP8 value goes through BF16: the one rounding is
that of register 10.

What was run for the FP8 outputs (the macrocell only linted, not built or
simulated with them): Verilator ``-Wall`` and slang on both configurations,
the format check; ``make syn-block-vec_lane``, ``-vec_eng``, ``-opseq`` and
``-cmdproc`` ("Timing"); the whole smallcell top-level suite (141 tests
passed, none failed), the command processor's, the DMA's and the attention
sequencer's descriptor-error unit benches, the model and check suites, and
the FP8-output tests (``test_fp8_out_*`` and their model self-tests, all
passing). A scratch simulation outside the suite (not a verification)
drove ``nh_vec_fpcvt`` alone with 28,068 FP32 values (every FP8 code and
its neighbours, every midpoint between adjacent codes and its neighbours,
the specials, random values of every exponent) in both FP8 formats
against an exact rational rounding of the rules, with no difference, and
found the FP32, BF16, INT32 and INT8 results of the same values equal to
those of the converter before this change.

Timing split of the floating-point path: the alignment (31-bit magnitude
compare, swap, 8-bit exponent difference, 27-bit shifter), the significand
add, the normalization (32-bit leading-zero count and shifter), the rounding
(24-bit increment), the partial products (two 24 x 12 multipliers side by
side), the 48-bit add, the product rounding, the 64-bit conversion shifter
and the signed 32-bit add each take one register stage.

Sources and credits
-------------------

Three sources feed stage 1, at most one per cycle:

1. the drain, accepted when ``dr_valid`` and ``dr_ready``;
2. an ARRAY token, when the presented tile is a ``ti_desc_err`` entry and a
   slot credit is free (it carries the command's completion with
   ``NH_ST_DESC_ERR`` and writes nothing);
3. a VECTOR token, when ``nh_vec_cmd`` holds a command and neither of the
   others enters in this cycle.

VECTOR window: a held VECTOR command must not wait without bound behind the
drain. A counter ``vwait`` counts the cycles in which a token is held, or an
item of a running VEC is valid, and does not enter; when it reaches
``VEC_WIN - 1`` (``VEC_WIN`` = 16) the next cycle is the VECTOR slot:
``dr_ready`` is low in it (it is computed one cycle ahead from the counter's
next value) and no ARRAY token enters, so the token enters in it. A token
therefore enters in one of its first ``VEC_WIN`` held cycles, at most 16
cycles after its acceptance, whatever the drain does; a drain that streams
without a gap loses one cycle in 16 while a VECTOR command waits, and none
otherwise. The checker asserts that the slot has no drain vector and that a
held command enters in it.

First item of a VEC. A VEC that the stream engine runs enters the pipeline
with its items, and its first item can only enter once its operands have
been read, so the window's counter alone (which starts when the item is
valid) would let it enter up to ``VEC_WIN`` cycles after that. For every OP
whose first item is A's first vector (all but RMAX, RSUM and LAYERNORM,
whose first item follows the reduction of a row) the unit keeps ``vfirst``
from the cycle after acceptance until the first item enters, and in that
time:

* Lead reads: the engine's walks offer their first reads in their start
  cycle (acceptance + 1), and each lane's first ``2 * NB32`` operand reads
  take the lane's request register ahead of every other kind (parameter
  reads, ACC_C reads, output writes; "VEC stream engine", "Read port").
* Reserved slots: the drain is ready only when next cycle's credit covers
  its vector plus the first item's slots (``rsv``, the item's cost: its
  format or transposed, none for SOFTMAX's first row pass), and an ARRAY
  token enters only with more than ``rsv`` credits. The reservation holds
  from ``dr_ready`` of acceptance + 2 (``dr_ready`` of acceptance + 1 was
  computed before the command was seen) and ends in the item's entry cycle,
  where the item takes its own credits.
* Reserved cycle: the engine's ``first_due`` says that A's first vector
  reaches the join in the next cycle (it passes from the former into the
  input conversion's two registers, which are empty at the start); that
  cycle (``vfslot``) has ``dr_ready`` low and no ARRAY token, so the item
  enters in the cycle it becomes valid. If it is not valid then (B, the P
  vectors or the function table's working set come later) or its slots are
  not yet free, the cycle after each cycle in which it is valid and does not
  enter is reserved again.

Worst case, from acceptance in cycle ``a``, when ``R`` is the number of
scratchpad words that the first item's operand vectors (A's, B's and the P
vectors') need on the most loaded lane (``R = 1`` for a CVT of four FP32
elements in the macrocell, 2 in the smallcell; at most ``2 * NB32`` are
lead reads):

================================================ ==============================
Event                                            Cycle
================================================ ==============================
first read offered and taken, on each lane       ``a + 1``
lead read ``k`` (1 .. R) of a lane granted       ``a + 1 + k``
item valid (``NH_SPAD_RD_LAT + 5`` after the     ``a + 11 + R``
last grant: the response passes into the
reader's output register, the former's gather
and cut, two conversion registers)
reserved slots free                              at the latest ``a + 15``
                                                 (macrocell), ``a + 9``
                                                 (smallcell)
item enters (``progress`` pulses one cycle       ``max(a + 11 + R, a + 15)``
later)                                           (macrocell), ``max(a + 11 + R,
                                                 a + 9)`` (smallcell)
================================================ ==============================

So with ``R`` at most 4 the first item enters at most 15 cycles after its
acceptance in the macrocell, and at most ``11 + R`` in the smallcell (13 for
the CVT above), whatever the drain does, unless the order hazard of "Lane
datapath, reduction tree and operation classes" holds it: an MA item (every
first item of the floating-point path) is not taken four cycles after a
floating-point drain vector, and the reserved cycle is known only one cycle
ahead. The reserved cycle then repeats, the drain is not ready in it, and
the item enters at the latest four cycles later: at most 19 cycles after
its acceptance in the macrocell and ``15 + R`` in the smallcell beside a
floating-point drain. The slots: the drain vectors
accepted up to ``a + 1`` are the last ones that take credit before the
item; each vector returns its slots from 14 cycles after its entry, one per
cycle ("credit loop" below), so the worst case is a drain that starts from a
full credit four cycles before (16 slots in four FP32 vectors of ``NB32`` =
4 slots, entered in ``a - 2`` to ``a + 1``), whose first vector returns its
four slots in ``a + 12`` to ``a + 15``; in the smallcell eight vectors of 2
slots, the first entered in ``a - 6``, return two slots by ``a + 9``.

The bound assumes that every request of the unit's scratchpad lanes from
``a + 1`` to the entry is granted in the cycle it is presented, that no
parameter or ACC_C read is taken in that time (they go ahead of the drain's
writes and delay the release of slots) and that the head stream is idle
(an IMP_HEAD completion slot waits for it), and it covers items of at most
``NB32`` slots (not transposed: a transposed FP32 item's ``2 * NB32`` slots
are two vectors' returns) that are valid ``NH_SPAD_RD_LAT + 5`` cycles after
their last read (not waiting for a working set). A bank conflict with a
client of higher priority (the operand sequencer's lanes at the reset
priorities) or a bank held by a partial write or an ECC event delays that
request by the cycles it waits, and the entry by at most as many. A read
that waits does not block the others of its lane longer than that; a write
already in a lane's request register when the VEC is accepted is not
withdrawn, so a write that waits delays the lead read behind it.

Cost to the drain: one reserved cycle per VEC command (more only while the
item's slots are not yet free, when the reservation stops the drain
anyway), the first item's slots held for the drain from ``a + 2`` (the
item needs them in the store in any case), and at most ``2 * NB32`` cycles of
each lane's output writes per VEC command behind the lead reads. A delayed
write only delays the release of its slot, so the delay reaches the drain
port only as ``dr_ready`` low; the accumulator holds a waiting bank and never
stops the array's accumulation for it ("Operation" in the accumulator's
page), so a tile waits only when both banks are full. The matmul target
runs no VEC and keeps its figure (see "Latency"). ``nh_vector_chk`` asserts
each part (the reserved cycle has no drain vector and no ARRAY token, a
valid first item with free slots enters in it, the cycle after a valid item
that did not enter is reserved, the drain and the ARRAY tokens leave the
reserved slots; ``nh_vec_store_chk``: a lead read takes a free request
register and no other kind is taken beside it) and the bound itself: an
item of at most ``NB32`` slots that is valid by ``a + 14`` enters by ``a +
15`` unless the order hazard holds it then, and by ``a + 19`` in any case,
when every request of the lanes was granted at once, no parameter or
ACC_C read was taken and the head stream was idle from ``a + 1``.

The output slots are the only buffer after the pipeline, so an item enters
only against slot credits: an INT8 vector costs one slot, a BF16 vector
``NB16`` slots, an INT32 or FP32 vector ``NB32`` slots, an ARRAY token one
slot, a VECTOR token none (it writes no slot). ``credit`` counts the free slots minus those reserved by items in the
pipeline; it is decremented at entry and incremented by ``slot_free``.
``dr_ready`` is a flop computed from next-cycle state: the tile presented next
cycle is READY and is not a descriptor-error entry, and next cycle's credit
covers its vector and it is not the VECTOR slot, a reserved or re-entry
cycle or the register-1 cycle of a direct function result ("Function
evaluation and row reductions"), and for a floating-point tile the order
hazard allows it ("Lane datapath, reduction tree and operation classes");
for an ACC_C tile its
partials are complete, for an IMP_HEAD tile the head adders' spacing and
send buffer allow it (section "MATMUL mode fields of the drain"). From the register stages,
the credit loop is 14 cycles when every write is granted in its first cycle
(entry at ``t``, slot written at the end of ``t + 10``, request register
loaded at the end of ``t + 11`` and granted in ``t + 12``, slot freed in ``t +
13``, credit back in ``t + 14``); 16 slots cover that loop at one INT8 vector
per cycle, with 2 slots for bank conflicts (the integer path's four delay
registers took 5 of the 7 spare slots of the six-stage pipeline; see
"Latency" for the measured matmul target).

Tile walk: a row counter steps by ``RPV`` per accepted vector; the vector's
first row address is the word of ``ti_c_addr`` for the first vector and then
walks by ``RPV * ti_c_stride`` (a shift); row ``k`` of the vector is at the
first row address plus ``k * ti_c_stride`` (``k < RPV``, a constant). Row ``r``
is enabled when ``r < ti_rows`` and the tile is not poisoned. The tile ends
after ``ARRAY_ROWS / RPV`` vectors; the bound checker compares ``dr_row0`` and
``dr_last`` with this count.

Store packing and masks
-----------------------

The output stage writes each item into consecutive slots of one beat (``L``
words). An INT8 vector is one beat: byte ``b`` is lane ``b``'s result (bytes
past ``VEC_LANES`` are zero in smallcell). An INT32 or FP32 vector is
``NB32`` beats; beat ``i`` holds lanes ``2L*i`` to ``2L*i + 2L - 1``, four
bytes each, little endian. A BF16 vector is ``NB16`` beats; beat ``i`` holds
lanes ``4L*i`` to ``4L*i + 4L - 1``, two bytes each (bits 15:0 of the lane's
word). In every case the beats are the vector's rows packed row-major, so
word ``j`` of beat ``i`` is word ``w = i*L + j`` of the vector, which is word
``w mod WPR`` of row ``w / WPR`` (``WPR`` = words per row: ``ARRAY_COLS / 8``
rounded up for INT8, ``ARRAY_COLS / 4`` for BF16, ``ARRAY_COLS / 2`` for
INT32 and FP32). These are constants per lane and beat.

Each scratchpad lane ``j`` always writes word ``j`` of a beat and walks the
slots with its own pointer, independently of the other lanes: a lane held by a
bank conflict delays only itself, by up to the slot depth. For the word it
forms:

* address: row address (word units) of its row plus the word-in-row index;
* byte offset: ``ti_c_addr`` is the tile's first column, ``C + n0`` (INT8),
  ``C + 2*n0`` (BF16) or ``C + 4*n0`` (INT32, FP32), so it is word aligned except for INT8 tiles of 4
  columns (``ARRAY_COLS = 4``, smallcell), which may start at byte 4 of a word;
  such a row's 4 bytes and mask move to bytes 4..7 of the word (a 2:1
  multiplexer that is removed when ``ARRAY_COLS`` is a multiple of 8);
* byte mask: byte ``m`` covers column ``8*cw + m`` (INT8), ``4*cw + m/2``
  (BF16) or ``2*cw + m/4`` (INT32, FP32), ``cw`` the word-in-row index, and is enabled when that column is
  below ``ti_cols`` and the row is enabled;
* a word with no enabled byte is not requested (the lane moves on in one
  cycle); a word with all eight bytes enabled is a full write; any other mask
  is a partial write, which the scratchpad performs as a read-modify-write.
  Full words are written wherever the columns allow: only the last word of a
  row with ``ti_cols`` not a multiple of 8 (INT8), 4 (BF16) or 2 (INT32,
  FP32) is partial,
  and in smallcell an INT8 row (4 bytes) is always partial.

The lane's request register is loaded when it is empty or granted: with a
parameter read if one is pending, else with the word at its slot pointer. A
request stays stable until granted. The store runs at the rate of the VEC
scratchpad port, ``L`` words per cycle: macrocell INT8 output is one word per
lane per vector (two 16-byte rows, 4 words, per cycle), so the INT8 drain
runs at one vector per cycle within a tile; INT32 and FP32 are ``NB32``
words per lane per vector, so credits hold the drain to one vector per
``NB32`` cycles (4 in macrocell, 2 in smallcell), and BF16 to one per
``NB16`` cycles (2 in macrocell, 1 in smallcell). Between tiles the next tile's parameter reads
(``2 * ARRAY_COLS / L`` per lane: 8 in both configurations) take lane cycles
ahead of the output writes.

Completion
----------

A slot is freed when every lane's pointer has passed it and no request
register still holds one of its words, i.e. when all its writes have been
granted; at most one slot is freed per cycle, in order. The last slot of the
last vector of a command's last tile (and the slot of an ARRAY token) carries
the completion: ``array_cpl_valid`` pulses in the cycle after that slot is
freed, two cycles after the grant of the command's last write, with
``array_cpl_status``:

* ``NH_ST_DESC_ERR`` for a ``ti_desc_err`` entry;
* ``NH_ST_POISON`` if any tile of the command had ``ti_poison`` or a poisoned
  parameter record;
* ``NH_ST_OK`` otherwise.

Completions follow the order of the tile information, which is command order.
A command with IMP_HEAD completes only after its last head beat has been
accepted (section "MATMUL mode fields of the drain").

MATMUL mode fields of the drain
-------------------------------

The MATMUL mode word (:doc:`../descriptors`, "MATMUL mode word") reaches the
unit in the tile information (``ti_c_trans``, ``ti_col_mask``,
``ti_acc_en``, ``ti_acc_addr``, ``ti_acc_stride``, ``ti_fp_path``,
``ti_imp_head``, ``ti_imp_one``, ``ti_imp_hidx``, ``ti_col0``;
:doc:`../interfaces`, "Compute path"), which
``nh_vec_param`` keeps per buffer beside the other fields. A command with
every field zero (all columns kept) takes exactly the path of the sections
above: the drain's register stages, credits and rate are unchanged, and none
of the conditions below holds for its tiles.

Column mask. Every store word of a tile's row takes, per byte, the kept-column
bit of its column (``ti_col_mask``) beside the ``ti_cols`` compare; a word
with no kept byte is not requested, so a pruned head's column keeps its
bytes. The mask travels with the item into its slot (``ARRAY_COLS`` bits per
slot); VEC items carry all ones.

Transposed store (C_TRANS). Element ``(r, c)`` of such a tile is at
``ti_c_addr + c*ti_c_stride + r*size``, so one output word holds ``GR = 8 /
size`` consecutive rows of one column (INT8: 8 rows, or the 4 rows of a
4-row tile; BF16 4; INT32 and FP32 2). ``nh_vec_ctbuf`` is the corner-turn
buffer: the ``GR / RPV`` drain vectors of a row group write their bytes at
their place in the ``ARRAY_COLS`` column words (one byte register per column
and byte); the group's last vector merges its own bytes and the store takes
the ``ARRAY_COLS`` whole words at once into ``NBC = ARRAY_COLS / L`` slots
(column ``i*L + j`` in word ``j`` of beat ``i``), each word with its own
address: the group's first word (``ti_c_addr / 8`` plus the group index)
plus ``c * ti_c_stride / 8``, formed by constant multiples of the stride
while the group's first vector is in register 9 and registered in the
buffer. The buffer has ``VEC_LANES`` column words; a tile uses the first
``ARRAY_COLS`` (the transposed VEC store of whole words all: "VEC stream
engine"). The earlier vectors of a group write no slot. A vector's credit is
its format's as for a row-major tile (1, ``NB16``, ``NB32``); the group's
costs add up to ``NBC`` in both configurations (checked at elaboration), so
the slots the group takes were reserved by its own vectors and the drain
keeps its rate: one beat per vector on average, as row-major. In the store
byte ``m`` of a column word is row ``m / size`` of the group, enabled when
that row is below the group's valid rows (``ti_rows`` minus the group's
first row, none for a poisoned tile) and the column is below ``ti_cols``
and kept. Every word is whole except in the last group of a tile whose
valid rows are not a multiple of ``GR`` and, in the smallcell, the INT8
column words of 4 rows (half words at byte 0 or 4, the half-word path of
4-column tiles). The buffer needs ``RPV`` of 1 or 2 (both configurations;
checked).

FP_PATH. The tile's path bit is the floating-point path for INT8 and INT32
outputs too (record bytes 4..7 the FP32 scale); the path's INT32 and INT8
conversions are those of the BF16 layers' outputs.

ACC_C. ``nh_vec_acc`` reads the INT32 partial of every element of each drain
vector of the presented tile through the VEC scratchpad lanes (a fourth kind
of request register load, after the parameter reads and ahead of the table,
operand and output words: it is bounded by its FIFO of two vectors), adds
the column's bias (with BIAS_EN) as it writes the FIFO, and the head vector
of partials plus bias replaces the bias as the addend of register 1, whose
one add then forms ``wrap32(acc + partial + bias)`` for both output paths.
Lane ``j`` reads word ``i*L + j`` of a vector (``i < ARRAY_COLS / L``):
row-major, word ``w`` holds elements ``2w`` and ``2w + 1`` of the vector at
``(ti_acc_addr + (r0 + w / WPR32) * ti_acc_stride) / 8 + w mod WPR32``
(``WPR32 = ARRAY_COLS / 2``); transposed, word ``c`` holds column ``c`` of the
vector's rows at ``(ti_acc_addr + c * ti_acc_stride + 4 * r0) / 8`` (both
rows with ``RPV`` 2, the half of row ``r0`` with ``RPV`` 1). A word without
a valid row or a kept column is not read. The word offsets are registered
constant multiples of the stride, formed when the tile's reads start. Each
response is registered and written with the bias add one cycle later; a
vector is complete when every read of it has returned. ``dr_ready`` of an
ACC_C tile also needs the head vector complete in the next cycle (a flop
computed from next-cycle state, as the credit condition).

Ordering hazard: a chain of MATMULs stores a partial and rereads it in
place, and within the unit a tile's stores are granted only after its
vectors leave the pipeline. The reads of a tile therefore start only when
no ARRAY item is in the pipeline and no output slot is in use (every store
of every earlier tile, of this command and of earlier ones, has been
granted; a slot is freed only after all its writes are granted, and the
slots hold VEC items too, which the condition waits for as well). The
scratchpad applies the accesses of a bank in grant order, so every such
read returns the stored word. The tile's own vectors enter only after its
first reads, and each of its stores comes after the read of the same
element. The cost is the pipeline and store latency (about 14 cycles) plus
the read latency per ACC_C tile. A poisoned partial makes its vector write
nothing and the command complete with POISON. Each FIFO entry keeps the
lowest word index (``i*L + j``) of its poisoned responses and its vector's
base word; when the tile's first poisoned vector is complete at the head of
the FIFO (vectors leave in drain order), one ``NH_FLT_POISON`` event is
raised with the tile's job id and, as ``flt_info``, the scratchpad byte
address of that word: the tile's first poisoned partial word in drain order
(its vectors in order, then the lowest word address within the vector). A
tile raises at most one such event; it is raised before the poisoned vector
is taken, or, when an abort drops the tile first, as section "Fault events"
states. The scratchpad's SPAD_DBE event names the same word.

IMP_HEAD. ``nh_vec_imph`` sums ``|v|`` (the floating-point path's ``v`` from
register 8 of each lane, before the output conversion) per column, over the
rows in ascending order from ``+0``, one ``fl`` add per element in one
``nh_vec_fpadd`` per column (a dependent chain: four cycles per add). Rows
past ``ti_rows`` add ``+0`` (which leaves every sum unchanged); a tile on the
integer path has no ``v`` and adds ``+0``. The operand sequencer sends the
row tiles of one column block consecutively (column blocks outer), so
``nh_vec_param`` marks at intake the first tile of each block (the
command's first tile, or a new ``ti_col0``); the block's sums start from
``+0`` with its first vector and move to the send buffer when the next
block of the command starts, or when the command's last vector has finished
its adds. The send buffer offers each kept column (``ti_col_mask``, below
``ti_cols``, head ``ti_col0 + c`` below ``MAX_HEADS``) in column order on
``imp_head_valid``, ``imp_head_ready``, ``imp_head_index``,
``imp_head_data`` (from flops), wired at the top level to the SELECT
engine's head update port.

Rates and back-pressure: ``dr_ready`` of an IMP_HEAD tile is low until
``4 * RPV`` cycles after its previous vector (4 in smallcell, 8 in
macrocell: one dependent add per row and column), and a tile's first or
last vector, which may move sums, enters only while the send buffer and
its output register are empty and no such vector is in flight; so a move
never meets a full buffer, and the drain waits when the head stream is
held. The command's completion (the slot of its last vector) is freed only
once its last head beat has been accepted.

IMP_HEAD without GROUPED (``ti_imp_one``; the PV of many-query attention,
columns = dimensions of one head). The sums, blocks, moves, rates and
completion are those above; only the head index differs: every kept column
of the block (``ti_col_mask``, below ``ti_cols``) is sent, in column order,
as an update of head ``ti_imp_hidx``, and none is sent when ``ti_imp_hidx``
is at or above ``MAX_HEADS``. ``nh_vec_param`` keeps the flag per buffer
and presents ``ti_imp_hidx`` as the tile's head base in place of
``ti_col0`` (which it still compares at intake to find the column blocks);
the metadata word carries the flag (``M_IHO``) to ``nh_vec_imph``, which
sends the base itself instead of base plus column. So a block of
``ARRAY_COLS`` columns gives ``ARRAY_COLS`` updates of one head, the
blocks in ascending ``n0``: ``D`` updates per PV of ``D`` columns, as the
attention sequencer page's "Numerics of MANY" orders them. Tests of
this form: ``test_matmul_imp_head_one`` (plain MATMULs with IMP_HEAD
against the model, smallcell), the form's descriptor errors in
``test_att_ext_desc_errors``, and the PV of the MANY commands with IMP_EN
(``test_attn_many_nibble_imp``, ``test_attn_cascade_job``). ``make
syn-block-opseq`` (smallcell parameters, 40% port delay): 37,694 cells,
5,930 um2, +63.3 ps before; 37,716 cells, 5,950 um2, +88.0 ps with
``ti_imp_one`` and ``ti_imp_hidx`` in its tile information FIFO.

What was run on these fields (smallcell only): ``make lint-slang`` (both
configurations), ``make lint-format``, Verilator ``-Wall`` on
``nh_npu_smallcell`` and the smallcell elaboration of ``make elab``; the
macrocell's Verilator lint and elaboration were started and killed for lack
of memory on the shared machine, so they were not run on this design. In
the suite (smallcell, the new checkers bound): ``test_matmul_grouped``,
``test_matmul_ctrans``, ``test_matmul_gkmajor``, ``test_matmul_acc_c`` and
``test_matmul_imp_head`` pass, with every other test named ``test_matmul``,
and the tests named ``test_gemm``, ``test_conv``, ``test_dwconv``,
``test_bf16``, ``test_requant``, ``test_int8_fp``,
``test_vector_during_drain``, ``test_imp``, ``test_vec``,
``test_checksum`` and ``test_abort`` pass as before (the VEC tests listed as
known failures fail as before). Not run: every macrocell test (among them
``test_matmul_ctrans_macro`` and the matmul target ``test_matmul_target``:
no cycle was added to the drain path of a command without these fields,
whose conditions above are all true, but its figure was not measured), and
no test drives a held head stream or an abort during an ACC_C or IMP_HEAD
command (``test_matmul_acc_c_poison`` drives a poisoned partial).
``make syn-block-vector`` (the smallcell's lanes and array but the
macrocell's ``MAX_HEADS`` 16 and ``MAX_TOKENS`` 4,096, so not the
smallcell's netlist; 40% port delay, Yosys and
OpenSTA on ASAP7, slow corner, 2,500 ps), run on the design before these
fields and on this one: before 278,558 cells, 37,900 um2, worst slack
-78.5 ps (in2reg from ``dr_valid`` through register 1's data select into
the bias add; the run of :doc:`../synthesis` gave -53.1 ps for the same
path); with them 299,990 cells, 40,700 um2, worst slack -34.2 ps (TNS
-41.7 ps; in2reg from ``dr_data`` through the 32-bit ripple-carry bias add
into register 1: the drain select no longer lies on the path, the add of a
port that arrives at 40% of the period remains; in2out 383.5, reg2out
1,302.4, reg2reg 628.5 ps). A first run of this design had -95.6 ps from
``abort_req`` through the head adders' operand select; ``abort_req`` was then
kept out of the datapath selects and enables of ``nh_vec_acc`` and
``nh_vec_imph``. A carry-lookahead form of the drain add (``nh_add_bk``)
would remove the rest; it was not tried.

VECTOR commands
---------------

``nh_vec_cmd`` holds one command at a time (``cmd_ready`` is a flop, low while
one is held). At acceptance it decodes the descriptor:

* FTAB_LOAD: REGIONS zero, a reserved bit of ``w2``, an image address that
  is not a multiple of 8, or KL_TOKENS or KL_HEADS set is a descriptor error.
  A legal load is held while ``nh_vec_ftab`` runs it ("Function table"
  below) and completes one cycle after the engine's ``ld_done`` with
  ``NH_ST_OK`` or ``NH_ST_POISON``; it takes no pipeline cycle.
* VEC: every descriptor error of "VECTOR commands" in :doc:`../descriptors`
  (an OP not listed, reserved
  bits of ``w2`` or ``w15``, ROWS or COLS zero, B_MODE 3 or not matching the
  OP, PCOL off AFFINE, REQUANT formats, an A, B, C or P address or an A or
  C stride not a multiple of 8, the B stride only with B_MODE 1, KL_TOKENS or
  KL_HEADS, OUT_F8 of the header with OUT_FMT 2 or 3, with REQUANT or with
  an attention operation). Then the regions of the OP ("Regions used") are compared with
  the loaded bits at acceptance; the VEC waits for every older FTAB_LOAD in
  the command processor, and a load sets its bits two cycles before its
  completion, so the bits seen are those of every older load. A legal VEC
  whose regions are loaded and whose OP the stream engine runs (CVT, ADD,
  MUL, AFFINE, REQUANT, EXP, RECIP, RSQRT, SILU, GELU, RMAX, RSUM, SOFTMAX,
  LAYERNORM) is held while ``nh_vec_eng`` runs it ("VEC stream engine" below) and completes one
  cycle after its last item's slot is freed, with OK or POISON. ATT_P1,
  ATT_FLAG, ATT_P2 and ATT_IMP have the descriptor rules of the attention
  sequencer page and run on ``nh_vec_att`` the same way (section "Attention
  VEC operations").

Every other command enters the pipeline as a token in the
first cycle in which no drain vector and no ARRAY token enters, which the
VECTOR window (above) guarantees within ``VEC_WIN`` cycles. The token moves
through a delay line of five registers of its own (it carries no data and
does not pass the lanes' ten registers) and reads and writes nothing. After
the fifth it completes, six cycles after entry (seven after acceptance at the
earliest), with ``cpl_valid``, the status decided at acceptance and a fault
event with the descriptor's job id:

========================= =========== ==========================================
Case                      Status      Event and ``flt_info``
========================= =========== ==========================================
descriptor error          DESC_ERR    ``NH_FLT_DESC``: opcode in bits 7:0, queue
                                      slot (``cmd_tag``) in bits 11:8
region never loaded       FTAB        ``NH_FLT_FTAB``: missing regions in bits
                                      3:0, OP in bits 15:8, slot in bits 19:16
legal VEC, OP not built   NO_ENGINE   ``NH_FLT_DESC`` as for a descriptor error
                                      (no such OP in this release: every
                                      listed OP is built)
========================= =========== ==========================================

The engine does not receive the descriptor's address. ``busy`` is high while a
VECTOR command is held, loading, running or in the pipeline; ``progress``
pulses with each completion and with each VEC item entering the pipeline. A second command can be accepted while the first token is in
the pipeline, so tokens are at least two cycles apart; a load completes at
least 64 cycles after its acceptance, so a load and a token never complete in
one cycle and completions stay in command order.

Function table
--------------

``nh_vec_ftab`` holds one ``nh_ram_sp`` of ``NH_FTAB_WORDS`` = 256 words of 64
bits (16 Kbit, above the flop limit of the wrapper: the smallcell's
function-table RAM, the eighth RAM of the architecture's list; the macrocell
has the same one) and the four loaded bits (flops, cleared by reset).

A load starts one cycle after the FTAB_LOAD is accepted: the loaded bits of
its regions clear, and the engine walks the packed image in order, image word
``j`` at scratchpad word ``(A >> 3) + j`` modulo the scratchpad size, region
``g`` taking words ``64k`` to ``64k + 63`` of the image where ``k`` is the
number of selected regions below ``g`` (a register holds the region of the
next read and a mask the regions still to come). Each read is offered to lane
0's request register of ``nh_vec_store``: parameter reads of ``nh_vec_param``
go first, and table reads and output writes take turns when both wait (a turn
flag flips on each of them), so a load never blocks the drain's stores and
the drain never blocks a load. At the grant the read's table word address
(region, segment) and image index enter a delay line of ``NH_SPAD_RD_LAT``
stages whose last stage is valid exactly in the cycle of the response; the
response is registered and written to its table word in the next cycle, one
RAM write per cycle, so the one-port RAM serves the load. The last response
is written two cycles after it arrives; at that edge the loaded bits of the
command's regions are set unless a response was poisoned, and ``ld_done``
pulses in the next cycle. With every read granted in the cycle after it is
taken, ``ld_done`` pulses ``64n + NH_SPAD_RD_LAT + 2`` cycles after the first
read of a load of ``n`` regions is taken; output writes waiting on lane 0
take every other cycle of the request register, which at most doubles the
``64n`` part.

Poison: the load goes on to its last word; it then completes with
``NH_ST_POISON`` and an ``NH_FLT_POISON`` event whose ``flt_info`` is the
scratchpad byte address of the first poisoned image word, and its regions
stay not loaded. Abort: the engine stops in the first cycle (no further
read is offered, no RAM write is made) and the command's regions stay not
loaded; a load with a poisoned response before the abort raises its POISON
event then (section "Fault events", "Poison at an abort"); the delay line is not cleared, so responses still due are recognized
and ignored, and ``quiesced`` waits for it to empty as for the parameter
reads. Contents and loaded bits persist across commands and jobs until reset
or the next load of a region.

The read side of the RAM (the working set of the lanes' evaluation and the
per-row lookups, "Planned: function table evaluation and VEC operations") is
not built: the RAM is written only.

Fault events
------------

Three sources share the port: parameter poison (at most one event per tile
load, and loads are at least ``NH_SPAD_RD_LAT`` cycles apart), VECTOR
command events (every token completion, and a poisoned table load; at least
two cycles apart) and ACC_C partial poison (at most one event per tile; the
partial reads of a tile start only after every earlier tile has left the
pipeline and the output slots, then wait for the read latency, so these
events are more than eight cycles apart). Parameter poison goes first; a VECTOR event that meets one is held for
one cycle, and by the rates above the holding register never holds two events.
A partial poison event goes last: it waits in its own register for a cycle
with neither a parameter nor a VECTOR event, which the rates above give
within eight cycles, so that register never holds two events either (both
asserted by the checker). No event is dropped or merged. A tile whose
parameter record and partial are both poisoned raises two POISON events:
the parameter one when its load completes, before the tile is presented,
and the partial one during its drain.

Poison at an abort. A poisoned word counts as consumed when its read
response came back to the unit before the abort reached it, that is in the
cycle ``abort_req`` rises or before (a response in the abort's first cycle,
the one after, or later is dropped and raises nothing; section "Abort,
busy and quiesce"). The abort
drops the work in flight, and with it these events, which are raised
instead in its first cycles: a parameter load with a poisoned response
raises its event one cycle after the abort's first cycle (info: the first
poisoned record word, as above); an ACC_C tile whose event is not out yet
raises it two cycles after, if a partial response of its vectors in the
FIFO was poisoned (info: the first poisoned partial word in drain order
among those returned, head vector first); a VEC (stream engine or attention
operation) with a poisoned operand response raises one POISON event with
the byte address of the first poisoned operand word returned (the lowest
lane in a cycle; ``nh_vec_seq`` keeps the word address of every operand
read in a tag delay line per lane); an FTAB_LOAD with a poisoned image
response raises one POISON event with the byte address of the first
poisoned image word (``nh_vec_ftab`` flags the dropped load in the abort's
first cycle, ``ld_ab_poison``, and the event leaves from the dropped VEC's
register: a load and a VEC are never held together). The limits stay: one
event per tile for records and for partials, one per VEC and per load, none
twice. These events share the
port in the order above, the VEC one last from its own register; an abort
stops every other source, so each leaves within a few cycles (the checker
asserts eight), and ``quiesced`` stays low until every held or pending
event has left the port.

Abort, busy and quiesce
-----------------------

Boundary register. Call ``A0`` the cycle in which ``abort_req`` rises and
``F`` the first cycle in which it is low again. ``abort_q`` is high from
``A1 = A0 + 1`` through ``F``; inside the unit the abort acts from ``A1``
(the abort's first cycle) to ``F``, and wherever this page names the abort
or ``abort_req`` of a sub-unit (nh_vec_core, nh_vec_seq and every module
below them), that input is ``abort_q``. No path runs from the ``abort_req``
input into the unit's logic; it reaches only the gates at the boundary
named here, each one gate in front of an output or of the ``quiesced``
flop, so the abort's fan-out starts at a flop.

In ``A0`` the unit works as in any other cycle, except at its boundary: no
scratchpad request is presented (``vec_req_valid`` is gated with
``abort_req`` itself) and no request counts as granted outside the request
registers: ``nh_vec_store`` masks its grants to the readers (parameter,
table, ACC_C partial and operand reads) and its count of granted writes
with ``abort_req`` (input ``abort_now``), so no read enters a delay line
that the scratchpad did not see and no write counts as progress. A request
register whose request the scratchpad's ready would have granted in ``A0``
takes the next request as after a grant; both are dropped in ``A1``. These
masks sit at the end of the grant logic, in front of the delay lines'
first registers, so ``abort_req`` does not reach the request registers'
take logic. A handshake of ``ti_*`` or ``dr_*``
in ``A0`` enters the unit and is dropped in ``A1`` with the rest;
``cmd_valid`` is withdrawn in ``A0`` (:doc:`../interfaces`, engine issue
ports). Read responses in ``A0`` are taken as in any cycle, so a poisoned
one counts as consumed (section "Fault events").

From ``A1`` while ``abort_q`` is high every buffer, the pipeline, the slots,
the request registers, the held VECTOR command, the table load, the tokens
and the credits return to their reset state (in ``A1``), no request is
presented, and no completion is produced; the only fault events are those
already held for the port, those of ``A0``'s work and the poison events of
the dropped work (section "Fault events"). ``ti_ready``, ``dr_ready``,
``cmd_ready``, ``cpl_valid`` and ``array_cpl_valid`` are low from ``A1``
through ``F`` (their flops ANDed with the inverse of ``abort_q``); the flops
themselves load low while ``abort_q`` is high, so the readies rise at
``F + 2`` at the earliest. The parameter and table read delay lines are not
cleared: responses still due are ignored, and ``quiesced`` (a flop) rises
once they are empty, no stage holds work and those fault events have left
the port, at most ``NH_SPAD_RD_LAT + 2`` cycles after abort rises (one
cycle when the unit is idle in ``A0`` and no handshake takes place there;
``quiesced`` loads ``abort_req`` ANDed with these conditions, and in
``A0`` also with "no handshake of ``ti_*``, ``dr_*`` or ``cmd_*``", so
that it never rises before work that entered in ``A0`` is dropped); it
falls the cycle after ``abort_req`` falls. ``array_busy`` is high while a
buffer, a pipeline stage or a slot holds ARRAY work; ``array_progress``
pulses for each accepted drain vector and each granted output write.

Latency
-------

From the register stages, with every scratchpad request granted in its first
cycle:

======================================================= ==============================
Event                                                   Cycles
======================================================= ==============================
drain vector accepted to output slot / first request    11 / 12
last write granted to ``array_cpl_valid``               2
VECTOR token command accepted to ``cpl_valid``          7 (6 from token entry); at
                                                        most 22 (token entry at most
                                                        16 cycles after it is held)
FTAB_LOAD of ``n`` regions accepted to ``cpl_valid``    ``64n + NH_SPAD_RD_LAT + 5``
                                                        with every read granted at
                                                        once (266 for four regions)
abort to ``quiesced``                                   1 to ``NH_SPAD_RD_LAT + 2``
======================================================= ==============================

Throughput at the top level is measured by the matmul target test
(``test_matmul_target``: INT8 256 x 256 x 256 in macrocell, per-channel
requantized INT8 output stored by this unit), which prints the cycles from
issue to completion and fails above the target of 38,000 (32,768 ideal). With
the ten-register lanes it measured 32,904 cycles (32,899 with the six-stage
pipeline): the five extra cycles are the longer pipeline's fill, and the two
spare output slots were enough for the bank conflicts of this run.

Timing
------

The lane, both paths, is a block of the synthesis flow (``make
syn-block-vec_lane``; it sits inside the unit, so its ports take 10% of the
period as input and output delay). With the floating-point path (Yosys and
OpenSTA on ASAP7, slow corner, 2,500 ps, before placement, run on this
design): 16,795 cells, 2,120 um2, worst slack 919.6 ps (register to register;
in to register 930.3 ps, register to out 1,434.8 ps, in to out 1,307.6 ps). The integer-only lane of the previous
release was 8,667 cells (:doc:`../synthesis`, whose table still lists that
figure). The output stage is combinational and its result feeds the slot write
multiplexer of ``nh_vec_store`` in the same cycle, which is why it has its
compares beside the add rather than after it. The function table's load engine is a block
too (``make syn-block-vec_ftab``, smallcell scratchpad size, 10% port
delay): 560 cells, 87 um2, worst slack 1,812.1 ps (register to out); its RAM
has no reader in this release and is removed by synthesis, so no macro is
counted. The lane, rerun on the same design, is unchanged (919.6 ps, 16,795
cells). With the VEC floating-point path (its multiplier, adder, addend delay
and the FP32 clip in front of the output conversion; same flow, run on this
design): 23,440 cells, 2,960 um2, worst slack 841.5 ps (in to register;
register to register 896.3 ps, register to out 1,424.0 ps, in to out
1,297.2 ps), so the VEC path costs about 6,600 cells and 840 um2 per lane
(4 lanes in the smallcell, 32 in the macrocell). With one multiplier and
one adder shared in both orders and the direct function results (``make
syn-block-vec_lane``, same flow and port delays, run on this design):
18,591 cells, 2,320 um2, 1,172 flops, worst slack 678.6 ps (in to
register: ``st_en[5]``, an input at 10% of the period, through the
multiplier's operand select into its partial products; register to
register 910.6 ps, register to out 1,467.8 ps, in to out 1,341.0 ps),
against 23,633 cells, 2,974 um2, 1,630 flops and 820.5 ps for the design
before it in the same series of runs (an earlier run gave the 23,440 cells
above): 5,042 cells and 654 um2 less per lane. The whole unit with the
smallcell's parameters (``FLATTEN=0 make syn-block-vector``) went from
532,684 to 507,801 cells in the same series of runs; its worst path, outside the
lanes, is in :doc:`../synthesis`. The rest of the unit is timed inside
the whole configuration.

With the FP8 output conversion (``make syn-block-vec_lane``, same flow and
port delays, run on this design, the design before it on an exported copy
of its commit in the same series of runs): 18,419 cells, 2,310 um2, 1,174
flops, worst slack 634.0 ps (in to register, ``st_en[5]`` through the
multiplier's operand select as before; register to register 856.6 ps,
from the multiplier's result register through the clip and the
conversion's shift select and shifter into its sticky register; register
to out 1,468.5 ps, in to out 1,341.0 ps), against 18,591 cells, 2,320 um2,
1,172 flops and 678.6 ps (register to register 910.6 ps, the same path)
before it. The FP8 shift and word selects cost about 54 ps on that path
and two flops; the cell count moved by less than synthesis varies between
runs (172 fewer), so no separate FP8 datapath shows. ``make
syn-block-vec_eng`` (its output configuration holds the FP8 format): 73,652
cells, 9,530 um2, 567.1 ps (in to register, in the reduction unit's adder,
not a path of this change), against 74,095 cells, 9,570 um2, 596.9 ps before
it in the same series of runs.

Checkers
--------

``nh_vector_chk``, ``nh_vec_cmd_chk``, ``nh_vec_param_chk``,
``nh_vec_store_chk`` and ``nh_vec_ftab_chk`` are bound to every instance and
run in every top-level test (``nh_vector_chk`` checks the abort's port
rules on ``abort_req`` and the pipeline's rules, the VECTOR window and the
first item's bound on the boundary register ``abort_q``, the abort of the
logic; the other checkers take their module's abort input, ``abort_q``): handshake stability of the tile information, drain and command ports;
drain order against the fixed vector count of a tile; credit bounds and one
pipeline source per cycle; the output slots per vector (1, ``NB16`` or
``NB32``) within the credit; the VECTOR window (the reserved cycle has no
drain vector and a held command enters in it); VECTOR token spacing and count
of accepted commands, one held command or load at a time, load completions
only for a held load and never beside a token's; the fault event hold rule and
sources; read responses on every lane exactly when the parameter or the table
delay line expects them; the table load started only while idle, its read
request stable until taken, one in the request register at a time, its read
and response counts within the load, RAM writes only for a response, the
loaded bits set only for the load's own regions at the end of a load
without poison or abort and cleared only when a load starts; scratchpad requests stable until granted, none under
abort, no write without a byte enable; slot occupancy within ``SLOTS``,
each item's slot count between 1 and ``NB32`` (``2 * NB32`` for a
transposed VEC item). For the stream engine: one source per cycle among the
drain, the ARRAY token, the VECTOR token, the VEC item and the function
re-entry; a VECTOR token and a VEC item never wait together; in the VECTOR
slot a waiting VEC item with slot credit enters unless the order hazard or
a direct result's cycle holds it (an MA item never in its first VECTOR
slot), and the slot then repeats; the order hazard itself (no AM entry
three cycles after an MA entry, no MA entry four cycles after an AM entry,
an item held by it only after an AM entry four cycles before); a direct
function result enters register 9 only when register 8's vector or token
leaves there, and its register-1 cycle admits only first passes; a
re-entry cycle has no drain vector; every read response is due to exactly one of the parameter
reads, the table reads and the engine's walks; one VECTOR command held,
loading or running at a time, and a VEC never completes with a token. For the MATMUL mode fields:
a vector of an ACC_C tile enters only with its partials complete and
IMP_HEAD vectors enter ``4 * RPV`` cycles apart (``nh_vector_chk``; its
response rule counts the partial reads as a fourth kind); ``nh_vec_acc_chk``
(a partial read is taken only when offered, granted only when taken, every
due response arrives, the FIFO is popped only when its head is complete, a
tile's reads start only under the ordering condition, no read under abort)
and ``nh_vec_imph_chk`` (the head beat is held until accepted, a move of the
sums finds the send buffer empty, a beat only for a pending column, the
vectors' spacing at the adders), bound by ``nh_vec_drain_binds``.
The
unit has no test bench of its own; its results are checked at the top level
against the reference model and onnxruntime (random GEMM, convolution and
depthwise convolution tests). The floating-point path cannot be reached at
the top level in this release (the operand sequencer rejects its formats),
so no test in the suite exercises it yet.

VEC stream engine
-----------------

``nh_vec_eng`` runs a VEC of the operations CVT, ADD, MUL, AFFINE (with or
without PCOL) and REQUANT, row-major or with TRANSPOSE. ``nh_vec_cmd``
decodes the descriptor at acceptance; a legal VEC of one of these operations
whose regions are loaded is held (``vrun``, ``cmd_ready`` low) while the
engine runs it: the engine samples the descriptor in the accepting cycle
(``veng_load``) and starts its walks in the next (``veng_start``). The
command completes one cycle after the store frees the slot of its last item
(``vec_cpl_valid``), with OK, or POISON and an ``NH_FLT_POISON`` event whose
``flt_info`` is the byte address of the first poisoned word. Every other
legal VEC still completes as a token with ``NH_ST_NO_ENGINE``.

Walks. Three operand readers ``nh_vec_src``, each followed by a vector
former ``nh_vec_unpack``:

=== ================================== ========== ================ ===========
    Tensor                             Row stride Words per row    Element
=== ================================== ========== ================ ===========
A   ``A_ADDR``, ROWS rows              A_STRIDE   ``ceil(COLS *    A_FMT
                                                  size / 8)``
B   ``B_ADDR`` (ADD, MUL)              B_STRIDE,  as A, B's size   B_FMT
                                       or 0 for
                                       B_MODE 2
P   ``P_ADDR`` (AFFINE with PCOL,      0 (read    COLS (pairs) or  4 bytes
    REQUANT), once per row of A        again per  ``2 * COLS``
                                       row)       (records)
=== ================================== ========== ================ ===========

A and B pass the input conversion ``nh_vec_incvt`` (two registers: INT8,
BF16 and FP32 as before; INT32 becomes ``fl(value)``, rounded to nearest
even in the second register, or stays the integer for REQUANT). P's words
are taken as they are: a P vector is ``VEC_LANES`` words, and the P gather
collects the two (pairs) or four (records) P vectors of one A vector, fewer
at the end of a row (the row's last A vector needs no more). Per lane ``e``
the pair of column ``c`` is words ``2e`` and ``2e + 1`` of the gathered
vectors, the record words ``4e`` (bias), ``4e + 1`` (multiplier) and byte 0
of ``4e + 2`` (shift, stored as 63 when 64 or more as for the ARRAY
records); these are wiring, no multiplexer.

Read port. The three readers share each scratchpad lane's request register
of ``nh_vec_store`` through an operand read port (``ord_*``): per lane a
round robin picks the reader, the store's request register takes the read
(a third kind of request beside the parameter reads and the output writes;
it shares the table reads' turn flag, since a table load and a VEC never run
together), and the grant is routed to the reader that owns the register. So
operand reads and output writes alternate when both wait, and neither
starves the other; parameter reads of the drain still go first.

First item. The readers offer their first reads in their start cycle (one
cycle after acceptance; a read taken in that cycle steps the walk from the
start values), and a response that finds its lane's FIFO empty passes into
the reader's output register in its own cycle. While the command's first
item has not entered (``ord_lead``, the unit's ``vfirst``: "Sources and
credits"), each lane's first ``LEAD_RD = 2 * NB32`` operand reads (an FP32
vector of A and one of B: 8 in the macrocell, 4 in the smallcell) take the
request register ahead of the parameter reads, the ACC_C reads and the
output writes (a counter per lane, cleared while ``ord_lead`` is low); the
reads after them, and every read once the item has entered, take turns as
above. Read grant to item is then ``NH_SPAD_RD_LAT + 5`` cycles (the
former's gather and cut and the two conversion registers), and the engine
flags the cycle before A's first vector reaches the join (``first_due``,
registered from the former's hand-over of that vector), which the unit
reserves for the item. The lead reads delay each lane's output writes by
at most ``LEAD_RD`` cycles per VEC command; parameter and ACC_C reads that
wait behind them only load their buffers later.

Join. An item is ready when A's vector, B's (ADD, MUL) and the gathered P
vectors (PCOL, REQUANT) are all present; it is taken when ``nh_vector``
injects it. Per lane the item carries ``x`` (A's element), ``m`` and ``a``:

============== ========================== ===================================
OP             m                          a
============== ========================== ===================================
CVT            1.0                        -0
ADD            1.0                        y (B's element)
MUL            y                          -0
AFFINE         SCALE, or the pair's s     BIAS, or the pair's b
REQUANT        the record's multiplier    the record's bias (shift beside)
============== ========================== ===================================

Datapath choice. The drain's floating-point path adds and then multiplies
(AM); AFFINE needs ``fl(fl(x * s) + b)``, the other order (MA). The VEC
items take the lane's one multiplier ``nh_vec_fpmul`` and adder
``nh_vec_fpadd`` in MA order (the multiplier in registers 2 to 4, the
adder in 5 to 8), ``t = fl(fl(x * m) + a)``, with ``a`` carried beside the
multiplier in the registers that carry the drain's scale beside the adder;
the source select keeps the two orders apart ("Lane datapath, reduction
tree and operation classes", order hazard). For every OP of the table the
two ``fl`` give exactly the specified result: ``x * 1.0`` and ``z + (-0)``
are exact (``-0 + -0 = -0``, ``+0 + -0 = +0``), and only NaN payloads
change (to the canonical NaN). Both orders end in register 8, so every
item still takes ten registers and the items leave in order. REQUANT
takes the integer path with the record's bias, multiplier and shift
exactly as an ARRAY tile (the bias is always added); a CVT to FP32 without
CLIP_EN stores ``x`` bit for bit (a NaN keeps its payload, as the model's
``t = x``), so it takes the integer path as an INT32 pass (multiplier 1) of
the converted word.

FP32 clip. Between the adder's register 8 and the output conversion's
register 9 (combinational, in front of its shifter): ``t1 = CLIP_LO`` when
``t < CLIP_LO``, then ``CLIP_HI`` when ``t1 > CLIP_HI``, under the order of
the keys ``s ? ~v : v | 2^31`` (so ``-0 < +0``), each comparison false with
a NaN operand; bounds with a zero exponent field are zeros of their sign.
The second comparison is taken on ``t`` or, when ``t`` was replaced, on
``CLIP_LO`` (``CLIP_LO > CLIP_HI``, computed once per command), so both
comparisons run in parallel. The output stage is the drain's: FP32, BF16,
INT32 or ``int32(t) + OUT_ZP`` saturated (the thresholds of the integer
path, formed per command from OUT_ZP and OUT_SIGNED, and for REQUANT with
CLIP_EN from QCLIP_LO and QCLIP_HI).

Source and rates. Items enter register 1 in cycles that the drain and the
ARRAY tokens leave free, against slot credits (1 slot INT8, ``NB16`` BF16,
``NB32`` INT32 and FP32, ``2 * NB32`` transposed), and the VECTOR window
reserves one cycle in 16 for a waiting item as for a token: a VEC runs
beside a streaming drain at one item per 16 cycles at least (an MA item
also keeps a floating-point drain vector out of the cycle four before its
slot, and the one three after its entry, for the order hazard). The first
item has its slots reserved from the cycle after acceptance and the cycle
in which it becomes valid reserved, so it enters at most 15 cycles after
acceptance (19 beside a floating-point drain) when its operands need at
most 4 words per lane and the scratchpad grants the lanes' requests at
once (the worst case and all its assumptions in "Sources and credits").
The scratchpad
lanes move reads and writes together, so a VEC runs at the rate of
"Rates" of the VECTOR commands, less the cycles of the drain's writes:
INT8 to INT8 one vector per two cycles, FP32 to FP32 one per ``2 * NB32``
cycles.

Store. A row-major item is its vector's ``RPV`` groups of ``ARRAY_COLS``
elements, stored as the rows of a tile: group ``k`` of the vector at column
``c0`` of row ``r`` starts at byte ``C_ADDR + r * C_STRIDE + (c0 + k *
ARRAY_COLS) * size``, with its own column count (the store's column count is
per row since this release). ``c0 * size`` is a multiple of 8 except for
INT8 in smallcell (4 lanes), whose odd vectors move to bytes 4..7 of the
word (the store's half-word path of 4-column tiles).

TRANSPOSE: element ``(r, c)`` at ``C_ADDR + c * C_STRIDE + r * size``, so
one word of C holds ``GR = 8 / size`` consecutive rows of one column.

Whole words (CVT, ADD, MUL, AFFINE, REQUANT, EXP, RECIP and RSQRT, when
COLS is a multiple of ``VEC_LANES`` and a vector of A, and of B for ADD and
MUL, is at least one beat: every such case of the macrocell, and all but
INT8 A or B in the smallcell; not SILU and GELU, whose items hold the 16
entries of the operand FIFOs until their last pass, which the slot credits
would no longer bound): the walks go in row groups of ``GR`` rows (INT8 ``min(8,
VEC_LANES / L)``: 8 in the macrocell, 4 in the smallcell, whose INT8
column words are half words at byte 0 or 4; BF16 4; INT32 and FP32 2): the
first vector's words of each row of the group, then the next vector's, then
the next group (``nh_vec_src``'s row groups: segments of one vector's words;
P's pairs or records of that vector, B's at B's stride or stride 0). The
``GR`` vectors of one column block of a group (fewer in a last group of
fewer rows) pass the corner-turn buffer ``nh_vec_ctbuf`` of the C_TRANS
tiles, widened to ``VEC_LANES`` column words (byte ``b`` of column word
``c`` is row ``b / size`` of the group, element ``c`` of the vector of that
row), and the group's last vector writes the ``VEC_LANES`` whole column
words at ``C_ADDR / 8 + c0 * C_STRIDE / 8 + g0 * size / 8 + c * C_STRIDE / 8``
(``c0`` the block's first column, ``g0`` the group's first row, the column
offsets formed by constant multiples in the buffer) into ``2 * NB32``
slots, one beat per ``8 / size`` vectors on average (one word per lane
and cycle): the cost of a transposed item, taken by the group's last
vector; the vectors before it cost no slot and write none. A poisoned word
stops the walk as below: the column blocks written are those whose group's
last vector came before it (earlier groups, and the group's earlier
blocks), nothing of its block or after it.

Otherwise (every other case, and RMAX, RSUM, SOFTMAX and LAYERNORM) each
element of a vector is one word of its own, with the byte mask of its
``size`` bytes at byte ``(r * size) mod 8``: a transposed item takes ``2 *
NB32`` slots (``VEC_LANES / L`` beats of ``L`` words), lane ``j`` of beat
``i`` writing element ``i * L + j`` at word ``base + (i * L + j) *
C_STRIDE / 8``. The offsets ``k * C_STRIDE / 8`` (``k < VEC_LANES``) are
formed once per command at start; ``base`` walks by ``VEC_LANES *
C_STRIDE / 8`` per vector and, per row, by ``size`` bytes. Every word is a
partial write (a read-modify-write in the bank), one element per lane and
cycle: such a transposed VEC runs at ``L`` elements per cycle.

Poison. A poisoned word stops its reader at that beat and arrives at the
join as a vector with the poison flag. The first such item is not injected;
the engine reads the other walks to their end and drops their vectors (so
every reader is idle for the next command), then injects one item with no
row enabled that carries the completion with POISON. Items before the
poisoned one are written, nothing after it: for a word of row ``r`` the rows
before ``r`` are written and of row ``r`` the vectors before the one that
reads the word.

Abort. The readers, formers, conversions, the P gather, the join and the
counters clear in the first cycle; the readers' delay lines are not cleared,
and ``quiesced`` waits for them (``eng_active``). Busy and progress:
``busy`` stays high while the VEC is held; ``progress`` pulses with every
item entering the pipeline and with the completion (a long VEC keeps the
watchdog fed). ``array_busy`` counts only ARRAY items in the pipeline; the
output slots are shared, so a slot held by a VEC item keeps ``array_busy``
high too.

Function evaluation and row reductions
--------------------------------------

The function evaluation unit ``nh_vec_fnu`` and the row-reduction unit
``nh_vec_red`` have pages of their own sections below; this section is how
the stream engine and the pipeline use them.

EXP, RECIP, RSQRT. A function item enters register 1 once. Its pass
forms the argument in the lane's MA order: EXP ``t = fl(x * LOG2E)`` (``m
= LOG2E = 0x3FB8AA3B``, ``a = -0``), RECIP and RSQRT ``x`` (``m = 1.0``,
``a = -0``; ``x * 1.0 + -0`` is ``x`` exactly, NaN made canonical, which
the evaluation maps to NaN anyway). In register 8 the argument goes to
``nh_vec_fnu`` (``in_valid``, the command's function code) and the item
leaves the lane registers. Its metadata moves in a delay line of
``FNU_LAT`` registers (the unit's parameter), so when the unit's result
comes out, exactly ``FNU_LAT`` cycles later, it enters register 9 with
that metadata in place of register 8's word: the FP32 clip, the output
conversion and the output stage, exactly as the item's value ``y`` (the
unit's results are never subnormal and their NaN is canonical, so ``t = y``
needs no ``x * 1.0 + -0``). Register 9 is free then when the vector in
register 8 leaves there: the register-1 cycle eight cycles before the
result (``dslot``) takes no drain vector (``dr_ready`` is low in it,
computed a cycle ahead from the delay line), no ARRAY token and no VEC
item that goes on to register 9; the command's own items are first passes
and leave at register 8, so they enter in it and the items enter at one
per cycle. The output slots are reserved at the pass; items of one command
leave in order (every result reaches register 9 ``8 + FNU_LAT`` cycles
after the entry, the output stage ``FNU_LAT`` cycles later than an item
without a loop). ``ws_req`` (with the command's regions: EXP 0001, RECIP
0010, RSQRT 1100) pulses when the engine starts, and items enter only while ``ws_ready`` is
high; ``inv_valid`` pulses with each table load's start with its regions.
The unit's table read port is wired to ``nh_vec_ftab``; its row path serves
the row scalars of SOFTMAX and LAYERNORM (below). The POISON item of a function
VEC waits until no looping pass is in flight, so it completes after every
written vector.

SILU, GELU. A multi-pass item loops through the fnu more than once: each
re-entry carries a pass number (3 bits of the item's metadata, 0 at the
first pass) and, unless it is the OP's last pass, leaves again after
register 8 for the fnu. ``nh_vec_mpass`` names the fnu function of the pass
in register 8 and gives each re-entry its ``m`` and ``a`` (with ``x`` the
fnu's result), so every ``fl`` of "Vector numerics" is one operation of the
VEC floating-point path, in the specified order:

==== ======================== =============== ==========================
OP   pass: t = fl(fl(x*m)+a)  fnu             specified value
==== ======================== =============== ==========================
SILU 0: x * -LOG2E + -0       EXP             ``e = exp(fl(-x))``
SILU 1: e * 1.0 + 1.0         RECIP           ``d = fl(1 + e)``
SILU 2: r * x' + -0           (output stage)  ``y = fl(x * recip(d))``
GELU 0: x * x + -0            PASS            ``q = fl(x * x)``
GELU 1: q * C2 + C1           PASS            ``a = fl(C1 + fl(C2 * q))``
GELU 2: a * x + -0            PASS            ``z = fl(x * a)``
GELU 3: z * -LOG2E + -0       EXP             ``e = exp(fl(-z))``
GELU 4: e * 1.0 + 1.0         RECIP           ``d = fl(1 + e)``
GELU 5: r * x' + -0           (output stage)  ``y = fl(x * recip(d))``
==== ======================== =============== ==========================

Exactness: ``exp`` reduces its argument as ``fl(v * LOG2E)``; with ``v =
fl(-x)`` (exact) that is ``fl(x * -LOG2E)`` (round to nearest even is
symmetric), so the negation and the reduction are one multiply; adding
``-0`` and multiplying by 1.0 are exact; the products and sums commute.
``x'`` is ``x`` except ``-0`` for ``x = -inf``, which gives the specified
``-0`` (``r`` is ``+0`` there, and ``-inf * +0`` would be NaN); GELU's pass
2 takes ``x`` itself (``z = -inf`` for ``x = -inf``). A GELU pass that only
forms a value goes through the fnu as PASS, so every loop has the same
latency and the items of a command stay in order.

Operand FIFOs. ``x`` (GELU) and ``x'`` (both) are written at the first pass
into two FIFOs of 16 vectors (``nh_ram_1r1w``, flops in smallcell, the
register-file macro in macrocell) and read in the cycle before the
re-entry that takes them (from the fnu delay line's next-to-last stage), so
the read data is presented in the re-entry cycle. Items loop in order and
every loop takes ``8 + FNU_LAT`` cycles, so each read takes the oldest
entry. A SILU or GELU item enters only while fewer than 16 items are between
their first and last pass. Rates: three (SILU) and six (GELU) pipeline
cycles per vector, and at most 16 vectors in 38 (SILU) or 95 (GELU) cycles
of loops; the scratchpad's words bound FP32 rows more tightly. The function
code to the fnu is per vector (from the pass number), the regions ``{EXP2,
RECIP}`` are held for the whole command. Abort empties the FIFOs in the
first cycle, as it drops the delay line. A bound checker
(``nh_vec_mpass_chk``) covers the FIFO occupancy and the read order.

RMAX, RSUM. A's vectors (after the input conversion, with their element
enables) go to ``nh_vec_red`` with the row's first and last flags (``in_op``
1 for RMAX, 0 for RSUM), instead of the join; each row's result is an item
of one element (lane 0) for column 0 of C: element ``r`` at ``C_ADDR + r *
C_STRIDE``, or with TRANSPOSE at ``C_ADDR + r * size`` (a transposed item of
one element). The item passes the output stage as a CVT of the result (to
FP32 without CLIP_EN the word itself, as for CVT). A poisoned vector closes
its row in the unit (as its last vector); the results of the rows before it
are written, that row's result is dropped, and then the POISON item
completes the command.

SOFTMAX and LAYERNORM: "Row operations: SOFTMAX and LAYERNORM" below.

What was run on the stream engine: Verilator ``-Wall`` and slang on both
configurations, the format check, ``make syn-block-vec_eng`` and ``make
syn-block-vec_lane`` (figures in "Timing" and :doc:`../synthesis`). In the
suite (smallcell), the drain tests named gemm, conv, requant,
``int8_fp_outputs`` and bf16, ``test_desc_errors`` and ``test_vec_poison``
pass with the engine wired. Scratch simulations outside the suite (not a verification) ran
every elementwise OP with every A format and output format, ADD and MUL
with mixed formats and both B modes, AFFINE scalar with clip and per-column,
REQUANT in both signednesses with byte clip, all of them also transposed,
EXP, RECIP and RSQRT (with a transposed BF16 output, an INT8 output with
clip and an INT32 output), RMAX and RSUM (transposed, clipped, INT8 and
INT32 outputs), each over rows of ``3 * VEC_LANES + 1`` elements against the
model bit for bit, and a poisoned A word in an ADD, an EXP and an RSUM (rows
before it written, nothing after, POISON status and events), in the
smallcell.

What was run with SILU and GELU (``nh_vec_mpass`` wired, its checker
bound): Verilator ``-Wall`` and slang on both configurations, the format
check, ``make syn-block-vec_mpass`` (smallcell lanes: 22,794 cells, 3,190
um2, +915.3 ps slack at 2,500 ps; nearly all of it the two FIFOs' 4,096
flops and their read multiplexers, which the macrocell maps to register-file
macros). In the suite (smallcell): ``test_vec_ftab_bounds`` (EXP, RECIP, RSQRT,
SILU and GELU over every exponent field of both signs, against the model
and the error bounds) and
``test_vec_ftab_checks`` pass, as do ``test_vec_poison``,
``test_vector_during_drain`` and the drain tests named gemm, conv, requant,
``int8_fp_outputs`` and bf16;
``test_vec_ops``, ``test_vec_ftab`` and ``test_vec_abort`` still fail (they
run SOFTMAX or LAYERNORM, known failures), and ``test_vec_drain_wait``
fails as before (known failure). Not run: the macrocell simulations.

Row operations: SOFTMAX and LAYERNORM
-------------------------------------

A is read three times per row, with no row buffer, in two streams: B's
reader ``nh_vec_src`` (B is not an operand of a row operation) walks A's
rows once (stream 1: pass 1 of row 0, of row 1, and so on), and A's reader
walks each row twice in a row (stream 2, ``st_rep`` 1: row ``r``'s words
for pass 2, then the same words again for pass 3, before the row base
steps by the stride). ``nh_vec_rowp`` holds two sets of row scalars (set
``r mod 2`` for row ``r``: the current row's and the next row's), counts
the rows of stream 1 ahead of stream 2 and the passes of stream 2 (a vector
that ends its row ends the pass), and says when each stream may go on:
stream 1 while it is at most one row ahead of stream 2 and has not ended
that row (the set of its row is then free: the row two before it has
finished its pass 3), stream 2 when its row's scalars are ready. So the
next row's pass 1 runs while the current row's passes 2 and 3 wait for or
use their scalars. Every ``fl`` of "Vector numerics" is one
operation of the VEC floating-point path ``t = fl(fl(x * m) + a)``, of
``nh_vec_red``, of the fnu or of ``nh_vec_rowp``'s own FP32 multiplier and
adder, in the specified order:

========= ====== ===================================== =========================
Pass      Code   Loop: ``t = fl(fl(x * m) + a)``, then  Specified value
========= ====== ===================================== =========================
SOFTMAX 1 6      ``x * SCALE + -0``, register 8 to     ``s``; ``m = max(s)``
                 ``nh_vec_red`` (MAX); stream 1
SOFTMAX 2 4, 5   ``x * SCALE + (-m)``, fnu PASS;       ``fl(s - m)``; ``e =
                 ``d * LOG2E + -0``, fnu EXP, result    exp(fl(s - m))``; ``l =
                 to ``nh_vec_red`` (SUM)                sum(e)``
SOFTMAX 3 0, 1,  as pass 2, then ``e * rl + -0``, clip  ``t = fl(e * rl)``
          2      and output stage
LN 1      --     A's vectors to ``nh_vec_red`` (SUM)   ``mu = fl(sum(x) *
                 after the input conversion; stream 1   INV_N)``
LN 2      4, 5   ``x * 1.0 + (-mu)``, fnu PASS; ``d *   ``d = fl(x - mu)``, ``q
                 d + -0``, register 8 to                = fl(d * d)``; ``var =
                 ``nh_vec_red`` (SUM)                   fl(sum(q) * INV_N)``
LN 3      0, 1,  ``x * 1.0 + (-mu)``, PASS; ``d * rs +  ``t = fl(fl(fl(d * rs) *
          2      -0``, PASS; ``a * gamma + beta``,      gamma) + beta)``
                 clip and output stage
========= ====== ===================================== =========================

AM entries of LAYERNORM. The lane also takes a LAYERNORM item in AM order,
``t = fl(fl(x + a) * m)``, selected by the pass code the item enters with
(``nh_vec_mpass``; codes 5 and 1 reach register 1 otherwise only by
re-entry): pass 2 as code 5 (``it_p1`` 0, ``x`` A's element, ``a =
-mu``; the multiplier's second operand is the adder's result, so ``q =
fl(d * d)`` in one entry, to ``nh_vec_red`` from register 8) and pass 3 as
code 1 (``it_p1`` 1, ``x`` A's element, ``a = -mu``, ``m = rs``, gamma and
beta on ``it_g`` and ``it_b`` as for code 0: ``fl(d * rs)``, fnu PASS, then
code 2 ``a * gamma + beta``; the scalar FIFO is written and not read). That
is one lane cycle per vector for pass 2 and two for pass 3, bit for bit the
values of the table above. The stream engine enters LAYERNORM's passes 2
and 3 this way (``it_pass`` 5 with ``it_p1`` 0, and 1 with ``m = rs`` on
every lane, the row scalar of stream 2's row); SOFTMAX's passes stay in MA
order. The codes 4 and 0 of the table remain the lane's MA forms of the
same passes (not entered for LAYERNORM).

The row scalars: SOFTMAX ``-m`` is the MAX result with its sign flipped (the
unit's results are flushed and canonical, so the flip is the exact
negation ``fl(s - m) = fl(s + (-m))`` asks for), ``rl = recip(l)`` on the
fnu's row path; LAYERNORM ``mu = fl(sum * INV_N)`` (``nh_vec_rowp``'s
``nh_vec_fpmul``, three registers, then the flip), ``var = fl(sum * INV_N)``
and ``fl(var + EPS)`` (its ``nh_vec_fpadd``, four registers), then
``rs = rsqrt(fl(var + EPS))`` on the row path. ``x * 1.0`` and ``z + -0``
are exact (only NaN payloads change), and the loops recompute ``s``, ``e``
and ``d`` identically in each pass. The pass codes are the item's pass
field (3 bits) in the metadata; ``nh_vec_mpass`` names the fnu function of
each code, the re-entry operands (``m``: ``LOG2E``, the fnu's result ``d``
itself for ``q = fl(d * d)``, the row scalar, ``gamma``; ``a``: ``-0`` or
``beta``) and whether the item leaves at register 8 or at the fnu's output
for the reduction unit.

Results to the reduction unit. ``nh_vec_pipe`` presents a row pass's
result (register 8's, or the fnu's for SOFTMAX pass 2) with ``pr_valid``,
which carries the abort, and ``pr_sel``, the same term without it; the
result's data, element count, row end and MAX flag are selected by the
abort-free terms in ``nh_vec_pipe``, and the reduction unit's input selects
in ``nh_vec_eng`` (data, enables, operation, row end) by ``pr_sel``, so
``abort_req`` reaches the unit's valid and takes only, not the data selects
in front of its lane adders. Outside an abort ``pr_sel`` equals
``pr_valid``, so the results are unchanged.

Operands kept for the re-entries. A pass 3 item writes, at its first pass,
its row scalar (``rl`` or ``rs``) into a third FIFO of ``nh_vec_mpass`` (16
words of 32 bits) and, for LAYERNORM, its ``gamma`` and ``beta`` vectors
(the P pairs at ``P_ADDR + 8c``, gathered as for AFFINE with PCOL and paired
with pass 3 vectors only) into the FIFOs of ``x`` and ``x'``; each re-entry
reads its own entry in order, so a scalar of the next row can never reach
an item of this one. Every FIFO pointer restarts at 0 when a command starts
(the FIFOs are empty then), so an OP that reads only some of the FIFOs
leaves no pointer behind for the next command.

Order and the reduction unit. A pass of stream 2 waits for its row's
scalars (the join holds the vector; ``nh_vec_rowp``'s ``go``): pass 2 for
``-m`` or ``-mu``, pass 3 for ``rl`` or ``rs``. Row ``r`` uses set ``r mod 2``
of ``nh_vec_red`` for both its reductions (the engine counts the rows of
each pass that enter the unit; the tag is the pass), so stream 1's pass 1
of row ``r + 1`` and stream 2's pass 2 of row ``r`` accumulate side by side
in the two sets. A row's pass 2 starts after its pass 1 result has left the
unit, and stream 1 starts row ``r + 2`` only after row ``r``'s pass 3,
which waited for row ``r``'s pass 2 result: so the set of every row that
comes from the pipeline is free, at most two rows are in the unit, and its
input is ready for the vectors from the pipeline (they cannot wait; the
checker ``nh_vec_rowp_chk`` asserts it). Those vectors arrive from register
8 (SOFTMAX pass 1, LAYERNORM pass 2) or from the fnu's output (SOFTMAX pass
2, which then does not re-enter, so that cycle is left to the other
sources), with their element count (the item's ``it_tcnt``; stream 1's
items count their own columns) and row end in the metadata; they take the
unit's input before stream 1's vectors of LAYERNORM pass 1, which wait. A
SOFTMAX pass 2 item taken in cycle ``c`` gives its sum vector from the fnu
in ``c + 2 FNU_LAT + 8`` and a pass 1 item taken in ``c'`` its maximum
vector from register 8 in ``c' + 8``, so no pass 1 item is taken ``2
FNU_LAT + 8`` = 30 cycles after a pass 2 item (a shift register of the
pass 2 takes): the unit's input never gets two vectors in one cycle. When
both streams have an item, stream 1's goes first (it writes no slot and is
at most a row ahead). With every row of at most ``VEC_LANES`` columns the
unit runs its one-vector rows (``in_one``). The row result's tag (0 pass 1,
1 pass 2) goes with it to ``nh_vec_rowp``, which takes every result at once
and finds its row from the count of that pass's results. Passes 1 and 2
write nothing: their items cost no slot credit, leave the pipeline at
register 8 and never reach the output stage; only pass 3 items have row
enables, and C's row address steps at the end of a pass 3 row.

Rates. Pipeline cycles per vector of a row: SOFTMAX 1 + 2 + 3 = 6,
LAYERNORM 0 + 2 + 3 = 5 (every loop takes register 1 once). The
scratchpad moves ``3 * a + c`` words per vector (``a``, ``c``: words of one
A and one C vector; LAYERNORM adds ``VEC_LANES`` words of pairs in pass 3)
at ``L`` words per cycle, reads and writes together ("Rates" of the VECTOR
commands). So FP32 to FP32 is bound by the scratchpad (16 cycles per vector
in the macrocell, 8 in the smallcell, SOFTMAX), INT8 and BF16 rows by the
pipeline (6 or 5 cycles per vector). Within a pass the items enter back to
back; a pass waits for its scalar, from the pass's last item to the next
pass's first about ``T + 4`` cycles after pass 1 (``T = 18 + 4 log2 N``,
``N`` = ``VEC_LANES``; plus the loop ``8`` for SOFTMAX, whose pass 1 result
comes from register 8) and ``2 Q + T + 14`` after SOFTMAX pass 2 (``Q = 8 +
FNU_LAT``), ``Q + 8 + T + 22`` after LAYERNORM pass 2. With the rows
overlapped the wait after pass 1 is hidden behind the previous row's passes
2 and 3 (stream 1 runs a row ahead) for every row but the first; the wait
after pass 2 (about 78 cycles in the smallcell and 90 in the macrocell) is
hidden only as far as stream 1's next row fills it, which for short rows
is a few cycles: with two sets of scalars a row still costs its passes 2 and
3 plus that wait (smallcell, rows of four INT8 vectors to BF16: about 95
cycles a row measured, against about 110 without the overlap). So the
bounds table's "waits count once" is not reached for rows shorter than
about that wait. With two sets a row's pass 1 cannot start before the row
two before it has finished its pass 3, so reordering the passes of stream
2 only moves the wait; hiding it takes more rows in flight (more sets of
scalars and of partials in the reduction unit), which is not built. The specification's "one vector per cycle per
pass" is met by pass 1 only: passes 2 and 3 loop through register 1 two and
three times. LAYERNORM pass 2 in one lane cycle needs the lane's AM control
word (the multiplier's second operand the adder's result), which the lane
does not have in this release.

Poison. A poisoned word stops its walk, and the vector that holds it is not
injected (nor, for LAYERNORM pass 1, sent to the reduction unit). Every pass
reads the whole row and stream 1 reads each row before stream 2 does, so a
poisoned word of row ``r`` is met in stream 1's pass 1 of row ``r``:
admissions of stream 1 stop there (its later vectors are dropped), while
stream 2 finishes the row before (row ``r - 1``'s passes 2 and 3, which
completed their pass 1 without poison, are written); when stream 2 reaches
row ``r`` (at once when it was already there) the command stops: the other
walks are read to their end and dropped, and the POISON item enters once no
item is in the loops or bound for the reduction unit and ``nh_vec_rowp`` has
no row request open. So rows before ``r`` are written and nothing of row
``r`` or later rows (a later row's pass 1 writes nothing). The POISON
item's take clears ``nh_vec_red`` (its abort input), which may hold an open
row of pass 1. A poisoned word met first by stream 2 (possible only if the
word changed after stream 1 read it) stops the command at once.

Abort. The row and pass counters, the scalars and ``nh_vec_rowp``'s FP32
pipeline clear in the first cycle, as the walks and the loops do; a row request
already held for the fnu's row path stays until it is accepted (the row
path has no abort and its request must be stable), and its result is
dropped. ``eng_active`` includes a held or open row request, so
``quiesced`` waits for it.

What was run with the overlapped rows (and the pipelined reduction tree,
the whole-word transposed store): Verilator ``-Wall`` on the smallcell,
slang on both configurations, the format check; in the suite (smallcell,
every checker of the suite bound, ``nh_vec_rowp_chk`` and ``nh_vec_red_chk``
rewritten for the two streams and the two sets) the tests named
``test_vec``, ``test_matmul_ctrans``, ``test_attn_decode_random`` and
``test_vector_during_drain``: 17 pass and ``test_vec_att_state_poison``
fails as listed, as on the design before (the transposed CVT of
``test_vec_abort_classes`` takes the whole-word path in the smallcell). A
scratch copy of ``test_vec_ops`` (outside the suite: 6 rows of ``4 *
VEC_LANES`` columns, every elementwise and function OP transposed, so that
row groups end short, against the model bit for bit) passed in the
smallcell, as did two more copies with rows of ``VEC_LANES - 1`` and
``VEC_LANES`` columns (the reduction unit's one-vector rows for RMAX, RSUM,
SOFTMAX and LAYERNORM). A scratch variant of that ``test_vec_rate`` copy
with a transposed CVT of INT32 to INT32 (32 rows of ``4 * VEC_LANES``, the
whole-word path in the smallcell) measured 1,139 cycles before and 517
with the corner-turn store (the row-major CVT of the same tensor 516;
bound 541), its result the model's. A scratch copy of
``test_vec_rate`` run on the smallcell (outside the suite, the same cases
and bounds with the smallcell's lanes, every result against the model)
measured SOFTMAX 1,760 cycles before the overlap and 1,518 with it (bound
349), LAYERNORM 2,047 and 1,522 (bound 573): 16 rows of four vectors, about
95 cycles a row, the pass 2 wait of each row. ``make syn-block-vec_eng``:
74,403 cells, 9,570 um2, worst slack 704.2 ps (in to register), against
63,317 cells, 8,170 um2 and 671.5 ps before (:doc:`../synthesis`). Not run: the macrocell simulations.

VEC operand reader, vector former and input conversion
------------------------------------------------------

``nh_vec_src`` reads one operand tensor of a VEC (A, B or the per-column
records) for the stream engine above (three instances in ``nh_vec_eng_walk``).
Its words per row take 17 bits (a row of REQUANT records is ``2 * COLS``
words).

Walk. The owner starts a walk (``start``, taken only while ``idle``) with the
word address of row 0 (``X_ADDR / 8``), the row stride in words
(``X_STRIDE / 8``; both are multiples of 8 by the descriptor checks), ``ROWS``
and the words per row ``NWR = ceil(COLS * size / 8)`` (1 to 32,768). Row ``r``
is words ``BASE + r * STRIDE + w``, ``w < NWR``, modulo the scratchpad
(``WADDR_W`` bits). Lane ``j`` of the ``L`` VEC scratchpad lanes reads words
``w = j, j + L, j + 2L, ...`` of every row, with its own row counter, word
index and row-base address (one adder each, no multiply: the row base steps
by the stride), so a lane held by a bank conflict does not stop the others. A
lane with ``j >= NWR`` reads nothing.

Row groups (``st_seg`` not zero: a transposed store of whole words; built
only with the parameter ``GROUPS`` 1, the stream engine's three readers: the
attention operations' readers, which read row by row, have ``GROUPS`` 0 and
no row-group counters, their ``st_seg``, ``st_grp`` and ``st_gstride``
ignored). The rows form groups of ``st_grp`` rows (the last group may be shorter); each
row's words are cut into segments of ``st_seg`` words (one vector's words,
a multiple of ``L`` dividing ``NWR``), and the walk reads segment 0 of every
row of the group, then segment 1, and so on, then the next group, whose
base is the previous group's plus ``st_gstride`` (``st_grp`` times the row
stride, formed by the owner with a shift). Lane ``j`` reads words ``j, j +
L, ...`` of each segment with its own row, row-in-group, segment and group
base counters (adders only); the beat walk follows the same order and ends
the consumer's row at every segment, so the vector former makes one vector
of each segment.

Requests. The lane offers its next read (``srd_valid``, ``srd_addr``) under the
handshake of the parameter reads: the store's request register takes it
(``srd_take``) and issues it (``srd_grant``); a tag (the word address) enters a
delay line of ``NH_SPAD_RD_LAT`` stages at the grant and its last stage is
valid in the cycle of the response. A lane takes a read only while its reads
taken and not yet popped are fewer than ``DEPTH`` (8), the entries of its
response FIFO (data and poison flag), so a response (which cannot be held
back) always finds space; the word address of the lane's first poisoned
response since the start is held in one register beside the FIFO (the
beat that holds it ends the walk, so no later poisoned word of the lane
is reported, and the FIFO entries carry no address);
``DEPTH`` at least ``NH_SPAD_RD_LAT + 2`` covers the read latency, so the
lane sustains one read per cycle. The request side of the store (a third
kind of request register load beside the parameter and table reads, and the
share of the VEC lanes between reads and writes of "Rates") is not built.

Beats. The beat walk pops beat ``b`` of row ``r`` (words ``bL`` to ``bL + L -
1``) when every lane with a word in it has an entry, into the output register
(``out_valid``/``out_ready``: one beat per cycle, held until taken) with the
lanes that hold a word (``out_lanes``; the row's last beat may have fewer),
``out_row_end`` and ``out_last``. The unpacking of beats into lane vectors of
``VEC_LANES`` elements (``size`` bytes each) is the consumer's.

Poison. The beat that holds a poisoned word is presented with
``out_poison``, ``out_last`` and the word address of its lowest poisoned lane
(``out_pois_word``); no beat follows and no read is taken after it. Lanes
may have read up to ``DEPTH`` words ahead of the beat walk; that data is
dropped. (Stopping the reads when the poisoned word returns would be wrong:
the lanes run apart, so words before it may not have been read yet.) So
every beat before the poisoned one is delivered and nothing after it, as
"Status and faults" of the VECTOR commands asks (rows before the poisoned
word can be written, nothing after it).

Abort and idle. ``abort_req`` clears the walk, the credits, the FIFOs and the
output register in the first cycle and drops the taken reads (as the store
drops its request registers); the delay lines are not cleared, and responses
still due are ignored. ``idle`` (no walk, no taken read, no tag in a delay
line) is the owner's condition for the next start and for quiesce, at most
``NH_SPAD_RD_LAT + 1`` cycles after abort rises.

Checker ``nh_vec_src_chk`` (bound by ``nh_vec_src_binds``): a read is taken
only when offered and one at a time per lane, granted only when taken, every
due tag meets a response, FIFO entries never exceed the reads taken and not
popped nor those ``DEPTH``, a push always finds space, the output register
holds its beat under back-pressure, lane 0 is in every beat, and a start
comes only while idle. Checker ``nh_vec_unpack_chk`` (bound in the same
file): the output register holds its vector under back-pressure, the element
enables are a non-empty prefix, a beat is taken only into a free buffer or one
that gives its last vector in that cycle, and the configuration is loaded only
while no beat is held. The three modules are instantiated in ``nh_vec_eng_walk``,
so their checkers run in every top-level test.

Vector former. ``nh_vec_unpack`` takes the reader's beats and cuts each row
into lane vectors of ``VEC_LANES`` elements of the operand's size (1, 2 or 4
bytes, set with ``COLS`` by ``cfg_load`` before the walk). A vector longer
than a beat gathers ``K = VEC_LANES * size / (8L)`` beats into a buffer (2 in
the smallcell for FP32; 1, 2 and 4 in the macrocell for INT8, BF16 and
FP32); a shorter one is cut ``M = 8L / (VEC_LANES * size)`` times from one
beat (2 in the smallcell for INT8). The row's last beat ends the gather or
the cutting early, so the row's last vector may be partial: element ``e``
is enabled when its column is below ``COLS``. Element ``e`` leaves in bits
``32e`` and up, zero-extended (the input conversion is the consumer's).
``in_ready`` is high while the buffer is free or gives its last vector in
that cycle (combinational, so it follows ``out_ready``), so a vector of one
beat passes at one per cycle, a vector of ``K`` beats at one per ``K``
cycles (the scratchpad rate of "Rates"), and the ``M`` vectors of one beat
at one per cycle. A poisoned beat ends the
gather at once and gives one vector with ``out_poison`` and ``out_last``
(its data is not meaningful); nothing follows.

Input conversion. ``nh_vec_incvt`` turns the raw elements into the lanes'
operands as "Input conversion" of the VECTOR commands asks: INT8 in its
signedness to FP32 exactly (leading-one normalization of the magnitude), BF16
widened, FP32 as it is, each with a zero exponent field giving zero of its
sign. INT32 becomes ``fl(value)``: register 1 holds the magnitude and its
leading-zero count, register 2 the normalized significand rounded to
nearest even (the exponent is 158 minus the count; ``2^31`` is exact); with
``int_raw`` (REQUANT) the integer leaves as it is with ``out_int`` set. Two
pipeline registers; ``in_ready`` is high while the first is empty or moves
on in that cycle. Checker ``nh_vec_incvt_chk``: the output register holds
its vector under back-pressure, and a vector is taken only when the first
register is free or moves on.

What was run: Verilator ``-Wall`` and slang on the three modules alone with the
macrocell (``VEC_SP_LANES`` 4, 512 KiB, 32 lanes) and smallcell (1, 16 KiB,
4 lanes) parameters; the format check; ``make syn-block-vec_src`` and
``make syn-block-vec_unpack`` (smallcell parameters, 2,500 ps): reader 4,787
cells, 688 um2, worst slack 1,799.0 ps (reg to reg); former 1,673 cells, 238
um2, worst slack 1,676.1 ps (register to output); input conversion
(``make syn-block-vec_incvt``, 4 lanes) 1,091 cells, 146 um2, worst slack
1,685.0 ps (input to register). The smallcell top-level test build, which takes
every checker of the suite, compiles with the three new checkers (bound to
no instance), and the smallcell tests named gemm, conv, requant, vector,
``vec_``, ``desc_errors`` and ``bf16`` pass as before (the four VEC tests listed as
known failures still fail: the operations are not wired). A scratch directed
simulation outside the suite (random grants and output back-pressure, rows
shorter than ``L``, all three element sizes, partial last vectors, a
poisoned word, an abort; both configurations' parameters) was used while
writing the reader and the former, and one of the input conversion (every
INT8 value in both signednesses against the value's float64 widened to FP32,
random FP32, BF16 and INT32 words); it is not part of the suite and is not a
verification of them: no test of the suite covers them.

Row reduction unit
------------------

``nh_vec_red`` forms one FP32 result per row of a VEC row operation: the
row sum (RSUM, and the sums of SOFTMAX pass 2 and of both LAYERNORM passes)
and the row maximum (RMAX, SOFTMAX pass 1), bit for bit in the order of
"Vector numerics" of :doc:`../descriptors`. The VEC stream engine
instantiates it; its checker runs in every top-level test.

================ ==============================================================
Module           Function
================ ==============================================================
nh_vec_red       control: row walk per set, two sets of partial registers and
                 their states, combination steps, output buffer, abort and
                 idle; instances of the parts below
nh_vec_red_lane  one lane (``LANES`` instances): accumulation adder
                 (``nh_vec_fpadd``), two sets of four FP32 partial registers,
                 bypass, running maximum, hold write and read ports, the
                 adder's output for one-vector rows
nh_vec_red_cadd  one pair adder (``LANES / 2`` instances, one per lane pair):
                 one-hot operand multiplexers of the combination steps and of
                 level 1, ``nh_vec_fpadd``, valid pipeline
nh_vec_red_tree  levels 2 to ``log2 N`` of the sum tree (``LANES / 2 - 1``
                 adders, one register stage group per level), the comparator
                 tree of the maximum (one register per level) and its delay to
                 the sum's latency, the row token pipeline
nh_vec_red_fmax  larger of two FP32 values (-0 < +0, NaN above everything)
================ ==============================================================

Interface. Parameters ``LANES`` (``VEC_LANES``: 32 macrocell, 4 smallcell;
a power of two from 4 to 32, checked at elaboration) and ``TAG_W`` (at least
1). Ports:

* ``clk``, ``rst`` (synchronous, active high); ``abort_req`` (clears every
  control register in the first cycle) and ``idle`` (a flop: no row held,
  no vector in the lane adders, no combination or tree step running, no
  result buffered), the owner's quiesce condition.
* Input: ``in_valid``, ``in_ready`` (two flops, one per set: set ``s`` takes
  a vector), ``in_set`` (the set of the vector's row; the owner names it,
  so two rows, one per set, may arrive interleaved), ``in_one`` (held for a
  command: every row is one vector), ``in_op`` (0 SUM, 1 MAX, taken with the
  row's first vector), ``in_first`` and ``in_last`` (first and last vector
  of a row; a row of one vector has both), ``in_en`` (``LANES`` element
  enables: element ``e`` of vector ``v`` of the row is column ``c = v *
  LANES + e``; a disabled element, past COLS, adds nothing), ``in_data``
  (``LANES * 32`` bits, element ``e`` in bits ``32e`` and up, FP32 after
  input conversion) and ``in_tag`` (``TAG_W`` bits, taken with the row's
  first vector and returned with its result).
* Output: ``out_valid``, ``out_ready``, ``out_value`` (FP32) and ``out_tag``,
  all from flops (the head of a two-entry buffer); one result per row, in
  the order in which the rows' combinations start (with ``in_one``, of
  their vectors): the rows of one set, and rows of one operation taken one
  after the other, in row order.

``in_ready[s]`` is high during every row of set ``s``; between rows it is
high while set ``s`` is free (with ``in_one``, while fewer than two rows are
in flight and not taken from the output). A row's first vector is the
vector of its set after a last one (or after reset or abort); the checker
asserts that ``in_first`` agrees. A row that has to end early (a poisoned
read) ends with ``in_last`` on the vector in hand; its result still comes
out, with its tag, for the owner to drop. A vector offered and not taken
may be withdrawn (the engine's pipeline results take the input first).

Accumulation. A row uses the set that its vectors name. Lane ``j`` holds the
partials ``P_j``, ``P_{j+N}``, ``P_{j+2N}`` and ``P_{j+3N}`` (``N = LANES``)
as partials 0 to 3 of the set. Vector ``v`` of a SUM row enters the lane
adder as ``fl(P_k + x)`` with ``k = v mod 4`` (``NH_VEC_RED_DEPTH`` = 4; a
two-bit counter per set), with ``+0`` in place of ``P_k`` for the first four
vectors (the partials start at ``+0``) and ``-0`` in place of a disabled
element (``x + (-0) = x`` for every ``x``, so the partial is unchanged, and
``+0 + (-0) = +0``). The adder has four registers, so the result is written
to the partial in cycle ``t + 4``; the next vector of that partial is taken
in ``t + 4`` at the earliest, and in that cycle it takes the adder output
instead of the register (bypass). A gap in the input, or vectors of the
other set between, changes nothing: the partial of a vector is its index in
its row, not its cycle. The three operand selects of the lane adder (``+0``
in place of the partial, the bypass, and the partial index) are registers
of each set, formed one cycle ahead from the set's own row state (a row's
first vector is the vector of its set after a last one), and ``in_set``
only picks between the two sets' registered selects, so neither
``in_first`` nor ``in_op`` reaches the adder's magnitude path (``in_op``
sets only the sign of the zero operand). The partials that no vector
reached (rows of fewer than four vectors) are left as they are and read as
``+0`` by the combination (three used bits per set), so no register is
cleared and none relies on its reset value.

For a MAX row the element passes the same adder as ``fl(-0 + x)`` (equal
to ``fl(x + (-0))`` for every 32-bit ``x``): the result is the element
with a subnormal made zero of its sign and a NaN made ``0x7FC00000``,
four cycles later, in step with the SUM writes; a disabled element's
enable travels beside the adder, and such an element leaves partial 0
unchanged. Partial 0 then keeps the larger of its value and that result (the
first vector of the row loads it), under the order of ``max`` in "Vector
numerics": on the adder's results that order is the unsigned order of a
key (sign set: all bits inverted; else the sign bit set), in which ``-0 <
+0`` and the canonical NaN lies above ``+inf``, so one 32-bit compare per
lane gives ``NaN if any element is NaN``.

Sets. Each set is FREE, ACC (its row accumulating: from the first vector),
FULL (the last vector's result written; the row waits for the combination)
or COMB (the combination reads it). A first vector is taken only into a FREE
set, so a partial write (into an ACC set) and a hold write (into a COMB set)
never meet on a register (asserted). A set is released after the level 1
step of its combination (step 12 below); the tree reads adder and
comparator outputs only. The combination starts with the oldest FULL set,
in the cycle in which its last result is written at the earliest.

Combination of a row of several vectors (and of any row without
``in_one``). ``LANES / 2`` pair adders; adder ``i`` serves lanes ``a = 2i``
and ``b = 2i + 1``, and its operands come from one-hot multiplexers
selected by the step. The schedule, in cycles after the start (step 0):

======== ===================================================================
Step     Operation of adder ``i``
======== ===================================================================
0, 1     ``X = fl(P_0 + P_1)`` of lane a, then of lane b
2, 3     ``Y = fl(P_2 + P_3)`` of lane a, then of lane b
4, 5     X of lane a, then of lane b, written to partial 0 of its lane
6, 7     ``S = fl(X + Y)`` of lane a, then of lane b (X from partial 0, Y the
         adder output of that cycle)
10, 11   S of lane a, then of lane b, written to partial 0 of its lane
12       level 1: ``S'_i = fl(S_a + S_b)`` (both from partial 0); a MAX row
         takes the larger of partial 0 of lanes a and b instead (level 1 of
         the comparator tree)
======== ===================================================================

Levels 2 to ``log2 N`` (``nh_vec_red_tree``): adder ``i < N / 2^l`` of
level ``l`` adds the outputs of adders ``2i`` and ``2i + 1`` of level ``l -
1``, ``4 (l - 1)`` cycles after level 1, so a row leaves the last adder
``4 log2 N`` cycles after level 1; a MAX row takes one comparator per node
and one register per level, then a delay of ``3 log2 N`` registers, so
that both leave at the same cycle and rows leave in the order of their
level 1. These are exactly the adds of "Vector numerics": ``S_j =
fl(fl(P_j + P_{j+N}) + fl(P_{j+2N} + P_{j+3N}))`` and the pairwise tree
``S'_i = fl(S_{2i} + S_{2i+1})`` level by level, each add with its operands
in the specified roles; every operand is a register (a partial or an adder
output), so an add has only its operand multiplexer in front of the
adder's first register. The pair adders issue at steps 0, 1, 2, 3, 6, 7 and
12, so a SUM combination may start 8 cycles after the previous one, or 13
and more, never 1 to 7 or 9 to 12 (the start waits): a multi-vector row
takes the pair adders for 8 cycles of steps, and the tree, pipelined, takes
a row per cycle. A MAX combination uses no pair adder and starts in any
cycle. Both need a free output entry: a counter of rows started and not yet
taken from the output is at most 2.

One-vector rows (``in_one``): a row's only vector is its ``P_0``
(``fl(+0 + x)``, or ``fl(-0 + x)`` for MAX); its partials 1 to 3 would be
``+0``, and since ``P_0`` is never ``-0`` (``+0 + -0 = +0``, subnormals
flushed), ``S_j = P_0`` exactly. So the lane adders' outputs enter level 1
(the pair adders, or the comparators, with ``-inf`` for a disabled element)
in the cycle they are written, without a set: one row per cycle, while
fewer than two rows are in flight and not taken from the output (the
counter counts these rows from their vector). The owner holds ``in_one``
for a command whose rows have at most ``LANES`` columns; a command starts
only with the unit idle, so a one-vector row never meets a combination on
the pair adders (asserted).

Rates and latency (from the schedule; ``V`` vectors per row, every vector
offered at once, ``out_ready`` high; measured in the scratch simulation
below for 4 lanes):

============================================ =================================
Event                                        Cycles
============================================ =================================
vectors of one row, or of two rows of the    one per cycle
two sets interleaved
row of several vectors (SUM or MAX), last    ``18 + 4 log2 N``: 26 (4 lanes),
vector taken to ``out_valid``                38 (32 lanes)
one-vector row (``in_one``), its vector      ``5 + 4 log2 N``: 13, 25
taken to ``out_valid``
rows in sequence, cycles per row             ``max(V, (V + 17) / 2)`` (a
                                             set is free 18 cycles after its
                                             row's last vector; 4 lanes, 16
                                             rows: 10.3 per row for ``V`` 1
                                             to 4, 16.4 for 16, ``V`` from 17)
one-vector rows in sequence (``in_one``)     ``(5 + 4 log2 N) / 2``: 6.2 per
                                             row measured (4 lanes); one per
                                             cycle would need an output
                                             buffer of the tree's depth
============================================ =================================

Cost. Two sets of partial registers (``2 * 4 * LANES`` of 32 bits),
``LANES`` lane adders, ``LANES / 2`` pair adders and ``LANES / 2 - 1``
tree adders (``2 LANES - 1`` FP32 adders), ``LANES - 1`` comparators of the
tree beside the lanes' running-maximum compares, and the maximum's delay
(``3 log2 N`` registers of 32 bits). Synthesis figures in "What was run"
below.

Abort and idle. ``abort_req`` returns the row walks, the sets, the stage
valids, the tokens, the counters and the output buffer to reset in the first
cycle (a handshake in that cycle is dropped; ``in_ready`` is low from the
next cycle); the data registers are not cleared, and nothing reads them
before a new row writes them (the used bits and the first-vector selects
stand for the start values). ``idle`` is high from the cycle after abort
rises. The lane adders' data registers load on ``in_valid`` and ``in_ready``
alone, without the abort term, so ``abort_req``, which arrives late at the
unit's port, reaches only control state and not the enables of the adders'
alignment registers.

Checker ``nh_vec_red_chk`` (bound by ``nh_vec_red_binds``): the output held
under back-pressure; ``in_first`` exactly when no row is open in the
vector's set, every ``in_one`` row one vector, ``in_ready`` high within a
row; a first vector only into a FREE set, partial writes only into an ACC
set, hold writes only into a COMB set; at most one operation of the pair
adders per cycle (combination steps, level 1 and one-vector rows), no
one-vector row beside a combination; a push always with room in the output
buffer; never more results than rows; ``idle`` only with nothing held;
everything clear after abort.

What was run: Verilator ``-Wall`` on the unit alone with 4 and 32 lanes
and on the smallcell configuration, slang on both configurations, the
format check; ``make syn-block-vec_red`` (4 lanes, ``TAG_W`` 1, 10% port
delay, Yosys and OpenSTA on ASAP7 at the slow corner, 2,500 ps, before
placement): 28,253 cells, 3,550 um2, worst slack 813.4 ps (input to
register: ``in_set`` through the set's operand selects into a lane adder's
alignment; register to register 943.8 ps, register to output 2,137.3 ps),
against 23,929 cells, 2,930 um2 and 913.3 ps for the unit before (the
tree adder of the 4-lane unit, the comparator tree, the maximum's delay
and the second set's selects); the 32-lane unit was not synthesized again.
In the suite (smallcell, the checker bound) the tests named in "Row
operations: SOFTMAX and LAYERNORM" pass. A scratch simulation outside the
suite (random rows of 1 to 12 * LANES elements, SUM and MAX mixed, both
sets interleaved at random, one-vector rows, partial last vectors with junk
under the disabled elements, signed zeros, subnormals, infinities and NaN,
random input gaps and output back-pressure, 4 and 32 lanes, the checker
bound) compared each result with the reference model's row sum and maximum
and measured the rates above; it is not part of the suite and no abort was
driven in it.

Function evaluation unit
------------------------

``nh_vec_fnu`` evaluates ``exp``, ``recip`` and ``rsqrt`` of "Vector
numerics" in :doc:`../descriptors`, bit exact for every table contents, on
two paths: the lane path (``LANES`` elements per cycle, for the elementwise
operations and the per-element passes of SOFTMAX, SILU and GELU) and the row
path (one scalar at a time, for SOFTMAX's ``recip(l)`` and LAYERNORM's
``rsqrt(var + EPS)``). The vector unit instantiates it (the VEC stream
engine's EXP, RECIP, RSQRT, SILU, GELU, SOFTMAX and LAYERNORM, "VEC stream
engine" below), and its bound checkers are compiled into every top-level
test.

Modules:

================ ==============================================================
Module           Function
================ ==============================================================
nh_vec_fnu       top: working set, ``LANES`` lane instances and their valid
                 bits, row path, table read port shared by refills and row
                 reads
nh_vec_ftws      working set: two slots of one region each (registers on
                 gated clocks), tags, the regions of the current command,
                 refill reads
nh_vec_fnu_lane  one lane: decode, a 128-word select over both slots,
                 evaluation
nh_vec_fnu_row   row path: decode held while its read waits, read delay
                 line, evaluation
nh_vec_fnu_dec   argument decode (``T``, ``k``, ``F``, region, result class)
nh_vec_fnu_tau   ``tau`` as an FP32 value (leading-zero count and shift)
nh_vec_fnu_eval  ``fl(c0 + fl(c1 * tau))`` with ``nh_vec_fpmul`` and
                 ``nh_vec_fpadd``, then ``scale2`` and the class result
================ ==============================================================

Parameters: ``LANES`` (``VEC_LANES``: 32 in macrocell, 4 in smallcell; 1 to
64) and ``FNU_LAT``, the lane path's latency, which defaults to
``NH_FNU_LAT`` = 11 and stops elaboration if set to anything else: the
instantiator reads it (or the define) to align its own metadata.

Ports (``NH_FNU_FN_W`` = 2-bit function codes ``NH_FNU_EXP`` 0, ``RECIP`` 1,
``RSQRT`` 2, ``PASS`` 3):

* ``clk``, ``rst`` (synchronous, active high).
* ``abort_req``: the vector unit's abort (its boundary register ``abort_q``,
  section "Abort, busy and quiesce"). While it is high no lane vector
  is taken, no register of the lane path loads (the valid bits that are the
  registers' enables are masked) and the lane path's valid bits clear, so no
  vector taken before an abort gives a result: ``out_valid`` is low from the
  cycle after it rises. The row path answers every request it has taken,
  an abort or not: its requesters (``nh_vec_rowp``, ``nh_vec_att_scl``)
  hold a request through an abort and count the answers still due, which
  they drop, so no row result computed across an abort is written.
* Lane path: ``in_valid``, ``in_fn``, ``in_x`` (``LANES`` FP32 words, lane
  ``l`` in bits ``32l`` and up) to ``out_valid``, ``out_y`` exactly
  ``FNU_LAT`` cycles later; one vector per cycle, no back-pressure, no stall.
  For EXP, ``in_x`` is the reduced argument ``t = fl(x * LOG2E)`` that the
  lane has formed; PASS returns ``in_x`` unchanged. ``in_valid`` only while
  ``ws_ready`` is high (checked: a vector's regions are held from its
  acceptance to its segment read).
* Row path: ``row_valid``, ``row_ready`` (a flop), ``row_fn``, ``row_x`` to
  ``row_out_valid`` (a pulse, no back-pressure), ``row_out_y``, in request
  order. A request is held stable until accepted (checked).
* Working set: ``ws_regions`` (4-bit region mask) with the pulse ``ws_req``
  at the start of a command; ``ws_ready`` (a flop) is high, from the cycle
  after ``ws_req``, while every region of the mask is held. The masks of the
  lane path: EXP and SOFTMAX ``{EXP2}`` (SOFTMAX's ``recip(l)`` takes the
  row path); RECIP ``{RECIP}``; RSQRT ``{RSQRT_E, RSQRT_O}``; SILU and GELU
  ``{EXP2, RECIP}``; LAYERNORM and every other OP none (the row path needs no
  working set). At most two regions (checked).
  ``inv_valid`` with ``inv_regions``: an FTAB_LOAD of those regions starts
  (connect ``nh_vec_cmd``'s ``ld_start`` and ``ld_regions``); it must come no
  later than the load's start.
* Table read port to ``nh_vec_ftab``: ``ft_rd_valid``, ``ft_rd_ready``,
  ``ft_rd_addr`` (``NH_FTAB_ADDR_W`` = 8 bits: region, segment),
  ``ft_rd_rvalid``, ``ft_rd_data`` (64 bits), the word returned
  ``NH_FTAB_RD_LAT`` = 2 cycles after the accepting cycle.

Numerics. The decode (two registers) splits the argument as "Vector
numerics" defines, with subnormal arguments taken as zero of their sign:

* EXP: ``t >= 128`` (biased exponent 134 or more, ``+inf`` included) gives
  ``+inf``; ``t < -126`` (a negative ``t`` of exponent 134 or more, or of
  exponent 133 with a fraction field above ``0x7C0000``, ``-inf`` included)
  gives ``+0``; NaN gives NaN. Otherwise ``|t| * 2^23 = M * 2^(e - 127)``
  with the 24-bit significand ``M``: register 1 shifts ``M`` (placed at bits
  29:6) right by ``133 - e`` (clamped to 30) into a 30-bit magnitude and a
  sticky bit of every bit shifted out; register 2 forms ``T`` = magnitude for
  ``t >= 0`` and ``T = -(magnitude + sticky)`` (one 32-bit add) for ``t <
  0``, which is ``floor(t * 2^23)`` exactly, then ``k = T >> 23``
  (arithmetic, in [-126, 127]) and ``F = T mod 2^23``.
* RECIP: ``F`` is the fraction field, ``k = -E = 127 - e``, and the result's
  sign is flipped by the argument's; ``±0`` gives ``±inf``, ``±inf`` gives
  ``±0``.
* RSQRT: region RSQRT_E for even ``E`` (odd biased exponent ``e``), else
  RSQRT_O; ``k = -floor(E / 2) = (128 - e) >> 1`` (arithmetic), exact for
  both parities; ``+0`` gives ``+inf``, ``-0`` (and a negative subnormal)
  ``-inf``, ``+inf`` gives ``+0``, every other negative argument NaN.

The lookup takes segment ``i = F >> 17`` and ``tau = (F mod 2^17) / 2^17``,
formed exactly as an FP32 value (``+0`` for a zero field, else exponent ``126
-`` leading zeros of the 17-bit field), and computes ``T_g(F) = fl(c0 +
fl(c1 * tau))`` with the lane's FP32 multiplier and adder (the multiply
first, both under "Floating-point conventions"). ``scale2(y, k)`` is an
exponent add: for a normal ``y`` the biased exponent ``e_y + k`` (in [-126,
381]) gives infinity at 255 or more and zero of the sign at 0 or less, else
the word with the new exponent (``y * 2^k`` is exact, so no rounding is
involved); a NaN ``y`` gives ``0x7FC00000``, an infinite or zero ``y`` keeps
its kind. For RECIP the sign flip applies to every result but NaN. The
special results of the argument (class NaN, infinity or zero of a carried
sign, or PASS) replace the table result in the same register.

Lane path, registers from the accepting cycle (cycle 0):

==== ============================================== ============================
Reg  Operation (per lane)                           Register and width
==== ============================================== ============================
1    classes, sign flip; EXP: 60-bit right shift    word 32 (sign, sticky, EXP
     with sticky                                    magnitude, or the argument),
                                                    class 3, flip, function 2
2    ``T`` (32-bit conditional negation), ``k``,    ``F`` 23, region 2, class 3,
     ``F``, region (RSQRT by the exponent's         aux 32 (flip and ``k``, or
     parity)                                        the PASS argument)
3    slot of the region and segment ``F[22:17]``    word 64, ``tau`` 32, class,
     (one-hot decode of 7 bits, AND-OR of 128       aux
     words of 64 bits), ``tau``
4-6  ``fl(c1 * tau)`` (``nh_vec_fpmul``)            ``c0`` (the argument for
                                                    PASS), class, flip and
                                                    ``k`` beside it
7-10 ``fl(c0 + product)`` (``nh_vec_fpadd``)        class and aux beside it
11   ``scale2``, sign flip, class result            ``out_y`` lane word 32
==== ============================================== ============================

One valid bit per register, shared by the lanes, is each register's enable;
``out_valid`` is the eleventh. The registers of the decode, of register 3
and of the evaluation's class, aux, ``c0`` and result are ``nh_cg_reg``
cells, one clock gate per register and lane ("Clock gate" in
:doc:`common`): no hold multiplexer, and the simulation builds of the test
suite run their enable view; the registers inside ``nh_vec_fpmul`` and
``nh_vec_fpadd`` (the vector lane's too) keep their enables. A PASS
result needs the whole argument, every other class only the sign flip and
``k`` (aux bits 10:0): beside the multiplier the PASS argument takes the
place of ``c0``, which only the class NORM uses, and aux is 11 bits there;
it is 32 bits again beside the adder. Timing split: register 1 holds an
8-bit subtract and a 5-level shifter, register 2 one 32-bit add, register 3
a 7-to-128 decode and an OR of 128 gated bits per data bit (the heavy
fan-out of the decoded select and of the working-set words) beside a 17-bit
leading-zero count, then the multiplier's
three and the adder's four stages of the lane's floating-point path, and a
10-bit exponent add with its compares.

Working set. Two slots of one region each: 2 x 64 words of 64 bits (8,192
flops, each word an ``nh_cg_reg`` whose clock gate is the word's write
select, so the words have no hold multiplexers), shared by every lane, each
slot with a tag (region, valid). The
current need is the mask of the last ``ws_req``. While a needed region is
not held and no refill runs, a refill starts: the lowest missing region goes
into the lowest slot that holds no needed region (there is one when at most
two regions are needed), whose tag turns not valid at once. The refill
offers its 64 reads in order on the read port; each granted read enters a
delay line of ``NH_FTAB_RD_LAT`` stages (slot, segment) whose last stage
writes the returning word into its slot word. The tag turns valid when all
64 reads are granted and the delay line is empty, and ``ws_ready`` follows a
cycle later. With the port free every cycle, ``ws_ready`` rises 69 cycles
after ``ws_req`` for one missing region and about 137 for two; row reads
take turns with the refill, so under a saturated row path (one request per
two cycles) the refill gets half the port and takes about twice as long. A
command whose regions are held waits none (``ws_ready`` is high in the cycle
after ``ws_req``).

Hazards of the working set:

* A slot word is written only while the slot's tag is not valid (checked),
  and a tag turns valid only when no refill read is in flight, so a lane
  never reads a word being replaced. A refill only takes a slot that holds
  no region of the current need, so the current command's words never
  change.
* A lane vector selects its slot and reads its segment in register 3, two
  cycles after acceptance, and a refill start changes the victim's tag (and
  so the slot a region maps to). A refill therefore starts only in a cycle
  with no vector accepted or in register 1 or 2, and its first word is
  written ``NH_FTAB_RD_LAT`` cycles after that; so ``ws_req`` may come as
  early as the cycle of the previous command's last ``in_valid``, and a new
  command's first refill waits at most three cycles for the previous
  command's vectors.
* ``inv_valid`` clears the tags of ``inv_regions`` and restarts a refill of
  such a region from its first word; reads already granted still write the
  slot (its tag is not valid), and the words read again return later and
  overwrite them. The read port refuses reads while a load runs, so the
  restarted refill reads the new contents. A refill whose region drops out
  of the need stops issuing. An FTAB_LOAD and a VEC never overlap (a VEC
  waits for older loads), so a command's regions are not invalidated while
  it runs; if one were, ``ws_ready`` would fall and the refill would run
  again after the load.
* Refills continue through an abort (they only read the table and hold
  no command state). An abort clears the lane path's valid bits in its
  first cycle, and no lane register loads while it is high. The row path
  is not cleared: a request taken before an abort is answered, and its
  requester drops the answer (it knows how many it is owed); clearing the
  row path as well needs those requesters to clear their count at the
  abort.

Multiplexer choice and cost. Every lane needs one segment of its region per
cycle, and for RSQRT of RSQRT_E or RSQRT_O by its own exponent's parity, so
each lane selects among all 128 words of the two slots: per lane one
128-word select of 64 bits by the region's slot and the segment, registered
in register 3 (64 flops per lane for the selected word). The select is
written as a one-hot decode of the 7-bit slot and segment (one per lane)
and, per data bit, an OR of the 128 words' bits each gated by its decode
bit: 2 x 64 x 64 gated bits per lane, mapped to AND-OR cells and OR trees.
Written as a tree of 2:1 multiplexers (8,128 multiplexer bits per lane) the
lane synthesized to 26,910 cells and 2,670 um2; the AND-OR form with a
64-word select in each slot, both words registered (128 flops) and a 2:1 of
64 bits at the multiplier's input gave 14,385 cells and 1,830 um2 with about
the same slack. The slot's choice before the register needs one word
register instead of two and no 2:1 multiplexer. Alternatives: one
region (4,096 bits) in flops would halve the select but makes RSQRT, SILU
and GELU refill between passes or per vector; copies of the RAM are excluded
by the architecture (one table RAM). Synthesis figures are
in the timing paragraph below.

Row path. Register 1 accepts a request when empty (``row_ready`` is a flop,
so one request per two cycles at most), register 2 holds the decoded request
and its read (address region and segment) until granted, a delay line of
``NH_FTAB_RD_LAT`` registers carries ``tau``, the class and aux to the word's
arrival, and ``nh_vec_fnu_eval`` (eight registers) evaluates it. The decode
and delay-line registers are ``nh_cg_reg`` cells gated by their valid bits.
Every
request reads the table, special cases and PASS too, so the pipeline after
the grant is fixed and results leave in request order, ``row_out_valid``
12 cycles after acceptance when the read is granted at once. Refill reads and
row reads share the port: when both wait they take turns (a flag flips on
each grant), so a row request waits at most one refill read and a refill is
never starved.

Table read port (``nh_vec_ftab``). ``ft_rd_ready`` is low while a load starts
(``ld_start``) or runs (``ld_busy``) and while a RAM write is due, so reads
and load writes never share the one-port RAM in a cycle and no read returns a
word of a load in progress. An accepted read addresses the RAM in that
cycle; the RAM's read register holds the word in the next, and an output
register presents it with ``ft_rd_rvalid`` one cycle later (the RAM output
is registered before it fans out to the working-set flops). The FTAB_LOAD
path and the loaded bits are unchanged. ``nh_vector`` connects the port of
its ``nh_vec_fnu`` to its ``nh_vec_ftab``.

Checkers: ``nh_vec_fnu_chk`` (a lane vector's regions held at acceptance and
at its segment read, the latency of ``out_valid``, at most two regions per
request, row requests stable until accepted and no result without an open
request, one grant per accepted read, a returned word exactly when a refill
or row word is due), ``nh_vec_ftws_chk`` (slot writes only to a slot whose
tag is not valid, no region valid in two slots, a tag turns valid only at
the end of its slot's refill with every read issued, refill reads only
within a refill, ``ws_ready`` exactly when the need is held) and
``nh_vec_ftab_rd_chk`` (no read accepted while a load starts or runs or a
RAM write is due, the word two cycles after acceptance), bound by
``nh_vec_fnu_binds``; all three are compiled into every top-level test (the
vector unit's instances). They check the control of the working set and the
port, not the gated view of the registers, which the suite does not
simulate.

Timing and cost (Yosys and OpenSTA on ASAP7, slow corner, 2,500 ps, before
placement; the blocks sit inside the vector unit, so their ports take 10% of
the period as input and output delay; ``FLOW_HOME`` set to the OpenROAD
flow, ``TMPDIR=/tmp``), this design against the one before the gated
registers, the 128-word select and the PASS argument in ``c0``'s place:

* ``make syn-block-vec_fnu`` (4 lanes, the smallcell): 68,256 cells,
  10,600 um2 (12,600 flops, 10,811 of them on gated clocks, 153 clock-gate
  latches), worst slack 569.1 ps (input to register: ``ft_rd_data``, an
  input port driving 134 loads without a buffer before placement, into the
  row path's multiplier; register to register 793.5 ps, the refill's region
  register through the read-port arbitration into the gate latch of the row
  path's register 2; register to output 1,828.8 ps; clock gating checks
  1,189.5 ps). Before: 92,819 cells, 12,900 um2 (13,175 flops), 863.3 ps on the
  same kind of path (register to register 1,004.7 ps, register to output
  1,753.3 ps). The flattened netlist has one gate per register stage, not
  per lane: the lanes' gates of a stage have the same enable and Yosys
  merges them.
* ``make syn-block-vec_fnu_lane`` (one lane): 13,123 cells, 1,670 um2 (878
  flops, 11 latches), worst slack 984.2 ps (input to register: ``en`` into
  a gate latch beside the adder; register to register 1,232.7 ps, ``tau``
  into the multiplier's partial products; register to output 2,142.6 ps).
  Before: 14,385 cells, 1,830 um2 (1,006 flops), 1,016.1 ps (register to
  register: the slot bit through the 2:1 word select into the partial
  products; input to register 1,434.6 ps, register to output 2,141.5 ps).
  With the gated registers and the 128-word select but ``c0`` and the PASS
  argument apart (an intermediate run): 12,884 cells, 1,690 um2, 985.5 ps.
* ``make syn-block-vec_ftws`` (the working set): 8,874 cells, 3,070 um2
  (130 latches), worst slack 899.0 ps (register to register: the refill's
  region register through the issue condition into the gate latch of the
  delay line's first stage, timed to the latch's opening at half the
  period; input to register 932.0 ps, ``rd_grant`` into the same latch;
  clock gating checks 1,189.5 ps). Before: 28,150 cells, 4,700
  um2, 1,778.7 ps. The hold multiplexers of the 8,192 word bits (an AND
  and an AND-OR cell each) and about 3,000 buffers of their write enables
  are gone; the flop count is the same (8,230).

The macrocell's 32 lanes (``make syn-block-vec_fnu
SYN_PARAMS_vec_fnu=LANES=32 FLATTEN=0``: the hierarchy kept, one lane
mapped once and used 32 times, no optimization across module ports) were
not synthesized on this design. The earlier design gave 582,408 cells
(43,503 flops), 72,600 um2, worst slack 1,085.2 ps (register to register;
input to register 1,114.8 ps, register to output 1,782.0 ps). With the
hierarchy kept the lanes' gates are not merged (one per register stage in
each lane).

The lane is mostly its 128-word select (2 x 64 x 64 gated bits) and the
floating-point multiplier and adder; the working set is mostly its 8,192
flops. The selects are the cost of full-rate lookup of two regions.
``make syn-block-vec_ftab`` with the read port (not rerun): 1,337 cells,
two 256 x 32 SRAM macros, 746 um2, worst slack 1,814.2 ps.

What was run on this design: Verilator ``-Wall`` and slang on
``nh_vec_fnu`` alone with 4 and 32 lanes, with and without
``NH_CG_REG_SIM_ENABLE``; ``make lint CONFIGS=nh_npu_smallcell`` (the format
check included) and ``make elab CONFIGS=nh_npu_smallcell``; the smallcell
tests ``test_vec_ftab``, ``test_vec_ftab_checks``, ``test_vec_ftab_bounds``,
``test_vec_ops``, ``test_vec_abort``, ``test_vec_poison``,
``test_vector_during_drain``, ``test_bf16_gemm_random`` and
``test_int8_fp_outputs`` (all pass; ``test_vec_drain_wait`` and
``test_vec_att_ops`` fail as listed in the known failures; there is no unit
bench of the vector unit). The suite simulates the enable view of
``nh_cg_reg``. A scratch simulation outside the suite ran the unit of this
design beside the one before it (4 lanes, same stimulus: random table
words including NaN, infinite, zero and subnormal coefficients, random and
boundary arguments of all four functions on both paths, working-set
requests of every mask, loads with invalidation, random read-port
back-pressure) and compared every output in every cycle: 300,000 cycles
with 157,902 lane vectors and 82,953 row results, no difference in the
enable view nor in the gated view. A flipped argument bit in one unit was
reported as a difference, so the comparison can fail. The same comparison
with the 4-lane netlist of ``make syn-block-vec_fnu`` in place of the new
unit (Icarus, the platform's cell models, the gate-level runs' flop and
latch models) first showed differences on the row path: the netlist's
gated clocks pulsed at the falling edge of ``clk``. In the flattened block
netlist ``abc`` buffers ``clk`` where it enters the gates' AND cells but
not at their latches, so with zero-delay models the latch opens (and takes
the next enable) before the AND cell's clock input falls. Ideal-clock timing
does not see this; the library clock-gating cell that replaces the model in
implementation has one clock input for both. With a latch model of 1 ps
clock-to-output delay (scratch copy) the netlist agreed with the earlier
design in every output over 20,000 cycles (11,427 lane vectors, 200 of them
RSQRT, 5,471 row results, 15 loads). The
earlier design's scratch comparison with the reference model's functions
was not repeated. Not run: the macrocell tests, the gate-level runs of the
whole smallcell (``make gls-test``), a formal equivalence check of the two
designs.

Planned: structure of the function evaluation unit
---------------------------------------------------

Not built in this release. The unit above costs 68,256 cells for four lanes
(``make syn-block-vec_fnu``, :doc:`../synthesis`): the working set (8,874
cells, 8,192 flops, ``make syn-block-vec_ftws``) and per lane 13,123 cells
(``make syn-block-vec_fnu_lane``): the 128-word select of 64 bits (2 x 64 x
64 gated bits), the decode and the evaluation's own FP32 multiplier and
adder (``nh_vec_fnu_eval``). A function item of EXP, RECIP or RSQRT
passes register 1 once (its argument pass; the result goes to stage 4
directly), so such a VEC takes one pipeline cycle per vector. The structure this
specification recommends for the next step keeps the table contents, the
segment index, ``tau`` and ``fl(c0 + fl(c1 * tau))`` bit exact, so the
reference model and the bounds test stay as they are:

* Evaluation in the lane. The fnu keeps the decode, the segment select, the
  ``tau`` formation and the class; the item's re-entry carries ``x = tau``,
  ``m = c1``, ``a = c0`` into the lane's own multiply-add, whose two
  roundings are the ones "Vector numerics" defines, and ``scale2``, the sign
  flip and the class result (an exponent add and compares) move into the
  lane's output stage, controlled by ``k`` and the class in the metadata.
  This removes ``LANES`` FP32 multipliers and adders (the arithmetic the
  lane already has) and shortens the loop from ``NH_FNU_LAT`` = 11 to the
  three cycles of decode and select. Its cost in rate against the built
  design, where the table result goes to stage 4 without an entry: every
  table evaluation takes one more entry into register 1 (EXP 2 lane cycles
  per vector instead of 1, SILU 5 instead of 3, GELU 8 instead of 6,
  SOFTMAX passes 2 and 3 one more each), and the source select's
  look-ahead (re-entries five cycles ahead, a direct result's register-1
  cycle nine ahead) needs a loop of at least 10 cycles, which
  ``nh_vec_pipe`` checks at elaboration.
* One pass for RECIP and RSQRT. Their argument needs no arithmetic, so the
  decode and select can sit in front of register 1 and the item enters the
  lanes once, at one vector per cycle. EXP needs ``fl(x * LOG2E)`` before
  its table read and then the table's multiply and add: two multiplies per
  element on one multiplier, so its rate would stay two cycles per vector,
  to be stated beside the target.
* Table read. The working set stays shared by the lanes; each lane keeps a
  select over both slots, because RSQRT takes RSQRT_E or RSQRT_O by its own
  element's exponent parity in the same vector. A 64-word select (one
  region per lane) would halve it but makes RSQRT two passes; per-lane
  copies of the segments cost more flops than the shared select; a banked
  table needs more than the one table RAM of the architecture's list.
  Range reduction with a shorter table (for example ``2^f`` from a 16-entry
  table and a correction) would cut the select further but changes the
  table contents and the numerics, so it is a change of the model and of
  the bounds, not of this unit alone.

Not synthesized: what is left for four lanes is the working set, four
selects and four decodes; the select remains the largest part.

Planned: function table evaluation and VEC operations
-----------------------------------------------------

Not built in this release; the structure that the specification's formats
and numerics were written for. The table storage and its load are built
("Function table" above).

Table lookup and evaluation: built as the function evaluation unit
(``nh_vec_fnu``, "Function evaluation unit" above), which the stream engine
instantiates: the lanes' EXP, RECIP and RSQRT at one vector per cycle from a
working set of two regions, SILU's and GELU's exp and reciprocal passes as
lane items of the same command (both regions held), and the per-row
``recip`` and ``rsqrt`` on its row path.

VEC stream engine. A reader walks A (and B) row by row through the VEC
scratchpad lanes (the request registers take reads beside the writes), with
a tag delay line per lane as for the parameter reads, and presents one
lane vector per item to the pipeline as a fourth source behind the drain,
through the VECTOR window (at least one cycle in 16 under a saturated
drain). Input conversion is a new first register (INT8 and BF16 widen
exactly, INT32 through the adder's conversion). The store takes VEC items
with their own row addresses: row-major as for tiles, or transposed through
a corner-turn buffer of ``8 / size`` rows so that every written word is
whole (one beat per ``8 / size`` vectors): built, "VEC stream engine"
(not for rows that are not whole vectors, nor INT8 A or B in the
smallcell, nor SILU, GELU, the row reductions and operations).

Row reductions. Built as the row reduction unit ``nh_vec_red`` ("Row
reduction unit" above), which the stream engine instantiates. SOFTMAX and
LAYERNORM make three passes per row over A (the scratchpad is read three
times; no row buffer): built, "Row operations: SOFTMAX and LAYERNORM"
above.

Attention VEC operations
------------------------

``nh_vec_att`` runs the four VEC operations of the attention sequencer,
ATT_P1 (0x20), ATT_FLAG (0x21), ATT_P2 (0x22) and ATT_IMP (0x23), with the
fields, descriptor errors and numerics of the attention sequencer page
("VEC sub-operations", "Numerics"), which this section does not repeat.
``nh_vec_cmd`` checks their descriptors (the rules of that page with the
readings of the reference model: every ``w2`` bit but OP, the formats,
B_MODE and ATT_INIT (ATT_P1) or ATT_KLIST (ATT_IMP) zero, ROWS 1 to
MAX_HEADS, ``w13`` bits 31:16, ``w12``, ``w14`` and ``w15`` zero, the
formats per operation, every address a multiple of 8; with MANY, ``w14``
bit 0, ROWS 1 to ``MANY_ROWS`` (its parameter, ``ARRAY_ROWS``; ATT_FLAG at
most MAX_HEADS, the width of ``att_flag``), ``w13`` bits 31:16 the rows 16
to 31 of ROW_MASK, CAUSAL, ``w14`` bit 1, with QPOS in ``w12`` bits 16:0
and bits 31:17 zero; on ATT_IMP, DELTA (``w14`` bit 2: ATT_KLIST clear,
``w15`` a multiple of 8) or STREAM (bit 3: ROWS 1, CAUSAL clear, ``w10`` and
``w11`` zero), not both and neither without MANY or on another operation,
with ``w14`` bits 31:16 (INIT_FROM, VALID) zero without them; ``w14`` bits
15:4 and, without DELTA, ``w15`` zero) compares their
regions with the loaded bits (ATT_P1 EXP2; ATT_P2 and ATT_IMP EXP2 and
RECIP, ATT_IMP with STREAM none; ATT_FLAG none) and holds a legal one while
``nh_vec_att`` runs it;
the stream engine samples the descriptor (its output constants) but is
not started.

================ ==============================================================
Module           Function
================ ==============================================================
nh_vec_att       the ports and the wiring of ``nh_vec_att_ctl``,
                 ``nh_vec_att_adm`` and ``nh_vec_att_dp``
nh_vec_att_dp    the item datapath: the wiring of ``nh_vec_att_lane``
                 and ``nh_vec_att_out`` (lane items, their scalars and the
                 items to the pipeline)
nh_vec_att_ctl   command fields, phases, poison tracking (the first poisoned
                 word's address, the stop), the working-set request and
                 ``eng_active``; holds ``nh_vec_att_rows`` and
                 ``nh_vec_att_scl``
nh_vec_att_rows  row bases, the rows taking part, the state reads on lane 0,
                 the recip requests and their results, ATT_FLAG's compare
nh_vec_att_scl   the row path of ``nh_vec_fnu`` for the engine; ATT_P1's
                 rescale argument and per-chunk update of ``l`` on
                 ``nh_vec_rowp``'s multiplier and adder
nh_vec_att_adm   admission of A vectors with the credits of their items,
                 lane items, chunks and results, the causal mask, DELTA's
                 start vectors, the copy form of DELTA and STREAM, the drop
                 of the walks after a poisoned vector; holds
                 ``nh_vec_att_rd`` and ``nh_vec_att_walk``
nh_vec_att_rd    the A and B readers (two ``nh_vec_src`` and
                 ``nh_vec_unpack`` pairs for A, used in turn, one for B),
                 the state read on lane 0, their read-port sharing
nh_vec_att_walk  walk generation (DELTA's delta-buffer walks on the B
                 reader) and each A reader's walk information
nh_vec_att_lane  the input conversion of the admitted scores (on the
                 stream engine's ``nh_vec_incvt`` of B, ``cx_*`` and
                 ``cv_*``), the lane items of ATT_P1, ATT_P2 and
                 ATT_IMP (a FIFO of 8) and their operands, ATT_P1's ``m'``
                 and the FIFO of ``-m'``, ATT_IMP's partials, entry spacing
                 and the FIFO of DELTA's start vectors
nh_vec_att_p1w   ATT_P1's second entries: the ``x`` of each chunk from its
                 first entry to its second (a buffer of 16 vectors in an
                 ``nh_ram_1r1w``, read ahead into a head register), the
                 chunks' ``-m'`` in chunk order, the spacing of first
                 entries after second ones
nh_vec_att_out   the select of the items to the pipeline between ATT_P1's
                 second entries, the lane items and those of
                 ``nh_vec_att_isrc``; holds ``nh_vec_att_isrc`` and
                 ``nh_vec_att_imp``
nh_vec_att_isrc  the item sources (completion, row states, ``a + b``, P,
                 DELTA's sums and copies, the zero items of ATT_P2 with
                 MANY and of DELTA's copy form), the item reservation
                 count
nh_vec_att_item  item store information (row-major groups) and the item
                 FIFO
nh_vec_att_imp   ATT_IMP's result FIFO (sums, STREAM's values), the ``+0``
                 vectors of a command in which no row takes part and of
                 STREAM past VALID, the keep-list pairing
nh_vec_att_tok   ATT_IMP's token beats on ``imp_tok_*``
================ ==============================================================

MANY fields (attention sequencer page, "VEC sub-operations", MANY fields),
taken from the descriptor by ``nh_vec_att``: MANY (``w14`` bit 0) makes
ROW_MASK 32 bits (``w13``) and lets ROWS go to ``FLAG_W``, a parameter of
``nh_vec_att`` (``max(MAX_HEADS, ARRAY_ROWS)`` when the instantiator passes
it; its default ``MAX_HEADS`` is what ``nh_vector`` passes in this release,
which equals ``ARRAY_ROWS`` in the smallcell); CAUSAL (``w14`` bit 1, QPOS
in ``w12`` bits 16:0) masks lane ``e`` of a vector at position ``p`` of row
``r`` when ``p + e > QPOS + r`` (one 19-bit difference per vector and a
compare per lane at admission), and a masked lane enters the lanes as ``x
= -inf`` with the multiplier ``1.0``, so ``s = -inf`` before the chunk
maximum and the subtraction, and ``d = -inf``, ``e = exp(-inf) = +0``, ``P
= +0`` follow from the same operations ("Lane items"); ATT_P2
with MANY writes ``pq = 0`` at the COLS positions of each row below ROWS
outside ROW_MASK, as items of ``+0`` after the command's other items
(``fl(+0 * 255)`` gives 0). DELTA (``w14`` bit 2) and STREAM (bit 3) are
built as section "DELTA and STREAM" below describes.

Structure. While one of the four is loaded (``k_att``), ``nh_vector``
takes the items, the operand read requests, the working-set request, the
row-path requests and the poison address from ``nh_vec_att`` instead of the
stream engine. Its arithmetic is that of "Lane datapath, reduction tree and
operation classes": the items of ATT_P1, ATT_P2 and ATT_IMP loop through the
lanes' multiplier and adder and the function unit's lane path under
``nh_vec_mpass`` (``k_att_p1``, ``k_att_p2``, ``k_att_imp``); ATT_P1's chunk
maximum and sum are one-vector rows of the stream engine's ``nh_vec_red``
(``in_one`` with ``in_free``: every result is taken as it comes, so a row
enters every cycle) and its row scalars use ``nh_vec_rowp``'s multiplier and
adder (``x_sel``); the stream engine itself is not started. ``R =
ARRAY_ROWS`` equals ``VEC_LANES`` in both configurations (checked at
elaboration), so one numeric chunk of ATT_P1 is one lane vector. The
phases of a command: the row bases of A, B and C (one row per cycle, one
adder each, no multiply) with the rows taking part (ROW_MASK) and the first
and last of them; the state words ``(m, l)`` of the rows taking part, one
64-bit word per row at ``P + 8r``, read on scratchpad lane 0 (not for ATT_P1
with ATT_INIT); ATT_P2 and ATT_IMP then ask the row path for ``recip(l)`` of
each row; then the walks. A row outside ROW_MASK is neither read nor
written. ATT_FLAG compares ``l`` with L_THR (FP32, zeros equal, false with a
NaN) after the state reads, pulses ``att_flag_valid`` with ``att_flag`` and
completes.

Walks. One A walk per row taking part (ATT_IMP: per group of 8 vectors of
positions and per row, so the walk is column-block-major: the rows of one
group follow each other and the position sums of the group interleave),
given to the two A readers in turn, so that a walk is requested while the
other is read and the restart of a reader is hidden. ATT_P1 with B_MODE 1
reads the B row with each A row; ATT_IMP with ATT_KLIST reads the keep list
of each group (u16 elements) on the B reader, ahead of the sums as far as
its buffers go.

Lane items (``nh_vec_att_lane``). Each admitted vector's INT32 scores
(``a + b`` with B_MODE 1) pass the input conversion, ``x = fl(fp32(a))``
(two registers, never stalled), into a FIFO of 8 items, reserved at
admission. The conversion is the stream engine's ``nh_vec_incvt`` of B
(``nh_vec_eng_walk``): while an attention VEC is loaded (``k_att``, held
for the command) no walk of the stream engine runs, so that conversion
takes the admitted vectors instead of B's former (signed INT32 to
``fl(value)``, the output never held) and its output data go to
``nh_vec_att_lane`` instead of the join; the stream engine sees no valid B
vector then. ``nh_vec_att_lane`` keeps each admitted vector's valid bit,
element enables, tag and partial index in its own two registers beside the
conversion, whose output is valid exactly when its second one is (both
clear on an abort). An attention VEC starts only after the previous VEC
completed, so the conversion is empty at every change of ``k_att``. A causally masked lane and a lane past the element count get
``x = -inf`` and the multiplier ``1.0``, so ``s = fl(-inf * 1.0) = -inf``
exactly, in place of ``s`` as the attention sequencer page specifies. An
ATT_P2 or ATT_IMP item enters register 1 with pass code 0 and loops
(``nh_vec_mpass``; every loop 19 cycles); an ATT_P1 chunk enters twice:

* ATT_P1: the first entry (pass code 6, ``it_p1`` 0: no loop) forms ``s =
  fl(fl(x * SCALE) + -0)``, which leaves register 8 for ``nh_vec_red``
  (MAX, the element count as the enables: ``cm``); ``m' = max(m, cm)``
  forms at the MAX result (``nh_vec_red_fmax``; ``m`` the stored ``m`` made
  canonical at a row's first chunk or ``-inf`` with ATT_INIT, else the
  previous chunk's ``m'``). The chunk's ``x`` and element count wait from
  the first entry in ``nh_vec_att_p1w`` (a FIFO of 16 vectors; a first
  entry is offered only with room in it), and ``-m'`` joins them in chunk
  order; with both present the chunk is offered again as the second entry
  (pass code 2, ``it_p1`` 1, the same ``x`` and multipliers, ``a = -m'``):
  ``d = fl(fl(x * SCALE) + (-m'))`` (PASS), its re-entry ``t = fl(fl(d *
  LOG2E) + -0)`` (EXP), and the function unit's ``e`` goes to
  ``nh_vec_red`` (SUM: ``cs``). ``fl(x * SCALE)`` is ``s`` exactly (``s *
  1.0`` and ``+ -0`` are exact), so ``d`` is the page's ``fl(s - m')``:
  three lane cycles per vector, the table's. Second entries are offered
  before first entries and lane items of other chunks, raw-word items
  last. A first entry's MAX leaves register 8 eight cycles after it, a
  second entry's SUM the function unit ``8 + 2 NH_FNU_LAT`` = 30 cycles
  after that entry plus eight, so a first entry does not enter 30 cycles
  after a second entry (``it_blk``: it stays offered) and the two never
  meet at the tree's one input.
* ATT_P2: ``d = fl(fl(x * SCALE) + (-m))`` (PASS), ``t = fl(fl(d * LOG2E)
  + -0)`` (EXP), ``P = fl(fl(e * r) + -0)`` (PASS, ``r = recip(l)`` kept
  in ``nh_vec_mpass``'s scalar FIFO), ``fl(fl(P * 255) + -0)`` to the INT8
  output stage (OUT_SIGNED 0, OUT_ZP 0: round to nearest even, saturation
  to [0, 255], NaN to 0), stored as u8 at the row's columns: four lane
  cycles, one slot.
* ATT_IMP: as ATT_P2 up to ``e``, then ``fl(fl(e * r) + acc)`` leaves
  register 8 (no slot): ``acc`` is the position's partial, read in the cycle
  before the re-entry (37 cycles after the entry) from one partial vector
  per vector of the group, ``+0`` at the group's first row taking part (or
  DELTA's start vector), and written with the result (46 cycles after the
  entry): three lane cycles.
* A row with ``m = -inf`` (ATT_P2, ATT_IMP) enters as ``fl(fl(+0 * +0) +
  -inf) = -inf`` with ``r = +0``, so ``P = +0`` and an add of ``+0``.

Row scalars (``nh_vec_att_scl``, ATT_P1). Each chunk's record ``(row, m,
m')`` gets ``dm = fl(m + (-m'))`` and ``tm = fl(dm * LOG2E)`` and asks the
row path for ``exp(tm)`` (requests held in a register until accepted). The
records, the rescale factors ``exp(tm)`` and the chunk sums ``cs`` arrive
in chunk order and are joined in that order: a chunk whose three are
present moves, with the stored ``l`` of its row when it is the row's first
chunk (``+0`` with ATT_INIT), into the queue (four chunks) of one of three
update chains. The rows of the walk take the chains in turn (a row's first
chunk goes to the next chain after the previous row's), so that the updates
of three consecutive rows overlap. A chain runs the update ``l =
fl(fl(l * rescale) + cs)`` of its chunks in queue order, one chunk in
flight: the multiply (three registers), then the add (four), and the
chain's next chunk starts in the cycle its previous result leaves the
adder, with that result as its ``l`` (forwarded), so a chain takes 7 cycles
a chunk and three chains with a row each about 2.3 cycles a chunk; ``l`` is the
previous chunk's result or, at a row's first chunk, the joined stored
``l``. Where the rescale factor is exactly ``1.0`` (``m' = m``, the
function unit's ``exp(+0)``) and ``l`` is a normal number, a zero, an
infinity or the canonical NaN ``0x7FC00000``, ``fl(l * 1.0)`` is ``l``
itself under the lane's conventions (only a subnormal, which is taken as
zero, and another NaN change), so that update skips the multiplier: its
add enters the adder at the start (in a cycle no update's add takes) and
the chunk is done 4 cycles later, bit for bit the same ``l``. Such a start
takes ``l`` from the chain's register (or the joined stored ``l``, whose
class is found at the join), not forwarded, so a chain of these takes 5
cycles a chunk. Adder results are never subnormal nor another NaN, so
every ``l`` a chain forms qualifies; a chunk whose ``m'`` is ``-inf``
keeps its ``l`` and its class. The chunks of one row are on one chain and updated in chunk order,
so every row's order of operations is the page's; only the rows' updates
interleave. The four operations run on ``nh_vec_rowp``'s multiplier and
adder, one operation entering each per cycle (at the multiplier ``tm``
before an update's start, at the adder an update's add before ``dm``); of
the chains' heads one starts per cycle, the lowest-numbered chain first. A chunk whose ``m'`` is ``-inf`` leaves ``m`` and ``l``
as they were. After a row's last chunk the row's state is an item (the
rows of three chains may complete out of row order; each state item has its
row's address ``P + 8r``).

Items. Results leave through the pipeline as VEC items against slot
credits, as the stream engine's do: ATT_P1 stores ``a + b`` (B_MODE 1) and
each row's state ``(m, l)`` as raw 32-bit words (the INT32 pass of CVT to
FP32); ATT_P2's lane items are its u8 stores; the command's last item has no
row and carries the completion (OK or POISON), after every item still in a
loop. Raw-word items wait in a FIFO of 16 (``nh_vec_att_isrc``), lane items
in their FIFO of 8; an item offered and not taken stays offered. A vector is
admitted only with room reserved for its items (ATT_P1 also at most 32
chunks from admission to their join into an update chain, which covers the
about 105 cycles from a chunk's admission to its ``cs`` in the macrocell,
26 chunks at four read beats a vector; the join waits only for room in its
chain's queue, ATT_P1 to its maximum and ATT_IMP
to its last result at most 16 vectors, ATT_IMP room for its group's sums in
a FIFO of 8).
ATT_IMP's sums of a group's last row go to ``nh_vec_att_tok``, which walks
the positions in order: two consecutive positions with tokens ``2p`` and
``2p + 1`` are one beat with mask ``2'b11``, any other token a beat of its
own (a vector's last position with an even token waits for the next
vector's first); the token is the position or, with ATT_KLIST, the list's
entry. The completion item follows the last accepted beat.

Hazard of ATT_IMP: an item reads its partial 37 cycles after its entry and
writes it 46 cycles after; an item of the same partial index enters 11
cycles after the previous one at the earliest (a ten-entry history of the
entered indices; the item waits at the head of its FIFO), so every read
sees the previous row's sum.

Poison. A poisoned state word, A, B or keep-list word stops the walks: no
vector is admitted after it, the other walks are read to their end and
dropped, the vectors in flight finish and their items are written, then the
completion item carries POISON with the first poisoned word's byte address
(``NH_FLT_POISON`` as for the other VEC operations). Abort: the phases,
walks, FIFOs, counters and the datapath's valid bits clear in the first
cycle; a row-path request already held stays until accepted and the row
results still due are counted and dropped; ``eng_active`` stays high for
them and for the readers' delay lines, so ``quiesced`` waits. The VECTOR
``progress`` pulses with each vector admitted to the datapath and each item
entering the pipeline, so a long ATT_P2 or ATT_IMP keeps the watchdog fed.

DELTA and STREAM (ATT_IMP with MANY: the attention sequencer's IMP(j) and
TS). ``vr`` is ``min(INIT_FROM, COLS)`` (DELTA) or ``min(VALID, COLS)``
(STREAM), the positions whose words are read, and ``vup`` is ``vr``
rounded up to a multiple of ``VEC_LANES``.

* DELTA with a row taking part: walks, datapath, spacing and row order are
  ATT_IMP's. The B reader walks the delta buffer instead of a keep list:
  per group of 8 vectors of positions one walk of the FP32 words at ``w15
  + 4t`` below ``vr``, ahead of the sums as far as its buffers go. A vector
  of the group's first row taking part that starts below ``vr`` is
  admitted only with its delta vector (lanes past ``vr`` ``+0``), which
  enters a FIFO of 8 vectors in ``nh_vec_att_lane`` with it; where that
  row's partial is ``+0`` the item takes its delta vector instead, so the
  first add is ``fl(fl(e * r) + delta)`` and the later rows add as
  before. The sums of a group's last row
  are items (one per vector, reserved at admission as ATT_P2's), stored as
  raw FP32 words at ``w15 + 4t``; an odd count of positions is stored with
  ``+0`` in the next lane, so every word is whole. No token beat is sent.
  A group's delta words are read before any of its sums is written, and
  groups are whole words apart, so a read never meets a write of the same
  command.
* DELTA with no row taking part, and STREAM, take the *copy form*: each
  position's result is its word, no vector enters the lanes. Row 0's A
  walks (DELTA: at ``w15`` instead of A) read the ``vr`` positions in
  groups of 8 vectors; each vector (lanes past ``vr`` ``+0``) is taken
  past the lanes, DELTA's as an item written back unchanged (whole
  words as above), STREAM's into the token unit's result FIFO as a sum
  vector would be (against the same room count). Then the positions from
  ``vup`` to COLS get ``+0``: DELTA's as items from the zero generator of
  ATT_P2 with MANY (4-byte elements, after the walks), STREAM's as ``+0``
  vectors of ``nh_vec_att_imp`` once every read vector is in its FIFO, so
  the beats stay in position order; the keep list (ATT_KLIST) pairs them
  as for any ATT_IMP. STREAM reads no state, asks for no recip and no
  function-table working set, and does not use ROW_MASK (the sequencer's
  TS leaves it zero).
* Rates: DELTA adds ``NB32`` read beats per vector of the first row and
  ``NB32`` write beats per vector of the last row (both on the VEC lanes),
  so a group of ``N`` rows takes about ``(N + 2) NB32`` beats per vector
  of positions instead of ``N NB32`` (the first row reads two vectors per
  vector of positions; the FIFO of 8 start vectors holds them from
  admission to the partial read 37 cycles after the item's entry;
  computed from the structure, not measured). STREAM moves one
  vector per ``max(NB32, VEC_LANES / 2)`` cycles (its reads, or its token
  beats, two positions per beat).
* Poison and abort: a poisoned delta-buffer word (B reader) or copied word
  (A reader) stops the walks as any operand word does (rule above), and the
  command completes with POISON and one ``NH_FLT_POISON`` event naming the
  word, also when the abort comes first (section "Fault events"); the
  FIFO of start vectors clears with the lane items at an abort.

Ports (``nh_vector``): ``att_flag_valid`` (a flop, one pulse per ATT_FLAG,
before its completion), ``att_flag`` (``MAX_HEADS`` bits, row ``r`` in bit
``r``), ``ftab_loaded`` (the loaded bits of ``nh_vec_ftab``, flops), and the
token stream ``imp_tok_valid``, ``imp_tok_ready``, ``imp_tok_pair``
(``clog2(MAX_TOKENS / 2)`` bits), ``imp_tok_mask``, ``imp_tok_data``
(:doc:`../interfaces`, "Importance update streams"); ``nh_npu_top`` wires
the first three to ``nh_attn`` and the stream to the SELECT engine.
Checker ``nh_vec_att_chk`` (``nh_vec_att_binds``): token beats held until
accepted and never empty, one ATT_FLAG pulse per ATT_FLAG before its
completion item, items held until taken, an A reader started only when its
previous walk was read out, the chunk and item credits within their FIFOs,
the ATT_IMP spacing of a partial index at the lanes' entry, the completion
item last, no token beat with DELTA and its start-vector FIFO never read
empty, no lane item during a copy-form command and no function or recip
request during STREAM, nothing admitted and no item but the completion
after a poisoned state word, ATT_P1's wait buffer and ``-m'`` FIFO never
pushed full and a second entry offered only with its ``x`` and ``-m'``,
no first entry 30 cycles after a second entry; the readers' and formers' own checkers are bound to the new
instances too.

Rates (cycles from the VEC's issue to its completion). ATT_P1 takes three
lane cycles per vector, ATT_P2 four and ATT_IMP three (the operation
classes table and its rates table); an entry's results come 46 (ATT_IMP),
57 + 10 (ATT_P2's store) and, for ATT_P1, 38 cycles after its second entry
(``e``; ``cs`` 13 and 25 cycles later in the smallcell and the
macrocell), the second entry at the earliest the cycle after ``m'``, which
forms 34 cycles after the first in the macrocell. An INT32 vector
is ``NB32`` beats (4 in the macrocell, 2 in the smallcell), so A is read at
one vector per ``NB32`` cycles at best, and the lanes bound the rate in the
smallcell; ATT_P2's u8 items take one slot and one write each. ATT_P1's
update of ``l`` takes 7 cycles a chunk on each of its three chains (5
where the rescale factor is 1.0, the chunks whose maximum does not raise
the row's ``m``), so with three or more rows taking part it keeps up with
about 2.3 cycles a vector, with two 3.5, and a command of one row taking
part is bound by it at 5 to 7 cycles a vector. The
figures below up to the next paragraph are of the design with one update
at a time (8 cycles a chunk). Measured in
the smallcell only, with the cases of the VEC rate test run outside the
suite on the smallcell build (32 vectors each, issue to completion, this
design against the one before it on its own build): ATT_P1 with ATT_INIT
388 cycles (330 before), ATT_P2 241 (185), ATT_IMP 214 (178): the loops'
latency (57 to 76 cycles from an entry) and, in the smallcell, ATT_P1's
four lane cycles against two read beats; every other class of the test
took the same cycles as before. Macrocell (``test_vec_rate``, 128 vectors
each, 16 rows of 256 positions): ATT_P1 with ATT_INIT 1,186 cycles (1,133
before, bound 671: its update of ``l``), ATT_P2 890 and ATT_IMP 888 (bound
959 each), every other class the figure it had before.

What was run on the attention operations on the lanes: Verilator ``-Wall``,
slang and the format check on the smallcell; in the suite (smallcell, every
checker bound, the new properties included) the selection of the names
vec, attn, softmax, layernorm, imp, cascade, prefill and decode, 46 tests,
passes: the 36 top-level tests named ``test_vec``, ``test_attn``,
``test_imp``, ``test_matmul_imp_head`` and ``test_vector_during_drain``,
among them ``test_vec_att_ops``, ``test_vec_att_delta`` (DELTA and
STREAM), ``test_vec_att_errors``, ``test_vec_att_poison``,
``test_vec_att_state_poison``, ``test_vec_att_abort``,
``test_vec_fp_drain_mix`` (every class beside a streaming floating-point
drain) and the ATTN tests with MANY, CAUSAL, NIBBLE, importance, abort and
refetch, and the ten of the attention sequencer's unit bench (``attn/``).
``make syn-block-vec_att`` (smallcell parameters, 10% port delay, 2,500
ps, before placement): 107,516 cells, 14,500 um2, worst slack +1,065.9 ps
(169,613 cells, 22,500 um2, +495.0 ps before, in one series of runs on the
shared machine); ``make syn-block-vec_att_lane``: 29,300 cells, 3,950 um2,
+1,017.4 ps; ``FLATTEN=0 make syn-block-vector`` (the whole unit,
smallcell parameters, 40% port delay): 443,666 cells, 2 macros, 60,200
um2 (536,998 cells and 71,800 um2 before, in the same series), worst slack
-731.0 ps, input to register from ``abort_req`` through the attention
walk's start and the store's operand read port into ``nh_vec_att_rows``'s
row counter (-518.6 ps before, on the same path into a reader's register;
this change leaves the walk, the readers, the rows and the store as they
were, and the path was not worked on), register to register +31.4 ps
(+198.3 before: the reduction unit's input select, now also by
``k_att_p1``). Macrocell, the top level built under the machine's lock:
``test_vec_rate`` (a listed known failure) fails only on the bounds of the
classes listed with it, its memory images and token table matching the
model; ``test_attn_many_random`` and ``test_attn_cascade_job`` pass;
``test_attn_prefill_util`` (a listed known failure) fails only on its
utilization, 0.330 with CAUSAL clear (49,720 cycles; 0.322 and 50,956
before). Not run: the rest of the suite, the macrocell lint and the
macrocell blocks.

What was run on the split of ``nh_vec_att`` into ``nh_vec_att_ctl``,
``nh_vec_att_adm`` and ``nh_vec_att_out`` (no change of behaviour
intended): every output of ``nh_vec_att`` was recorded in each cycle (a
recorder bound to the module for this comparison only) in the smallcell
tests ``test_vec_att_delta``, ``test_vec_att_state_poison``,
``test_attn_many_random``, ``test_attn_cascade_job``,
``test_attn_decode_random``, ``test_vec_att_abort``,
``test_vec_abort_classes``, ``test_vec_att_poison`` and
``test_vec_att_ops``, on the design before the split and after it, and the
two records were compared cycle by cycle: the control outputs (``k_att*``,
``eng_active``, ``vec_progress``, ``ord_valid``, ``rsp_due``, ``it_valid``,
``ws_req``, ``xm_en``, ``xa_en``, ``row_valid``, ``att_flag_valid``,
``imp_tok_valid``, ``acc_v``) from the second cycle of the reset on, and
each data output in the cycles its valid is high (``ord_addr`` with
``ord_valid``, the ``it_*`` fields with ``it_valid``, ``ws_regions`` with
``ws_req``, the multiplier's and adder's operands with their first enable,
``row_fn`` and ``row_x`` with ``row_valid``, ``att_flag`` with its pulse,
the token fields with ``imp_tok_valid``, ``pois_info`` with a POISON
completion item). They are equal in every such cycle but two kinds, both
values of registers never written in the command, whose random initial
values (the simulator's X randomization) differ
between the two builds: ``it_s`` on ATT_P1's lane items (``recip(l)`` of
the item's row, which ATT_P1 neither computes nor uses) and ``row_x`` of
the recip requests of rows outside ROW_MASK (``l`` of a row whose state
word is not read; its result is not used). In the suite (smallcell, every
checker bound, the checker's signals taken from the new modules) the
selection of the names vec, attn, softmax, layernorm, imp, cascade,
prefill and decode, 47 tests, passes. Verilator ``-Wall``, slang and the
format check pass on the smallcell. ``make syn-block-vec_att``: 107,877
cells, 14,500 um2, worst slack +1,025.7 ps (107,516 cells, +1,065.9 ps
before, in the same series of runs). ``FLATTEN=0 make syn-block-vector``:
441,354 cells, 59,900 um2 (443,666 and 60,200 before), worst slack
-683.2 ps (-731.0 before), input to register on the path of the run
before: ``abort_req`` through the attention walk's start (its
``!abort_req`` term), an A reader's start-cycle request
(``nh_vec_src``: the start, gated with ``abort_req`` again, selects the
start values of every walk field, about 600 ps of buffering of that
select), its ``srd_valid`` and ``ord_valid``, the store's ``ord_take``
(``nh_vec_store``, about 300 ps), back into a reader's registers
(``u_att/u_adm/u_rd/g_walk[0].u_src``; the state-read row counter
``u_rows/r_reg``, the endpoint before, is on the same path). The same path
also ends in the stream engine's readers (their ``ord_take`` is the
store's, masked with ``k_att``). Register to register +198.0 ps (from the
DELTA field register into the same reader). The path was not changed:
without the walk's ``!abort_req`` term (the readers gate their start with
``abort_req`` themselves, and every register of the walk that the start
sets is cleared by the abort in the same cycle) and with the state-read
row counter ``RW + 1`` bits wide, the same run on an unsaved copy gave
-399.7 ps on the rest of the path, which lies in ``nh_vec_src`` and
``nh_vec_store``; that copy was not simulated.

What was run on the splits of ``nh_vec_eng`` (``nh_vec_eng_kfld``,
``nh_vec_eng_rred``), ``nh_vec_att`` (``nh_vec_att_dp``) and ``nh_vec_seq``
(``nh_vec_vops``), which move registers, logic and instances into modules
of their own with no change of behaviour intended: Verilator ``-Wall``,
slang and the format check pass on the smallcell; ``run_mutants.py
check``: every mutant in use still applies (none is in the moved lines).
In the suite (smallcell, every checker bound, the checkers' signals taken
from the new instances) the selection of the names vec, attn, softmax,
layernorm, drain and fp8_out, 64 tests (55 simulations and nine model
suites), passes on the design before the splits and after them, and each
simulation ends at the same simulated time with the same cycle figures in
its log (198 log lines that name a cycle count, compared line by line).
This compares end times and logged figures, not every output in every
cycle. ``make syn-block-vec_eng`` (smallcell parameters, flattened):
73,401 cells, 9,450 um2, worst slack +685.7 ps (in2reg) after the splits;
73,264 cells, 9,440 um2, +676.5 ps on the design before them, in the same
series of runs on a loaded machine. ``make syn-block-vec_att``: 115,132
cells, 16,600 um2, worst slack +223.3 ps (in2reg) after the splits; not
run on the design before them, so not compared. Not run: the rest of the
suite, the macrocell lint and tests, the formal checks, the other blocks'
synthesis.

What was run on ATT_P1's three lane cycles (``nh_vec_att_p1w``, the pass
codes 6 and 2 of ``nh_vec_mpass``) and its update of ``l`` on three chains
(``nh_vec_att_scl``, 32 chunk credits), together with LAYERNORM's AM
entries ("Row operations"): Verilator ``-Wall``, slang and the format
check on the smallcell pass; in the suite (smallcell, every checker bound,
with the new properties ``a_scl_push`` and ``a_p1_gap``) the selection of
the names vec, attn, softmax and layernorm, 49 tests (the top-level tests
named ``test_vec``, ``test_attn`` and ``test_vector_during_drain``, the
attention sequencer's unit bench ``attn/`` and the model suites of those
names), passes; ``run_mutants.py check``: every mutant in use still
applies. A scratch copy of ``test_vec_rate`` with its configuration set to
the smallcell (outside the suite; the same cases with the smallcell's
lanes, every memory image and the token table against the model, which
matched in both runs; its bounds are the macrocell test's formulas and
are not the specification's figures for the smallcell), on the design
before these changes and after them, each on its own smallcell build:
ATT_P1 with ATT_INIT (4 rows of 8 chunks) 388 cycles before, 259 with the
three lane cycles and the chains, 245 with the updates that skip the
multiply as well; LAYERNORM (16 rows of four vectors) 1,522 and 1,270;
every other class the same cycles in all three (CVT 235, ADD 263, MUL 260,
AFFINE 235, EXP 304, RECIP 293, RSQRT 361, SILU 608, GELU 938, SOFTMAX
1,518, transposed CVT 609, ATT_P2 241, ATT_IMP 214). The suite selection
above was run on the design with the chains before the skipped multiply
and again on the final design: 49 tests, every one passes both times.
``make syn-block-vec_att`` (smallcell parameters, 10% port delay, 2,500
ps, before placement, on the shared machine the same evening): 123,636
cells, 17,700 um2, worst slack +230.6 ps (input to register: ``abort_req``
through the record FIFO's push, which waits for the adder, into an entry's
clock-gate enable of ``nh_vec_att_scl``'s FIFO of records; register to
register +292.9 ps), against 107,877 cells, 14,500 um2 and +1,025.7 ps on
the design before these changes (124,090 cells, 17,800 um2, +483.9 ps
before the skipped multiply): the 32 chunk credits' FIFOs, the three
chains and the second entries' buffer, in the smallcell flops.
``make syn-block-vec_eng`` (the LAYERNORM entries): 73,819 cells, 9,540
um2, +594.8 ps (74,095, 9,570 um2 and +596.9 ps before).
Macrocell, the top level built under the machine's lock from the design
with the three lane cycles, the chains and the LAYERNORM entries but
before the skipped multiply: ``test_vec_rate`` (a listed known failure)
fails only on the bounds of the classes listed with it, every memory image
and the token table matching the model: ATT_P1 with ATT_INIT 852 cycles
(1,186 before, bound 671), LAYERNORM 1,626 (1,891, bound 1,013), every
other class the figure it had (EXP 333, RECIP 519, RSQRT 587, SILU 597,
GELU 927, SOFTMAX 1,729, ATT_P2 890, ATT_IMP 888; CVT 260, ADD 402, MUL
516, AFFINE 260, transposed CVT 265 within their bounds);
``test_attn_prefill_util`` (a listed known failure) fails only on its
utilization, 0.341 with CAUSAL clear (48,052 cycles; 0.330 and 49,720
before); ``test_attn_prefill_target`` passes (causal, Q_POS0 64: 24,562
cycles, 0.511 of the causal-off command's 48,052, limit 0.6; Q_POS0 0:
15,092, 0.314) and ``test_attn_target`` passes (dense 222,068 cycles, with
the keep list of 1,024 113,507, 0.511 of dense, limit 0.6; 222,173 and
113,597 before). ATT_P1 takes about 5.4 cycles a vector once the bound's latency
allowance is taken off, against its four read beats and three lane
cycles; that excess was not analysed. The design with the skipped
multiply is this one: its macrocell figures are those given after the
table of bounds above ("Measured on this design").

Known weaknesses: ATT_P1's second entries hold a chunk's ``x`` for about
35 cycles in a buffer of 16 vectors (a RAM of ``16 * (VEC_LANES * 32 +
CW)`` bits, flops in the smallcell, and a head register of a vector);
``nh_vec_att_lane``'s FIFO of ``-m'`` of the earlier design is kept and
read as each second entry is taken (so ``a_p1_mq`` still checks it),
beside ``nh_vec_att_p1w``'s own FIFO of the same values, and its spacing
of first entries 68 cycles apart (``li_blk``) still holds though the two
results it kept apart no longer meet; a first entry's pass through the
function unit (its result dropped) costs the unit's power but no lane
cycle; the chunks of a row are updated on one chain, 5 to 7 cycles a
chunk, so the last row of a command ends that many cycles a chunk after its
first sum, past its reads when its chunks come faster (the recurrence of
``l`` is serial); ``max(m, cm)`` is a
compare of ``nh_vec_att_lane``, not of ``nh_vec_rowp``; ATT_P1 updates ``l`` on three chains of 7 cycles a chunk, so a
command of one row taking part (the refetch rows' R1) runs at 5 to 7
cycles a vector, and a row of more chunks than its chain's queue and the chunk
credit hold lets the next row's chain overlap it only at its end; an
ATT_IMP partial index enters the lanes 11 cycles after the previous row's
at the earliest, so the rows of a group of fewer than 11 vectors may wait;
the reduction unit takes ATT_P1's rows without its output reservation
(``in_free``: every result is taken as it comes, asserted). ATT_IMP over
ROWS rows none of which takes part sends one ``+0`` update per position
(per kept token with ATT_KLIST), in position order: ``nh_vec_att_imp``
pushes one vector of ``+0`` per ``VEC_LANES`` positions into the result
FIFO (against its room count, as the admitted sums), and the token unit
pairs them with the keep list as it does the sums.
