Mutation testing
================

The requirements (Verification and sign-off, mutants) ask for 30 one-line
RTL faults on lines drawn once with ``shuf`` across the units, half of them
in control logic, each applied to a copy of the design and run against the
test that should catch it, in the smallest configuration that has the line.
A mutant that survives gets a new test or is proved equivalent with eqy or
mcy; at most two may be waived, each with a reason.

Every mutant is a deliberate test bug. It exists only as a row of
``dv/mutants/mutants.tsv`` and is applied to a copy of the design under
``build/mutants/<id>/``; the product has no switch, define or parameter that
enables it.

Files
-----

``dv/mutants/mutants.tsv``
    The table: id, file, old text, new text, kind (control or datapath),
    configuration, the test that catches the mutant, the result, and a note.
    Old and new texts are whole lines without their indentation; where the
    drawn line alone occurs more than once in its file, the row holds a
    two-line fragment (the drawn line and its neighbour, joined by ``\n``).
``dv/mutants/run_mutants.py``
    Lists the population of the draw, checks that every old text applies,
    runs the mutants and the baseline, proves equivalent survivors with eqy,
    and prints the summary.
``dv/mutants/candidates.txt``
    The population the draw was taken from (``path:line:text`` per logic
    line), written by ``run_mutants.py list`` from the design as it was when
    the draw was made. It is kept because the design keeps changing: the
    draw can be repeated on this file, not on a later design.
``dv/mutants/random_source.bin``
    The fixed random source of the draw (4,096 bytes).
``dv/mutants/eqy/<id>.eqy``
    The eqy proof of each survivor shown to be equivalent (M12).
``dv/mutants/mutants.mk``
    The ``mutants``, ``mutants-baseline`` and ``mutants-ci`` make targets.

Running
-------

``make mutants`` (where the top-level Makefile includes
``dv/mutants/mutants.mk``; otherwise
``make -f Makefile -f dv/mutants/mutants.mk mutants``) runs every mutant of
the table but those marked ``line changed`` or ``waived``, two at a time,
and writes each result back into the table (``run_mutants.py check`` only
checks that every old text still matches exactly one place). First, for
each build that the table's tests run on (the smallcell top level and the
DMA, command processor and scratchpad unit benches), the script builds an
unmutated copy of ``rtl/`` and ``dv/`` under ``build/mutants/base/`` and runs
every test the table names for that build there (the baseline: a named test
that fails on the unmutated design kills nothing, and the target then
fails). Then, for one mutant, the script:

#. copies ``rtl/`` and ``dv/`` to ``build/mutants/<id>/`` and replaces the
   old text by the new text in the copy; an old text that matches no place
   is reported as ``line changed``, one that matches more than one place is
   an error;
#. runs the copy's own test runner on the one named test and configuration,
   ``python3 dv/run_tests.py --config smallcell -k <test> --jobs 1
   --no-pytest --ccache --build-root build/mutants/<id>/build`` from the copy
   (with ``--no-units`` for a top-level test), so that unit test benches,
   whose source lists are relative to the repository root, build the
   mutated copy too;
#. classifies the runner's result line: ``killed`` when the test fails (an
   assertion of a bound checker, a scoreboard error, or the testbench's
   cycle watchdog), ``survived`` when it passes, ``build error`` when the
   copy does not build, ``timeout`` when the runner's per-test wall-clock
   limit or the script's limit of 3,600 s per mutant runs out. A build
   error or a wall-clock time-out is not a kill;
#. for a survivor with a proof ``dv/mutants/eqy/<id>.eqy``, runs eqy with an
   unmutated copy of ``rtl/`` as gold and the mutant copy as gate; the
   result is ``equivalent`` when eqy proves the designs equivalent.

A mutant starts once the baseline build of its build is done, so that its
own build finds the unchanged files in the compiler cache (below). The
top-level mutants, the longest, are taken before the unit-bench ones,
which fill the slots while the top-level baseline builds.

