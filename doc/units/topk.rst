SELECT engine and top-k selector
================================

``nh_select`` (``rtl/topk``) is the SELECT engine: it owns the SELECT issue
port, checks the SELECT-class descriptors, runs one command at a time in
issue order on the importance tables (``nh_imptab``, :doc:`imptab`) or on
the top-k selector (``nh_topk``), and reports completions and fault events.
The selector finds the ``k`` highest scores of the token or head table by a
streaming quick-select (cascade pruning and the top-k engine of "Cascade
Token Pruning in SpAtten", sections 2 and 3.1), or (MASS set) the leading
set of scores that holds a programmed fraction of the score mass by a
histogram of the scores, and writes the keep list into a keep-list slot. Command formats and semantics: :doc:`../descriptors`
("Keep-list slots", "SELECT-class commands"); ports: :doc:`../interfaces`
("Engine issue ports", "SELECT engine", "Importance update streams").

Modules
-------

================ ==============================================================
Module           Function
================ ==============================================================
nh_select        engine top: issue register, descriptor checks, dispatch,
                 completion, busy, progress, quiesce, fault event port,
                 scratchpad port shared by the table commands and the selector
nh_topk          selector control: sampling read, partition passes,
                 maximum and histogram passes of a mass select, final pass;
                 table RAM reads
nh_topk_search   search state of the quick-select: pass counts, pass
                 decision, pivot index, midpoint fallback and the bounds of
                 the value interval; holds ``nh_topk_pivot``
nh_topk_part     one side of a partition: compaction of the side's scores,
                 append into the side's FIFO RAM (``SEL_CMPS/2`` slices with
                 their own address ports), sample buffer
nh_topk_hist     mass select: largest key and special count, clearing of the
                 histogram entries, the two bin scans through an adder tree,
                 ``P * S``, ``T``, ``b*``, ``n*`` and the value threshold
nh_topk_hlane    one lane of the histogram: bin and mass of the lane's score,
                 read-modify-write of its entry in the lane's FIFO slice
nh_topk_pivot    rank selection among the samples (two stages)
nh_topk_emit     final-pass keep decision, index compaction, index buffer,
                 scratchpad writes of the list and the slot header
================ ==============================================================

Parameters
----------

``SEL_CMPS`` (comparators: scores compared per cycle; 8 macrocell, 2
smallcell), ``MAX_TOKENS``, ``MAX_HEADS``, ``SPAD_KB``. ``SAMPLES =
max(8, 2*SEL_CMPS)`` (16 macrocell, 8 smallcell) is the sample buffer size
of each side. ``HIST_BINS`` (``NB``, 64 in both configurations, the
``NH_MASS_BINS`` define) is the bin count of a mass select. The bins live
in the partition FIFO RAMs (section "Probability-mass selection"), so a bin
costs no flop or adder: ``NB`` is bounded by the FIFO depth (128 words in
the smallcell) and costs scan cycles (about ``NB + b*``). 64 bins of a
quarter octave resolve 15.75 octaves below the largest score; 32, the
least allowed, would resolve 7.75, and 128 would fill the smallcell's
FIFO and add 64 cycles to scan 1 to resolve scores below ``2^-15.75`` of
the largest (the last bin's masses are below ``2^9``, the largest score's
at least ``2^23`` when it is normal). Elaboration stops unless
``SEL_CMPS`` is a power of two of at least 2 dividing ``MAX_TOKENS`` and
``MAX_HEADS``, ``MAX_TOKENS`` is at most 65,536 (indices are u16), and
``HIST_BINS`` is a power of two from 32 to the FIFO depth ``MAX_TOKENS /
SEL_CMPS``.

Descriptor checks
-----------------

Done in the cycle after acceptance; a failing command completes with
DESC_ERR and one ``NH_FLT_DESC`` event whose info is the opcode in bits 7:0
and the command's queue slot (``cmd_tag``) in bits 11:8, as the vector unit
reports. Errors:

* every SELECT-class opcode: ``w1`` bits 5 and 6 (KL_TOKENS, KL_HEADS) set;
  KL_EN on IMP_CLEAR, IMP_STORE, IMP_LOAD or IMP_ADD (they name no slot);
  a nonzero bit of a body word the opcode does not define;
