Vector unit (drain post-processing)
===================================

``nh_vector`` (``rtl/vector``) turns the accumulator's drained INT32 tiles into
the stored outputs of ARRAY commands (MATMUL, CONV, DWCONV): bias, fixed-point
requantization with rounding and saturation, clip, INT8 or INT32 output, and the
row-major store into the scratchpad. It completes ARRAY commands, and it owns
the VECTOR engine issue port. The numerics are those of the "Numerics" section
of :doc:`../descriptors`; the ports are those of :doc:`../interfaces` (engine
issue ports, scratchpad client ports, fault event ports, "Compute path").

Limitation of this release: the standalone vector operations (opcodes VEC and
FTAB_LOAD: FP32 and BF16 arithmetic, table-interpolated exp, GELU, SiLU,
softmax and layer-norm reductions, transposed stores, function table) are not
built. The VECTOR issue port, its arbitration into the pipeline and its
completion path are built: every VECTOR command passes the pipeline as a token
and completes with ``NH_ST_NO_ENGINE`` and an ``NH_FLT_DESC`` fault event.
BF16 output (``NH_OUT_BF16``) is not built either; the operand sequencer
rejects it as a descriptor error.

Modules
-------

================ ==============================================================
Module           Function
================ ==============================================================
nh_vector        top: VECTOR port, pipeline sources and credits, tile walk
                 (row addresses), metadata pipeline, fault port, busy, quiesce
nh_vec_param     tile information intake, two parameter buffers, parameter
                 record reads and their response tracking
nh_vec_lane      one lane's datapath, stages 1 to 6 (``VEC_LANES`` instances)
nh_vec_store     output slots, store packing and byte masks, VEC scratchpad
                 request registers, slot credits, ARRAY completion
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

Derived values:

============================= ========= ========= ===============================
Value                         macrocell smallcell Meaning
============================= ========= ========= ===============================
RPV                           2         1         output rows per drain vector
vectors per tile              16        4         ``ARRAY_ROWS / RPV``
L (``VEC_SP_LANES``)          4         1         scratchpad lanes, one word each
beat                          4 words   1 word    ``L`` words, one per lane
INT8 vector                   1 beat    1 beat    ``VEC_LANES`` bytes
NB32 (INT32 vector)           4 beats   2 beats   ``4 * VEC_LANES`` bytes
SLOTS                         16        16        output slots of one beat each
parameter words per tile      32        8         two per column
============================= ========= ========= ===============================

Ports
-----

* Clock and reset: ``clk``, ``rst`` (synchronous, active high).
* VECTOR engine issue port: ``cmd_valid``, ``cmd_ready``, ``cmd_desc``,
  ``cmd_tag``, ``cpl_valid``, ``cpl_status``, ``busy``, ``progress``,
  ``abort_req``, ``quiesced``. Of the descriptor only the opcode and the job id
  are used; ``cmd_tag`` only goes into the fault detail (completions are in
  order).
