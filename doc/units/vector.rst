Vector unit (drain post-processing)
===================================

``nh_vector`` (``rtl/vector``) turns the accumulator's drained INT32 tiles into
the stored outputs of ARRAY commands (MATMUL, CONV, DWCONV): bias, fixed-point
requantization with rounding and saturation, clip, INT8 or INT32 output, and the
row-major store into the scratchpad. It completes ARRAY commands, and it owns
the VECTOR engine issue port. The numerics are those of the "Numerics" section
of :doc:`../descriptors`; the ports are those of :doc:`../interfaces` (engine
issue ports, scratchpad client ports, fault event ports, "Compute path").

Not built in this release:

* the standalone vector operations (opcodes VEC and FTAB_LOAD): FP32 and BF16
  arithmetic, table-interpolated exp, GELU and SiLU, reciprocal and reciprocal
  square root, softmax and layer-norm reductions, format conversion to and
  from BF16 and FP32, transposed stores, and the function table RAM with its
  load command and its not-loaded fault (``NH_FLT_FTAB`` is never raised).
  The VECTOR issue port, the arbitration of its commands into the pipeline
  and their completion path are built: every VECTOR command passes the
  pipeline as a token and completes with ``NH_ST_NO_ENGINE`` and an
  ``NH_FLT_DESC`` fault event (see "VECTOR commands" below);
* BF16 output (``NH_OUT_BF16``): the operand sequencer rejects it as a
  descriptor error, so no such tile reaches the vector unit;
* the importance-table feed from the PV drain (head scores), which belongs to
  the attention path, not in this release.

Modules
-------

================ ==============================================================
Module           Function
================ ==============================================================
nh_vector        top: pipeline sources and credits, tile walk (row addresses),
                 metadata pipeline, lane instances, busy and quiesce
nh_vec_cmd       VECTOR engine issue port (held command, token delay line,
                 completion, busy) and the unit's fault event port
nh_vec_param     tile information intake, two parameter buffers, per-tile
                 output constants, parameter record reads and their response
                 tracking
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

Every output is driven from a flop, with two exceptions: ``vec_req_valid`` is
the lane's request register valid ANDed with the inverse of ``abort_req``, so
that no request is presented in the cycle abort rises, and ``cpl_status`` is
the constant ``NH_ST_NO_ENGINE``, the only VECTOR status of this release.

Dataflow
--------

::

   ti_* --> nh_vec_param: buffer 0 | buffer 1 --(bias, mult, shift per column,
              |   ^ record words                 output constants per tile)--+
              v   | (vec_rsp)                                                 v
   cmd_* --> nh_vec_cmd: hold --+                                  stage 1 .. stage 5
                                +--> source select --> metadata --> lanes 0..VEC_LANES-1
   dr_* -------------------- ^      (drain first)      pipeline          | stage 6
                             |                                           v
                credits <-- slot_free -- nh_vec_store: 16 slots --> lane request
                                           | completion             registers --> vec_req_*
                                           v                  (parameter reads first)
                                  array_cpl_valid/status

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

The shift is byte 8 of the record, used whole. The specification gives it
the range 0 to 31; a larger byte gives the formula's result with that shift
(the reference model evaluates the same formula), and since a shift of 34 or
more leaves only the product's sign, the byte is stored as 63 when it is 64
or more (6 bits per column).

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
empty delay line; the buffer is READY two cycles after the last response.

Poison: a response with ``vec_rsp_poison`` marks the tile; when its load
completes, one ``NH_FLT_POISON`` event is raised with the tile's job id and, as
``flt_info``, the scratchpad byte address of the first poisoned word (the
lowest lane in a cycle). A poisoned tile (``ti_poison`` or a poisoned record)
still drains through the pipeline but writes nothing, and its command completes
with ``NH_ST_POISON``; tiles of the same command stored before the poisoned
one stay written. The job then aborts (``POISON`` has severity abort by
default).