* SELECT: KL_EN clear; K = 0; ``w2`` bits 31:18 nonzero; MASS (``w2``
  bit 17) clear and ``w3`` nonzero; MASS set and P (``w3`` bits 16:0) 0 or
  above 65,536, or ``w3`` bits 31:17 nonzero; words 4..15 nonzero;
* IMP_CLEAR: TOKENS 0 or above ``MAX_TOKENS``, HEADS 0 or above
  ``MAX_HEADS``; words 3..15 nonzero;
* IMP_STORE, IMP_LOAD: ``w2`` nonzero, address bits 2:0 nonzero, words
  4..15 nonzero; the address wraps modulo the scratchpad size, as DMA
  addresses do;
* IMP_ADD: ``w2`` bits other than 16 nonzero, address bits 1:0 nonzero,
  COUNT = 0, ``FIRST + COUNT`` above ``MAX_TOKENS`` (SRC 0) or
  ``MAX_HEADS`` (SRC 1), words 5..15 nonzero;
* SELECT, IMP_STORE, IMP_ADD while the tables are not cleared in this job
  (no IMP_CLEAR or IMP_LOAD completed since the last JOB_BEGIN).

IMP_LOAD's header counts are checked when the header word arrives
(:doc:`imptab`).

Selection
---------

Candidates are the entries whose not-pruned bit is set; ``c`` (the
candidate count of the tables) and ``k`` (the command's K) decide the mode
of a top-k select (MASS clear):

* keep-all when ``L < W`` or ``k >= c``: no partition pass, the final pass
  keeps every candidate;
* otherwise quick-select of the ``k``-th value ``V`` and the number ``G`` of
  candidates above it, then the final pass.

A mass select (MASS set) is keep-all when ``L < W``; otherwise it runs the
maximum and histogram passes and the bin scans first (section
"Probability-mass selection"), then the final pass with a value threshold
(``n* <= K``) or the quick-select with ``k = K`` and its final pass
(``n* > K``).

Scores are compared as unsigned 32-bit integers (:doc:`../descriptors`).
Every cycle of a pass reads one word of ``SEL_CMPS`` scores and compares
each valid score with the pivot ``p`` (``SEL_CMPS`` comparators, each giving
above, equal, below). Above-pivot scores go to FIFO A, below-pivot scores
to FIFO B; equal scores are counted only, never written. The pass counts
``n_gt``, ``n_eq``, ``n_lt``.

Passes:

1. Sampling read: ``SAMPLES`` table words spread over the valid region
   (word ``i * 2^sh``, ``2^sh`` the power of two that spreads ``SAMPLES``
   reads over the ``ceil(T / SEL_CMPS)`` words), lane ``i mod SEL_CMPS``,
   taken when its not-pruned bit is set; about ``SAMPLES + 8`` cycles.
2. Pass 1 reads the table words ``0 .. ceil(T/SEL_CMPS) - 1`` (the
   not-pruned bits are the lane valids); later passes read the FIFO that
   holds the chosen side of the previous pass, exactly the words it wrote.
   The other FIFO is emptied at the start of the pass. Both sides of the
   pass append behind the data being read (each generation starts at a
   fresh word; the writes of a pass never outrun its reads, so a FIFO of
   ``MAX_TOKENS / SEL_CMPS`` words never overflows).
3. Decision at the end of a pass, with ``r`` the rank of the wanted value
   from the top within the pass's set (``r = k`` for pass 1): ``r <= n_gt``:
   continue on A; ``r <= n_gt + n_eq``: ``V = p``, ``G += n_gt``, done;
   else continue on B with ``r -= n_gt + n_eq``, ``G += n_gt + n_eq``.

Pivot rule. Each side keeps a sample buffer of ``SAMPLES`` scores filled
during the pass: the side's score at every position that is a multiple of
``2^st`` in the side's order (at most one per cycle, the first of the
cycle's group); when the buffer is full, every other sample is dropped and
``st`` is incremented, so a side of any size ends with between
``SAMPLES/2`` and ``SAMPLES`` samples spaced ``2^st`` apart. The pivot of
the next pass is, in the chosen side's samples sorted by descending score
(ties by position), the one at index ``q = ((r - 1) >> st) + 1`` when ``2r
<= n`` (pivot probably just below the wanted value: the next set is the
small top part) and ``q = (r - 1) >> st`` otherwise, clamped to the sample
count (``nh_topk_search`` holds the rank, the set size, the interval and the
bad-pass count); ``nh_topk_pivot`` ranks the samples with ``SAMPLES*(SAMPLES-1)/2``
comparators in two pipeline stages. Fallback: after three passes in a row
that did not halve the set, the next pivot is the midpoint ``(lo + hi) >>
1`` of the value interval ``[lo, hi]`` known to hold the set (initially
``[0, 2^32 - 1]``; choosing A sets ``lo = p + 1``, choosing B ``hi = p -
1``).

Pass bound. Every pass is over a set no larger than the previous one. Of
any four consecutive passes, one halves the set or is a midpoint pass,
which halves the value interval. The set can halve at most
``log2(MAX_TOKENS)`` times and the interval at most 32 times before it holds
one value, whose next pass ends the search (its pivot is that value). So a
select runs at most ``4 * (log2(MAX_TOKENS) + 33) + 1`` passes (181 in the
macrocell) for every input; all equal scores and two distinct values take
one or two passes, and the samples make sorted, reverse sorted and tied
inputs converge like random ones. A pass costs ``ceil(n / SEL_CMPS)`` read
cycles plus about 14 cycles of pipeline drain and pivot choice.

Cycles for the target (top-512 of 4,096 uniformly random non-negative
scores, macrocell): the top-level target test of the test plan, run on this
RTL, measured 1,607 cycles on average from the select's issue to its
completion over 16 random sets (1,188 to 2,032), and 1,070 to 1,526 cycles
for all equal, two values, four values, sorted ascending and descending
scores and 511 scores above a tie block; a pass-count estimate gave about
1,500. A select is about 25 cycles of sampling read, 520 of pass 1, 8 to 12
smaller passes, about 530 of final pass, and the header write.

Probability-mass selection
--------------------------

The definitions (key, mass, bins, ``S``, ``T``, ``b*``, ``n*``, the kept
set) are those of :doc:`../descriptors` ("SELECT-class commands"). A mass
select that is not in warm-up runs, after the table ownership:

1. Maximum pass: reads the table words ``0 .. ceil(n / SEL_CMPS) - 1`` (``n``
   = ``T`` or ``H``) at one word per cycle, the not-pruned bits as lane
   valids, and finds ``K_max`` (a tree of ``SEL_CMPS - 1`` 10-bit key
   comparisons and one with the running maximum, over the finite
   non-negative candidates) and ``n_sp`` (a population count of the special
   candidates). In the same cycles ``nh_topk_hist`` writes zero into the
   ``NB`` histogram entries of every FIFO slice, one address per cycle. The
   pass lasts ``max(ceil(n / SEL_CMPS), NB)`` cycles and a drain of about 4.
2. Histogram pass: reads the same words again at one word per cycle
   (``SEL_CMPS`` scores per cycle, the rate of a partition pass). Every lane
   ``l`` computes the bin (a 10-bit subtraction from ``K_max``, clamped to
   ``NB - 1``) and the mass (the significand through a 24-bit right shifter
   by ``E' - e'``) of its score and adds count 1 and the mass into its own
   copy of the histogram (a lane-partial histogram; the histogram is the sum
   of the ``SEL_CMPS`` copies). The update rate is one score per lane per
   cycle: the histogram is at full rate. The word's scores come from the
   selector's C-stage registers (the copy of the read word the partition
   passes use), so the histogram adds no register for the word.
