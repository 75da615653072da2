Code coverage
=============

This page describes the coverage run of the test suite: how it is built and
started, what it measures, what it leaves out, and the figures of its last
run. The requirements (Verification and sign-off) set the goal of the
coverage target that continuous integration adds once every unit runs at the
top level: 90% of the RTL's lines and branches, every exclusion with a
reason, and the test plan's cover points. Attention, the importance tables,
top-k selection, gather and scatter and BF16 are not built in this release,
so coverage is not a CI gate yet: ``make coverage`` measures and reports, and the 90% goal is
printed beside the measured figure, not checked.

Running
-------

``make coverage`` (from ``dv/coverage/coverage.mk``; without the top-level
include, ``make -f dv/coverage/coverage.mk coverage`` from the repository
root) runs::

    python3 dv/run_tests.py --config all --coverage --jobs N --build-root build/coverage

that is, the whole suite of ``make test`` on both configurations, with
coverage builds in their own folder so that they do not replace the builds
of ``make test``. ``make coverage-report`` (``python3
dv/coverage/nh_coverage.py``) prints the report again from the data of the
last run without running the suite.

The target fails only when the coverage cannot be measured:
``verilator_coverage`` is not on the path or is not of the release of
``verilator`` (checked before the suite starts), a test that passed left no
coverage data, the RTL changed between two of the run's builds (each
coverage build records the SHA-256 of every file under ``rtl/`` before it
compiles; points are placed by line and column, so builds of two revisions
of a file cannot be merged), or a database cannot be read or disagrees with
``verilator_coverage``'s own counts. It does not fail on the figures, nor
on a failing test: the runner still prints every test and the
closing ``N passed, N failed`` line, and ``make test`` is the gate for test
failures. Builds and test logs go to ``build/coverage/<configuration>`` and
``build/coverage/unit``; the reports go to ``build/coverage/report``.

Build and collection
--------------------

* Every build whose sources include RTL (the top level of both
  configurations and the command processor, DMA and scratchpad unit test
  benches on each configuration they list) is compiled with Verilator's
  ``--coverage-line --coverage-user`` and the exclusion file
  ``dv/coverage/nh_coverage.vlt``, on top of the options of ``make test``:
  assertions on, X values randomized on the same fixed seed per
  configuration, the same cocotb seed per test. Toggle, expression and FSM
  coverage are not enabled.
* The protocol-checker self-test benches (``axi4_chk``, ``axil_chk``) hold no
  RTL and are built and run without coverage: they drive the checkers
  directly, so their cover points say nothing about the design.
* Each test writes ``coverage.dat`` in its test folder when its simulation
  ends. Only tests that pass contribute: a failing test, a test that timed
  out and a listed known failure add no data, and the runner names them.
* ``verilator_coverage --write`` merges the data per configuration
  (``smallcell``, ``macrocell``) and for both together. The report also gives
  each figure for the top-level tests alone, without the unit test benches.

What is measured
----------------

The figures count the coverage points that Verilator places in the files
under ``rtl/``, per ``rtl/<unit>`` folder and in total:

Lines
    The source lines that carry a coverage point: a line of a statement
    block, of an ``if`` or ``else`` arm, of a ``case`` item, or a line with a
    ``?:`` operator. A line is covered when every point on it was hit. This
    is the figure that ``verilator_coverage --annotate`` prints as "lines
    with all attached points covered"; the report checks that both agree.

Branches
    Every point that marks one arm of a decision: the taken and the
    not-taken arm of each ``if`` (an ``if`` without ``else`` still has its
    not-taken point), both arms of each ``?:`` operator, each ``case`` item
    including ``default``, and each ``else if`` arm. Verilator files the
    first two as branch points and the others as line points; both kinds are
    counted here, and the report also prints Verilator's own line and branch
    point counts, which must equal ``verilator_coverage --report summary`` on
    the same data.

Cover points
    The SystemVerilog ``cover property`` statements of the checkers in
    ``dv/assertions`` (Verilator's user points), hit or not hit, with the
    statements that no build instantiates listed apart. The test plan's
    protocol-checker cover points are among them.

A point is hit when its count is at least one. Each source location counts
once: Verilator keeps a separate point for every parameterization of a
module (``nh_dma_rd`` and ``nh_dma_rd__pi5``), and these are folded into one
before the figures are taken, so a source arm is covered when any instance
of any parameterization took it. Counts inside generate loops are summed
over the instances in the same way.

Outputs, per data set in ``build/coverage/report/<smallcell|macrocell|both>``:
``summary.txt`` (the printed report), ``annotate/`` (every RTL source with
the count of each line; ``%000000`` marks a line none of whose points was
hit, ``~`` a line with some point not hit), ``rtl.info`` (the same data in
lcov form), ``points.txt`` (every cover point with its count), ``rtl.dat``
and ``covers.dat`` (the folded databases the figures come from) and
``merged.dat`` (the merged data as Verilator wrote it).

Not measured
------------

* Toggle, expression and FSM state or arc coverage.
* Continuous assignments without ``?:`` and module instances carry no point:
  a file made only of them is in neither figure. So is a module or a
  generate branch that no build elaborates; the report lists every
  ``rtl/`` file without a point.
* Coverage per instance: an arm taken in one instance of a module covers it
  for every instance.
* The memory agent's counters of the test plan (out-of-order and
  interleaved read bursts, 4 KiB ends, partial and zero strobes) are printed
  per test, not merged here.
