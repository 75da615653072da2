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
    The ``mutants`` and ``mutants-baseline`` make targets.

Running
-------

``make mutants`` (where the top-level Makefile includes
``dv/mutants/mutants.mk``; otherwise
``make -f Makefile -f dv/mutants/mutants.mk mutants``) runs every mutant of
the table but those marked ``line changed`` or ``waived``, two at a time,
and writes each result back into the table (``run_mutants.py check`` only
checks that every old text still matches exactly one place). For one mutant
the script:

#. copies ``rtl/`` and ``dv/`` to ``build/mutants/<id>/`` and replaces the
   old text by the new text in the copy; an old text that matches no place
   is reported as ``line changed``, one that matches more than one place is
   an error;
#. runs the copy's own test runner on the one named test and configuration,
   ``python3 dv/run_tests.py --config smallcell -k <test> --jobs 1
   --no-pytest --build-root build/mutants/<id>/build`` from the copy (with
   ``--no-units`` for a top-level test), so that unit test benches, whose
   source lists are relative to the repository root, build the mutated copy
   too;
#. classifies the runner's result line: ``killed`` when the test fails (an
   assertion of a bound checker, a scoreboard error, or the testbench's
   cycle watchdog), ``survived`` when it passes, ``build error`` when the
   copy does not build, ``timeout`` when the runner's per-test wall-clock
   limit or the script's limit of 1,800 s per mutant runs out. A build
   error or a wall-clock time-out is not a kill;
#. for a survivor with a proof ``dv/mutants/eqy/<id>.eqy``, runs eqy with an
   unmutated copy of ``rtl/`` as gold and the mutant copy as gate; the
   result is ``equivalent`` when eqy proves the designs equivalent.

The target fails unless every mutant in use is killed, proved equivalent or
waived, at most two are waived, and the kinds are split 15 and 15.
``make mutants-baseline`` runs every named test once on an unmutated copy:
a test that fails there cannot kill anything.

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
listed. A mutant whose old text is gone when it runs is kept in the table as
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
unmutated design (``make mutants-baseline``: 19 of 19 when the run was made;
the test added for M21 was run on the unmutated design separately and
passes).

Results
-------

All mutants run on the smallcell, which has every drawn line. Of the 30
mutants in use, 28 are killed, 1 is proved equivalent and 1 survives (M02);
none is waived, so ``make mutants`` fails until the survivor has its test or
proof. The table gives the results of the runs described under Run time; M03,
M08 and M24 were killed by tests written for them and run with
``run_mutants.py run M08 M24 M03`` (the other mutants were not run again).

=====  ===========  ========  =============================  ===============
Id     Unit         Kind      Test                           Result
=====  ===========  ========  =============================  ===============
M01    DMA          datapath  dma/test_dma_four_channels     killed (a_bl_burst_cap)
M02    DMA          datapath  dma/test_dma_four_channels     survived, see below
M03    DMA          datapath  test_axi_wr_timeout            killed (time-out latency)
M04    vector       control   test_gemm_random               killed (cycle watchdog)
M05    DMA          control   dma/test_dma_four_channels     killed (a_w_len)
M06    common       datapath  spad/test_spad_random_traffic  killed (scoreboard)
M07    DMA          control   dma/test_dma_halo              killed (scoreboard)
M08    vector       control   test_abort_drain               killed (a_dr_row0)
M09    registers    datapath  test_reg_map                   killed (scoreboard)
M10    registers    datapath  test_ecc_poison                killed (scoreboard)
M11    cmdproc      datapath  test_fault_severity            killed (record)
M12    MAC array    datapath  test_gemm_random               equivalent (eqy), see below
M13    cmdproc      control   cmdproc/test_cp_issue_rate     line changed
M14    vector       control   test_gemm_random               killed (a_rsp_expected)
M15    opseq        control   test_gemm_random               killed (memory image)
M16    scratchpad   datapath  spad/test_spad_rmw_races       killed (scoreboard)
M17    cmdproc      control   cmdproc/test_cp_abort          killed (ring state)
M18    cmdproc      control   cmdproc/test_cp_order          killed (issue order)
M19    vector       control   test_gemm_random               killed (a_credit_max)
M20    opseq        datapath  test_gemm_layouts              killed (memory image)
M21    cmdproc      control   test_mut_jobend_error          killed (record written)
M22    DMA          datapath  dma/test_dma_axi_errors        killed (fault event)
M23    vector       datapath  test_gemm_random               killed (memory image)
M24    DMA          control   test_abort_halo                killed (write after abort)
M25    cmdproc      control   cmdproc/test_cp_parity         killed (retire order)
M26    DMA          control   dma/test_dma_halo              killed (scoreboard time-out)
M27    vector       datapath  test_gemm_random               killed (memory image)
M28    vector       datapath  test_gemm_random               killed (memory image)
M29    scratchpad   datapath  spad/test_spad_ecc_bits        killed (event address)
M30    opseq        control   test_desc_errors               killed (memory image)
M31    opseq        control   test_gemm_random               killed (memory image)
=====  ===========  ========  =============================  ===============