3. Scan 1: reads bins ``0 .. NB - 1`` of every copy (one bin per cycle),
   sums the ``SEL_CMPS`` partial entries of the bin in a pipelined adder tree
   (``log2(SEL_CMPS)`` stages, one adder level per stage) and accumulates
   ``S``.
4. Product: ``P * S`` by a shift-and-add multiply, one bit of ``P`` per
   cycle (17 cycles; the adder of ``24 + log2(MAX_TOKENS) + 2`` bits that the
   scans accumulate with), then ``T = ceil(P * S / 65536)`` (the product's
   bits above 15, plus one when bits 15:0 are not all zero, through the same
   adder). No divider.
5. Scan 2: reads the bins again from bin 0 through the same tree and
   accumulates the cumulative mass and count; the first bin at which the
   cumulative mass is at least ``T`` is ``b*`` and ``n* = n_sp +`` the
   cumulative count there. The scan stops issuing reads when it finds
   ``b*``.
6. Decision: when ``n* <= K`` the final pass runs with the value threshold
   ``V_t = (K_max - b*) << 21``: a candidate is kept when its score is at
   least ``V_t`` as an unsigned 32-bit integer, which holds exactly for the
   special candidates and the finite non-negative candidates with ``bin(x)
   <= b*`` (the selector's comparators compare with ``V_t - 1`` and no tie
   is taken); ``b* = NB - 1`` or ``V_t = 0`` is keep-all. When ``n* > K``
   the selector runs the top-k search of "Selection" with ``k = K`` (the
   sampling read, the partition passes on the FIFOs, whose histogram
   contents are no longer used) and its final pass.