Output constants: at accept, the tile's zero point ``ZP``, signedness and clip
fields become the constants of stage 6, in 10-bit two's complement in the
output's signedness: the effective bounds ``LO`` and ``HI`` (CLIP_LO and
CLIP_HI when CLIP_EN, else the saturation range [-128, 127] or [0, 255]),
the upper threshold ``2 * (HI - ZP) + 1`` and the lower threshold
``2 * (LO - ZP) - 1``, formed as a difference with a 1 appended. When ``LO``
is above ``HI`` the upper threshold is -1024, so every value yields ``HI``.

Pipeline
--------

Items enter stage 1 in the cycle they are accepted and leave stage 6 five
cycles later; no stage ever stalls. Each item carries its configuration and
store information in a metadata pipeline aligned with the lane registers:
output format, the output constants, the row addresses and row enables of its
rows, ``ti_cols``, the completion flag and status. The lane of index ``l``
processes row ``r0 + l / ARRAY_COLS`` and column ``l mod ARRAY_COLS`` (a
wiring constant per lane), with that column's parameters.

==== ======================================== ======================================
Stg  Operation (per lane)                     Register and width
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
6    output byte ``((u >> 1) + ZP + u[0])``   combinational, captured by the
     (an 8-bit add with carry in), ``HI``     output slot
     when ``u`` is at or above the upper
     threshold, ``LO`` when below the lower
==== ======================================== ======================================

Exactness of stages 5 and 6: with ``s = 31 + shift``, the specified result is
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
``u < 2 * (LO - ZP) - 1``, so stage 6 compares ``u`` with the two thresholds
in parallel with the add. Between the thresholds ``r`` lies in [LO, HI] and
its low byte is the sum above. The stored INT8 value is that byte.

INT32 output uses the same registers: the multiplier is forced to 1 in stage 1,
so stage 4 holds ``v`` sign-extended, and stage 5 passes ``p[31:0]``; stage 6
passes it whole.

Timing split: one multiplier or one wide adder per stage. Stage 1 holds the
32-bit bias add, stage 2 the four 16 x 16 partial products side by side,
stage 3 the 34-bit middle sum, stage 4 the 48-bit add of the product, stage 5
a 34-bit arithmetic shifter with a range check and the clamp, and stage 6 an
8-bit add beside two 11-bit compares and a 3-to-1 byte multiplexer (see
"Timing").

Sources and credits
-------------------

Three sources feed stage 1, at most one per cycle:

1. the drain, accepted when ``dr_valid`` and ``dr_ready``;
2. an ARRAY token, when the presented tile is a ``ti_desc_err`` entry and a
   slot credit is free (it carries the command's completion with
   ``NH_ST_DESC_ERR`` and writes nothing);
3. a VECTOR token, when ``nh_vec_cmd`` holds a command and neither of the
   others enters in this cycle.

The output slots are the only buffer after the pipeline, so an item enters
only against slot credits: an INT8 vector costs one slot, an INT32 vector
``NB32`` slots, an ARRAY token one slot, a VECTOR token none (it leaves at stage
6). ``credit`` counts the free slots minus those reserved by items in the
pipeline; it is decremented at entry and incremented by ``slot_free``.
``dr_ready`` is a flop computed from next-cycle state: the tile presented next
cycle is READY and is not a descriptor-error entry, and next cycle's credit
covers its vector. From the register stages, the credit loop is 9 cycles when
every write is granted in its first cycle (entry at ``t``, slot written at the
end of ``t + 5``, request register loaded at the end of ``t + 6`` and granted
in ``t + 7``, slot freed in ``t + 8``, credit back in ``t + 9``); 16 slots
cover that loop at one INT8 vector per cycle, with 7 slots for bank conflicts.

Tile walk: a row counter steps by ``RPV`` per accepted vector; the vector's
first row address is the word of ``ti_c_addr`` for the first vector and then
walks by ``RPV * ti_c_stride`` (a shift); row ``k`` of the vector is at the
first row address plus ``k * ti_c_stride`` (``k < RPV``, a constant). Row ``r``
is enabled when ``r < ti_rows`` and the tile is not poisoned. The tile ends
after ``ARRAY_ROWS / RPV`` vectors; the bound checker compares ``dr_row0`` and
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
request stays stable until granted. The store runs at the rate of the VEC
scratchpad port, ``L`` words per cycle: macrocell INT8 output is one word per
lane per vector (two 16-byte rows, 4 words, per cycle), so the INT8 drain
runs at one vector per cycle within a tile; INT32 is ``NB32`` words per lane
per vector, so credits hold the drain to one vector per ``NB32`` cycles (4 in
macrocell, 2 in smallcell). Between tiles the next tile's parameter reads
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