* Functional coverage beyond the cover properties: the tests have no
  covergroups.
* The annotation reads the RTL sources at report time. The report warns and
  names the files when a source under ``rtl/`` no longer has the contents
  the builds compiled; their annotation then does not line up.

Exclusions
----------

None. An exclusion would be a ``coverage_off`` rule in
``dv/coverage/nh_coverage.vlt`` naming the file and lines, under a comment
that gives its reason; an excluded line has no point and is neither covered
nor missed. The points that cannot be hit in simulation (listed with the
results below) are left in the figures.

Results
-------

The last run was ``make coverage``'s command with ``--jobs 2`` on this
revision's tree, exported to a folder of its own so that no edit could land
during the run, on a shared 8-core machine: 167 report lines, 167 passed and
0 failed, 1,128 s of wall clock and 2,819 CPU seconds (1,468 s of builds,
1,351 s of tests). 142 test runs left coverage data: 76 on smallcell (37
top-level tests and 39 unit-bench tests) and 66 on macrocell (27 and 39).

Lines of ``rtl/`` covered, per folder (``both`` merges the two
configurations; the last column is both configurations' top-level tests
alone, without the unit test benches):

===========  =================  =================  =================  =================
folder       smallcell          macrocell          both               both, top level
===========  =================  =================  =================  =================
rtl/accum    100.0% (90/90)     100.0% (90/90)     100.0% (90/90)     100.0% (90/90)
rtl/array    100.0% (78/78)     100.0% (78/78)     100.0% (78/78)     100.0% (78/78)
rtl/cmdproc  98.2% (770/784)    97.7% (766/784)    98.2% (770/784)    97.7% (766/784)
rtl/common   95.3% (121/127)    95.3% (121/127)    95.5% (127/133)    95.5% (127/133)
rtl/dma      99.6% (1238/1243)  99.6% (1238/1243)  99.7% (1239/1243)  98.8% (1228/1243)
rtl/fault    100.0% (194/194)   99.5% (193/194)    100.0% (194/194)   100.0% (194/194)
rtl/opseq    98.6% (710/720)    97.4% (701/720)    98.9% (712/720)    98.9% (712/720)
rtl/regs     100.0% (408/408)   90.7% (370/408)    100.0% (408/408)   100.0% (408/408)
rtl/spad     99.2% (252/254)    100.0% (254/254)   100.0% (254/254)   99.2% (252/254)
rtl/vector   96.0% (403/420)    96.0% (403/420)    96.4% (405/420)    96.4% (405/420)
total        98.7% (4264/4318)  97.6% (4214/4318)  98.9% (4277/4324)  98.5% (4260/4324)
===========  =================  =================  =================  =================

Branches of ``rtl/`` covered:

===========  =================  =================  =================  =================
folder       smallcell          macrocell          both               both, top level
===========  =================  =================  =================  =================
rtl/accum    100.0% (37/37)     100.0% (37/37)     100.0% (37/37)     100.0% (37/37)
rtl/array    100.0% (38/38)     100.0% (38/38)     100.0% (38/38)     100.0% (38/38)
rtl/cmdproc  97.7% (335/343)    96.5% (331/343)    97.7% (335/343)    95.9% (329/343)
rtl/common   100.0% (54/54)     100.0% (54/54)     100.0% (58/58)     100.0% (58/58)
rtl/dma      99.2% (489/493)    99.2% (489/493)    99.4% (490/493)    98.6% (486/493)
rtl/fault    100.0% (71/71)     98.6% (70/71)      100.0% (71/71)     100.0% (71/71)
rtl/opseq    98.6% (345/350)    97.4% (341/350)    99.1% (347/350)    99.1% (347/350)
rtl/regs     100.0% (174/174)   88.5% (154/174)    100.0% (174/174)   100.0% (174/174)
rtl/spad     98.9% (93/94)      100.0% (94/94)     100.0% (94/94)     97.9% (92/94)
rtl/vector   97.5% (197/202)    97.0% (196/202)    98.0% (198/202)    98.0% (198/202)
total        98.8% (1833/1856)  97.2% (1804/1856)  99.0% (1842/1860)  98.4% (1830/1860)
===========  =================  =================  =================  =================