* ARRAY completion and status: ``array_cpl_valid``, ``array_cpl_status``,
  ``array_busy``, ``array_progress`` (the last two are ORed with the operand
  sequencer's ARRAY ``busy`` and ``progress`` at the top level).
* Tile information: ``ti_valid``, ``ti_ready`` and the ``ti_*`` fields.
* Drain: ``dr_valid``, ``dr_ready``, ``dr_data``, ``dr_row0``, ``dr_last``.
* Scratchpad client ``vec``: ``vec_req_*`` and ``vec_rsp_*`` with ``L`` lanes.
* Fault event port: ``flt_valid``, ``flt_src``, ``flt_job``, ``flt_info``.

Every output is driven from a flop, except ``vec_req_valid``: it is the lane's
request register valid ANDed with ``abort_req``, so that no request is
presented in the cycle abort rises.

Dataflow
--------

::

   ti_* --> nh_vec_param: buffer 0 | buffer 1 --(bias, mult, shift per column)--+
              |   ^ record words                                                 |
              v   | (vec_rsp)                                                    v
   cmd_* --> hold --+                                              stage 1 .. stage 5
                    +--> source select --> metadata pipeline ----> lanes 0..VEC_LANES-1
   dr_* ----------- ^     (drain first)                                 | stage 6
                    |                                                   v
                credits <-- slot_free -- nh_vec_store: 16 slots --> lane request
                                           | completion             registers --> vec_req_*
                                           v                  (parameter reads first)
                                  array_cpl_valid/status

Tile information and parameter prefetch
---------------------------------------

``nh_vec_param`` has two buffers, each in one of four states: EMPTY, WAIT
(entry accepted), LOAD (record words being read) and READY (loaded; presented
to the pipeline when it is the oldest). An
entry is accepted only into an EMPTY buffer (``ti_ready`` is a flop computed
from the next state), so the next tile's parameters load while the current
tile drains. Three pointers walk the buffers in order: fill (accept), load and
use (presented to the pipeline). An entry with ``ti_desc_err`` goes from WAIT to
READY without a load. Each buffer holds the tile's fields and, per column, the
bias, the multiplier and the shift (bits 4:0 of byte 8). The B zero point
(byte 9) is read but not kept: it is the operand sequencer's.

Record reads: the tile needs ``2 * ti_cols`` words at ``ti_p_addr + 8w``
(``w`` = 0, 1, ...; record ``n`` is words ``2n`` and ``2n + 1``). Lane ``j``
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
empty delay line; the buffer is READY two cycles after the last response. With no
back-pressure a full tile is ready 17 cycles after its entry is accepted, in
both configurations.

Poison: a response with ``vec_rsp_poison`` marks the tile; when its load
completes, one ``NH_FLT_POISON`` event is raised with the tile's job id and, as
``flt_info``, the scratchpad byte address of the first poisoned word (the
lowest lane in a cycle). A poisoned tile (``ti_poison`` or a poisoned record)
still drains through the pipeline but writes nothing, and its command completes
with ``NH_ST_POISON``.

Pipeline
--------

Items enter stage 1 in the cycle they are accepted and leave stage 6 five
cycles later; no stage ever stalls. Each item carries its configuration and
store information in a metadata pipeline aligned with the lane registers:
output format, signedness, zero point, clip enable and bounds, the row
addresses and row enables of its rows, ``ti_cols``, the completion flag and
status, and (for VECTOR tokens) job id and opcode. The lane of index ``l``
processes row ``r0 + l / ARRAY_COLS`` and column ``l mod ARRAY_COLS`` (a
wiring constant per lane), with that column's parameters.

==== ======================================== ======================================
Stg  Operation (per lane)                     Register and width
==== ======================================== ======================================
1    ``v = acc + bias`` (INT32 wrap) when     ``v`` 32, multiplier 32 (forced to 1
     BIAS_EN, else ``v = acc``                for INT32 output), shift 5
2    four 16 x 16 partial products of ``v``   ``ll`` 32 unsigned, ``lh`` and ``hl``
     and the multiplier (low halves           33 signed, ``hh`` 32 signed, shift
     unsigned, high halves signed)
3    ``mid = lh + hl``; the outer products    ``mid`` 34, ``{hh, ll}`` 64, shift
     do not overlap and are concatenated
4    ``p = {hh, ll} + (mid << 16)``, the      ``p`` 64, shift
     exact 64-bit product
5    ``u = floor(p / 2^(30 + shift))``        11-bit clamped ``u``, or ``p[31:0]``
     (arithmetic shift of ``p[63:30]``),      for INT32 output
     clamped to [-1024, 1023]
6    ``q = (u + 1) >> 1``, then               combinational, captured by the
     ``r = q + OUT_ZP``, saturation to int8   output slot
     or uint8, clip
==== ======================================== ======================================

Exactness of stages 5 and 6: with ``s = 31 + shift``, the specified result is
``q = floor((p + 2^(s-1)) / 2^s)``. Since ``2^(s-1) = 2^(30+shift)``,
``q = floor((floor(p / 2^(30+shift)) + 1) / 2) = (u + 1) >> 1`` (nested floors
of a division by a power of two). ``|p| <= 2^62``, so ``p[63:30]`` holds
``floor(p / 2^30)`` exactly. If ``u`` lies outside [-1024, 1023] then ``q`` is
at least 512 or at most -512, so ``r`` is at least 384 or at most -257 for every
zero point (OUT_ZP is in [-128, 255]) and saturates; the clamped values 1023 and
-1024 give ``q`` = 512 and -512, which saturate the same way, so clamping ``u``
to 11 bits before the increment does not change the stored byte. Saturation is to [-128, 127] (OUT_SIGNED) or [0, 255];
then, when CLIP_EN, ``r = min(max(r, CLIP_LO), CLIP_HI)`` in that order with
the bounds in the output's signedness. The stored INT8 value is the low byte.

INT32 output uses the same registers: the multiplier is forced to 1 in stage 1,
so stage 4 holds ``v`` sign-extended, and stage 5 passes ``p[31:0]``.

Timing split: one multiplier per stage (stage 2), one wide adder per stage
(stage 1: 32 bits, stage 3: 34 bits, stage 4: 48 bits, stage 5: a 34-bit
shifter and a range check, stage 6: two 12-bit adders and 12-bit compares).

Sources and credits
-------------------

Three sources feed stage 1, at most one per cycle:

1. the drain, accepted when ``dr_valid`` and ``dr_ready``;
2. an ARRAY token, when the presented tile is a ``ti_desc_err`` entry and a
   slot credit is free (it carries the command's completion with
   ``NH_ST_DESC_ERR`` and writes nothing);
3. a VECTOR token, when a VECTOR command is held and neither of the others
   enters in this cycle.

The output slots are the only buffer after the pipeline, so an item enters
only against slot credits: an INT8 vector costs one slot, an INT32 vector
``NB32`` slots, an ARRAY token one slot, a VECTOR token none (it leaves at stage
6). ``credit`` counts the free slots minus those reserved by items in the
pipeline; it is decremented at entry and incremented by ``slot_free``.
``dr_ready`` is a flop computed from next-cycle state: the tile presented next
cycle is READY and is not a descriptor-error entry, and next cycle's credit
covers its vector. The credit loop is 9 cycles (entry at ``t``, slot written at
the end of ``t + 5``, request at ``t + 7`` with no conflict, slot freed at ``t + 8``,
``dr_ready`` at ``t + 9``); 16 slots keep the INT8 drain at one vector per
cycle with room for bank conflicts, and INT32 at the lanes' rate.

Tile walk: a row counter steps by ``RPV`` per accepted vector; the vector's
first row address is the word of ``ti_c_addr`` for the first vector and then walks by
``RPV * ti_c_stride`` (a shift); row ``k`` of the vector is at the first row
address plus ``k * ti_c_stride`` (``k < RPV``, a constant). Row ``r`` is
enabled when ``r < ti_rows`` and the tile is not poisoned. The tile ends after
``ARRAY_ROWS / RPV`` vectors; the bound checker compares ``dr_row0`` and
``dr_last`` with this count.

Store packing and masks
-----------------------

Stage 6 writes each item into consecutive slots of one beat (``L`` words).
An INT8 vector is one beat: byte ``b`` is lane ``b``'s result (bytes past
``VEC_LANES`` are zero in smallcell). An INT32 vector is ``NB32`` beats; beat
``i`` holds lanes ``2L*i`` to ``2L*i + 2L - 1``, four bytes each, little
endian. In both cases the beats are the vector's rows packed row-major, so
word ``j`` of beat ``i`` is word ``w = i*L + j`` of the vector, which is word
``w mod WPR`` of row ``w / WPR`` (``WPR`` = words per row: ``ARRAY_COLS / 8``
rounded up for INT8, ``ARRAY_COLS / 2`` for INT32). These are constants per
lane and beat.

