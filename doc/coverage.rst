Code coverage
=============

This page describes the coverage run of the test suite: how it is built and
started, what it measures, what it leaves out, and the figures of its last
run. The requirements (Verification and sign-off) set the goal: 90% of the
RTL's lines and branches, every exclusion with a reason, and the test plan's
cover points. ``make coverage`` measures and reports both configurations,
and the 90% goal is printed beside the measured figure, not checked.
Continuous integration measures the smallcell half from the suite's own run
and checks the goal (below).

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

In continuous integration
-------------------------

``.ci/run`` does not run the suite twice. It runs ``make test-coverage``::

    python3 dv/run_tests.py --config all --jobs N --coverage-in smallcell --build-root build/ci

which is ``make test``'s run (every test of both configurations, unit
benches and pytest suites, exit status non-zero on any failure) in which the
smallcell builds that contain RTL (the top level and the unit benches built
on the smallcell) are the coverage builds described below, with assertions
on as in every build; the smallcell tests run on them and each writes its
``coverage.dat``. The macrocell builds are the usual hierarchical ones
without coverage: a macrocell coverage build is flat (about 14 GB of
memory, and longer than the hierarchical build, which already lies on the
run's longest path), so the macrocell half is not measured in continuous
integration. After the suite the runner merges the data of the smallcell
tests that passed, prints and writes the report of the smallcell data set
(``build/ci/report/smallcell``) and checks it:

* it fails (exit status bit 2) when the coverage cannot be measured: the
  tool is missing, a passing smallcell test left no data, the RTL changed
  between builds, a database cannot be read, or the smallcell report is
  missing;
* it fails (bit 4) when the total of lines or of branches of ``rtl/`` is
  below 90%;
* the cover points are printed, hit and not hit, and are not checked: seven
  of them are not hit on the smallcell (Results), so a check of every
  cover point would fail every run.

The last line of the run says ``coverage (smallcell): PASS`` or ``FAIL``;
``.ci/run`` fails on a missing or failing verdict.

What was run of this form: the runner's ``--coverage-in smallcell`` on the
command processor and scratchpad unit benches alone (``python3
dv/run_tests.py --config smallcell -k spad/ -k cmdproc/ --no-pytest --jobs 3
--coverage-in smallcell``), before and after the build change below
(Build time). After it: 25 passed, 0 failed, the data of the 25 runs
merged, 96.8% of the lines (1,232 of 1,273) and 96.3% of the branches (494
of 513) of the files those benches contain, ``coverage (smallcell):
PASS`` (342 s with 3 jobs on the shared machine at a load of about 36;
both unit coverage builds took 268 s there). With two scratchpad tests
only (``-k spad/test_spad_ecc_bits -k spad/test_spad_rmw_races``), the
check fails as it must: 92.1% of the lines and 89.8% of the branches of
the files the bench contains, ``coverage (smallcell): FAIL``. The whole
suite in this form (``make test-coverage``, and so ``.ci/run`` with
coverage) was not run with this change: its first measure is the next
rehearsal of continuous integration.

Build time
----------

A coverage build of the smallcell top level used to take about 13 times as
long as the plain build (1,672 s against about 130 s in a rehearsal of
continuous integration). Verilator's output is not the cause: the coverage
build's C++ is 1.5 times the plain build's (30 MB of evaluation code
against 20 MB, functions of about 10,000 lines in both, and a 10 MB
constructor file that registers the 22,385 points). The time went into
gcc: every coverage point is a counter increment, a store, inside the long
evaluation functions, and gcc's value numbering (part of its redundancy
elimination, on at ``-Os``, Verilator's level for the evaluation code)
walks the stores before each load it examines, up to 1,000 alias queries
per access (``--param sccvn-max-alias-queries-per-access``, default
1,000). One generated file of the smallcell top level
(``Vtop___024root__9.cpp``, 1 MB) took 316 s of CPU, 78% of it in "alias
stmt walking" and 18% in "tree PRE" (``-ftime-report``).

Measured candidates, each on that file or on the smallcell top-level
coverage build alone (the runner's Verilator command with the option
added, then the generated ``make`` with 3 jobs; CPU seconds of the
compilers; a shared 8-core machine at a load of 25 to 40, so the
wall-clock figures are long):

.. list-table::
   :header-rows: 1

   * - Candidate
     - Measured
   * - plain build, for comparison (no coverage, one file per compiler run)
     - 706 s CPU
   * - coverage, as before (``-Os``, output groups of the make jobs)
     - 1,498 s CPU; make 1,713 s; its two largest groups 1,527 and 1,641 s
   * - ``-fno-tree-pre`` (one file)
     - 248 s CPU against 316 s: code hoisting still runs the same walk
   * - value-numbering limit 100 (one file; whole build)
     - 48 s CPU; whole build 1,078 s CPU, make 1,357 s (output groups of
       about 12 MB each still took 440 to 1,240 s)
   * - value-numbering limit 20 (a 1.8 MB file)
     - 30 s CPU (62 s at limit 100); ``-O1``: 24 s
   * - value-numbering limit 20 and one file per compiler run (kept)
     - 720 s CPU, Verilation 77 s, make 831 s; last file the 10 MB
       constructor at ``-O0``

Kept: ``-CFLAGS --param=sccvn-max-alias-queries-per-access=20`` and
``--output-groups 0`` on every coverage build (``COVERAGE_CXX_ARGS`` in
``dv/run_tests.py``). The optimization level stays ``-Os``; only the depth
of one analysis is bounded, and the counts are the simulation's, so the
figures do not depend on it. The same test on the old and the new coverage
build at the same time took 51 s and 49 s of CPU
(``test_array_contention``; 31 s on the plain build): the limit does not
slow the simulation, and a coverage build simulates about 1.6 times as
slowly as a plain one. The measured points, the exclusions file and the
90% goal are unchanged. Not changed: the number of make jobs (the runner's
``--jobs``) and output splitting (``--output-split-cfuncs``; the 10 MB
constructor file, compiled without optimization, is the build's last file).
The exclusions file holds no rule, so it plays no part in the build time.
The largest unit bench's coverage build (the DMA on the smallcell, with
these options) took 272 s with 3 make jobs at a load of about 28 (its plain
build: 139 s in the suite's last recorded times, ``dv/test_times.txt``).

The commands: the runner's build command (its ``build.log`` names it) with
the options of the row added, for example::

    verilator -cc --exe ... --coverage-line --coverage-user dv/coverage/nh_coverage.vlt \
        -CFLAGS --param=sccvn-max-alias-queries-per-access=20 --output-groups 0 -j 3 ...
    make -j 3 -C <build folder>/sim_build -f Vtop.mk

and, for one file, the compile command of the generated makefile with
``-ftime-report`` and the option of the row.


Build and collection
--------------------

* Every build whose sources include RTL (the top level of both
  configurations and the attention sequencer, command processor, DMA,
  scratchpad and SELECT engine unit test benches on each configuration they
  list) is compiled with Verilator's ``--coverage-line --coverage-user``,
  the exclusion file ``dv/coverage/nh_coverage.vlt`` and the C++ options
  of Build time, on top of the options of ``make test``:
  assertions on, X values randomized on the same fixed seed per
  configuration, the same cocotb seed per test. Toggle, expression and FSM
  coverage are not enabled.
* The bound checkers of ``dv/assertions`` carry no line or branch points in
  a coverage build (the rule of ``dv/coverage/nh_coverage_checkers.vlt``):
  the figures count the line and branch points of ``rtl/`` only, so the
  checkers' own counters were never read; their cover points (Verilator's
  user points) are kept with the same counts. Measured on the smallcell
  top level (the runner's coverage build with and without the rule, four
  top-level tests on each): every ``rtl/`` point and every cover point of
  each test's data equal, 1,409 checker line and branch points fewer,
  and the four tests 171 s of CPU against 185 s.
* The protocol-checker self-test benches (``axi4_chk``, ``axil_chk``,
  ``port_chk``) hold no RTL and are built and run without coverage: they
  drive the checkers directly, so their cover points say nothing about the
  design.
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

The report also lists every ``rtl/`` file (one module each) whose line or
branch figure is below the goal, with both of its figures.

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

Smallcell only. The macrocell half of ``make coverage`` needs a macrocell
coverage build (about 14 GB of memory), which was not run for this release:
the figures below are of the smallcell configuration and of the unit test
benches built on it. Measured on commit ``14b241d`` (this release's RTL;
no later commit of the release changes ``rtl/``) with::

    python3 dv/run_tests.py --config smallcell --coverage --jobs 2 --build-root <folder>
    python3 dv/coverage/nh_coverage.py --build-root <folder>

on a shared 8-core machine: 172 report lines, 172 passed and 0 failed, the
8 listed known failures run and still failing (they add no data); 4,374 s
of wall clock, 3,765 CPU seconds (1,822 s of builds, 1,943 s of tests). 139
passing test runs left coverage data: 85 top-level tests and 54 unit-bench
tests. The protocol-checker self-tests and the pytest suites hold no RTL and
add no data.

Lines and branches of ``rtl/`` covered, per folder (the last two columns:
the top-level tests alone, without the unit test benches):

===========  ===================  ===================  ===================  ===================
folder       lines                branches             lines, top level     branches, top level
===========  ===================  ===================  ===================  ===================
rtl/accum    100.0% (129/129)     100.0% (59/59)       100.0% (129/129)     100.0% (59/59)
rtl/array    99.4% (154/155)      98.8% (82/83)        99.4% (154/155)      98.8% (82/83)
rtl/attn     99.2% (644/649)      98.7% (394/399)      37.8% (245/649)      35.8% (143/399)
rtl/cmdproc  98.6% (894/907)      98.1% (366/373)      98.0% (889/907)      96.5% (360/373)
rtl/common   97.4% (222/228)      100.0% (97/97)       97.4% (222/228)      100.0% (97/97)
rtl/dma      99.0% (1550/1566)    98.5% (650/660)      98.5% (1543/1566)    97.9% (646/660)
rtl/fault    100.0% (195/195)     100.0% (71/71)       100.0% (195/195)     100.0% (71/71)
rtl/imptab   98.4% (379/385)      97.7% (215/220)      97.9% (377/385)      96.8% (213/220)
rtl/opseq    97.7% (1016/1040)    96.5% (576/597)      97.7% (1016/1040)    96.5% (576/597)
rtl/regs     100.0% (458/458)     100.0% (197/197)     100.0% (458/458)     100.0% (197/197)
rtl/spad     99.2% (259/261)      99.0% (97/98)        99.2% (259/261)      99.0% (97/98)
rtl/top      100.0% (5/5)         100.0% (6/6)         100.0% (5/5)         100.0% (6/6)
rtl/topk     99.3% (418/421)      98.9% (272/275)      99.3% (418/421)      98.9% (272/275)
rtl/vector   97.4% (2164/2222)    97.5% (1224/1256)    97.4% (2164/2222)    97.5% (1224/1256)
total        98.4% (8487/8621)    98.1% (4306/4391)    93.7% (8074/8621)    92.1% (4043/4391)
===========  ===================  ===================  ===================  ===================

Both totals, and every folder, are above the 90% goal with the unit
benches. At the top level alone ``rtl/attn`` is at 37.8% and 35.8%: the
sequencer is built but not enabled there (``ATTN_PRESENT`` 0), and only its
unit bench runs it. Verilator's own point counts on the same data: line
points 1843/1860 and branch points 3602/3672.

Files below 90% in lines or branches, and why:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - Reason
   * - ``rtl/array/nh_mul_csa.v``
     - 92.3% (12/13)
     - 75.0% (3/4)
     - a ``?:`` on an elaboration constant (more than one row left at the last level): its other
       arm does not occur for the widths instantiated
   * - ``rtl/attn/nh_attn_spmux.v``
     - 63.6% (7/11)
     - 60.0% (6/10)
     - the scratchpad select of the attention sequencer: at the top level the sequencer never
       requests the scratchpad (not enabled), and the unit bench does not contain this module
   * - ``rtl/common/nh_secded_enc.v``
     - 0.0% (0/6)
     - (no branch)
     - the body of a constant function, evaluated at elaboration only
   * - ``rtl/opseq/nh_opseq_klhdr.v``
     - 91.0% (71/78)
     - 85.2% (46/54)
     - the row-count check of a CONV or DWCONV with a keep list (the products OH*OW and times
       BATCH, states ``K_M1`` and ``K_M2``, and its error): no test runs a CONV or DWCONV with a
       keep list. The ``K_M1`` arm has counts only from evaluations before the first reset
       (random initial state)
   * - ``rtl/opseq/nh_opseq_pace.v``
     - 68.4% (13/19)
     - 75.0% (6/8)
     - the B-lead pacing mode exists only where ``ROW_PACE`` holds (equal A and B row slots, at
       least eight), that is in the macrocell; it cannot occur in the smallcell
   * - ``rtl/vector/nh_vec_fnu_eval.v``
     - 87.5% (28/32)
     - 89.5% (17/19)
     - the NaN and overflow results of the scaled table value (a NaN or maximum table sum, or an
       exponent above the FP32 range for a finite input): no test input reaches them

Cover points: 67 of the 74 ``cover property`` statements of
``dv/assertions`` hit, every one of them in a build. Not hit:

* ``nh_attn_route_chk.c_owned`` (the attention sequencer owns an engine):
  the sequencer is not enabled at the top level, where this checker is
  bound.
* ``nh_opseq_pace_chk.c_lead_paired``, ``nh_opseq_pace_chk.c_lead_a_alone``:
  the B-lead mode, macrocell only (above).
* ``nh_spad_chk.c_all_lanes_read`` (every read lane accepted in one cycle):
  hit on the macrocell in the first release's run, not on the smallcell in
  either run.
* ``nh_dma_klist_chk.c_failed_row`` (a keep-list row popped with a
  descriptor error or poison), ``nh_opseq_kloop_chk.c_zero_group`` (a zero
  group pushed by the k loop) and ``nh_opseq_kloop_chk.c_b_rotated`` (a
  GROUPED B segment with a byte rotation): not reached on the smallcell;
  whether they are reachable there, or need a test, was not analysed.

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

Exclusions: ``dv/coverage/nh_coverage.vlt`` holds no rule, so no exclusion
needs a reason; every point counts.

Not measured in this release: the macrocell (above), and so the figures of
both configurations merged; the earlier run's figures (98.9% lines and
99.0% branches, both configurations merged) are of the first release's
units and are not comparable with these.