Both figures are above the 90% goal in each configuration. Verilator's own
point counts on the same data (both configurations): line points 887/892
and branch points 1589/1604. The macrocell's register and fault figures are
lower because, of the register and fault tests, only ``test_regs`` runs on
both configurations; the others run on the smallcell.

Lines not covered (both configurations merged), by what they do:

* Command processor: the fetch withdrawing a descriptor read request that
  was not yet accepted when an abort is under way; a job end that writes no
  completion record; a completion-record write request withdrawn before it
  is accepted, when the engines leave idle or a fault trigger arrives; the
  quiesce counter at its saturation value; the carry into the upper word of
  the 64-bit job cycle counter (2^32 cycles, beyond any test).
* DMA: the ``default`` arm of the channel state machine, which no value of
  its 2-bit state reaches (all four values are named states), and the
  SLVERR response returned to the command processor's port when its write
  burst times out.
* Operand sequencer: the capture of a checksum mismatch and its fault
  information (no test makes the drained tile differ from the checksum).
* Vector unit: the report of a poisoned operand word and the capture of its
  word index (no test delivers a poisoned word to the vector unit).
* Common cells: the body of the constant function that builds the SECDED
  encoder's row masks. Its value is taken at elaboration, so it never runs
  in simulation, and its points stay at zero in every build.
* Partly covered lines (some point not hit): the conditions of the arms
  above; a ``?:`` on the fetch's beats-per-descriptor parameter, whose value
  is not 1 in either configuration; the descriptor-error status of a job end
  (no job end starts with a descriptor error pending); a completion-record
  response that arrives when the engines are no longer idle; a DMA walk
  that ends with every burst already drained; and the operand sequencer's
  command stage holding a descriptor error that is not taken in the same
  cycle.

Cover points not hit:

* ``nh_axil_chk.c_rd_wr_contend`` (a register read and write waiting at once
  on an idle port) and ``nh_spad_bank_chk.c_scrub_slot_lost`` (the scrubber
  losing a corrected word's write-back slot to a client) were not hit in
  the run above; each now has a directed test, ``test_reg_contend`` (a read
  and a write started at the same register clock edge, 64 times) and
  ``test_ecc_scrub_contend`` (sixteen corrected words scrubbed under DMA
  traffic, with a probe that fails the test unless a slot was lost). Both
  tests pass, and a smallcell coverage run of those two tests alone
  (``python3 dv/run_tests.py --config smallcell -k _contend --coverage``)
  hits both cover points. The full coverage run has not been repeated, so
  the figures above do not include them.

Cover points removed because the case cannot occur in the design:

* ``nh_axi4_chk.c_w_before_aw`` (a W beat ahead of its AW on ``m_axi_*``):
  the DMA's write path queues a burst's W beats only at its AW handshake
  (the W order queue is pushed by the AW handshake, and the first W beat
  follows it by 3 cycles, see the DMA unit page, "Latency"), and the
  command processor's record writes take the same path, so no W beat can
  lead its AW. The AXI4-Lite checker's ``c_w_before_aw`` stays: the register
  port's manager may present W first.
* ``nh_axi4_chk.c_rd_max_len`` (a 256-beat read burst): bursts never cross a
  4 KiB boundary, so a burst has at most 4096 / (AXI data width / 8) beats,
  128 in the macrocell, and the smallcell caps bursts at 16 beats
  (``MAX_BURST_BEATS``). For the same reason ``nh_dma_chk.c_ar_cap_burst``
  and ``nh_dma_chk.c_aw_cap_burst`` (bursts of ``MAX_BURST_BEATS`` beats)
  cannot be hit on the macrocell, where that parameter is 256; they are
  kept because the smallcell hits them at 16 beats.

* ``nh_spad_chk.c_all_lanes_read`` (every read lane accepted in one cycle):
  hit on the macrocell, not on the smallcell.

At the time of that run ``dv/assertions`` held 42 cover properties, all
instantiated in a build; 38 were hit with both configurations merged, 37 on
the smallcell and 36 on the macrocell. Two of the four not hit have since
been removed (above), so 40 remain.

``rtl/`` files with no coverage point, and so in neither figure: those made
of instances and plain assignments only (the configuration wrappers,
``nh_npu_top``, ``nh_spad``, ``nh_pe_pair``, ``nh_reg_bridge``,
``nh_secded_dec``, ``nh_reset_sync``), the three include files, and the
common cells that no module instantiates in this release
(``nh_clock_gate``, ``nh_fifo_ram``, ``nh_lzc``, ``nh_parity``,
``nh_prefix_sum``, ``nh_skid_buf``).