Histogram structure. There is no histogram RAM of its own: the copies live
in the two partition FIFO RAMs, idle until the decision. Each FIFO RAM is
built of ``SEL_CMPS / 2`` slices of ``MAX_TOKENS / SEL_CMPS`` words of 64
bits (two FIFO lanes each, one ``nh_ram_1r1w`` per slice; one slice, the
RAM of a top-k-only selector, in the smallcell). A FIFO pass drives the same
address into every slice; the histogram gives each slice its own read and
write addresses. Lane ``l`` keeps its copy in slice ``l`` of FIFO A for ``l
< SEL_CMPS / 2`` and in slice ``l - SEL_CMPS / 2`` of FIFO B otherwise,
entry of bin ``b`` at address ``b``: the count in bits ``CNW - 1 .. 0``
(``CNW = log2(MAX_TOKENS) + 1``) and the mass in the next ``MW = 24 +
log2(MAX_TOKENS)`` bits (the masses of every candidate fit: ``S <
MAX_TOKENS * 2^24``; the smallcell's entry is 9 + 32 bits, the
macrocell's 13 + 36). Each lane updates its copy by a two-stage
read-modify-write: in the first cycle the bin and the mass are computed and
the entry's read is issued; in the second the entry plus count 1 and the
mass is written back and kept in a register. The RAM returns the old word
on a read of the address written in the same cycle, so an update whose bin
equals that of the lane's previous update takes the kept sum instead of the
RAM word: back-to-back updates of one bin never lose a count (the
checker compares the counts plus the special count with the candidates at
the end of scan 1). The smallcell keeps its eight RAMs.

Cycles. With ``w = ceil(n / SEL_CMPS)`` table words, about ``max(w, NB) +
w + NB + b* + 45`` cycles from the start to the decision (estimate from the
pass structure), then a final pass of about ``w + 10`` cycles and the header
write (``n* <= K``; a list of ``n*`` indices takes at least ``n* / 4``
scratchpad write cycles) or the top-k search and its final pass (``n* >
K``). For 4,096 tokens in the macrocell (``w`` = 512, ``NB`` = 64) that is
about 1,150 cycles before the decision. Directed runs on the SELECT engine
unit bench with the macrocell parameters (4,096 uniformly random scores in
[0, 1), the scratchpad lane granting every cycle, four sets per row; these
runs are not part of the suite, whose cycles test is the top-level test of
the test plan) measured from issue to completion: P = 0.5 with K = 65,535
(about 1,550 kept) 1,660 to 1,662 cycles; P = 0.9 with K = 65,535 (2,780 to
3,060 kept) 1,848 to 1,919; P = 0.5 with K = 512 (``n* > K``: the top-k
search follows) 2,480 to 3,542, mean 2,853; P = 1.0 with K = 512 2,488 to
2,886. The test plan's macrocell cycles test (``test_select_mass_cycles``:
eight sets of 4,096 random scores, P from 0.5 to 0.95, the top-level
engine port), run on this design, measured 1,726 cycles on average with K
= 65,535 (``n* <= K``; 1,661 to 1,932) and 2,633 with K = 256 (``n* > K``;
2,365 to 2,968). Against the 2,000 cycles of the top-k target (which has no
mass counterpart in the requirements), the threshold path is below it and
the capped path above it by about the histogram's 1,150 cycles; the
top-level target test of the top-k select, run on this design, measured
its 1,607 cycles as before.

Final pass
----------