The target fails unless every named test passes on the unmutated design,
every mutant in use is killed, proved equivalent or waived, at most two are
waived, and the kinds are split 15 and 15. ``make mutants-baseline``
(``run_mutants.py baseline``) runs the baseline alone.

Compiler cache
~~~~~~~~~~~~~~

Every build of the script (baselines and mutants) is made with the runner's
``--ccache``: Verilator runs from the copy's root with every source named
relative to it (a file list, ``sources.f`` in the build's log folder), the
C++ files are compiled one per compiler run (``--output-groups 0``), and
each compile goes through ccache (Verilator's ``OBJCACHE``) with the cache
in ``build/mutants/ccache``. Verilator writes the source file names into
the generated C++ (the messages of assertions and ``$stop``), so with the
copies' absolute paths no two copies would have had one file in common.
With relative names, a mutant's generated C++ differs from the baseline's
only in the files whose code its line changes: for M19 (``nh_vec_store.v``)
2 of the 41 files of the smallcell top level, and 46 of its 48 compiles
came from the cache. A mutant's build is then its Verilation, the
compilation of those few files and the link. The cache changes no result:
ccache keys each object by the preprocessed source, the compiler and its
options. Without ccache on the path the runner builds as usual (each
mutant then compiles the whole model).

What continuous integration runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` runs ``make mutants-ci`` (``run_mutants.py ci`` with the ids
of ``CI_MUTANTS``), three at a time (two on a machine of fewer than eight
cores), beside the suite. ``make mutants-ci``

#. checks that the old text of every one of the 30 mutants in use still
   matches exactly one place of its file (``run_mutants.py check``): a
   changed drawn line fails the run until its row is re-targeted;
#. runs the baselines (one unmutated build per build the named mutants
   need, every named test on it): a named test that fails there fails the
   run;
#. runs the named mutants exactly as ``make mutants`` runs them, each
   against its named test on the smallcell, and fails unless each is killed
   (or proved equivalent, M12) in this run. It does not write the table:
   the result column stays that of the last full run.

``CI_MUTANTS`` (``dv/mutants/mutants.mk``) names 16 of the 30, 8 control
(M05, M07, M08, M17, M18, M25, M26, M31) and 8 datapath (M01, M02, M03,
M06, M10, M16, M22, M29): the mutants whose builds the compiler cache
serves. A rehearsal of ``.ci/run`` with all 30 (``CI_MUTANTS`` empty)
passed every check, the mutants 29 killed and M12 equivalent in 2,400 s
beside the suite, but the whole run took 3,759 s, past the 60 minutes it
must stay under; the nine top-level mutants that change the model's root
header (M04, M09, M11, M15, M21, M23, M27, M28, M30) rebuild every C++ file
and took 340 to 735 s each there. ``make mutants`` runs all 30 outside
continuous integration.

The draw
--------

Population: every logic line of ``rtl/**/*.v``, listed by
``python3 dv/mutants/run_mutants.py list > dv/mutants/candidates.txt``
(4,871 lines). A logic line is a statement, condition, case item or
continuous assignment (a net declared with an assignment counts) that names
at least one signal. Left out: comments, blank and preprocessor lines
(``include`` among them), module headers and port lists, declarations,
``begin``/``end`` lines, ``always``, ``for`` and ``initial`` headers,
generate conditions (blocks labelled ``g_*``), instance headers and port
connections, and elaboration checks (``$fatal``, ``$error``).

Random source, made once::

    openssl enc -aes-256-ctr -pass pass:nuthatch-npu-mutants -nosalt -pbkdf2 \
        -in /dev/zero | head -c 4096 > dv/mutants/random_source.bin

(SHA-256 ``029415cf46a9a2826abdf355007678b13d631d652b835cd11b328f102c7b323d``.)
The draw::

    shuf -n 90 --random-source=dv/mutants/random_source.bin dv/mutants/candidates.txt

The drawn lines are taken in the order ``shuf`` prints them. Each is
classified as control (state, valid and ready, counters and pointers, FSM
next state, arbitration, handshake and error flags) or datapath (data,
addresses, fields, codes and the values that travel with them); a line is
taken while its kind has fewer than 15 lines. A line that carries no fault
(a line that only opens a concatenation, a bare block label) is skipped and
listed. When the design changes after the draw, a mutant whose drawn line
is still there in a changed form is re-targeted to the line as it now reads
(same file, same logic, a one-line change of the same kind), and its note
in the table says so; a mutant whose line is gone is kept in the table as
``line changed`` and replaced by the next drawn line of the same kind.

========  ===================================================  ========================
Position  Line                                                 Use
========  ===================================================  ========================
1, 2      ``nh_dma_axi_arb.v``, ``nh_dma_ralign.v``            M01, M02
3         ``nh_vector.v``: ``wire ... meta_in = {``            skipped: no fault (open {)
4 to 13   DMA write, vector, common, DMA walk, registers,      M03 to M12
          jobs, array
14        ``nh_dma.v``: ``g_check_data_w``                     skipped: no fault (a block label)
15 to 26  command processor, vector, operand sequencer,        M13 to M24
          scratchpad, DMA
27        ``nh_dma_chan.v``: ``assign q_in = {``               skipped: no fault (open {)
28 to 32  command processor, DMA walk, vector, scratchpad      M25 to M29
33        ``nh_dma_walk.v``: ``a_pr_reg <= h_pr;``             skipped: 15 datapath lines taken
34        ``nh_opseq_cmd.v``: command state                    M30
35        ``nh_dma_wbld.v``: ``asm_chan_reg <= t_chan;``       skipped: 15 datapath lines taken
36        ``nh_opseq_emit.v``: tile dimensions                 M31 (replaces M13)
========  ===================================================  ========================

M13's line (``assign q_room = 5'd16 - q_count;`` in ``nh_cp_sched.v``) had
become ``assign q_room = Q_ENTRIES - q_count;`` when it ran: it stays in the
table as ``line changed``, and M31, the next control line of the draw,
replaces it. The 30 mutants in use are 15 control and 15 datapath; by unit,
DMA 8, vector unit 7, command processor 5, operand sequencer 4, registers 2,
scratchpad 2, common cells 1 and MAC array 1 (the draw is uniform over
lines, so the fault manager, the accumulator and the top level, with few
logic lines, drew none).

Each fault is one a designer could make: an inverted condition or term, an
off-by-one, a wrong bit or index, a missing term or update, swapped
operands, a copy of the neighbouring line. Every named test passes on the
unmutated design (see Results for the baseline run of this release).

Results
-------

All mutants run on the smallcell, which has every drawn line. This
section gives the run on this release's design; the first release's run
killed 28 of the 30 mutants in use, proved M12 equivalent and left M02 a
survivor.

What was run on this release:

* ``python3 dv/mutants/run_mutants.py check``: every old text applies but
  M23's, whose drawn line now reads
  ``wire at_hi = u >= $signed(out_thr_hi);`` (the threshold input of the
  output stage renamed from ``s6_thr_hi``). M23 is re-targeted to that
  line with the same fault (the low threshold in the high-bound compare);
  after that, 0 of 30 mutants in use fail to apply. No drawn line is gone.
  Run again before the runs below: 0 of 30 do not apply.
* ``python3 dv/mutants/run_mutants.py run --jobs 1 M02`` with M02 still
  against ``dma/test_dma_four_channels``: survived (148 s);
  ``dma/test_mut_dma_retire``, written for M02, passes on the unmutated
  design (``python3 dv/run_tests.py --config smallcell -k
  dma/test_mut_dma_retire --jobs 1 --no-pytest``): every completion
  comes 3 cycles after the last write of its destination.
* ``make mutants MUTANTS_JOBS=2``, stopped by hand after M11: M01 to M03
  and M05 to M09 killed; M04, M10 and M11 ended in wall-clock time-outs
  (see below). The vector unit, operand sequencer, MAC array and top level
  changed after that run, so its results are replaced by the runs below.
* ``python3 dv/mutants/run_mutants.py run --jobs 2 M04 M10 M11 M12 M14
  M15 M16 M17 M18 M19 M20 M21 M22 M23 M24 M25 M26 M27 M28 M29 M30 M31``
  (the 19 mutants not run and the three time-outs; 5,241 s): M04, M10,
  M11 and M14 to M31 killed. M12 survived its test; its proof, then the
  whole array flattened with a partition per bit, was stopped by hand
  after 34 min in its partitioning step, and the proof was rewritten (see
  M12 below).
* ``python3 dv/mutants/run_mutants.py run --jobs 2 M12 M03 M08 M09 M01
  M02 M05 M06 M07`` (M12 with the new proof, the others again on this
  design; 1,276 s): M12 equivalent (its test passes, eqy proves the
  designs equivalent in 19 s), the eight others killed.
* M14 re-targeted after the runs above: the scratchpad read-tag delay line
  of ``nh_vec_param`` (the drawn line ``assign dl_last_valid[j] =
  dl_valid_reg[DL-1];``) moved into the common cell ``nh_rd_tag_dl``,
  which now serves ``nh_vec_param``, ``nh_vec_acc`` and ``nh_vec_src``; the
  same fault on its new line (``assign due = dl_valid_reg[DL-2];``).
  ``python3 dv/mutants/run_mutants.py run --jobs 1 M14``: killed by
  ``test_gemm_random`` (381 s).
* M22 re-targeted later: its drawn line (``flt_job_sel  = 8'd0;``, the fault
  event's job select) moved from ``nh_dma.v`` into ``nh_dma_ctl.v`` when the
  DMA was split into its control and data sides, so ``run_mutants.py
  check`` no longer found it; the same fault on the same line in its new
  file. ``python3 dv/mutants/run_mutants.py run --jobs 1 M22``: killed by
  ``dma/test_dma_axi_errors`` (missing fault events of jobs 0x60 and 0x62,
  230 s).
* ``python3 dv/mutants/run_mutants.py baseline``: 0 of 21 named tests do
  not pass on the unmutated design (the 20 tests of the mutants in use and
  M13's; about 15 min, beside the run of nine).
* ``python3 dv/mutants/run_mutants.py summary``: ``mutants: 1 equivalent,
  29 killed, 1 line changed``, ``lines in use: 15 control, 15 datapath``,
  ``mutants: pass``.

``make mutants`` (every mutant again in one run) was not run end to end on
this release: each of the 30 mutants in use ran once on this release's
design by the commands above, with the script that ``make mutants`` runs.

=====  ===========  ========  =============================  =========================  ======
Id     Unit         Kind      Test                           This release               Time
=====  ===========  ========  =============================  =========================  ======
M01    DMA          datapath  dma/test_dma_four_channels     killed (a_bl_burst_cap)    160 s
M02    DMA          datapath  dma/test_mut_dma_retire        killed (completion before  168 s
                                                             the last write)
M03    DMA          datapath  test_axi_wr_timeout            killed (time-out latency)  387 s
M04    vector       control   test_gemm_random               killed (cycle watchdog)    594 s
M05    DMA          control   dma/test_dma_four_channels     killed (a_w_len)           143 s
M06    common       datapath  spad/test_spad_random_traffic  killed (scoreboard)         66 s
M07    DMA          control   dma/test_dma_halo              killed (scoreboard)        215 s
M08    vector       control   test_int4_abort_drain          killed (a_dr_row0)          15 s
M09    registers    datapath  test_reg_map                   killed (INJ_CTRL read)     440 s
M10    registers    datapath  test_ecc_poison                killed (scoreboard)        403 s
M11    cmdproc      datapath  test_fault_severity            killed (record status)     414 s
M12    MAC array    datapath  test_gemm_random               equivalent (eqy)           365 s
M13    cmdproc      control   cmdproc/test_cp_issue_rate     line changed (not in use)
M14    common       control   test_gemm_random               killed (a_due)             381 s
M15    opseq        control   test_gemm_random               killed (scoreboard)        457 s
M16    scratchpad   datapath  spad/test_spad_rmw_races       killed (scoreboard)         93 s
M17    cmdproc      control   cmdproc/test_cp_abort          killed (ring state)         96 s
M18    cmdproc      control   cmdproc/test_cp_order          killed (issued twice)       82 s
M19    vector       control   test_gemm_random               killed (a_credit_max)      551 s
M20    opseq        datapath  test_gemm_layouts              killed (scoreboard)        597 s
M21    cmdproc      control   test_mut_jobend_error          killed (record written)    619 s
M22    DMA          datapath  dma/test_dma_axi_errors        killed (fault event job)   230 s
M23    vector       datapath  test_gemm_random               killed (scoreboard)        566 s
                                                             (re-targeted)
M24    DMA          control   test_abort_halo                killed (writes after       581 s
                                                             the abort)
M25    cmdproc      control   cmdproc/test_cp_parity         killed (early retire)      152 s
M26    DMA          control   dma/test_dma_halo              killed (cycle watchdog,    339 s
                                                             a_cmd_hold)
M27    vector       datapath  test_gemm_random               killed (scoreboard)        389 s
M28    vector       datapath  test_gemm_random               killed (scoreboard)        344 s
M29    scratchpad   datapath  spad/test_spad_ecc_bits        killed (unexpected SBE)     63 s
M30    opseq        control   test_desc_errors               killed (scoreboard)        320 s
M31    opseq        control   test_gemm_random               killed (scoreboard)        338 s
=====  ===========  ========  =============================  =========================  ======

Time is the wall-clock time of the mutant (copy, build, test and, for
M12, the proof), two at a time, in the last run of each. The result in
parentheses is the first check that failed: a bound checker's assertion,
the scoreboard or the testbench's cycle watchdog. Summary of this
release: of the 30 mutants in use, 29 are killed and M12 is proved
equivalent; none is waived, and the kinds are 15 control and 15 datapath,
so ``run_mutants.py summary`` passes. The table's result column holds this
release's results only.

M04 (``nh_vec_param.v``: the tile information fill pointer never moves)
hangs the vector unit: ``test_gemm_random`` polls STATUS without progress
until its cycle watchdog (500,000 cycles, "waiting for ring 0 to retire")
ends it, 190 s into the test at about 2,600 cycles per second (500,000
cycles of 2.5 ns end at 1.25 ms of simulated time). In the earlier run
the runner's per-test limit was 420 s and the simulation ran at about 840
cycles per second under load, so the limit ran out first, at about
351,000 cycles: the watchdog was not too far for the test, the wall-clock
limit was too short for that load. With the runner's limit of 900 s for
smallcell tests the watchdog is reached at any speed above about 560
cycles per second. No named test reached a wall-clock limit in this
release's last runs.

M10 and M11 had run out of the script's limit of 1,800 s per mutant while
their top-level copy was still being built (machine load about 20). With
the limit of 3,600 s they built in about 400 s and were killed.

Survivors and the tests written for them
----------------------------------------

M02, ``nh_dma_ralign.v``: the two channel bits of the realigned main beat
swapped. The channel goes with the beat into the lane issuer's data FIFO
and feeds its per-channel counts of pending read-path writes, which gate
each channel's retirement. The mutant swaps channels 1 and 2 consistently
into and out of those counts, so a read descriptor of channel 1 or 2 can
complete while its last scratchpad writes still wait in the lane issuer.
It survives ``dma/test_dma_four_channels`` on this release too (no check
there compares a completion with the writes). ``dma/test_mut_dma_retire``
checks the DMA unit page's rule ("Retirement and status": a completion
means every scratchpad write of the descriptor has been granted): a
monitor of the DMA's scratchpad client port in the unit harness records
every granted write, and each DIR 0 descriptor's completion must come at
or after the last write of every word of its destination (from the
descriptor's fields, Descriptors). To widen the window, the memory answers
within 1 to 4 cycles and another channel's DIR 1 transfer takes the lane
issuer's read groups in round robin with the read path's writes, which then
queue in the lane issuer. Each channel reads beside each other channel's
writes in turn, then all four channels run at once. With the mutant, every
descriptor of channels 1 and 2 completes 10 cycles before its last 5
writes (13 errors); channels 0 and 3 complete 3 cycles after their last
write, as on the unmutated design: killed. The test runs on the smallcell
only (it was not run on the macrocell unit bench).

The tests written for first-release survivors stay named in the table:
M03 survived ``dma/test_dma_timeout`` (its last B response before the
time-out came from the same channel) and is killed by
``test_axi_wr_timeout``, which drops the B of channel 3's first burst while
channel 2's B responses arrive up to the time-out (on this release the
DMA_TIMEOUT event came 1,404 cycles after the AW, limit 1,200); M08
survived ``test_array_ecc_swap`` (abort with the drain row counter at zero)
and was killed by ``test_abort_drain``, which aborts between two vectors of
one tile; since the vector unit's abort acts one cycle after ``abort_req``
(its boundary register) M08 survives ``test_abort_drain`` too (in the
continuous-integration rehearsal of this design: the one smallcell round
that the test counts as inside a tile has the tile's last vector accepted
in the cycle ``abort_req`` rises, which the vector unit still takes; with
that cycle counted as the vector unit counts it, none of 16 smallcell
rounds lands inside a tile), and is killed by ``test_int4_abort_drain``
(``a_dr_row0``, the same mutant build; also by ``test_fp8_out_abort_drain``
and ``test_attn_many_abort``, ``a_dr_last``); M24 survived ``dma/test_dma_abort`` (no halo) and is killed by
``test_abort_halo``, which aborts with halo fill operations queued; M09
(``inj_double_next`` cleared when not written) survived
``test_ecc_poison`` and is killed by ``test_reg_map``, which reads INJ_CTRL
back; M21 (the JOB_END descriptor error flag tied low) survived
``cmdproc/test_cp_desc_errors`` and is killed by ``test_mut_jobend_error``
(three bad JOB_END descriptors at log severity, then a clean job).

M12, ``nh_mac_array.v``: ``^`` replaced by ``&`` in the reduction of the
unused bottom-edge B outputs, a lint sink that drives nothing. It survives
``test_gemm_random``. On the first release eqy proved the mutated
``nh_mac_array`` (smallcell parameters) equivalent to the design (6,907
partitions, each proved by the ``sat`` strategy's temporal induction; 547
s). On this release the proof's file list lacked the files the array now
uses (``nh_pe_bf16``, ``nh_fp32_add``, ``nh_add_bk``, ``nh_mul_csa``,
``nh_lzc``, ``nh_cg_reg``, ``nh_clock_gate``). With them added, the
flattened proof had not finished partitioning after 27 min (about 5,600
fragments; a partition log of 1 GB), and the same proof in the mutant run
was stopped by hand after 34 min. Three other forms were tried and
stopped, none of which could end within the script's limit of 3,600 s:
the hierarchy kept with a partition per bit (still partitioning after 22
min); the hierarchy kept, the PE pairs as black boxes and a partition per
bit (17,572 partitions at about 2.6 per second at one job, stopped after
3,152 proved); the hierarchy kept and one partition per module instance
(2,724 partitions, stopped after about 100 proved).

``dv/mutants/eqy/M12.eqy`` now reads the synthesis view of the
clock-gated registers, keeps the hierarchy, makes the PE pairs black boxes
on both sides and proves the logic of ``nh_mac_array`` itself as one
partition (``group *`` in its ``collect`` section). This is sound for this
mutant: it changes one line of ``nh_mac_array.v`` and no file of the PE
pairs, so gold and gate instantiate the same pair module, and eqy takes the
pairs' outputs as matched free inputs and checks their inputs. The mutant
run proved the designs equivalent in 19 s. To show that the proof can
fail, the same proof was run on a copy whose only change was a functional
one in ``nh_mac_array.v`` (``tile_done_fp`` taken from ``fdone_reg[3]``
instead of ``fdone_reg[4]``): eqy did not prove that partition (FAIL).
The proof does not show that the PE pairs themselves are unchanged; the
script's one-line replacement in the named file does.

No mutant is waived.

Run time
--------

Before the compiler cache (the runs under Results), on an 8-core machine
shared with other builds (load 4 to 28), two mutants at a time: a
unit-bench mutant took 63 to 340 s and a top-level mutant 320 to 620 s, of
which the smallcell top-level build at one make job was 325 to 400 s. The
run of 22 mutants took 5,241 s, with one of its two slots held for 34 min
by M12's stopped proof; the run of nine took 1,276 s, and the baseline
about 15 min beside it.

With the compiler cache and ``-O1``, measured on the same kind of machine
at a load of 25 to 40 (so every wall-clock figure is long), with the
``ci`` form on a few mutants at a time:

* ``run_mutants.py ci M19 M17 M06 M12 --jobs 3`` (``-Os``, the cache
  already holding the unmutated objects): 243 s. Baselines: smallcell top
  level 109 s, command processor 67 s, scratchpad 60 s; M06 24 s, M17
  22 s, M19 101 s (46 of 48 compiles from the cache), M12 150 s with its
  eqy proof.
* ``run_mutants.py ci M01 M22 M04 M09 M30 M21 --jobs 2`` from an empty
  cache (``-Os``): 2,381 s, all killed. Baselines: DMA bench 228 s,
  smallcell top level 888 s (its build 718 s at 3 make jobs). M01 175 s,
  M22 92 s, M09 823 s, M04 1,029 s (its test 262 s, to the cycle
  watchdog), M21 626 s, M30 668 s; 50 of 309 compiles came from the
  cache. Each of the four top-level mutants rebuilt the whole model (see
  below).
* The same plain smallcell top level compiled at ``-Os``, ``-O1`` and
  ``-O0`` of the fast-path files: about 600 s, 230 s and 125 s of compiler
  CPU; ``test_array_contention`` on the three builds at the same time:
  25, 24 and 49 s of CPU. The mutant builds use ``-O1`` (the runner's
  ``--ccache``): a third of the compile at the test speed of ``-Os``.
* ``run_mutants.py ci M10 M06 M08 --jobs 2`` with ``-O1`` from an empty
  cache: 340 s. Baselines: smallcell top level 244 s (two named tests
  included), scratchpad 51 s; M06 16 s, M10 70 s, M08 92 s.
* ``make mutants-ci CI_MUTANTS="M24 M12" MUTANTS_JOBS=2`` (the make
  target, ``-O1``, the cache holding the unmutated objects): 270 s,
  ``mutants (ci): pass``; baseline 86 s, M12 equivalent in 118 s with its
  proof, M24 killed in 193 s (its test 115 s).

What a top-level mutant costs depends on its line. Verilating every
top-level mutant of the table and comparing the generated C++ with the
unmutated copy's: for M12 no file differs (the lint sink drives nothing),
for M03, M08, M10, M14, M19, M20, M24 and M31 one to eight of the 41
files differ and the model's root header (``Vtop___024root.h``, included
by every file) is unchanged; M04, M09, M11, M15, M21, M23, M27, M28 and
M30 (nine of the 18) change the root header (a variable added or removed),
so every file of their build misses the cache and the build is a whole
compile (about 230 s of CPU at ``-O1``). Each top-level mutant also pays its own Verilation (54 s for
the smallcell top level on a lightly loaded machine) and link. A
unit-bench mutant costs its bench's Verilation and a few files.

Whole table, estimated from these runs (not run end to end with the
cache): about 5,400 s of CPU for the 30 mutants and their baselines (18
top-level mutants about 4,000 s, of which half are whole compiles; 12
unit-bench mutants about 500 s; baselines about 800 s; M12's proof),
against about 600 s (estimated) for the six mutants that continuous
integration ran before. Beside the suite on an 8-core machine, three at a time, that is
about 10 minutes more of the run's wall clock when the machine is
otherwise full (estimated; the run's figure is the next rehearsal's).