Five mutants first survived the test named for them and were then killed by
another; M03, M08 and M24 are described under Survivors. The other two: M09 (``inj_double_next`` cleared when not written) survived
``test_ecc_poison``, because the injector takes the double flag at arm time,
and is killed by ``test_reg_map``, which reads INJ_CTRL back; M21 (the
JOB_END descriptor error flag tied low) survived
``cmdproc/test_cp_desc_errors``, which has no bad JOB_END, and is killed by
``test_mut_jobend_error``, written for it (three bad JOB_END descriptors at
log severity: no completion record may be written, then a clean job).

Survivors
---------

M12, ``nh_mac_array.v``: ``^`` replaced by ``&`` in the reduction of the
unused bottom-edge B outputs, a lint sink that drives nothing. Equivalent:
eqy proves the mutated ``nh_mac_array`` (smallcell parameters) equivalent
to the design (``dv/mutants/eqy/M12.eqy``: 6,907 partitions, each proved by
the ``sat`` strategy's temporal induction, which is unbounded; 547 s).

M02, ``nh_dma_ralign.v``: the two channel bits of the realigned main beat
swapped. The channel travels with the beat into the scratchpad lane stage.
The lane stage's done-channel outputs, which nothing read, have been
removed; the channel still feeds the lane stage's per-channel counts of
pending scratchpad writes, which gate each channel's retirement
(``wr_idle``). The mutant swaps channels 1 and 2 consistently on the way in
and on the way out of those counts, so the counts stay balanced but are
kept on the wrong channel: a read descriptor of channel 1 or 2 can retire
while its last scratchpad writes still wait in the lane FIFO (a few
cycles), and the other channel waits for them instead. The mutant is
therefore not equivalent; no test of the suite makes a scratchpad access
that depends on the retired descriptor fall inside that window (not
analysed further: the window is the lane FIFO's occupancy). eqy on
``nh_dma`` (smallcell parameters) did not finish either: with the memories
mapped to flops the design split into 106,368 partitions (the run was
stopped before the proofs); with memories kept and the channel nets and
the lanes' internal nets left unmatched it split into 25,385 partitions, of
which 1,054 were proved by the ``sat`` strategy before the ``sby`` strategy
stopped on a memory cell of a lane FIFO (both runs before the outputs were
removed). The mutant stays a survivor: it needs a test that makes a
dependent scratchpad access race the retirement, or a waiver with this
reason.

M03, ``nh_dma_wr.v``: the channel of a write response time-out taken from
the ID of the last B response instead of the timed-out burst's ID. It
survived ``dma/test_dma_timeout``, whose last B response before the
time-out comes from the same channel. ``test_axi_wr_timeout`` drops the B of
channel 3's first burst while channel 2 streams bursts whose B responses
arrive up to the time-out (the test checks this from the memory agent's
log): the mutant charges the time-out to channel 2, channel 3's descriptor
keeps waiting, and the DMA_TIMEOUT event comes 1,419 cycles after the AW
instead of within AXI_TIMEOUT (1,200) plus 64: killed.

M08, ``nh_vector.v``: abort no longer clears the vector unit's drain row
counter. It survived ``test_array_ecc_swap``, whose abort comes with the
counter at zero. ``test_abort_drain`` aborts MATMULs of many short tiles
under drain back-pressure until a drain-port monitor has seen an abort
arrive between two vectors of one tile (two of six rounds); the clean
MATMUL after it then starts its first tile at a stale row and the vector
unit's checker (``a_dr_row0``) fires: killed.

M24, ``nh_dma_fill.v``: abort no longer drops a pending halo fill
operation. It survived ``dma/test_dma_abort``, whose transfers have no halo.
``test_abort_halo`` aborts four channels' halo reads while their fill
operations are queued: with the mutant the held operation walks once abort
falls and the DMA writes 12 pad words into the scratchpad after the abort:
killed.

No mutant is waived.

Run time
--------

The run of M03, M08 and M24 against their new tests took 269 s of
wall-clock time, two at a time (114 s, 116 s and 154 s each). The run of
2026-12-19 on an 8-core machine shared with other builds (load
about 10), two mutants at a time: the first 30 mutants (M01 to M30) took
1,475 s of wall-clock time and 36 min of user CPU (as ``time`` counts it).
Builds dominate: each mutant builds its own copy, so one mutant takes 30 to
80 s on a unit bench and 120 to 210 s on the smallcell top level (copy,
build and test). M09 (against ``test_reg_map``) and M31 then took 208 s,
and M21 (against ``test_mut_jobend_error``) 142 s. M12 with its eqy proof
took 685 s (the proof alone 547 s in an earlier run). The eqy attempts on
M02 took 13 min (ended on the memory cell) and 18 min (the partition step
alone, 106,368 partitions; stopped there).