Reads the table words in index order ``0 .. ceil(T/SEL_CMPS) - 1`` (tokens)
or the head words. An entry is kept when it is a candidate and, in keep-all
mode, always; otherwise when its score is above ``V``, or equal to ``V`` and
among the first ``k - G`` equal candidates in index order (the equal
candidates of the word are ranked by a prefix sum, and the remaining tie
budget decreases by the ties taken). The not-pruned bits of the word become
the kept mask (dropped candidates cleared). The kept indices of the word are
compacted by a prefix sum (``nh_prefix_sum``) and a log-depth shifter
(``log2(SEL_CMPS)`` levels, each moving an index down by a power of two)
and appended to an index buffer of ``8 * SEL_CMPS`` u16 entries; full
groups of four indices leave as scratchpad words ``slot + 8 + 8j`` (byte
address). A table read is issued only when the buffer has room for the
indices of every read in flight, so the buffer never overflows; the pass
runs at one table word per cycle unless the list words wait for the
scratchpad (one word per granted cycle). The last list word is written
with the byte mask of its valid indices only (bytes past the list are not
written), then the header word ``{32'h0, HEAD_MASK, COUNT}`` at the slot
address. COUNT is the kept count; HEAD_MASK is the head not-pruned bits
(after the select for a head select).

Slot address: ``KL_BASE + (KL_SLOT << KL_SHIFT)``, byte address, from the
register file's ``kl_base`` and ``kl_shift``; it wraps modulo the
scratchpad size.

Completion, abort, busy
-----------------------

After a command that completed with a nonzero status, the engine accepts no
command for 8 cycles: the fault manager answers the failure's event with
``flt_abort`` within 6 cycles and the command processor raises
``abort_req`` after it, so when the failure aborts the job the next
SELECT-class command of that job is dropped before it runs instead of
raising an event of its own (a select after a failed IMP_LOAD would
otherwise fail its "cleared" check). With log severity the next command
starts 8 cycles later.

A command completes (``cpl_valid``) when its last scratchpad write has been
granted (SELECT, IMP_STORE), its last table write done (IMP_CLEAR,
IMP_LOAD, IMP_ADD) or its check failed. ``busy``: a command is held.
``progress``: a table RAM word was read or written, a partition word was
written, or a scratchpad request was granted or answered. On ``abort_req``
the engine drops the command and every pass, gates its scratchpad request
valid with ``abort_req`` (no request in the cycle it rises), lets the update
pipeline drain (it is at most seven beats long and writes only the table
RAM) and raises ``quiesced`` when nothing is outstanding: no scratchpad read
without its response, the update pipeline empty. An IMP_LOAD or IMP_ADD that
the abort drops (in its first cycle, the command running) after a poisoned
response came back raises its POISON event in the next cycle, with the
first poisoned word's scratchpad byte address and the command's job, as its
completion would have (:doc:`../faults`, "Info field"); it is the command's
only event, and ``quiesced`` rises only after that cycle.

Synthesis
---------

``make syn-block-topk`` (``nh_topk`` with smallcell parameters, SAMPLES 8,
FIFO RAMs as macros, ASAP7 slow corner, 2,500 ps, 40% port delays): 16,117
cells, 2 register-file macros (the two selector FIFOs), 2,770 um2, worst
slack +142.1 ps (input to output: ``own`` to the table read enable);
register to register +1,324 ps. ``make syn-block-select`` (the whole
engine, ``nh_select`` with the tables and the selector, smallcell): 34,970
cells, 4 register-file macros (two for the table RAM, two FIFOs), 5,870
um2, worst slack +211.5 ps (``abort_req`` to ``cmd_ready``), register to
register +1,035 ps. The macrocell parameters (8 comparators, 16 samples)
were not synthesized as blocks.

With the probability-mass select (same flow, same parameters, ``HIST_BINS``
64): ``make syn-block-topk`` 19,613 cells (+3,496), 2 register-file macros
(the FIFO slices, one per side in the smallcell), 3,230 um2, worst slack
+185.8 ps (input to output), register to register +1,234.6 ps; ``make
syn-block-topk_hist`` (the histogram alone: lanes, scans, product; 10%
port delays) 3,934 cells, 506 um2, +1,137.1 ps (4,563 cells with a write
stage after the adder and two forwarded sums per lane); ``make
syn-block-select`` 38,846 cells (+3,876), 4 register-file macros, 6,370
um2, worst slack +219.7 ps (input to output), register to register +936.6
ps (38,722 cells, +214.2 ps before the selector's idle output also waited
for the histogram, one gate; the difference is mostly the mapping's).

Not done in this release
------------------------

* The score source is the importance table only (the score array in the
  scratchpad is for the next release).