Each scratchpad lane ``j`` always writes word ``j`` of a beat and walks the
slots with its own pointer, independently of the other lanes: a lane held by a
bank conflict delays only itself, by up to the slot depth. For the word it
forms:

* address: row address (word units) of its row plus the word-in-row index;
* byte offset: ``ti_c_addr`` is the tile's first column, ``C + n0`` (INT8) or
  ``C + 4*n0`` (INT32), so it is word aligned except for INT8 tiles of 4
  columns (``ARRAY_COLS = 4``, smallcell), which may start at byte 4 of a word;
  such a row's 4 bytes and mask move to bytes 4..7 of the word (a 2:1
  multiplexer that is removed when ``ARRAY_COLS`` is a multiple of 8);
* byte mask: byte ``m`` covers column ``8*cw + m`` (INT8) or ``2*cw + m/4``
  (INT32), ``cw`` the word-in-row index, and is enabled when that column is
  below ``ti_cols`` and the row is enabled;
* a word with no enabled byte is not requested (the lane moves on in one
  cycle); a word with all eight bytes enabled is a full write; any other mask
  is a partial write, which the scratchpad performs as a read-modify-write.
  Full words are written wherever the columns allow: only the last word of a
  row with ``ti_cols`` not a multiple of 8 (INT8) or of 2 (INT32) is partial,
  and in smallcell an INT8 row (4 bytes) is always partial.