VECTOR commands
---------------

``nh_vec_cmd`` holds one command at a time (``cmd_ready`` is a flop, low while
one is held). The held command enters the pipeline as a token in the first
cycle in which no drain vector and no ARRAY token enters; nothing bounds that
wait but the gaps of the drain. The token moves through a delay line of five
stages beside the lane registers and reads and writes nothing. At stage 6 it
completes: ``cpl_valid`` with ``cpl_status = NH_ST_NO_ENGINE`` six cycles after
entry (seven after acceptance at the earliest), and a fault event
``NH_FLT_DESC`` with the descriptor's job id, the opcode in ``flt_info[7:0]``
and the queue slot (``cmd_tag``) in ``flt_info[11:8]`` (the engine does not
receive the descriptor's address). Every other field of the descriptor is
ignored; the opcode is not checked (the command processor issues only VEC and
FTAB_LOAD to this engine). ``busy`` is high while a VECTOR command is held or
in the pipeline; ``progress`` pulses with each completion. A second command
can be accepted while the first token is in the pipeline, so tokens are at
least two cycles apart.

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
registers, the held VECTOR command, the tokens and the credits return to their
reset state in the first cycle, no request is presented (``vec_req_valid`` is
gated in the cycle abort rises, so no write is granted after it), and no
completion or new fault event is produced (a VECTOR event already held for the
fault port is still reported in the next cycle); ``ti_ready``, ``dr_ready``
and ``cmd_ready`` are low from the next cycle (a handshake in the first cycle
is dropped). The parameter read delay lines are not cleared: responses still
due are ignored, and ``quiesced`` (a flop) rises once they are empty, at most
``NH_SPAD_RD_LAT + 1`` cycles after abort rises (one cycle when the unit is
idle); it falls the cycle after ``abort_req`` falls. ``array_busy`` is high
while a buffer, a pipeline stage or a slot holds ARRAY work;
``array_progress`` pulses for each accepted drain vector and each granted
output write.

Latency
-------

From the register stages, with every scratchpad request granted in its first
cycle:

======================================================= ==============================
Event                                                   Cycles
======================================================= ==============================
drain vector accepted to output slot / first request    6 / 7
last write granted to ``array_cpl_valid``               2
VECTOR command accepted to ``cpl_valid``                7 (6 from token entry)
abort to ``quiesced``                                   1 to ``NH_SPAD_RD_LAT + 1``
======================================================= ==============================

Throughput at the top level is measured by the matmul target test
(``test_matmul_target``: INT8 256 x 256 x 256 in macrocell, per-channel
requantized INT8 output stored by this unit), which prints the cycles from
issue to completion and fails above the target of 38,000 (32,768 ideal).

Timing
------

The lane is a block of the synthesis flow (``make syn-block-vec_lane``; it
sits inside the unit, so its ports take 10% of the period as input and
output delay); its result is in :doc:`../synthesis`. Stage 6 is
combinational and its result feeds the slot write multiplexer of
``nh_vec_store`` in the same cycle, which is why stage 6 has its compares
beside the add rather than after it. The rest of the unit is timed inside
the whole configuration.

Checkers
--------

``nh_vector_chk``, ``nh_vec_cmd_chk``, ``nh_vec_param_chk`` and
``nh_vec_store_chk`` are bound to every instance and run in every top-level
test: handshake stability of the tile information, drain and command ports;
drain order against the fixed vector count of a tile; credit bounds and one
pipeline source per cycle; VECTOR token spacing and count of accepted
commands; the fault event hold rule; read responses exactly when the tag
delay line expects them; scratchpad requests stable until granted, none under
abort, no write without a byte enable; slot occupancy within ``SLOTS``. The
unit has no test bench of its own; its results are checked at the top level
against the reference model and onnxruntime (random GEMM, convolution and
depthwise convolution tests).

