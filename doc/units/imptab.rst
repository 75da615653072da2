Importance tables
=================

``nh_imptab`` (``rtl/imptab``) holds the importance tables of the SELECT
engine: the FP32 token and head scores, the not-pruned bits, the counts
``T``, ``H``, ``W``, ``L``, the candidate counts and the "cleared in this
job" flag. It applies the importance updates of the attention sequencer's
streams and of IMP_ADD through a pipelined FP32 adder, and it executes the
table commands IMP_CLEAR, IMP_STORE, IMP_LOAD and IMP_ADD for the engine
top ``nh_select`` (:doc:`topk`). The command formats and the semantics are
those of :doc:`../descriptors` ("SELECT-class commands"); the ports are
those of :doc:`../interfaces` ("SELECT engine", "Importance update
streams").

Modules
-------

================ ==============================================================
Module           Function
================ ==============================================================
nh_imptab        table commands (clear walk, store and load image walks,
                 IMP_ADD feed) and their scratchpad requests, the command
                 state machine and status
nh_imp_ram       table RAM (``nh_ram_1r1w``), its ownership (update pipeline
                 or engine side) and port multiplexing, the engine's RAM
                 accesses; holds ``nh_imp_upd``
nh_imp_fields    table fields in flops: counts ``T``, ``H``, ``W``, ``L``,
                 not-pruned bits, candidate counts, cleared flag; their
                 IMP_CLEAR values and the IMP_LOAD image words (masks and
                 population counts); the selector's writes
nh_imp_upd       update pipeline: stream input FIFOs, source arbitration,
                 hazard hold, forwarding, two adders, write-back merge
nh_imp_fadd      FP32 adder, three pipeline stages, DAZ, FTZ, RNE, canonical
                 NaN
================ ==============================================================

Storage
-------

One RAM (``nh_ram_1r1w``) of ``SEL_CMPS x 32``-bit words, so that the
selector reads ``SEL_CMPS`` scores per cycle:

* words ``0 .. MAX_TOKENS/SEL_CMPS - 1``: token scores, token ``i`` in word
  ``i / SEL_CMPS``, lane ``i mod SEL_CMPS`` (bits ``[32*lane +: 32]``);
* words ``MAX_TOKENS/SEL_CMPS ..`` (``MAX_HEADS/SEL_CMPS`` words): head
  scores, head ``h`` in lane ``h mod SEL_CMPS``.

Macrocell: 514 words of 256 bits; smallcell: 130 words of 64 bits (the
smallcell's importance-table RAM). The two head words make the RAM two
words deeper than a power of two: synthesis tiles the smallcell RAM onto two
128 x 64 register-file macros and the macrocell RAM onto 20 (5 x 4) of them,
one more row of macros than the token scores alone need. The RAM has no write mask: every write
is a whole word. Elaboration stops unless ``SEL_CMPS`` is a power of two of
at least 2 and divides ``MAX_TOKENS`` and ``MAX_HEADS``.

Flops: the not-pruned bits (``MAX_TOKENS`` token bits, ``MAX_HEADS`` head
bits), ``T`` (16 bits), ``H``, ``W``, ``L`` (8 bits each), the candidate
counts (number of set not-pruned bits, tokens and heads, kept up to date
by every command that changes the bits), and the cleared flag.

RAM port owners
---------------

The read and the write port belong either to the update pipeline or to the
engine (clear, store, load, the selector's passes). The owner changes only
when the current owner is idle: the engine takes the RAM when the update
pipeline, including its input FIFOs, is empty, and gives it back
when its command ends. While the engine owns the RAM the update streams
are held (``imp_tok_ready`` and ``imp_head_ready`` low once the input
FIFOs are full). The command processor orders a SELECT after every older
ATTN, whose updates are accepted before it completes, so a select sees
every update of older layers. IMP_ADD feeds the update pipeline itself.

Update pipeline
---------------

Sources: the token stream (a beat carries one or two entries of one
aligned token pair ``2p, 2p+1``), the head stream (one entry per beat) and
the IMP_ADD feed (one entry per beat). Each stream enters through a two-entry
``nh_fifo_flop``, so its ready comes from the FIFO's count register. A round-robin arbiter
picks one beat per cycle among the three.

Stages (one beat per stage, no stall after P0):

========= ===================================================================
Stage     Work
========= ===================================================================
P0        picked beat; RAM read of its word
P1        RAM data; the beat's word is taken from the newest in-flight
          write of the same word (W register, then the last written word)
          or else from the RAM; the one or two addressed lanes are the
          adder operands
A1        adder stage 1: operand decode (DAZ), swap, exponent difference,
          alignment shift with sticky bit
A2        adder stage 2: 27-bit add or subtract, leading-zero count
A3        adder stage 3: normalize, round to nearest even, FTZ, overflow,
          infinities and canonical NaN; the result lanes are merged into
          the word, whose other lanes are taken from the newest write of the
          same word that happened after P1 (the W register and two history
          registers)
W         RAM write of the merged word
========= ===================================================================

Hazards: an update's adder operand must be the result of every older update
of the same entry. A beat in P0 whose entry (either lane) equals an entry of
a beat in P1, A1 or A2 waits in P0 (the arbiter picks nothing new) until
that beat has reached A3, from where its result reaches P1 through the W
register. So one entry can be updated once every four cycles; updates of
different entries, of the same RAM word included, go at one beat per cycle,
and none is lost: the write-back merge keeps every lane written by an older
beat. The exact sequential rounding ``s = fl(fl(s + v1) + v2)`` makes each
update of one entry depend on the previous result, so a repeated entry
cannot be accepted faster than the adder loop (four cycles at 400 MHz); the
attention sequencer's token stream revisits a token only after the other
tokens of its chunk (32 beats or more), so in the attention order the
stream never waits.

Sustained rate: one update beat per cycle (two token entries per beat), the
three sources together; an entry repeated within four beats costs up to
three cycles. Latency: a beat accepted by an input FIFO in cycle ``t`` is
written in cycle ``t + 7`` and read correctly by every later access (the
engine takes the RAM only with the pipeline empty).

FP32 adder
----------

``s = fl(s + v)`` with the floating-point conventions of
:doc:`../descriptors`: inputs with a zero exponent field are zeros of their
sign; results below ``2^-126`` after rounding are flushed to zero of their
sign; overflow gives infinity; ``inf - inf`` and NaN inputs give
``0x7FC00000``; ``x + (-x)`` is ``+0`` and ``(-0) + (-0)`` is ``-0``.
Alignment keeps a guard, a round and a sticky bit, which is exact for
round to nearest even.

Commands
--------

The engine top hands over one command at a time (``op``, fields checked,
start pulse) and waits for ``done`` with a status.

* IMP_CLEAR: writes ``+0`` into every RAM word, one word per cycle
  (``MAX_TOKENS/SEL_CMPS + MAX_HEADS/SEL_CMPS`` cycles: 514 macrocell, 130
  smallcell), sets the not-pruned bits to ``i < T`` and ``h < H``, ``L`` to
  0, the candidate counts to ``T`` and ``H``, and the cleared flag.
* IMP_STORE: writes the image of :doc:`../descriptors` at the descriptor's
  address, one scratchpad word per granted cycle: header, head bits, token
  bits, then the score words, each RAM word read once and sent as
  ``SEL_CMPS/2`` scratchpad words. ``2 + MAX_TOKENS/64 + MAX_HEADS/2 +
  MAX_TOKENS/2`` words (2,122 macrocell, 136 smallcell).
* IMP_LOAD: reads the image, at most one scratchpad read per cycle and only
  with room for its data. The header word is read and checked first: a
  count ``T`` or ``H`` of 0 or above the configuration's ends the command
  with DESC_ERR and changes nothing. The bits and scores follow, the scores
  written into the RAM a word at a time; token not-pruned bits at or above
  ``T`` and head bits at or above ``H`` are loaded as zero (a candidate has
  an index below the count). A poisoned word ends the command with POISON
  and an ``NH_FLT_POISON`` event (info: the word's scratchpad byte
  address); the fields already loaded stay loaded, the cleared flag is not
  set.
* IMP_ADD: reads ``COUNT`` FP32 values (two per scratchpad word, the first
  value in the upper half when the address is not 8-byte aligned) and feeds
  them as one-entry update beats for entries ``FIRST + j``; a poisoned word
  ends the command with POISON and the event, the values before it having
  been applied. Rate: one value per cycle. The command completes when its
  last update has been written.
* Poison of IMP_LOAD and IMP_ADD: the first poisoned response of the
  command is taken when it arrives (its word from the count of responses,
  which return in read order), also for an IMP_ADD word that still waits in
  the response buffer, and shown to the engine top (``cmd_pois_seen``,
  ``cmd_poison_addr``), which raises the POISON event at the completion or,
  when the job's abort drops the command, at the abort (:doc:`topk`,
  "Completion, abort, busy"). A response in the abort's first cycle or
  later is not taken.
* ``L``: the attention sequencer's ``imp_layer_done`` pulse sets ``L =
  min(L + 1, 255)``.
* JOB_BEGIN (``job_begin`` pulse from the command processor) clears the
  cleared flag; IMP_CLEAR and a successful IMP_LOAD set it. ``imp_cleared``
  shows it to the attention sequencer.

The selector (:doc:`topk`) reads the RAM and the not-pruned bits through the
engine's port of this unit and writes back the not-pruned bits of the
candidates it drops.

Synthesis
---------

``make syn-block-imptab`` (smallcell parameters, RAM as macros, Yosys and
OpenSTA on ASAP7, slow corner, 2,500 ps, 40% port delays), with the
modules of the table above: 16,828 cells, 2 register-file macros, 2,780
um2, worst slack +158.8 ps (an input-to-output path of the ``progress``
pulse, registered in ``nh_select``); register to register +1,045.5 ps (the
image word index of a load into the token candidate count). Before the
split into ``nh_imp_ram`` and ``nh_imp_fields`` (one module holding the
same logic) the same target gave 16,701 cells, 2,770 um2, +101.6 ps worst
and +933.4 ps register to register; the difference is that of the
synthesis run, not of the logic: the module before the split and the three
after it, flattened with the block's parameters, were proven equivalent by
Yosys (``equiv_make`` matching outputs and registers by name,
``equiv_simple`` and ``equiv_induct``, every one of the 19,173 equivalence
cells proven). The macrocell parameters were not synthesized as a block.

Not done in this release
------------------------

* The attention sequencer is not built: its update streams are tied off at
  the top level, so only IMP_ADD feeds the update pipeline there.