The lane's request register is loaded when it is empty or granted: with a
parameter read if one is pending, else with the word at its slot pointer. A
request stays stable until granted. Macrocell INT8 output is one word per lane
per vector (two 16-byte rows = 4 words per cycle); INT32 is 4 words per lane per
vector, so the drain is held by credits to one vector per 4 cycles.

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
With no back-pressure, the completion follows the acceptance of the command's
last drain vector by 9 cycles for INT8; for a full INT32 tile it follows by 16
cycles (macrocell) or 13 (smallcell), the lanes' backlog of the tile's earlier
words.

VECTOR commands
---------------

One command is held at a time (``cmd_ready`` is a flop, low while one is held)
and enters the pipeline as a token in a cycle without drain or ARRAY token. At
stage 6 it completes: ``cpl_valid`` with ``cpl_status = NH_ST_NO_ENGINE`` six
cycles after entry, and a fault event ``NH_FLT_DESC`` with the descriptor's job
id, the opcode in ``flt_info[7:0]`` and the queue slot (``cmd_tag``) in
``flt_info[11:8]`` (the engine does not receive the descriptor's address).
``busy`` is high while a VECTOR command is held or in the pipeline;
``progress`` pulses with each completion.

Fault events
------------

Two sources share the port: parameter poison (at most one event per tile
load, and loads are at least ``NH_SPAD_RD_LAT`` cycles apart) and VECTOR tokens
(at least two cycles apart). Poison goes first; a VECTOR event that meets one
is held for one cycle, and by the rates above the holding register never holds
two events (asserted by the checker).

Abort, busy and quiesce
-----------------------

While ``abort_req`` is high every buffer, the pipeline, the slots, the request
registers, the held VECTOR command and the credits return to their reset state
in the first cycle, no request is presented (``vec_req_valid`` is gated in the
cycle abort rises, so no write is granted after it), and no completion or
fault event is produced; ``ti_ready``, ``dr_ready`` and ``cmd_ready`` are low
from the next cycle (a handshake in the first cycle is dropped). The parameter
read delay lines are not cleared: responses still due are ignored, and
``quiesced`` (a flop) rises once they are empty, at most ``NH_SPAD_RD_LAT + 1``
cycles after abort; it falls the cycle after ``abort_req`` falls.
``array_busy`` is high while a buffer, a pipeline stage or a slot holds ARRAY
work; ``array_progress`` pulses for each accepted drain vector and each granted
output write.

Latency and throughput
----------------------

======================================================= ==============================
Event (no back-pressure)                                Cycles
======================================================= ==============================
tile entry accepted to first drain vector accepted      17
(full tile)
drain vector accepted to output slot / first request    6 / 7
last write granted to ``array_cpl_valid``               2
last drain vector accepted to ``array_cpl_valid``       9 (INT8); 16 / 13 (full INT32
                                                        tile, macrocell / smallcell)
VECTOR command accepted to ``cpl_valid``                7 (6 from token entry)
abort to ``quiesced``                                   2 to ``NH_SPAD_RD_LAT + 1``
INT8 drain rate within a tile                           1 vector per cycle
INT32 drain rate (lanes' rate: 4 / 2 cycles per vector  64 vectors in 268 cycles /
in macrocell / smallcell, shared with the next tile's   16 vectors in 52 cycles
parameter reads), four full tiles
======================================================= ==============================

Rows 1 and 4 to 8 of this table, and the figures below, were measured in a
unit-level simulation of ``nh_vector`` with a scratchpad model granting every
request (abort to ``quiesced`` was observed between 2 and 5 cycles); rows 2 and
3 follow from the register stages. That simulation is not part of the
committed test suite.

Between tiles the parameter reads of the next tile share the lanes with the
output writes: a macrocell INT8 tile stores 64 words and reads 32 parameter
words on 4 lanes. Four back-to-back full INT8 tiles drained in 76 cycles (64
vectors) in macrocell and in 52 cycles (16 vectors) in smallcell, where the
single lane carries 8 parameter reads and 4 writes per tile; a single full
macrocell INT32 tile (16 vectors, 256 words) drained in 60 cycles.

Timing
------

One lane (``nh_vec_lane``) was synthesized with Yosys (``read_slang``,
``synth -flatten``, ``dfflibmap`` and ``abc -D 2500`` on the ASAP7 RVT
slow-corner NLDM libraries ``$FLOW_HOME/platforms/asap7/lib/NLDM/*RVT_SS*``,
with the platform's don't-use cells) and timed with OpenSTA at a 2500 ps clock,
ideal clock, 400 ps input delay, 500 ps output delay (the slot write multiplexer
and setup), 2 fF output load::

   yosys -p "read_slang -Irtl/include rtl/vector/nh_vec_lane.v --top nh_vec_lane; \
     synth -top nh_vec_lane -flatten; dfflibmap -liberty <SEQ_RVT_SS>; \
     abc -D 2500 -liberty <SIMPLE/AO/OA/INVBUF_RVT_SS>; write_verilog lane.v"
   sta: read_liberty ...; read_verilog lane.v; link_design nh_vec_lane;
     create_clock -period 2500 [get_ports clk]; report_checks; report_wns

Result: 7,971 cells, 406 flops; worst slack +177 ps (stage 6 to the output,
within the 500 ps output allowance), register to register +704 ps (stage 4,
the 48-bit product add).

``nh_vec_store`` and ``nh_vec_param`` were synthesized the same way with the
macrocell parameters and then passed through OpenROAD ``repair_design`` and
``repair_timing`` without placement (``initialize_floorplan``, the platform's
``setRC.tcl``, max fanout 24), because Yosys leaves the wide select nets
unbuffered (before repair an inverter on the parameter buffer select took
4.5 ns). Figures after repair, the lane included:

============== ======= ===== ================= =============== ======================
Module         Cells   Flops Worst slack       Register to     Worst path
                                               register
============== ======= ===== ================= =============== ======================
nh_vec_lane    7,971   406   +177 ps           +712 ps         stage 6 to the output
nh_vec_store   30,663  5,331 +8 ps             +134 ps         ``wr_int32`` to a slot
                                                               register (slot write
                                                               enable, fanout 557,
                                                               still unbuffered)
nh_vec_param   10,732  2,624 +42 ps            +520 ps         buffer state to
                                                               ``nxt_tile_ready``
============== ======= ===== ================= =============== ======================

With ``synth -booth`` (Booth-encoded multipliers) the lane maps to 6,858 cells
and 457 um2 instead of 621 um2, with worst slack +58 ps and register to
register +541 ps.

The whole unit in the smallcell configuration, synthesized and repaired the
same way, maps to 40,666 cells and 4,269 flops with worst slack +15 ps. Its
critical path is stage 1 in context: the parameter buffer select (``use_reg``,
fanout 344 and left unbuffered, 437 ps) through the bias multiplexer into the
32-bit bias adder, which ABC maps as a ripple-carry chain (1.4 ns).

These are gate-level figures with no wires. The paths with the least margin,
and the first to watch after placement, are that stage 1 path (in macrocell the
buffer select fans out to about 1,100 loads), the slot write enables and the
store's slot read multiplexers.
