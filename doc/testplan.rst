Test plan
=========

This page lists the test suite of Nuthatch-NPU as ``make test`` runs it: the
top-level tests, what each checks, its configurations, its fixed seed and
where its expected values come from; the unit test benches (detailed in
:doc:`testplan_units`); the pytest suites of the reference model and the
software header; the protocol checkers and the cover points. Formal proofs,
coverage and mutation runs are described with their own targets.

Environment
-----------

The test bench is pyuvm on cocotb with Verilator, in ``dv/``:

* ``dv/env``: the environment, one class per module. ``NhEnv`` holds the
  clocks and resets, the memory agent, the register agent, the interrupt
  monitor, the cycle watchdog and the scoreboard; ``NhBaseTest`` brings the
  block out of reset and offers the ring, register and checking steps the
  tests share.
* Memory agent (``NhMemAgent``): a subordinate on ``m_axi_*`` built on
  cocotbext-axi's channel drivers and memory. The library's ``AxiRam``
  answers one read burst at a time and in order, so the agent schedules the
  responses itself: a read or write latency drawn per burst, ready read
  bursts of different IDs returned in random order and interleaved beat by
  beat, B responses of different IDs in random order, random stalls on all
  five channels through the library's pause generators, and error regions
  that answer SLVERR or DECERR on the beats they cover or drop a burst's
  response. It logs every burst with its cycles and every W beat with its
  WSTRB, and fails the test on a W beat count or WLAST that differs from
  the burst's AWLEN.
* Register agent (``NhRegAgent``): cocotbext-axi's ``AxiLiteMaster`` on
  ``clk_reg``, whose period is a configurable multiple of the core period
  with a random phase, with random stalls on all five channels.
* Ring and job builder (``NhJobBuilder``): places data, descriptors (from
  the model's encoders) and completion-record slots in the memory of the
  agent and of the model alike. ``NhArrayCase`` generates a random MATMUL,
  CONV or DWCONV with its operands, parameter records, DMA transfers and
  the independent INT32 reference from onnxruntime. ``NhFpArrayCase`` does
  the same on the floating-point path (BF16 operands of two bytes, FP32
  scale and bias records, FP32, BF16, INT32 and INT8 outputs) with float64
  and onnxruntime FP32 references and the error bound of the specified
  order; ``NhFpTest`` runs such cases. ``NhVecTest`` turns the model's VEC
  and FTAB_LOAD on and moves tensors and the function-table image between
  memory and the scratchpad around vector commands.
* Scoreboard (``NhScoreboard``): compares the memory image with the model's
  byte for byte where the model says the bytes are determined (the model's
  mask leaves out the cycle count of completion records and what an aborted
  job or a failed burst may have written), completion records, ring
  registers and the fault manager's first-error capture. A test whose
  scoreboard made no check fails.
* Interrupt monitor (``NhIrqMonitor``): time-stamps every change of
  ``irq_done``, ``irq_fault`` and ``fault_fatal``.
* Fault event monitor (``NhFaultEventMonitor``, started by the tests that
  use it): every event on the fault manager's input ports (source, job,
  info), so that a test can check an event that is not the first-error
  capture.
* Double-bit error checks (``NhPoisonChecks``): the events at the fault
  manager's inputs, FLT_STATUS, the SPAD_DBE, POISON and ECC_DBE_COUNT
  rises and the first-error capture of one round against the model.
* Edge-placed register driver (``NhAxilEdgeDriver``): drives ``s_axil_*``
  itself, one access at a time, with VALID first sampled at a chosen
  ``clk_reg`` edge after a reset release, and samples the port's READY
  levels per edge; the register agent's channel drivers are held off the
  port meanwhile (``NhRegAgent.release_bus``).
* Watchdog (``NhWatchdog``): fails the test when it runs past its cycle
  limit; the runner also stops a test at a wall-clock limit.
* Protocol checkers (``dv/assertions``): ``nh_axi4_chk`` on ``m_axi_*`` and
  ``nh_axil_chk`` on ``s_axil_*``, bound to ``nh_npu_top`` by
  ``nh_top_binds.sv`` (see below). ``NhEnv`` fails every top-level test at
  its start if either checker instance is missing from the design
  hierarchy, so no test runs without them. A failing assertion stops the
  simulation and fails the test.
* Issue-port checker (``nh_eng_port_chk``, bound by
  ``nh_eng_port_binds.sv`` to every engine with a command issue port: the
  DMA's four channel ports, the operand sequencer, the vector unit, the
  SELECT engine and the attention sequencer): ``a_ready_held``, an engine's
  ``cmd_ready``, once high, stays high until a command is taken or
  ``abort_req`` is high (interfaces, "Engine issue ports"; the command
  processor's single offer register would otherwise hold off every other
  engine). The SELECT engine, attention sequencer and DMA unit benches
  compile it too, so their driven issue ports are checked alone. Its
  self-test bench (``dv/tests/unit/port_chk``: the checker alone with two
  ports) runs legal traffic (ready held until a take, ready falling after a
  take, during ``abort_req`` and in reset, an offer waiting for ready) and
  a port that lowers ``cmd_ready`` on its own, which must stop the
  simulation with ``a_ready_held`` (``EXPECT_LOG``).

Every test starts from random initial state (Verilator ``--x-assign
unique --x-initial unique``, ``+verilator+rand+reset+2`` on a fixed seed per
configuration: 1711 smallcell, 2903 macrocell) with assertions on. Random
stimulus uses a numpy Generator seeded with the test's named seed; the
cocotb seed is derived from the test name. At the end of every top-level
test (unless the test turns it off because it leaves faults the model does
not model) FLT_STATUS and the first-error capture are compared with the
model. Expected values come from the model (``dv/model``), from
onnxruntime, or from the specification's own figures (register map, fault
table), never from the design.

Protocol checkers
-----------------

Both checkers start at the first reset (before it the design holds random
values) and check outside reset; the reset rules check during reset.

``nh_axi4_chk`` (core clock):

* handshakes: VALID held and payload stable until READY on AW, W, B, AR and
  R (``a_aw_stable``, ``a_w_stable``, ``a_b_stable``, ``a_ar_stable``,
  ``a_r_stable``);
* bursts: AxSIZE the full data width (``a_aw_size``, ``a_ar_size``), INCR
  (``a_aw_incr``, ``a_ar_incr``), the specified AxLOCK, AxCACHE, AxPROT and
  AxQOS (``a_aw_attr``, ``a_ar_attr``), beat-aligned addresses
  (``a_aw_align``, ``a_ar_align``), no burst across 4 KiB (``a_aw_4k``,
  ``a_ar_4k``), W beats and WLAST of each burst against its AWLEN in AW
  order, W leading or following its AW (``a_w_len``, ``a_w_runaway``,
  ``a_q_ovf``), RLAST exactly on the ARLEN-th beat (``a_r_last``);
* IDs: no AxID reused while outstanding (``a_ar_id_free``,
  ``a_aw_id_free``), IDs inside the pools plus the command processor's ID
  (``a_ar_id_range``, ``a_aw_id_range``), at most RD_BURSTS + 1 reads and
  WR_BURSTS + 1 writes in flight (``a_rd_inflight``, ``a_wr_inflight``), R
  and B only for outstanding IDs (``a_r_outstanding``, ``a_b_outstanding``),
  B only after the burst's last W beat (``a_b_after_w``);
* reset: AWVALID, WVALID and ARVALID low from the third core clock edge of
  a reset on (``a_reset_valid_low``).

``nh_axil_chk`` (register clock): VALID held and payload stable until READY
on all five channels; one access at a time (``a_one_aw``, ``a_one_w``,
``a_one_ar``) and never a read and a write accepted in one cycle
(``a_one_kind``); B only after AW and W (``a_b_after_aw_w``), R only after
AR (``a_r_after_ar``); BRESP and RRESP OKAY or SLVERR; BVALID and RVALID low
from the third register clock edge of a reset on (``a_reset_valid_low``).

Verilator is a two-state simulator: the ``$isunknown`` rules
(``a_valid_known``, ``a_known``) only act in a four-state simulator.

Each checker has a self-test bench of its own (``dv/tests/unit/axi4_chk``
and ``dv/tests/unit/axil_chk``: the checker alone as the top level, every
port driven by the test). A legal-traffic test (W ahead of AW, back-pressure
on every channel, interleaved R, bursts ending on 4 KiB, 256-beat bursts,
immediate ID reuse, the command processor's ID, every read ID in flight,
reset in the middle of a burst; for AXI4-Lite the three write orders,
SLVERR, back-pressure and a reset with a read open) must pass, on both
configurations for the AXI4 checker. Each violation test breaks one rule
and passes only when the simulation stops with that rule's assertion in
the log (``EXPECT_LOG``):

* ``nh_axi4_chk``: ``a_aw_stable`` (AWADDR changes before AWREADY),
  ``a_w_stable`` (WVALID falls before WREADY), ``a_ar_4k``, ``a_aw_size``,
  ``a_ar_incr`` (FIXED burst), ``a_ar_align``, ``a_w_len`` (early WLAST),
  ``a_ar_id_free`` (ID reused while outstanding), ``a_r_outstanding``,
  ``a_r_last`` (early RLAST), ``a_b_after_w``, ``a_aw_id_range`` and
  ``a_reset_valid_low``;
* ``nh_axil_chk``: ``a_one_aw`` (second AW while a write is open),
  ``a_one_kind`` (read and write accepted together), ``a_b_after_aw_w``,
  ``a_rresp_code`` (DECERR), ``a_r_stable`` and ``a_reset_valid_low``.

Running
-------

``python3 dv/run_tests.py [--config smallcell|macrocell|all] [-k PATTERN]...
[--jobs N] [--build-root DIR] [--no-build] [--no-units] [--no-pytest]
[--coverage] [--flat]``; ``-k`` may be given more than once (a test runs
when its name contains any of the patterns); ``--flat`` builds the
macrocell model without the hierarchical block of the PE pair
(``dv/env/nh_hier.vlt``; coverage builds are always flat). ``make test``
runs it with ``--config all --jobs $(JOBS)``,
``JOBS`` being the machine's core count unless given. ``--jobs`` defaults to
2; builds and logs go to ``build/dv`` unless ``--build-root`` names another
folder. With ``--coverage`` every build collects Verilator's line and user
coverage and the runner prints the line, branch and cover-point coverage;
its exit status then says only whether the coverage could be measured. It
runs:

* every top-level test ``dv/tests/test_*.py`` on the configurations its
  module names (``CONFIGS = ("smallcell", "macrocell")``, or ``CONFIG`` for
  one; smallcell when it names none), on the configuration wrappers built
  once each from ``rtl/nh_npu.f`` and every checker of ``dv/assertions``;
* every unit test bench ``dv/tests/unit/*/unit.toml`` (top level, sources,
  include folders, parameters per configuration), built once per
  configuration it lists, with each ``test_*.py`` of its folder on the
  configurations the module names (all of the unit's by default);
* the pytest suites ``dv/model/test_model.py``, ``dv/model/test_fp.py``,
  ``dv/model/test_vec.py``, ``dv/model/test_imp_model.py``,
  ``dv/model/test_attn_model.py``, ``dv/model/test_ext_model.py``,
  ``dv/model/test_attn_mm_model.py``, ``dv/model/test_vec_att_model.py``,
  ``dv/model/test_attn_compose_model.py``,
  ``dv/model/test_attn_compose_nibble_model.py``,
  ``dv/model/test_attn_many_model.py``, ``dv/model/test_attn_stream_model.py``,
  ``dv/model/test_int4_model.py``,
  ``dv/model/test_fp8_model.py``, ``dv/model/test_fp8_out_model.py``,
  ``dv/model/test_ecc_model.py``, ``dv/model/test_mass_model.py`` and
  ``dv/checks/test_*.py``.

A top-level module may declare ``PARTS`` (names of independent
measurements) and a ``combine`` function: each part then runs as a
simulator process of its own (report line ``MODULE[PART]``, the module's
seed, ``NH_PART`` naming the part), and the module's own line is its
combine step, run once every part has ended. The combine step fails when a
part failed or left no figures; otherwise the module's ``combine`` takes
every part's figures, prints the TARGET lines and returns the figures
missed, each a failure (``dv/env/nh_parts.py``). Run without ``NH_PART``,
the module runs its parts one after the other in one process and checks the
same figures. A module with ``PARTS`` may also declare ``PARTS_OF``, the
name of another module whose parts of those names run the same command from
the same seed with the same checks: the runner then runs each such part
once, as a part of the other module (report line ``OTHER[PART]``), and the
module's own line is its combine step over those parts' figures, beside the
other module's. A part that two modules share is a failure unless both list
it as a known failure; the module whose line is only a combine step fails
when the shared part fails, as if it had run the part itself. ``--coverage-in smallcell`` (``make test-coverage``, run by
continuous integration) runs the suite as ``make test`` with the smallcell
builds compiled for coverage, so that the coverage comes from the tests of
the suite's own run (:doc:`coverage`).

The macrocell runs the targets and the tests of what the smallcell lacks
(the 32 x 16 array and its B-lead pacing, 256-bit AXI with 16 read IDs, 16
banks, 32 vector lanes, 4,096 tokens and 16 heads); tests that name both
configurations run the same stimulus, sized from the configuration, on
each. No macrocell test was moved to the smallcell in this release: a move
needs the smallcell run to cover the same lines and cases as the macrocell
run it replaces, and the macrocell coverage of this release was not
measured (:doc:`coverage`, Results), so no test could be shown to qualify.
No test or case was dropped or shortened for suite time; the targets'
independent measurements run in parallel as parts instead.

Builds run two at a time, the two top levels first, each with ``--jobs``
make jobs, while the tests of finished builds already run, ``--jobs`` at a
time, longest first: by the CPU time each took in the previous run in the
same build folder, or on a clean clone by ``dv/test_times.txt`` (written by
``--save-times``: from a full run, or, for the tests a partial run ran to
their end, merged into the file); a failed run does not lower a test's
expected time, and a test without one counts as 30 s. ``--build-only``
makes the builds and runs no test (a build under the memory lock, its
tests later with ``--no-build``). The runner prints ``BUILDS done: N of M
built`` once no build is running (continuous integration starts the
macrocell elaboration after it) and
one line per test and configuration (PASS, FAIL, or KNOWN for a failure
listed in ``dv/known_failures.txt``), the number of listed failures that ran
and still fail, each listed test that now passes, each listed name that
matches no test, the wall-clock and CPU time of the run, and ``N passed, N
failed``; it exits non-zero when a failure not listed occurs. A test that
crashes, times
out (900 s of wall clock unless its module sets ``TIMEOUT_S``), reports no
result or cannot be built is a failure. Known-failure lines name the
top-level module (``test_deadline``), the unit and module
(``dma/test_dma_poison``) or the pytest file, optionally with ``:CONFIG``.

Top-level tests
---------------

"Model" means that the memory image (byte for byte, where determined), the
completion records, the ring registers and, where faults occur, FLT_STATUS
and the first-error capture are compared with the model. Seeds are the
named ``SEED_*`` constants of each module. s = smallcell, m = macrocell.

Rings, jobs and registers
~~~~~~~~~~~~~~~~~~~~~~~~~

test_single_job, test_many_jobs, test_completion_irq, test_ring_enable,
test_sem_abort, test_semaphores, test_fences and test_dma_random run with
the register clock period drawn from the test's seed between 1.3 and 8.0
core periods (random phase) and a 20 % stall probability on every AXI4-Lite
channel, so that every doorbell, poll and W1C of those tests crosses the
register bridge at another ratio under traffic; the other tests use 4.0
and no stalls unless stated.

.. list-table::
   :header-rows: 1
   :widths: 18 8 52 22

   * - Test (seed)
     - Config
     - Checks
     - Expected values
   * - test_single_job (0x51A1)
     - s, m
     - JOB_BEGIN, an unaligned DMA read into the scratchpad, a fenced DMA
       write to another unaligned address, JOB_END with IRQ_EN, stalls on
       every AXI channel: record, irq_done and its W1C clear, IRQ_STATUS,
       RING_CONS and idle state, STATUS not busy, destination equal to the
       source.
     - model; source data
   * - test_many_jobs (0x3A7B)
     - s, m
     - Ring sizes 8 and 16. Two rounds in which a long ring-1 job runs while
       a second ring-1 job and then a ring-0 job are queued (checked to be
       queued before the long job's record): records written in the order
       long job, ring-0 job, second ring-1 job (ring 0 at the job boundary,
       no preemption). Ten short jobs alternating between the rings, both
       indices wrapping; memory after every round and every pair of jobs.
     - model; priority rule of the architecture
   * - test_completion_irq (0xC917)
     - s, m
     - Eight jobs alternating between the rings with and without IRQ_EN:
       record job id and status, cycle count above zero and at most the
       cycles from the doorbell to the record's last W beat, IRQ_STATUS,
       irq_done rising exactly once per IRQ_EN job and after the record's
       B response, never without IRQ_EN. Two IRQ_EN jobs without a clear: one
       rise, level kept. Done masked: IRQ_RAW and IRQ_STATUS set, line low,
       unmasking raises it, W1C drops it. Memory after every job.
     - model; register map (interrupts); JOB_END rule of the descriptors
   * - test_ring_enable (0xE7AB)
     - s, m
     - Ring 1 disabled with a job behind its doorbell: no read of its
       entries for 3,000 cycles and no record, while a ring-0 job runs;
       enabling it runs the job. CTRL.enable 0 with a job on each ring: no
       descriptor read, no record; enabling runs both, ring 0's first.
       RING_CONS, RING_STATE (except while CTRL.enable is 0, see below),
       records and memory after each step.
     - model; register map (CTRL, rings)
   * - test_semaphores (0x5E3A)
     - s, m
     - A chain DMA0 read, DMA1 write back, DMA2 read again, DMA3 write out,
       ordered only by semaphores 1 to 3 under long read latency; a matmul
       whose three loads signal counting semaphore 4, three NOPs each take
       one count and the last signals 5, the MATMUL waits on 5 and signals
       6, the result DMA waits on 6. Chained copy equal to the source,
       INT8 result.
     - model; onnxruntime with the requantization formula
   * - test_fences (0xFE7C)
     - s, m
     - The same kind of chain ordered by a FENCE descriptor and by the FENCE
       header flag, and a fenced matmul with its fenced result write.
     - model; onnxruntime
   * - test_regs (0x5E61)
     - s, m
     - ID, VERSION, CFG0 to CFG3; reset values of FLT_MASK, FLT_SEV0/1,
       FLT_STATUS, IRQ_STATUS; random values through every RW register of
       the control, fault and ring blocks with their writable masks at three
       register clock ratios (the first drawn in 1.1 to 6.5, then 0.6 to 7.0
       with a random phase); RO registers unchanged by writes; W1C of
       IRQ_STATUS and FLT_STATUS, IRQ_RAW ahead of the mask, irq_fault
       following status and mask, FLT_CLEAR; SLVERR on unmapped offsets and
       service afterwards; 35 % stall probability on every AXI4-Lite
       channel.
     - register map; configuration table; model
   * - test_reg_map (0x4E61)
     - s
     - Every register's reset value straight out of reset, RW fields with
       byte strobes, RO, W1, W1S and W1C behaviour and every unmapped offset
       at three register clock ratios with back-pressure; LS_INJ (reset
       0x80000000, group field RW, bit 31 RO, an arm of groups 5..7 taken at
       once with no event) and FLT_SEV1 reset 0x00000009.
     - register map
   * - test_cmdq_parity (0xC0DE)
     - s, m
     - Two CMDQ_INJ injections (different word and bit): each next job fails
       with CMDQ_PARITY, writes no record, halts ring 0; FLT_STATUS,
       first-error source, irq_fault; clean job after the restart.
     - model
   * - test_desc_errors (0xDE5C)
     - s, m
     - DESC at log severity: jobs each with one illegal descriptor
       (unknown opcode, GATHER bit, zero row bytes, unaligned A, zero stride,
       the reserved IN_FMT 5, SELECT, VEC not present, wrong job id, JOB_BEGIN inside a
       job, and ATTN as the configuration has it: not present, or fourteen
       ATTN descriptor errors of the attention sequencer page, one a work
       area that fits only without the K buffer rows' padding, each with its
       own fault record and the opcode in ``flt_info[7:0]``) before a valid
       copy: every record's status (DESC_ERR or NO_ENGINE) and the DESC
       count. Default severity: the bad descriptor
       aborts its job; a descriptor outside a job is a fault while no job
       runs; ring state and fault record.
     - model
   * - test_mut_jobend_error (0x7E0D)
     - s
     - DESC at log severity: three JOB_END descriptors with a descriptor error
       (another job's id, a reserved body word, header bits 31:28) write no
       completion record and end their job; memory, ring registers and fault
       record against the model; a clean job afterwards completes. Written for a
       planted fault that no other test caught (see the mutation page).
     - model
   * - test_abort_sw (0xAB07)
     - s, m
     - CTRL.abort during a ring-0 job with reads and writes in flight on all
       channels, W stalled so that an accepted AW still owes W beats, a
       ring-1 job behind it. The abort is checked to come in the middle of
       the job's writes. No write of the aborted job lands after the abort
       point (register write answered plus 16 core cycles): every W beat
       into its destinations or record slot after it has WSTRB zero (the
       ring-1 job's writes, which rightly follow, are not counted); every
       burst answered, STATUS idle, ring 0 halted with RING_CONS =
       RING_PROD, irq_fault, SW_ABORT capture with the job id, record slot
       untouched; the ring-1 job completes; after RING_CTRL.restart a new
       ring-0 job completes.
     - model; abort rule of the architecture
   * - test_sem_abort (0x5EAB)
     - s, m
     - A job waiting on a semaphore that nothing signals: active, ring
       running, no record, no fault (the model agrees it is hung);
       CTRL.abort ends it (SW_ABORT with the job id, ring halted, engines
       idle, the waiting write never issued, record slot untouched). The
       next job puts a write waiting on a semaphore the previous job had
       signalled ahead of the read that signals it: the copy is correct
       only if the semaphores were cleared.
     - model; abort and semaphore rules of the architecture
   * - test_static_err_wait (0x57A7)
     - s
     - A descriptor with a static error takes no semaphore. Default
       severities: JOB_BEGIN with WAIT_EN on semaphore 3 (nothing signals
       it), NOP, JOB_END complete with DESC_ERR outside a job within 20,000
       cycles: RING_CONS past them, no job active, no record, three DESC
       events, capture naming the JOB_BEGIN's descriptor address; a copy job
       afterwards completes. DESC at log severity, inside jobs: an unknown
       opcode, reserved header bit 28 on a DMA and IRQ_EN on a NOP, each with
       WAIT_EN on a semaphore nothing signals; an unknown opcode waiting on
       the one count a read signals, which the write behind it needs; a NOP
       with IRQ_EN, WAIT_EN and SIG_EN whose signal a later write waits on:
       records DESC_ERR, copies correct, DESC count. Default severity: a NOP
       with IRQ_EN and WAIT_EN aborts its job (ring halted, capture naming
       the NOP); a copy job after the restart completes.
     - model; semaphore and static-check rules of the command processor
       page
   * - test_wait_distance (0x3A17)
     - s
     - Ring 0 of 64 entries, deadline 0, WDOG_LIMIT 0: a DMA0 write waiting
       on semaphore 7 and the DMA1 read that signals it 15, 16 and 24
       descriptors later (NOPs between). 15: record OK, copy in memory. 16
       and 24 at the default severity: the job aborts within 20,000 cycles,
       capture DESC of the job naming the waiting DMA's descriptor address,
       ring halted, no record, destination untouched. 16 and 24 at DESC log
       severity: record DESC_ERR, the waiting DMA wrote nothing, a check job
       finds the signalling DMA's data in the scratchpad. At log severity
       also: a failed waiter with SIG_EN whose signal a fenced write waits
       on; the signaller on the waiter's own channel right behind it with 14
       NOPs after it; no signaller, the next job's 14 descriptors behind the
       JOB_END filling the queue (that job completes OK); a NOP waiting
       outside a job with 14 NOPs behind it (the queue not full) does not
       wait: it and the NOPs behind it complete with DESC_ERR at once
       (capture naming it, RING_CONS past them); a JOB_BEGIN with reserved
       header bit 28, a NOP waiting on semaphore 3, 12 NOPs and a JOB_END
       (the queue not full either) complete with DESC_ERR at once, since
       the failed JOB_BEGIN starts no job and leaves the fetch at the job
       boundary (capture naming the JOB_BEGIN, RING_CONS past them, DESC
       count); then a copy job completes.
     - model; wait-distance rule of the command processor page
       ("Semaphores")
   * - test_wait_outside_job (0x0A49)
     - s, m
     - A descriptor outside a job takes no semaphore. Default severities,
       rings of 64 entries; before job 0x4A (JOB_BEGIN, NOP, JOB_END with a
       record and IRQ_EN), descriptors of job 0x49 with WAIT_EN on
       semaphores nothing signals: a DMA0 write of 64 bytes from scratchpad
       0x100 right after reset and the zero sweep on ring 0, the same on
       ring 1, two DMAs (channels 2 and 3), a NOP, a FENCE (ring 1), a
       MATMUL, an IMP_CLEAR (ring 1), a VEC CVT, a NOP fetched behind the
       JOB_END of a running copy job, and on ring 0 and on ring 1 a JOB_BEGIN
       of job 0x49 with each kind of static error (header bits 28 and 31 of
       w0; KL_SLOT, KL_EN, bits 7 and 31 of w1; IRQ_EN; WAIT_EN; SIG_EN;
       w3; w15) followed by a NOP and a DMA1 write with WAIT_EN and a
       JOB_END, all outside a job since the failed JOB_BEGIN starts none.
       Ring 1 left behind a failed JOB_BEGIN and a NOP (without, then with
       WAIT_EN) with nothing more on it: a copy job on ring 0 (its write
       waiting on the read's signal) runs; ring 1 then gets a waiting DMA
       and the JOB_END (outside a job) and job 0x4A. Each case within
       20,000 cycles: RING_CONS past everything and the ring idle, both
       rings' registers, STATUS, the events at the fault manager's inputs
       exactly one DESC per outside descriptor (its JOB field, its
       descriptor address), FLT_STATUS, the DESC count, the capture, job
       0x4A's record OK and irq_done (and the copy jobs' records), no engine
       issue but the copy jobs', abort_req never high, the memory image.
     - model; job check and semaphore rules of the command processor page
   * - test_deadline (0xDEAD)
     - s, m
     - A 2,000-cycle deadline on a job of 16 blocks of DMA traffic at 100 to
       200 cycles of read latency (a job that completes without the fault
       fails the test, so the stimulus is known to outlast the deadline):
       DEADLINE fault, irq_fault no earlier than the deadline after the
       first AR, no write of the job after the fault, record slot untouched,
       engines idle, ring halted; after a restart a job with a generous
       deadline and one without complete.
     - model
   * - test_reg_port_reset (0x29E5)
     - s
     - Both resets asserted together and released together at three points
       of the register period, at register periods of 0.5 to 8 core periods
       (random clk_reg phase per ratio); an ID read (AR) and a write (AW
       and W together) with a read-back of RING1_BASE_LO, each with its
       VALID first sampled at each of the edges 2 to 8 after the release
       (edge 2 is the earliest AXI allows), placed by ``NhAxilEdgeDriver``:
       every access answered within a bound (OKAY, ID 0x4E484E50, the
       written value under the writable mask), the port's reset held for
       exactly edges 1 and 2, ARREADY, AWREADY and WREADY low at those edges
       and at the edge after, no handshake while the port is in reset.
     - register map; integration page (resets, AXI4-Lite subordinate);
       common cells (reset synchronizer)
   * - test_reset_traffic (0x4E5E)
     - s, m
     - Two resets of both domains in the middle of traffic (random point,
       random length 3 to 20 cycles): checkers quiet (including the reset
       rules), every register at its reset value, outputs low; then a clean
       job matches a model restarted from the memory the reset left.
     - model
   * - test_axi_errors (0xAE55)
     - s, m
     - SLVERR on a DMA read burst, DECERR on a DMA write burst, SLVERR on a
       descriptor fetch inside a job, DECERR on a completion-record write:
       each fault record (source, job, burst address where specified) and
       FLT_STATUS, ring halted, engines idle, clean job after the restart.
     - model
   * - test_axi_timeout (0x7103)
     - s, m
     - A read burst whose response never comes: DMA_TIMEOUT within
       AXI_TIMEOUT plus 64 cycles of the AR as first error; QUIESCE after
       QUIESCE_LIMIT, fault_fatal held until reset; after the reset a clean
       job passes.
     - model; register map (timers)

The ring-state comparison of test_ring_enable leaves out the window in
which CTRL.enable is 0 with descriptors pending: the command processor page
defines "running" by the ring's own enable and its pending descriptors and
does not name CTRL.enable, and the model shows such a ring idle while the
design shows it running; the point is open in the specification.

DMA
~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 52 22

   * - Test (seed)
     - Config
     - Checks
     - Expected values
   * - test_dma_random (0xD4A1)
     - s, m
     - Eight jobs of 3-D transfers with random row length, rows, planes and
       strides at any byte alignment, rows across 4 KiB, MAX_LEN 0 to 255,
       halo padding with a random pad byte, scratchpad-to-scratchpad copies,
       scratchpad address wrap, all four channels, stressed memory; memory
       after every job.
     - model
   * - test_dma_target (0x9000)
     - m
     - 68 KiB 3-D read (17 x 16 rows of 256 bytes, row stride 320) from an
       unaligned start at 100-cycle latency without R back-pressure: R beats
       over the cycles from the first AR to the last R beat, printed, at
       least 0.90; data against the model.
     - target of the requirements; model

Compute path
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 52 22

   * - Test (seed)
     - Config
     - Checks
     - Expected values
   * - test_gemm_random (0x6E33)
     - s
     - Random matmuls with edge tiles in M, N and K, both layouts of A and
       B, signed and unsigned operands, zero points, bias, per-channel
       requantization, clip, INT8 and INT32 outputs, stressed memory.
     - model; INT32 against MatMulInteger
   * - test_int4_gemm_random (0x1404)
     - s, m
     - Random matmuls with INT4 weights (packed two channels per byte, odd
       channel counts, 4-bit zero points with random bits 7:4 of record
       byte 9), both layouts of A and B, signed and unsigned operands,
       bias, requantization, clip, INT8 and INT32 outputs, stressed memory.
     - model; INT32 against MatMulInteger on weights widened to int8
   * - test_int4_conv_random (0x2404)
     - s, m
     - Random convolutions (kernel, stride, dilation, batch, halo, both
       weight layouts) and depthwise convolutions with INT4 weights, INT8
       and INT32 outputs, stressed memory.
     - model; INT32 against ConvInteger on weights widened to int8
   * - test_int4_modes (0x4E44)
     - s
     - INT4 weights with a keep list (COUNT below M, INT8 output), HM_N with
       HEAD_N = 2*ARRAY_COLS, HM_K, both together, C_TRANS, FP_PATH, FP32 and
       BF16 outputs; descriptor errors: HM_N with HEAD_N = ARRAY_COLS,
       GROUPED, A_PLANE, the reserved IN_FMT codes 5 and 15.
     - model; INT32 against NumPy on the unpacked weights
   * - test_int4_abort_drain (0xAD84)
     - s
     - The rounds of test_abort_drain with INT4 weights: CTRL.abort inside
       the two-half drain of an INT4 tile under drain back-pressure, then a
       clean INT4 MATMUL.
     - model; MatMulInteger
   * - test_int4_matmul_target (0x1900)
     - m
     - INT4-weight 256x256x256, operands resident, INT8 output: issue to
       completion at most 19,000 cycles (16,384 ideal), PERF_BUSY too.
     - target of the specification; model; MatMulInteger
   * - test_gemm_layouts (0x6E35)
     - s
     - Every combination of A and B layout and signedness with edge tiles,
       INT32 wrap modulo 2^32 and INT8 saturation.
     - model; MatMulInteger
   * - test_gemm_macro (0x6E34)
     - m
     - Random matmuls over several row tiles and column blocks of the 32x16
       array.
     - model; MatMulInteger
   * - test_conv_random (0xC0F1), test_dwconv_random (0xD3C7)
     - s
     - Random convolutions and depthwise convolutions: kernel, stride and
       dilation, batch, halo by the DMA with the input zero point or a
       pre-padded input, both weight layouts, INT8 and INT32 outputs.
     - model; ConvInteger
   * - test_conv_macro (0xC0F2)
     - m
     - Convolution and depthwise convolution on the macrocell.
     - model; ConvInteger
   * - test_array_no_bubble (0xB0B1), test_array_no_bubble_macro (0xB0B2),
       test_array_block_switch (0xB10C), test_array_block_switch_macro
       (0xB10D)
     - s; m; s; m
     - A read-only monitor at the array edge counts cycles without a valid
       k-step between a command's first and last k-step with the scratchpad
       uncontended: zero.
     - operand sequencer rule of the requirements; model; onnxruntime
   * - test_array_contention (0xC047)
     - s
     - GEMM and convolution while DMA traffic loads every bank, three
       SPAD_PRIO settings: results exact.
     - model; onnxruntime
   * - test_array_ecc_swap (0xECC5)
     - s
     - A double-bit error in an operand word read across a buffer swap: the
       job aborts with the fault record, nothing written after the abort,
       engine idle.
     - model; fault table
   * - test_matmul_target (0x3800)
     - m
     - INT8 256x256x256 with operands resident: cycles from the ARRAY issue
       to its completion, printed, at most 38,000; result against the model
       and onnxruntime.
     - target of the requirements; model; MatMulInteger
   * - test_requant_edges (0x5EC1)
     - s
     - Every shift byte 0 to 255, multipliers of both signs at their
       extremes, output zero points at both ends, exact rounding ties of
       both signs with their neighbours, saturation at both ends, INT32
       biases whose sum wraps, INT8 and INT32 outputs; fails if a stimulus
       class was missed.
     - model; MatMulInteger with the requantization formula
   * - test_requant_clip (0xC11F)
     - s
     - Clip bounds met from both sides: ReLU, equal bounds, inverted bounds
       (CLIP_HI everywhere), random bounds over random operands.
     - model; MatMulInteger with the requantization formula
   * - test_requant_acc_wrap (0xACC3)
     - s
     - MATMUL with K = 45,000 over a scratchpad image of near-extreme bytes
       (addresses wrapping at the scratchpad size): every INT32 accumulator
       wraps modulo 2^32; INT32 output with bias and INT8 output.
     - model; MatMulInteger on the operands gathered by the specification's
       addressing
   * - test_vector_during_drain (0x7EC5)
     - s
     - Legal CVT descriptors (built: OK, on a private scratch region above
       the MATMUL's data) and FTAB_LOAD descriptors with REGIONS zero
       (DESC_ERR) issued while long MATMULs drain (INT8 and INT32 outputs):
       each accepted and completed with the model's status while drain
       vectors still enter, each token six cycles after the first free
       pipeline cycle; DESC events with the opcode; MATMUL and CVT results
       against the model, no scratchpad write outside the output rows and
       the CVT outputs, every CVT output word written. The model runs with
       the release's built VEC operations.
     - model; onnxruntime; vector unit page

Floating point and vector commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

"Float64" means each stored value lies within the error bound of the
specified order and roundings around a float64 NumPy evaluation: for a BF16
sum of K products, ``(ceil(K/2) + 3) * 2^-24`` times the sum of absolute
terms (partial sums E and O of ceil(K/2) terms, E + O, bias and scale),
plus half an ulp of the output format; "onnxruntime FP32" adds
``K * 2^-24`` of that sum for onnxruntime's own order (its CPU provider has
no BF16 MatMul or Conv kernel: the BF16 operands are widened to FP32
exactly and run as FP32 MatMul and Conv). For FP8 inputs the float64
operands are decoded by ml_dtypes and the onnxruntime operands by
onnxruntime's own Cast of the ONNX types FLOAT8E4M3FN and FLOAT8E5M2 to
FLOAT (neither through the model); the products of two FP8 values are exact
in FP32, so the bound is that of BF16. A result whose float64 reference is
not finite (a NaN or infinity operand reached it) must be a NaN where the
reference is a NaN and the same infinity where it is one (INT32 and INT8
outputs: the conversion of NaN to 0, or the saturated value).

.. list-table::
   :header-rows: 1
   :widths: 18 8 52 22

   * - Test (seed)
     - Config
     - Checks
     - Expected values
   * - test_bf16_gemm_random (0xBF16)
     - s
     - Random BF16 matmuls with edge tiles in M, N and K, K-contiguous A and
       B, FP32 bias and scale, every output format (FP32, BF16, INT32, INT8
       with zero point, saturation and clip), stressed memory.
     - model (bit for bit); float64; onnxruntime FP32
   * - test_bf16_conv_random (0xBFC0), test_bf16_dwconv_random (0xBFD0)
     - s
     - Random BF16 convolutions (stride 2, dilation 2 and both pinned) and
       depthwise convolutions: kernels, batches, halos by the DMA or padded
       inputs, every output format.
     - model; float64; onnxruntime FP32 Conv
   * - test_bf16_kmajor (0xBFA7)
     - s
     - BF16 MATMUL with A_KMAJOR, B_KMAJOR and both; CONV with K-major
       weights.
     - model; float64; onnxruntime FP32
   * - test_int8_fp_outputs (0x18F0)
     - s
     - INT8 MATMUL, CONV and DWCONV with FP32 and BF16 outputs: INT32 bias,
       FP32 scale (some negative), random shift bytes that this path
       ignores.
     - model; float64 of the exact accumulator; MatMulInteger and
       ConvInteger
   * - test_bf16_special (0xBF5E)
     - s
     - Signed zeros, infinities, NaN with payload, subnormal inputs, products
       that flush to zero, E + O overflow, -0 through a negative scale, FP32
       bias -0, +inf, NaN and a subnormal; FP32 and BF16 outputs.
     - the conventions evaluated on fractions in the test; model
   * - test_bf16_order (0xBF0D)
     - s
     - BF16 MATMUL 16x4x33 over +-12 octaves and a directed row (1 and five
       2^-24): every FP32 result equals the even/odd order evaluated on
       fractions; the outputs for which one running sum differs are counted
       and must exist (39 of 64 in the last run).
     - the accumulation order evaluated on fractions in the test; model
   * - test_bf16_abort_drain (0xBFAB)
     - s
     - CTRL.abort after a quarter of a BF16 MATMUL's drain vectors: no write
       after the abort, ring halted, fault record, no record; then a BF16
       MATMUL and CONV run clean.
     - model; float64; onnxruntime FP32
   * - test_bf16_macro (0xBF32)
     - m
     - BF16 MATMULs with edge tiles in M and N (FP32 and BF16 outputs, one
       with K-major B), a stride-2 convolution, a dilated depthwise
       convolution of 20 channels with INT8 output and clip, an INT8 MATMUL
       with FP32 output, on the 32x16 array (two rows per drain vector).
     - model; float64; onnxruntime FP32; MatMulInteger
   * - test_bf16_matmul_target (0xBF38)
     - m
     - BF16 256x256x256 with operands resident: cycles from issue to
       completion, printed, at most 76,000 (the INT8 target times the MAC
       ratio of 2).
     - INT8 target of the requirements scaled; model; float64
   * - test_bf16_record_zero_point (0xBF09)
     - s, m
     - BF16 MATMUL whose records carry a nonzero B zero point (byte 9), DESC
       at log: in channel 0 (DESC_ERR, operand-sequencer DESC event with
       check bit 4, nothing written); in the second column block (DESC_ERR,
       the first block written, the others keep their fill); in the third
       block with three row tiles per block (every tile of the first two
       blocks written); in a pruned head's record with HM_N (OK, kept heads
       written); with every head pruned and with KL_TOKENS COUNT 0 (no
       record read: OK, nothing written).
     - the specification's rule in the test; model (bit for bit)
   * - test_fp8_matmul_random (0xF8A1)
     - s, m
     - FP8 E4M3 and E5M2 MATMULs, each format in the four layouts (A [M][K]
       or [K][M], B [N][K] or [K][N]) with random M, N, K (edge tiles), one
       byte per element, random finite codes (a narrow or the whole exponent
       range), OUT_FMT FP32, BF16, INT32 and INT8 (zero point, saturation,
       clip), FP32 bias and scale; in half of the cases special codes (NaN of
       both signs, E5M2 infinities, the largest finite value, subnormals, -0)
       in A and B, and at least one result of a non-finite reference;
       stressed memory; no fault event. Then per format a job of two K = 2
       MATMULs over rows of special and boundary codes against four B
       columns (FP32 output without bias; BF16 output with biases -0, +inf,
       NaN and 1; a -1 scale column). Two long-K cases: K = 512 (rows of 512
       bytes) and K = 777 with both sides K-major.
     - model (bit for bit); float64; onnxruntime FP32 (FP8 Cast); the rules
       evaluated on fractions (format definitions written in the model's
       self-tests, not the model's widening) for the special-value job
   * - test_fp8_conv_random (0xF8C0)
     - s, m
     - Per format five CONVs (stride 2, dilation 2 and both pinned, then
       random kernels, strides, dilations, batches; halos by the DMA with
       pad byte 0x00 or padded inputs at a pitch of C rounded up to 8
       bytes; both weight layouts, the K-major row ``(ky*KW + kx)*C_PITCH +
       c``) and three DWCONVs (one dilated), random output formats, special
       codes in the input of some cases; stressed memory.
     - model; float64; onnxruntime FP32 Conv (FP8 Cast)
   * - test_fp8_modes (0xF83D)
     - s, m
     - FP8 MATMULs with KL_TOKENS (COUNT below M), HM_N (HEAD_N =
       ARRAY_COLS), HM_K (HEAD_K = 8 elements, special codes in A), both
       head masks with a keep list (BF16 output), C_TRANS with BF16 and FP32
       outputs: record OK, rows at or past COUNT and columns of pruned heads
       keep their fill.
     - model; float64 on the kept terms
   * - test_fp8_imp_head (0xF81E)
     - s
     - IMP_HEAD without GROUPED on FP8 MATMULs (E4M3 onto head 0 over three
       row tiles and two column blocks; E5M2 with a negative scale column
       onto the last head), FP32 output: head scores, token scores zero.
     - float32 sums of ``|v|`` of the stored outputs in the test; model;
       float64
   * - test_fp8_desc_errors (0xF8DE)
     - s, m
     - DESC at log severity, one job per case, each with the failing command
       and then a legal FP8 MATMUL of the same operands: for each format
       A_ZP, A_SIGNED, B_SIGNED, K = 32768, CONV with A_ZP and DWCONV with
       B_SIGNED (check bit 4), SPARSE (check bit 5), GROUPED (info not fixed
       by the model), a record with a nonzero B zero point in the second
       column block (check bit 4, the first block written); IN_FMT 5 to 15
       (check bit 4). Each: job record DESC_ERR, first-error capture (DESC,
       the job, info, FLT_STATUS), one DESC event, the failing command's
       columns keep their fill, the legal MATMUL's output written. Default
       severity: an FP8 MATMUL with A_SIGNED aborts its job and halts ring
       0 (fault record, ring registers); after the restart a job with an
       E4M3 and an E5M2 MATMUL completes OK.
     - the FP8 rules in the test; model (bit for bit)
   * - test_fp8_abort_drain (0xF8AB)
     - s
     - CTRL.abort after a quarter of an E4M3 MATMUL's drain vectors (64
       tiles, later tiles still emitted): no write after the abort, ring
       halted, fault record, no record; then an E5M2 MATMUL, an E4M3 CONV
       and an E5M2 DWCONV run clean.
     - model; float64; onnxruntime FP32 (FP8 Cast)
   * - test_fp8_matmul_rate (0xF838)
     - m
     - FP8 E4M3 and E5M2 256x256x256 with operands resident (K-contiguous,
       BF16 output): cycles from issue to completion, printed, at most the
       BF16 target test's bound for the same shape (its INT8 target times
       the MAC ratio, 76,000; read from that test's constants), as FP8 runs
       at the BF16 rate.
     - BF16 bound; model; float64
   * - test_fp8_out_drain_mix (0xF8D8)
     - s, m
     - Per round one job: an FP8-output MATMUL (BF16 or INT8 input, K of 1
       to 4, E4M3 and E5M2 in turn) and, right after it without a fence,
       six VEC CVTs from FP32 (wide exponents and specials) to E5M2, E4M3,
       FP32, BF16, INT8 and E5M2 transposed in a random order, then the
       MATMUL's FP32 twin; at least one VEC issued before the MATMUL's
       completion in every round (engine-port issue and completion cycles;
       two or three per round in the last run). Four rounds (smallcell), two
       (macrocell).
     - model (bit for bit); table conversion of the twin and of each CVT's
       input
   * - test_fp8_out_matmul (0xF80A)
     - s, m
     - FP8 E4M3 and E5M2 outputs (OUT_F8 with OUT_FMT 0 and 1): per input
       format (INT8, BF16, FP8 E4M3, FP8 E5M2) and output format one random
       MATMUL (edge tiles, the four layouts in turn, columns scaled into
       saturation, the subnormals, near the largest value and near 1,
       mostly power-of-two scales and biases; special FP8 codes in half of
       the FP8-input cases; CLIP_EN and bounds set in some, random OUT_ZP
       and OUT_SIGNED, all ignored), each with its FP32 twin (the same
       command with OUT_FMT FP32) in one job, output regions copied back
       with their spare bytes, stressed memory; saturated, subnormal,
       rounding-to-zero and NaN results reached. Then per input and output
       format a K = 2 MATMUL whose row 0 gives ``v`` equal to each boundary
       value of both formats (ties to even among normals and subnormals, a
       value above a tie whose BF16 rounding is the tie, half the smallest
       subnormal and beside it, the subnormal/normal border, the largest
       value and the tie above it, huge values, infinities, NaN, signed
       zeros) and whose other rows move them by exact factors or give
       specials (signed zeros, NaN, infinity or the largest value); INT4
       weights too. The macrocell runs three random cases and three
       boundary jobs.
     - model (bit for bit); the table conversion of the model's self-tests
       applied to the stored FP32 twin; float64; onnxruntime FP32; the
       rules evaluated on fractions for the boundary jobs
   * - test_fp8_out_conv (0xF80C)
     - s, m
     - Per input format (INT8, BF16, FP8 E4M3, FP8 E5M2) a CONV (random
       kernel, stride, dilation, batch, halo by the DMA or padded input,
       either weight layout) and a DWCONV with an FP8 output (formats
       alternating), columns scaled as in test_fp8_out_matmul, special
       codes in the FP8 inputs, each with its FP32 twin; stressed memory;
       saturated, subnormal and NaN results reached. The macrocell runs an
       INT8 CONV and an E4M3 DWCONV.
     - model; table conversion of the twin; float64; onnxruntime FP32 Conv
   * - test_fp8_out_ctrans (0xF8C7)
     - s, m
     - C_TRANS with FP8 outputs (element ``(m, n)`` at ``C + n*C_stride +
       m``): M and N with edge tiles in both directions, one row, one
       column, three tile rows, from INT8, BF16 and both FP8 inputs, both
       FP8 formats, each with a transposed FP32 twin; the regions copied
       back whole (spare bytes of each column unchanged). The macrocell runs
       the first and the last shape.
     - model; table conversion of the twin; float64; onnxruntime FP32
   * - test_fp8_out_modes (0xF83E)
     - s, m
     - FP8-output MATMULs with their FP32 twins under one keep-list slot:
       COUNT below M (E4M3 input, E4M3 output), HM_N with two of four heads
       kept (INT8 input, E5M2 output), HM_K over five K ranges (E5M2 input
       with special codes, E4M3 output), a keep list with HM_N and C_TRANS
       (BF16 input, E5M2 output); both output regions filled with random
       bytes first, so that the rows at or past COUNT and the columns of
       pruned heads must keep the fill. The macrocell runs the HM_N and the
       transposed case.
     - model (bit for bit); table conversion of the twin (written results);
       float64 and onnxruntime FP32 except with HM_K
   * - test_fp8_out_sweep (0xF85E)
     - s, m
     - The lanes' FP32-to-FP8 conversion over 18,688 FP32 values by VEC CVT
       to E4M3 and to E5M2: both signs, every exponent from 2^-18 to 2^17,
       every value of the seven mantissa bits below the exponent, each with
       the low 16 bits zero (exact ties: 252 of E4M3, 246 of E5M2) and with
       bit 0 set, then zeros, FP32 subnormals, the largest FP32 values,
       infinities and NaNs with payloads; jobs of 2,048 values (smallcell)
       or 8,192 (macrocell).
     - model (bit for bit); table conversion of the model's self-tests of
       each input value
   * - test_fp8_out_vec (0xF87E)
     - s, m
     - One job per FP8 format: every VEC OP with an output stage (CVT from
       FP32, BF16, int8, uint8 and INT32; ADD with a tensor B and MUL with a
       row-broadcast B in mixed formats; AFFINE with clip and with
       per-column pairs and TRANSPOSE; EXP, GELU, SILU, RECIP, RSQRT, RMAX,
       RSUM transposed, SOFTMAX, LAYERNORM; transposed CVTs of a partial
       tensor and of whole vectors; AFFINE of the whole-vector tensor) with
       OUT_F8, OUT_ZP and OUT_SIGNED set (ignored), each followed by its
       FP32 twin; FP32 inputs from 2^-24 to 2^20 with NaN, infinities, zeros,
       an FP32 subnormal and rounding ties of both formats; saturated,
       subnormal, rounding-to-zero and NaN results reached. The macrocell
       runs the E5M2 job.
     - model (bit for bit); table conversion of the twin
   * - test_fp8_out_desc_errors (0xF8D0)
     - s, m
     - DESC at log severity, one job per case, each with the failing
       descriptor and then a legal FP8-output command: MATMUL with OUT_F8
       and OUT_FMT 2 (INT8 input) and 3 (BF16), CONV with 2 (E4M3), DWCONV
       with 3 (E5M2), all check bit 6; VEC CVT with OUT_F8 and OUT_FMT 2 and
       3, VEC REQUANT and ATT_P2 with OUT_F8 (DESC info opcode VEC); OUT_F8
       on NOP,
       DMA, IMP_CLEAR, FTAB_LOAD and ATTN (the command processor's static
       error). Each: record DESC_ERR, first-error capture against the model
       (DESC, the job, the info where fixed), one DESC event, the failing
       command's region keeps its fill, the next command's region written.
       Default severity: a VEC with OUT_F8 and OUT_FMT 3 aborts its job and
       halts ring 0; after the restart an FP8-output MATMUL and CVT
       complete OK. The macrocell runs the first case of each group and the
       abort.
     - the specification's rules in the test; model (bit for bit)
   * - test_fp8_out_abort_drain (0xAD8F)
     - s, m
     - The rounds of test_abort_drain with INT8 inputs and an FP8 E4M3
       output (every tile through the floating-point path's FP8
       conversion), CTRL.abort at a random point under drain back-pressure:
       SW_ABORT record, ring halted, no completion record, no vector-unit
       scratchpad write and no result write after the abort, an abort
       inside a tile's drain in at least one round; after each restart an
       FP8 E4M3-input MATMUL with an E5M2 output and its FP32 twin. Six
       rounds.
     - model; table conversion of the twin; float64
   * - test_vec_ops (0x7E0A)
     - s, m
     - Every VEC OP over tensors with a partial last vector: CVT among the
       four formats (and uint8), ADD and MUL with tensor and row-broadcast B
       in mixed formats, AFFINE with scalar parameters and clip and with
       per-column pairs and a transposed store, REQUANT with byte clip in
       both signednesses, EXP, GELU, SILU, RECIP, RSQRT, RMAX, RSUM
       (transposed), SOFTMAX, LAYERNORM.
     - model (bit for bit)
   * - test_vec_ftab (0xF7AB)
     - s
     - EXP with no region loaded (FTAB status, event info, job aborted);
       FTAB_LOAD with zero regions, a reserved bit or an unaligned address;
       partial loads (RECIP, then RSQRT_E and RSQRT_O packed) and every OP
       against the regions it needs; DESC and FTAB counts; a full load.
     - model; descriptor formats ("VECTOR commands")
   * - test_vec_ftab_checks (0xF7AC)
     - s
     - The steps of test_vec_ftab with the model's VEC operations set to
       the release's built ones (``VEC_OPS_BUILT``): FTAB status and event,
       FTAB_LOAD errors and partial loads as there; a legal VEC of a built
       OP with its regions loaded (CVT, EXP, RECIP, RSQRT) completes OK with
       the model's results, one of SILU, GELU, SOFTMAX, LAYERNORM with
       NO_ENGINE and writes nothing; the model's statuses after the partial
       and the full loads.
     - model; descriptor formats ("VECTOR commands")
   * - test_vec_ftab_bounds (0xB0DD)
     - s
     - EXP, RECIP, RSQRT, SILU and GELU over every exponent field of both
       signs (subnormals, infinities and NaN included): worst relative error
       printed and within the specification's bounds where the result is
       normal; tails of SILU and GELU.
     - model; float64 against the error-bound table
   * - test_vec_drain_wait (0x7E16)
     - s, m
     - Legal CVT (built: OK, on a private scratch region above the
       MATMUL's data) and REGIONS-zero FTAB_LOAD (DESC_ERR) descriptors
       submitted at six shares of the drain of an INT8 64x64x2 MATMUL and a
       BF16 MATMUL with FP32 output: each enters the pipeline 1 to 16
       cycles after its acceptance (a token: its completion less six; the
       CVT: its item's progress pulse) and completes with the model's
       status; at least one was held behind drain vectors in every cycle
       before its entry; the longest wait is printed; MATMUL and CVT
       results against the model.
     - VECTOR window of the vector unit page; model; onnxruntime; float64
   * - test_vec_abort (0x7EAB)
     - s
     - CTRL.abort during a SOFTMAX: no vector write later than 16 cycles
       after it, no memory write, ring halted, fault record; then EXP,
       SOFTMAX and CVT on the table loaded before the abort.
     - model
   * - test_vec_rate (0x7E8A)
     - m
     - Cycles from issue to completion of each VEC class, printed and each at
       most the specification's bound (vectors at ``max(lane passes, words /
       VEC_SP_LANES)`` cycles each plus the vector unit page's latency):
       CVT, ADD, MUL with a row-broadcast B and AFFINE over 16 rows of 256
       INT8 elements; EXP, SILU and GELU to INT8, RECIP and RSQRT to BF16;
       SOFTMAX and LAYERNORM over 16 rows of 128 (one vector per cycle per
       pass, rows overlapped); a transposed CVT in whole words; ATT_P1 with
       ATT_INIT, ATT_P2 and ATT_IMP over 16 rows of 256 positions.
     - rates of the specification; model (bit for bit)
   * - test_vec_abort_classes (0x7EAC)
     - s
     - CTRL.abort (after the first vector writes) and a JOB_BEGIN deadline
       (middle of a reference run's span) during an ADD, a GELU, a SOFTMAX,
       a LAYERNORM, a transposed CVT and an ATT_P2: no vector-unit write
       granted from the cycle ``abort_req`` rises (scratchpad write
       monitor), no write of the job in memory, ring halted, fault record
       (SW_ABORT, DEADLINE), no record, STATUS idle; the class's job
       correct after each abort.
     - model; abort rules of the vector unit page
   * - test_vec_drain_race (0x7ED7)
     - s
     - A VEC submitted after a tenth of a 32x32x16 MATMUL's drain, on its
       own scratchpad region, for each drain output format: INT8 against a
       SOFTMAX, INT32 against an ADD with a BF16 row, BF16 against a GELU,
       FP32 against a LAYERNORM; drain vectors accepted while the VEC ran
       (printed); both results bit for bit.
     - model; onnxruntime; float64
   * - test_vec_fp_drain_mix (0x7EF5)
     - s, m
     - Floating-point drains (BF16 MATMULs with FP32, BF16 or INT8 output,
       an INT8 MATMUL with FP_PATH and INT8 or INT32 output, K 1 to 8) with
       VEC commands of every class on their own data in the same job:
       elementwise (CVT, ADD, MUL, AFFINE, REQUANT), EXP, RECIP, RSQRT,
       SILU, GELU, SOFTMAX, LAYERNORM, RMAX, RSUM, ATT_P1, ATT_FLAG, ATT_P2,
       ATT_IMP; four batches submitted at shares of the drain plus 0 to 15
       cycles; half the jobs with back-pressure (DMA scratchpad reads at the
       highest priority, the vector unit at the lowest). Every output, the
       attention state, the P buffer and the importance-table image bit for
       bit; every VEC status OK; every drain vector delivered; a VEC of
       every class accepted while the drain streamed; lane items entering 1
       to 8 cycles after and before a drain vector (``progress`` against
       ``dr_valid`` and ``dr_ready``) at every distance 1..8 (histogram
       printed). Cost of the order hazard as a bound: beside a streaming
       BF16 drain (K 1) an AFFINE started at offsets 0, 3 and 7 holds the
       drain at most 3 cycles plus its read and write beats per item
       entered, plus the command's reserved cycle, 2 * NB32 write cycles
       behind the lead reads and 4 repeats of the first item's reserved
       cycle, plus the held cycles of the drain alone.
     - model; vector unit page ("Lane datapath, reduction tree and
       operation classes", order hazard and its cost; "Sources and
       credits")

Faults, ECC, watchdogs and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 52 22

   * - Test (seed)
     - Config
     - Checks
     - Expected values
   * - test_fault_mgr (0xF417)
     - s
     - Sticky status, mask, log and fatal severity, counters, first-error
       capture and W1C from real faults.
     - model's fault record
   * - test_fault_severity (0x5E77)
     - s
     - One source at log, abort and fatal severity inside a job.
     - model's fault record
   * - test_fault_saturate (0x5A7F)
     - s
     - Saturation of the per-source event counters.
     - register map; model
   * - test_ecc_inject (0xECC1), test_ecc_poison (0xDB1E), test_ecc_scrub
       (0x5C2B)
     - s
     - Single-bit injection corrected and reported; a double-bit word in a
       DMA store source goes out with WSTRB zero and aborts the job; the
       scrubber corrects and reports in idle cycles at its interval.
     - model; register map; fault table
   * - test_watchdog_progress (0x3D07)
     - s
     - No watchdog expiry while engines progress; the command processor's
       watchdog expires on a semaphore wait that nothing signals.
     - reference counters in the test; model
   * - test_watchdog_target (0x3D06)
     - m
     - Cycles from a watchdog counter's expiry to irq_fault, printed, at
       most 16.
     - target of the requirements; model
   * - test_perf_counters (0x9E2F)
     - s
     - PERF_* counters against the beats and stall cycles the test counts on
       the AXI4 port and the engines' busy levels.
     - the test's own AXI monitor
   * - test_fault_sev_sources (0x5E78)
     - s, m
     - The severity halves no other test covers, each inside a job: DMA_WR,
       CPL_WRITE, SPAD_DBE with POISON at log (record with the error
       status, ring running; the poisoned beat's bytes keep their old
       content); SPAD_SBE and WATCHDOG (CTRL, semaphore wait) at abort;
       SW_ABORT, DEADLINE, CMDQ_PARITY and FETCH at log still abort. Per case
       FLT_STATUS, the counter, the capture, irq_fault; per abort ring halted,
       no record, nothing landed after irq_fault, restart and a clean job.
     - model; fault table
   * - test_axi_timeout_log (0x7105)
     - s, m
     - DMA_TIMEOUT at log on a dropped read response: the job runs on to its
       record (status AXI_TIMEOUT), no QUIESCE, ring running, a second job
       on the same channels completes with the burst still open.
     - model; fault table
   * - test_axi_wr_timeout (0x7104)
     - s, m
     - A dropped write response on channel 3 while channel 2's B responses
       keep arriving (checked from the agent's log): DMA_TIMEOUT charged to
       the dropped burst (capture: job, AWADDR) within AXI_TIMEOUT + 64
       cycles of its AW, no write landing after it, no record; QUIESCE fatal
       until reset; a clean job after the reset. Written for planted fault
       M03.
     - model; fault table
   * - test_abort_drain (0xAD8A)
     - s, m
     - CTRL.abort during a MATMUL of many short INT32 tiles with DMA
       traffic beside it and the vector unit at the lowest scratchpad
       priority (drain back-pressure from other clients); a drain-port
       monitor must see at least one of six aborts arrive between two
       vectors of one tile. SW_ABORT capture, ring halted, no record, no
       vector-unit write and no AXI write of the result after the abort;
       after a restart a clean MATMUL of another shape is exact. Written for
       planted fault M08.
     - model; onnxruntime; abort rule of the architecture
   * - test_abort_halo (0xAB0F)
     - s, m
     - CTRL.abort while four channels' halo fills are queued (fewer DMA
       scratchpad writes than pad words before the abort, checked): no DMA
       scratchpad write more than two cycles after the abort request, for
       500 cycles past idle; capture, ring, record; a clean halo job after
       the restart. Written for planted fault M24.
     - model; abort rule of the architecture
   * - test_checksum_inj (0xC5A1)
     - s, m
     - CSUM_INJ on a random PE's product, then accumulator: CHECKSUM first
       error naming the job and tile 0 (ti_c_addr, bank 0), FLT_COUNT12, the
       job aborts with no record and no AXI write, the arm self-clears; a
       clean MATMUL afterwards.
     - fault table; register map; model; onnxruntime
   * - test_ecc_scrub_contend (0x5C2C)
     - s
     - Sixteen injected single-bit errors scrubbed under DMA traffic in
       every bank; a bank probe must see a scrub write-back slot lost to a
       client. Each word reported exactly once and repaired, no DBE, data
       intact. Smallcell only: the macrocell walk is 65,536 words.
     - register map; scratchpad unit page; model
   * - test_vec_poison (0x7EC9)
     - s, m
     - A double-bit error in the parameter record of column block 1, SPAD_DBE
       at log and masked: POISON at log (MATMUL and job complete with status
       POISON, ring running) and at abort (no record, ring halted, no AXI
       write); FLT_STATUS exactly SPAD_DBE and POISON, FLT_COUNT10, irq_fault,
       capture SPAD_DBE (client VEC, word, job) or POISON (job, address);
       clean MATMUL afterwards.
     - vector unit page; fault table; model; onnxruntime
   * - test_vec_softmax_poison (0x7E5F)
     - s
     - A double-bit error injected in an A word of a SOFTMAX (row 3) and of a
       LAYERNORM (row 2) and in a ``gamma``/``beta`` pair word, POISON at
       log: POISON record, FLT_STATUS, POISON count, irq_fault, capture
       SPAD_DBE or POISON with the word; rows before the poisoned row as the
       model, the poisoned row and later rows not written, no vector write
       after the completion, STATUS idle; a SOFTMAX poisoned at abort
       severity (ring halted, no write from ``abort_req``, fault record);
       clean SOFTMAX and LAYERNORM after each case.
     - model for the written rows; poison rules of the vector unit page
   * - test_reg_contend (0x4C0D)
     - s, m
     - 64 register reads and writes started at the same register clock edge
       on an idle port (random ratio, stalls): each answered, reads return
       the last value written, an unmapped read answers SLVERR beside a
       write that lands.
     - register map
   * - test_reg_latency (0x1A7E)
     - s
     - 32 reads of ID and 32 writes of INJ_ADDR on an idle port with the
       register clock at a quarter of the core clock, no stalls, each
       started at a different core-cycle offset: 10 or 11 ``clk_reg``
       cycles from the AR handshake to RVALID and from the last AW or W
       handshake to BVALID at ``s_axil_*``, ID data, OKAY responses.
     - register map ("Access rules"); register unit page (latency count)
   * - test_dma_poison_abort (0xD0A5)
     - s
     - The ECC injection (word mode, two bits) poisons word 133 as a DMA
       stores 512 bytes at scratchpad 0x400; the next job's DMA reads the
       region back to memory. At the default severities (SPAD_DBE's abort
       reaches the channel first) and with SPAD_DBE at log and masked: the
       job aborts, FLT_STATUS SPAD_DBE and POISON, FLT_COUNT9, FLT_COUNT10
       and ECC_DBE_COUNT each rise by one, the events at the fault
       manager's inputs (``NhFaultEventMonitor``) are exactly SPAD_DBE
       (client DMA, the word) and POISON (AxADDR of the write burst of the
       poisoned beat), the capture is one of them, a poisoned beat that went
       out has WSTRB zero and belongs to that burst, nothing lands after
       irq_fault, ring halted, no record; a clean job after the restart.
     - model (``nh_ecc``); fault table
   * - test_matmul_acc_c_poison (0xACC9)
     - s
     - SPAD_DBE and POISON at log; the ECC injection poisons the first word
       of the INT32 partial of a GROUPED INT8 MATMUL with ACC_C (two row
       tiles, row-major partial): record status POISON, FLT_STATUS SPAD_DBE
       and POISON, each counter and ECC_DBE_COUNT up by one, the events at
       the fault manager's inputs exactly SPAD_DBE (client VEC, the word)
       and the vector unit's POISON (the word's byte address), capture one
       of them, ring running; the memory image (the poisoned tile's outputs
       not determined) and the other tile's INT8 outputs against NumPy.
     - model (``nh_ecc``); fault table; ACC_C formula
   * - test_poison_default_sev (0x9D5E)
     - s
     - FLT_SEV0 and FLT_SEV1 at their reset values (SPAD_DBE and POISON
       abort); the ECC injection poisons one word that the next job's
       command reads once: an A word and a B word of an INT8 MATMUL of one
       tile (operand sequencer), word 0 of a parameter record (vector unit),
       the first INT32 partial word of a GROUPED MATMUL with ACC_C (vector
       unit), an A word of a CVT and a B word of an ADD (vector unit). Each
       round: the job aborts, the events at the fault manager's inputs are
       exactly SPAD_DBE (client OPA, OPB or VEC, the word) and the
       consumer's POISON (the word's byte address), as the model computes
       them; FLT_STATUS SPAD_DBE and POISON, FLT_COUNT10 up by one,
       FLT_COUNT9 and ECC_DBE_COUNT as the model, the capture one of the
       two events, no AXI write after the job was submitted, ring halted, no
       record, STATUS idle; a clean job after the restart.
     - model (``nh_ecc``); fault table ("Info field")
   * - test_poison_consumers_default_sev (0x9C05)
     - s, m
     - FLT_SEV0 and FLT_SEV1 at their reset values. Each round one job: 8
       KiB of data into scratchpad 0x0 (and for ATTN a keep-list slot),
       FENCE, retired; then the ECC injection armed on the target word, a
       DMA of that word's 8 bytes (stored poisoned), FENCE, the consumer:
       FTAB_LOAD of regions 0 and 1 from 0x0 with image word 0, 21, 63, 64,
       100, 126 or 127 poisoned (client VEC); IMP_LOAD of a legal image at
       0x0 with its header, head-bits, token-bits, head-score, token-score
       or last word poisoned, IMP_CLEAR and IMP_ADD of 64 token values with
       value word 0, 15 or 31 poisoned (client SEL); the function-table load,
       FENCE and a single-query ATTN (H 1, D 16, T 8, KL_TOKENS on slot 0,
       record at 0x200), and the same as MANY with two queries, with the
       slot header word, the record's word 0x200 or 0x208 poisoned (client
       SEL). Each round: the job aborts, the
       events at the fault manager's inputs are exactly SPAD_DBE and the
       consumer's POISON (the word's byte address), as the model computes
       them, the POISON event no later than the cycle in which
       ``cp_aborting`` falls; FLT_STATUS 0x600, FLT_COUNT10 up by one,
       FLT_COUNT9 and ECC_DBE_COUNT as the model, the capture one of the two
       events, no AXI write after the second part was submitted, ring
       halted, no record, STATUS idle; a clean job after the restart.
     - model (``nh_ecc``, ``nh_model``, ``nh_attn_model``); fault table
       ("Info field")
   * - test_lockstep_selftest (0x15E1)
     - s, m
     - LS_INJ and FLT_SEV1 reset values; the registers page's self-test
       sequence with no job running at log severity (each group 0..4: the
       poll of LS_INJ bit 0, FLT_STATUS bit 17, FLT_FIRST_SRC 0x80000011,
       job, FLT_FIRST_LO, FLT_COUNT17, IRQ_STATUS; groups 5..7 raise
       nothing), one event per arm on the comparator's fault port (source,
       job, info); the cycles from the ``ls_inj_arm`` pulse (a):
       ``ls_inj_done`` a+2, event a+3, ``flt_abort`` and ``flt_fatal`` a+6
       where the severity asks for them, ``irq_fault`` and ``fault_fatal``
       a+7; masked at log (recorded, no interrupt); inside a job at log (the
       job completes), at abort (job aborted, nothing written after
       irq_fault, ring halted, restart and a clean job) and at the reset
       severity fatal (job aborted, fault_fatal and STATUS.fatal held
       through W1C, FLT_CLEAR and 4,000 cycles, no job started, reset, a
       clean job); fatal with no job and FLT_MASK bit 17 clear (no
       irq_fault); each arm's cycle against ``cp_job_active``.
     - model (``lockstep_inject``, ``lockstep_in_job``); command processor
       page ("Lockstep pair": self-test injection, detection latency);
       registers page ("Lockstep comparator self-test"); fault manager
       latencies
   * - test_lockstep_traffic (0x15E2)
     - s, m
     - Random jobs (INT8 MATMUL with semaphore-ordered loads and store, a
       CVT VEC, DMA copies ordered by semaphores, FENCE) on ring 0 with short
       copy jobs on ring 1; each round completes, or takes CTRL.abort, a
       deadline expiry, an SLVERR on a copy's read or both resets at a random
       cycle inside the job (12 rounds smallcell, 6 macrocell). No LOCKSTEP
       event in the whole test: the comparator's fault port never rises,
       FLT_STATUS bit 17 clear and FLT_COUNT17 zero after every round and
       before every reset, fault_fatal never rises; records, memory image,
       ring registers, each abort's fault record, no write of an aborted job
       after irq_fault, the register reset values after a reset (LS_INJ
       among them), onnxruntime for every completed MATMUL.
     - model; onnxruntime; command processor page ("Lockstep pair")
   * - test_lockstep_upset (0x15E3)
     - s, m
     - One-cycle upsets of the register behind ``cp_busy`` (STATUS group) of
       one copy, with the checker's ``a_copies_agree`` turned off
       (``+nh_ls_fault_test``): shadow and main copy with no job running and
       inside a job at log severity, the main copy inside a job at the reset
       severity; each gives exactly one LOCKSTEP event (info STATUS, mask
       STATUS alone, the running or last job) in t+4 of the differing output
       (t the upset cycle of the main copy, two cycles before the shadow's),
       and at fatal ``fault_fatal`` in t+8; FLT_STATUS, FLT_COUNT17 and the
       capture as the model's; at log the job completes (record, memory
       image); at fatal it aborts (no record, nothing written after
       irq_fault), fault_fatal holds, a clean job follows the reset.
     - model (``lockstep_inject``, ``lockstep_in_job``); command processor
       page ("Lockstep pair", detection latency)

Fault sources against tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row is one source of the fault table (:doc:`faults`) and one unit that
raises it; the columns name the top-level tests that raise it inside a job
at log and at abort severity (or fatal) and check the status bit, the
counter, the capture (source, job, info), irq_fault, and for an abort that
nothing lands after it, that the engines and the ring return to idle and
that a following job completes (after a ring restart where the ring
halted). CMDQ_PARITY, FETCH, DEADLINE and SW_ABORT abort at any severity:
their log column shows that they still abort.

============ ================= =========================== ===========================
Source       Raised by         Log                         Abort (fatal)
============ ================= =========================== ===========================
CMDQ_PARITY  command processor test_fault_sev_sources      test_cmdq_parity
DESC         command processor test_desc_errors,           test_desc_errors,
                               test_static_err_wait,       test_static_err_wait,
                               test_wait_distance          test_wait_distance,
                                                           test_wait_outside_job
DESC         DMA, operand seq. test_desc_errors,           test_desc_errors (one
                               test_bf16_record_zero_point descriptor)
DESC         vector unit       test_desc_errors,           not tested
                               test_vector_during_drain
FETCH        command processor test_fault_sev_sources      test_axi_errors
CPL_WRITE    command processor test_fault_sev_sources      test_axi_errors
DEADLINE     command processor test_fault_sev_sources      test_deadline
DMA_RD       DMA               test_fault_severity,        test_fault_severity (and
                               test_fault_mgr              fatal), test_axi_errors
DMA_WR       DMA               test_fault_sev_sources      test_axi_errors
DMA_TIMEOUT  DMA               test_axi_timeout_log        test_axi_timeout (read),
                                                           test_axi_wr_timeout (write)
SPAD_SBE     scratchpad        test_ecc_inject,            test_fault_sev_sources
                               test_ecc_scrub,
                               test_ecc_scrub_contend,
                               test_fault_mgr
SPAD_DBE     scratchpad        test_ecc_poison (round 1),  test_ecc_poison (round 2),
                               test_fault_sev_sources,     test_array_ecc_swap,
                               test_dma_poison_abort,      test_dma_poison_abort
                               test_matmul_acc_c_poison    (round 1),
                                                           test_poison_default_sev,
                                                           test_poison_consumers_default_sev
POISON       DMA               test_fault_sev_sources      test_ecc_poison (round 1),
                                                           test_dma_poison_abort
POISON       operand sequencer not tested                  test_array_ecc_swap (the
                                                           capture is SPAD_DBE or
                                                           POISON),
                                                           test_poison_default_sev
POISON       vector unit       test_vec_poison,            test_vec_poison,
                               test_matmul_acc_c_poison    test_poison_default_sev,
                                                           test_poison_consumers_default_sev
                                                           (FTAB_LOAD)
POISON       SELECT engine     not tested                  test_select_poison,
                                                           test_poison_consumers_default_sev
POISON       attention seq.    not tested                  test_poison_consumers_default_sev
WATCHDOG     fault manager     test_watchdog_progress      test_fault_sev_sources;
                                                           latency test_watchdog_target
CHECKSUM     operand sequencer not tested                  test_checksum_inj
QUIESCE      command processor not tested                  fatal: test_axi_timeout,
                                                           test_axi_wr_timeout
SW_ABORT     command processor test_fault_sev_sources      test_abort_sw,
                                                           test_sem_abort,
                                                           test_abort_drain,
                                                           test_abort_halo
FTAB         (not raised)      no test                     no test
REFETCH      attention seq.    no test                     test_attn_refetch_slverr
LOCKSTEP     lockstep          test_lockstep_selftest      test_lockstep_selftest
             comparator        (self-test injection, with  (abort, and fatal at the
                               and without a job),         reset severity),
                               test_lockstep_upset (one    test_lockstep_upset
                               copy upset for a cycle)     (fatal)
============ ================= =========================== ===========================

Fatal severity (fault_fatal and STATUS.fatal held through W1C, FLT_CLEAR and
thousands of cycles until reset, no job started meanwhile): DMA_RD in
test_fault_severity, DESC at severities 2 and 3 in test_fault_mgr, QUIESCE
in test_axi_timeout and test_axi_wr_timeout. Not tested: the operand
sequencer's POISON at log, CHECKSUM at log, and QUIESCE at log or abort
severity.

Importance tables, selector, gather and keep lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests need the SELECT engine and the DMA and operand-sequencer
keep-list support; the rank rule is written in the tests (stable sort by
score descending, then index ascending). Each test is listed in
``dv/known_failures.txt`` while the design lacks what it exercises.

.. list-table::
   :header-rows: 1
   :widths: 18 8 52 22

   * - Test (seed)
     - Config
     - Checks
     - Expected values
   * - test_imp_accumulate (0x1A0C)
     - s
     - IMP_CLEAR with random counts, IMP_ADD of five kinds of FP32 vectors
       (rounding, ties to even, zero-exponent inputs, overflow to infinity)
       into overlapping ranges, the same entries twice back to back, head
       scores; IMP_STORE and the image in memory; a second clear.
     - model; T and H programmed
   * - test_imp_load (0x10AD)
     - s
     - Images built by the test (random counts, W, L at or above W, not-pruned
       bits, negative, +inf and NaN scores) loaded, token and head selects,
       IMP_STORE: stored image equals the loaded one with the selects' bits.
     - rank rule in the test; model
   * - test_select_random (0x5E1A)
     - s
     - Random T, H and scores; token select, head select and a second token
       select among the kept ones for k = 1, random, T, above T, 65535; slots
       and HEAD_MASK.
     - rank rule in the test; model
   * - test_select_ties (0x71E5)
     - s
     - Ties straddling the k-th score (four values, k inside a run), all equal
       (k = 1, T/2 + 1), two values, sorted, reverse sorted, equal scores with
       pruned entries, k = T - 1.
     - rank rule in the test; model
   * - test_select_warmup (0x3A2B)
     - s
     - W = 2: selects at L = 0 and L = 1 (via IMP_STORE, a header copy and
       IMP_LOAD) keep every candidate, at L = W prune to k; W = 0 prunes at
       once.
     - the rule in the test; model
   * - test_select_desc_errors (0xDE5C)
     - s
     - DESC at log severity: SELECT, IMP_ADD, IMP_STORE before IMP_CLEAR of
       the job, K = 0, no KL_EN, KL_TOKENS, bad counts of IMP_CLEAR, IMP_ADD
       past the table or unaligned, IMP_LOAD of T = 0, a reserved bit; records
       DESC_ERR, FLT_COUNT.
     - model
   * - test_select_abort (0xAB5E)
     - s
     - CTRL.abort once the first of four SELECTs is issued: in flight at
       abort_req, no scratchpad write by DMA, vector unit or selector after
       it, ring halted, fault record; each slot old or complete, at least one
       old; a select after the restart.
     - model; rank rule in the test
   * - test_select_mass_random (0x3A55)
     - s, m
     - MASS selects of tokens and heads with random P (1, 65536, between)
       and cap K (1, 65535, below and above the candidates) after IMP_ADD of
       uniform, exponential, tied, mostly zero, special (negative, +inf,
       -inf, NaN), any-bit-pattern and narrow scores, a second select (MASS
       or top-k) among the kept tokens, two IMP_LOAD images (subnormal, -0,
       NaN scores, random not-pruned bits, one in warm-up); every kind twice
       in the smallcell, four kinds in the macrocell; four (two) jobs of long
       runs of a few values with P at the largest fraction whose T is at most
       a bin's cumulative mass and K = n* - 1 or n*: slots, HEAD_MASK, the
       stored image's not-pruned bits, records; a cap below n*, a value
       threshold and special scores hit.
     - model (probability-mass rule); rank rule in the test
   * - test_select_mass_edges (0xED6E)
     - s
     - Loaded images, token and head MASS selects: the specification's
       example, all zero, all equal, only specials, a cap below them, no
       candidate (COUNT 0), P = 65536 with zero-mass candidates, b* = 63,
       K_max below 63 with the zeros kept in bin K_max, b* = 62 between
       61, 62 and 63 keys below, subnormals only, one candidate, n* = K and
       K + 1, T met exactly and missed by one, T's rounding up moving b*, a
       subnormal of mass 1 under the smallest normal, pruned best scores:
       slots, HEAD_MASK, stored not-pruned bits.
     - model (probability-mass rule)
   * - test_select_mass_errors (0xE55A)
     - s
     - DESC at log severity: MASS with P = 0, 65,537, all ones, ``w3`` bit 17
       or 31, ``w3`` nonzero without MASS, ``w2`` bit 18, K = 0, no KL_EN,
       KL_HEADS, words 4 or 15 nonzero, before IMP_CLEAR: records DESC_ERR,
       the slot untouched, the next MASS select of the job correct,
       FLT_COUNT, a clean job.
     - model
   * - test_select_mass_abort (0xAB55)
     - s
     - CTRL.abort once the first of four MASS selects (two capped below
       ``n*``) is issued, and seven more times 40 to 1,100 cycles later (the
       passes of a mass select): in flight at
       abort_req, no scratchpad write after it, STATUS idle, ring halted,
       fault record; each slot old or complete, at least one old; a MASS and
       a top-k select after the restarts.
     - model; rank rule in the test
   * - test_select_poison (0x9015)
     - s
     - Two flipped bits injected in a word of the table image (IMP_LOAD) and
       of a score vector (IMP_ADD): SPAD_DBE and POISON, counters, first-error
       capture, abort, restart and a clean job.
     - model; fault table
   * - test_select_gather_race (0x7ACE)
     - s
     - Three layers of IMP_ADD, SELECT and at once a gather and a MATMUL (M =
       COUNT) on the same slot, no semaphore or fence, a stale list in the
       slot first, random memory latency: each layer's gathered rows are its
       own keep list.
     - rank rule in the test; model
   * - test_gather_random (0x6A7E)
     - s
     - Gathers and scatters of empty, one-row, every-row and random lists,
       rows across 4 KiB, unaligned strides, small MAX_LEN, head masks, a
       head-masked 3-D read with halo, stressed memory; the AR record holds
       only listed rows of kept planes and every one of them.
     - model
   * - test_gather_errors (0x6E44)
     - s
     - Index at and far above ROWS, indices not ascending or descending,
       scatter index at ROWS, GATHER/SCATTER on the wrong direction, both,
       without KL_TOKENS or KL_EN, with halo, KL_TOKENS on a plain read, COUNT
       above ROWS, KL_HEADS with 17 planes: DESC_ERR; no read at or past row
       ROWS.
     - model
   * - test_gather_abort (0xAB6A)
     - s
     - CTRL.abort with three long gathers and a scatter in flight: reads
       outstanding, no W beat with a strobe and no scratchpad write after
       abort_req, every burst answered, fault record, restart and a clean
       gather job.
     - model
   * - test_gather_deadline (0xDEAD)
     - s
     - The same job under a 4,000-cycle deadline: the same checks with a
       DEADLINE fault.
     - model
   * - test_matmul_keep (0x4EE9)
     - s
     - MATMUL with COUNT below M, COUNT = M (INT8), COUNT = 0, HM_N, HM_K,
       both with a keep list, COUNT above M (DESC_ERR).
     - NumPy INT32 in the test; model
   * - test_matmul_head_mask_tail (0x4D28)
     - s, m
     - HM_N with HEAD_MASK bits of heads without output columns after a
       pruned head (HEAD_MASK 0x0005 over N = 2*HEAD_N, M = ARRAY_ROWS,
       K = 16, INT8 and INT32 outputs; 0x8009 over three heads with
       KL_TOKENS; with HM_K), and HM_K with a bit of a head without K terms
       after pruned ranges: completion OK, kept heads' columns computed,
       every other output byte keeps its fill, no fault event; a B row or
       record word of a pruned head poisoned and not read. A command that does not
       complete fails on the cycle watchdog.
     - NumPy INT32 and the INT8 formula in the test; model
   * - test_matmul_heads_all_pruned (0x4D30)
     - s, m
     - HM_N with no kept head that has columns (HEAD_MASK 0, 0xFFFC, and 0
       with KL_TOKENS), SPAD_DBE, POISON and DESC at log, a word of a B row
       or of a record of head 0 poisoned: completion OK, no fault event,
       ECC_DBE_COUNT unchanged, nothing written.
     - the specification's rule in the test; model
   * - test_pruned_tokens (0x9A7F)
     - s
     - The same job as test_pruned_layers without the QKV head mask: token
       pruning only (M = COUNT in QKV and FFN), the same checks and figures.
     - model; rank rule in the test
   * - test_pruned_layers (0x9A7E)
     - s
     - Three layers (QKV with HM_N, IMP_ADD for the importance streams, FFN,
       scatter) with selects after layers 1 and 2, and the dense job: no read
       of a pruned row after its select, fewer bytes and cycles; both printed.
     - model; rank rule in the test
   * - test_select_target (0x7A12)
     - m
     - Top-512 of 4,096 on sixteen random sets: average SELECT
       issue-to-completion cycles at most 2,000 (printed), six adversarial
       sets printed with the worst. Six parts (four random sets or three
       adversarial sets each, one simulator process each); the average is
       taken over all sixteen sets by the module's combine step.
     - target of the requirements; rank rule
   * - test_select_mass_cycles (0xC7C1)
     - m
     - MASS select of 4,096 scores (six uniform and two squared-exponential
       sets, P from 0.5 to 0.95) with K = 65,535 (``n* <= K``) and K = 256
       (``n* > K``): slots against the model, issue-to-completion cycles of
       both paths printed with their averages (no target; reported against
       the top-k target of 2,000), WDOG_LIMIT 4,096 with no WATCHDOG event.
       Two parts of four sets, combined.
     - model (probability-mass rule)
   * - test_gather_target (0x9A40)
     - m
     - Gather of 1,024 of 2,048 rows of 1 KiB at 100-cycle latency: R beats
       over the cycles from the first AR to the last R beat at least 0.90
       (printed); the AR record holds exactly the listed rows.
     - target of the requirements; model

Attention sub-commands and attention
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DMA gather and scatter window and the MATMUL mode word (grouped
MATMUL, nibble-plane A, transposed output) of :doc:`descriptors`, and the
ATTN command of :doc:`units/attn`. Each test is listed in
``dv/known_failures.txt`` while the design lacks what it exercises; every
one of them was run on the RTL of this release and fails there for that
reason (the window is a descriptor error, the mode word is ignored, ATTN
completes with NO_ENGINE), with the model's side of every job run.

.. list-table::
   :header-rows: 1
   :widths: 18 8 52 22

   * - Test (seed)
     - Config
     - Checks
     - Expected values
   * - test_dma_window (0x3D0A)
     - s
     - Gather and scatter windows inside the list, NUM past the end, FIRST
       at or past COUNT, the whole list, one entry, the last entry with NUM
       0xFFFF; head masks over several planes; entries outside the window
       out of order and at or above ROWS (not moved, not checked); stressed
       memory; the AR record holds only the window's rows of kept planes and
       every one of them.
     - model; window rows in the test
   * - test_dma_window_order (0x3D0B)
     - s
     - Windows with FIRST above 0: the list descending or repeating from
       entry FIRST-1 to entry FIRST (gather, scatter, a head mask):
       DESC_ERR, the fault record and DESC count of each job, no burst in
       the tensor, the scattered tensor unchanged; ascending there with
       earlier entries out of order and out of range, and FIRST at COUNT
       after a descending pair: OK; one descending case at default
       severity: ring halted, fault record, restart.
     - model; the untouched tensor in the test
   * - test_matmul_grouped (0x6C0B)
     - s
     - Grouped MATMUL of random N (below, at and above the array columns),
       GROUP_K and M, random signedness and zero points, B_KMAJOR and B
       stride set at random (ignored), INT32 and INT8 outputs, a keep list,
       head-mask skipped groups (their columns keep their bytes), GROUP_K 1.
     - NumPy einsum per group, the integer requantization written in the
       test; model (the two compared too)
   * - test_matmul_nibble (0x41BB)
     - s
     - High and low nibble planes of an INT8 A (odd K, K of five, long K, N
       above the array columns, grouped), each against NumPy, and
       ``16*hi + lo`` of the device's outputs against its INT8-A output;
       INT8 output of each plane.
     - NumPy; the device's INT8-A run; model
   * - test_matmul_ctrans (0xC7A5)
     - s
     - C_TRANS with INT32, INT8, FP32 and BF16 outputs, M and N leaving edge
       tiles both ways, one row, one column, spare bytes after each column
       (unwritten), a keep list, grouped INT32 scores (rows = tokens, column
       = head) with a head mask and a keep list, grouped nibble scores.
     - NumPy (FP32: float32 of the INT32 sum times the scale); model
   * - test_matmul_ctrans_macro (0xC7A6)
     - m
     - C_TRANS where a drain vector carries two rows: grouped INT32 scores of
       16 heads with GROUP_K 64 and an odd token count, with a head mask and
       an odd keep-list COUNT, INT8 and FP32 with an odd M, grouped
       high-plane scores.
     - NumPy; model
   * - test_ext_desc_errors (0xDE5D)
     - s
     - At log severity: WINDOW without GATHER or SCATTER (read, write), NUM
       0, word 14 without WINDOW (plain, gather), word 15 with WINDOW, mode
       word bit 4 (A_GKMAJOR) without GROUPED, reserved bit 15, A_PLANE 3,
       GROUPED with GROUP_K 0, GROUP_K without
       GROUPED, K other than N*GROUP_K, GROUPED with A_KMAJOR, BF16, HM_N or
       HM_K, A_PLANE with A_ZP or A_KMAJOR: DESC_ERR records, output kept,
       DESC count; at abort severity one window and one mode-word error: ring
       halted, fault record.
     - model
   * - test_matmul_gkmajor (0x6C4A)
     - s
     - Grouped MATMUL with A_GKMAJOR (A_GSTRIDE) and B_GSTRIDE, random M, N,
       GROUP_K, signedness and zero points, INT32 and INT8, plain and
       C_TRANS; each field alone; the PV shape; GROUP_SKIP alone and with a
       KL_HEADS mask (skipped columns keep their bytes); a keep list.
     - NumPy einsum of the page's formulas; model (the two compared too)
   * - test_matmul_acc_c (0x6CAC)
     - s
     - ACC_C chains of the PV shape over four, three (short last chunk) and
       two chunks: chunk 0 INT32 partials, middle chunks in place, the last
       with FP_PATH and BIAS_EN to INT8 or BF16 (C_TRANS), a skipped head,
       a row-major chain to INT32; the result equals one MATMUL over the
       whole K range.
     - NumPy (float32 path, ml_dtypes BF16); model (the two compared too)
   * - test_matmul_imp_head (0x6C1D)
     - s
     - IMP_HEAD of three PV-shaped MATMULs (M over several row tiles,
       negative scales) after IMP_CLEAR: INT8 and BF16 outputs, GROUP_SKIP
       and a KL_HEADS mask (no update for skipped heads), sums accumulating
       in the head table; token table untouched; table image copied out.
     - float32 sums of ``|v|`` in row order; model (the two compared too)
   * - test_matmul_imp_head_one (0x6C1E)
     - s
     - IMP_HEAD without GROUPED (word 14 IMP_HIDX) after IMP_CLEAR, M over
       several row tiles and N over several column blocks (partial ones
       included): the PV shape of MANY (u8 A, B_KMAJOR with a zero point,
       FP_PATH to INT8 with OUT_ZP, two MATMULs onto one head), row-major
       B with C_TRANS and bias to BF16 onto the last head, BF16 inputs to
       FP32, FP_PATH to INT32 with KL_TOKENS (M = COUNT), IMP_HIDX 4 and
       0x80 (no update); every column's sum onto the one head, columns
       ascending; token table untouched; outputs and table image copied
       out.
     - float32 sums of ``|v|`` (for BF16 inputs of the model's FP32
       outputs) and NumPy outputs; model (the two compared too)
   * - test_vec_att_ops (0x7EA7)
     - s, m
     - ATT_P1 with ATT_INIT then from the stored state (ROW_MASK with a
       cleared row), ATT_FLAG (state before and after equal), ATT_P1 with
       B_MODE 1 in place (``a + b``), ATT_P2 into u8 rows, ATT_IMP
       without and with ATT_KLIST after IMP_CLEAR; state, scores, P buffer
       and table image copied out.
     - model (bit for bit); ``a + b``, untouched rows and columns in the
       test
   * - test_vec_att_delta (0x7EAD)
     - s
     - ATT_IMP with MANY, one job per case at DESC log severity, after
       ATT_P1 with ATT_INIT over random INT32 scores: DELTA over 4 rows and
       13 positions (INIT_FROM 0, odd COLS), 3 rows with INIT_FROM 7,
       CAUSAL QPOS 3 and ROW_MASK 0b101, 4 rows with INIT_FROM = COLS and
       CAUSAL QPOS 0, 2 rows with INIT_FROM above COLS, ROW_MASK 0; two
       heads' DELTA in the sequencer's INIT_FROM order, then STREAM of the
       buffer with ATT_KLIST; STREAM without ATT_KLIST (VALID = COLS,
       ROW_MASK 0), with ATT_KLIST (VALID 5 of 12, pairs and lone tokens),
       with ATT_KLIST after an IMP_ADD (ROW_MASK 1), VALID 0. Per case the
       record OK as the model, the delta buffer (its guard words kept), the
       state and the token table image against the model.
     - model (bit for bit)
   * - test_vec_att_errors (0x7EA8)
     - s
     - One job per case at log severity: FTAB of ATT_P1, ATT_P2 and ATT_IMP
       with no region loaded and with RECIP missing (ATT_FLAG and ATT_P1 OK
       where their regions are loaded); each operation's descriptor errors
       (words 12, 14, 15, the ROW_MASK word's high half, ROWS 0 and above
       MAX_HEADS, ATT_INIT and ATT_KLIST where not listed, A_FMT FP32 and
       INT8, A, P, B, C and strides not multiples of 8, ATT_FLAG COLS 2,
       ATT_P1's B_MODE 1 formats, ATT_P2 OUT_SIGNED); the record, the fault
       record and its info fields (opcode; missing regions and OP), state,
       P buffer and scores copied out; the four operations legal after.
     - model; info fields of the vector unit page
   * - test_vec_att_poison (0x7EA9)
     - s
     - A double-bit error injected in a score word of row 2 (ATT_P2) and of
       row 1, second numeric chunk (ATT_P1), SPAD_DBE and POISON at log:
       POISON record, FLT_STATUS, POISON count, first-error capture SPAD_DBE
       or POISON with the word; rows before the poisoned one written as the
       model, later rows (and ATT_P1's poisoned row) not written; clean
       ATT_P2 and ATT_P1 after.
     - model for the written rows; poison rules of the vector unit page
   * - test_vec_att_abort (0x7EAA)
     - s
     - CTRL.abort during an ATT_IMP of 768 positions with ATT_KLIST (after
       its first token-stream beats) and during an ATT_P1 over rows of 768
       positions (after its first reads): no vector-unit write and no token
       beat later than 16 cycles after the abort, no write of the job in
       memory, ring halted, fault record, no record, STATUS idle; restart
       and ATT_P1, ATT_P2, ATT_IMP correct.
     - model
   * - test_vec_att_state_poison (0x7EAD)
     - s
     - A double-bit error injected in the state word of row 2 of an ATT_P1
       and of row 1 of an ATT_P2 (from the stored state) and in the keep-list
       word of positions 40 to 43 of an ATT_IMP with ATT_KLIST, POISON at
       log: POISON record, FLT_STATUS, POISON count, capture SPAD_DBE or
       POISON with the word; no state and no P byte written (the state is
       read before any vector): ATT_P1's copy of the state region keeps
       memory's bytes in the beats that take the poisoned word (WSTRB
       zero) and the state elsewhere, and two copies of the other rows
       (which read no poisoned word) show them unchanged; no token score of
       the later groups, every other the model's or zero; clean operations
       after.
     - model (ATT_P1 and ATT_P2 cases with their poison, the DMA copies'
       WSTRB-zero beats; ATT_IMP for the written scores); poison rules of
       the vector unit and DMA pages
   * - test_att_ext_desc_errors (0xDE5A)
     - s
     - At log severity: the MATMUL extension rules (GROUPED-only bits
       without GROUPED, IMP_HEAD without GROUPED with word 14 bit 8 or 31,
       HM_N, HM_K or INT4, A_GSTRIDE without A_GKMAJOR, A_GKMAJOR with
       A_PLANE, ACC and ACC_STRIDE alignment, reserved bits 9 and 15) and the VEC
       sub-operation rules (ROWS, COLS of ATT_FLAG, formats, B_MODE,
       signedness, ATT_INIT and ATT_KLIST placement, ROW_MASK word, word 12
       without CAUSAL, a reserved bit of word 14, word 15 without DELTA,
       alignment): DESC_ERR records, outputs kept, DESC count; the legal
       IMP_HEAD without GROUPED (IMP_HIDX 1 and 3) against the model with
       its table image; at abort severity one of each: ring halted, fault
       record.
     - model
   * - test_attn_decode_random (0xA77D)
     - s
     - Single-query ATTN over random H, D (16, 32) and T, no list, random
       lists, every token, one token, head masks, IMP_EN with the table image
       copied out, INT8 and BF16 outputs, random zero points and channels,
       stressed memory.
     - model (bit for bit)
   * - test_attn_nibble (0x9B1E)
     - s
     - NIBBLE with thresholds that flag no row, some rows (between the rows'
       high-plane normalizers) and every row, with a keep list and a head
       mask; the low plane read only for heads with a flagged row, and for
       all their kept tokens.
     - model; flags none, some, all in the model
   * - test_attn_keep_order (0xA70D)
     - s
     - A keep list of two chunks that descends, or repeats, from entry
       ``RC-1`` to entry ``RC``: DESC_ERR with the DMA's DESC event of the
       job (info K or V), O keeps the bytes written before, the table image
       equals the one stored before the ATTN; the ascending list: OK.
     - model; O and the table image before the ATTN in the test
   * - test_attn_refetch_slverr (0x5E1F)
     - s
     - SLVERR on one low-plane row of a flagged head: ring halted, DMA_RD and
       REFETCH in FLT_STATUS, first-error capture one of them with the job
       (DMA_RD: the burst's AxADDR), no record, STATUS idle; restart and the
       same command again correct.
     - model; the AxADDR from the error region
   * - test_attn_refetch_overlap (0x0E1A)
     - s
     - Every low-plane burst held 4,000 cycles (one head flagged): no ATTN
       completion while held, the ARRAY busy counter grows by at least half
       the other heads' PV cycles at the grouped rate; outputs after the
       release.
     - grouped-mode rate of the operand sequencer page; model
   * - test_attn_abort (0xAB07)
     - s
     - CTRL.abort and deadline expiry in pass 1 (first K read), the refetch
       (first low-plane read), pass 2 (first V read) and the tail (nine
       tenths of a reference run): ring halted, fault record, no write of
       the job after abort_req, STATUS idle, restart and a correct job.
     - model
   * - test_attn_layers (0x1A7E)
     - s
     - One job: IMP_CLEAR, two dense layers with IMP_EN, head and token
       SELECT, a layer on the selected slot, a NIBBLE layer on it; outputs,
       slots and table image; warm-up of two (real selects) and three (all
       kept) layers.
     - model
   * - test_attn_target (0xA7A6)
     - m
     - Single query, 2,048 tokens, 16 heads, D 64, 100-cycle latency: keep
       list of 1,024 random tokens against dense, read bytes at most 0.52
       and cycles at most 0.60 of dense; the dense read-bus occupancy
       printed ("ATTN TARGET"). Two parts, ``dense`` and ``pruned`` (one
       simulator process each, same operands from the same seed); the
       combine step compares the pruned run's figures with the dense run's.
     - target of the requirements; model
   * - test_attn_many_random (0x3A4E)
     - s, m
     - MANY ATTN as this release's sequencer builds it (no NIBBLE, no
       IMP_EN; the model runs that set), drawn until a cycle budget is
       spent (60,000 smallcell, 42,000 macrocell cycles, at most 24 jobs):
       random H, D, T, query counts of one row, a partial block, whole
       blocks and more, Q_POS0 (a list position with a keep list, Q_POS0 +
       NQ at most COUNT), CAUSAL on and off, no list, random lists, every
       token, one token, head masks, INT8 and BF16 outputs, random zero
       points and channels, stressed memory.
     - model (bit for bit)
   * - test_attn_many_nibble_imp (0x3A4F)
     - s, m
     - The jobs of test_attn_many_random, each with NIBBLE, IMP_EN or both
       in turn (the model runs MANY as the attention sequencer page
       specifies it): NIBBLE thresholds that flag no (query, head) row,
       about half of them and every row, each kind drawn giving its flagged
       set in the model; IMP_EN with the table image.
     - model (bit for bit)
   * - test_attn_many_abort (0xAB3A)
     - s
     - A MANY CAUSAL command over a keep list (two blocks and a partial
       one, INT8 keys, no NIBBLE or IMP_EN): CTRL.abort and deadline expiry
       in the fetch (the first K read; the deadline at the reference run's
       middle K read), QK^T and pass 1, pass 2 and PV, and the tail: ring
       halted, fault record, no write of the job after abort_req, STATUS
       idle, in the fetch a K or V read burst outstanding at abort_req
       (aborts with gathered reads outstanding); restart and a correct MANY
       job.
     - model
   * - test_attn_many_abort_nibble_imp (0xAB3B)
     - s
     - As test_attn_many_abort on a MANY NIBBLE IMP_EN CAUSAL command
       (every row flagged), with the refetch and the importance pass as
       phases too.
     - model
   * - test_attn_many_refetch_slverr (0x5E3A)
     - s
     - SLVERR on one low-plane row of a MANY NIBBLE IMP_EN command whose
       rows are all flagged: DMA_RD and REFETCH in FLT_STATUS and in the
       model's events in that order, first-error capture with the job, no
       record, no write after the failing burst, STATUS idle; restart and
       the same command again correct.
     - model; the AxADDR from the error region
   * - test_attn_many_stream_random (0x3A5E)
     - s
     - MANY with KV_STREAM (keys and values streamed), drawn until a cycle
       budget is spent (250,000 cycles, at most 16 jobs): T up to
       MAX_TOKENS (every fourth job 256; at least two jobs whose kept
       tokens the resident MANY work area cannot hold, one keeping 256),
       random H and D, query counts of several blocks, a partial block, a
       whole block and one row in turn, Q_POS0 (on every other causal job
       one below a chunk boundary: the causal merge of the last two
       chunks), CAUSAL on and off, no list, random lists,
       every token, one token, head masks, INT8 and BF16 outputs, zero
       points and channels, stressed memory; NIBBLE and IMP_EN drawn on
       some jobs (not built in the streamed form: DESC_ERR, no K or V
       read). The K and V read bytes and bursts of every job against the
       attention sequencer page's traffic formula (per pair the D-byte rows
       of the head below ``n_b``, K twice and V once, in the bursts of the
       burst split rule). The legal jobs must together exercise the causal
       merge, partial blocks, several blocks with growing ``n_b``, CAUSAL
       on and off, keep lists, pruned heads and both output formats.
     - model (bit for bit); the AXI read record
   * - test_attn_many_stream_both (0x3A5F)
     - s
     - Random commands that the resident MANY work area holds (T up to 48),
       each run without and with KV_STREAM on the same operands,
       placement, O fill and channels: both against the model, the two O
       copies equal byte for byte, the streamed run's read bytes against
       the traffic formula.
     - model; the two forms against each other
   * - test_attn_many_stream_slverr (0x5E5A)
     - s
     - SLVERR on one D-byte row of K, then of V, then DECERR on one of K,
       each first read by the seventh
       pair (block 1, head 2) of a streamed CAUSAL command over a keep list
       (three blocks, four heads), stressed memory: at the default
       severities ring halted, DMA_RD in FLT_STATUS and the first-error
       capture with the job and the burst's AxADDR, the model's fault
       record, no record, no write after the failing burst, STATUS idle,
       restart and the command again correct; with DMA_RD at log severity
       the command completes with SLVERR and the O copy shows the six
       earlier pairs' rows written and the others' fill.
     - model; the AxADDR from the error region
   * - test_attn_many_stream_abort (0xAB3C)
     - s
     - As test_attn_many_abort on a streamed command (CAUSAL, keep list,
       three blocks, two heads): CTRL.abort and deadline expiry at the
       first K read (the deadline at the reference run's middle K read, in
       a middle pair), the first QK^T, the first grouped PV and the tail;
       ring halted, fault record, no write of the job after abort_req,
       STATUS idle, a K or V read outstanding at the fetch aborts; restart
       and a correct streamed job.
     - model
   * - test_attn_many_stream_desc_errors (0xDE5B)
     - s
     - DESC at log severity: KV_STREAM without MANY (the same single-query
       command runs without it), with word 2 bit 13 or bit 7, with NIBBLE,
       with IMP_EN, the streamed work area 64 bytes past the scratchpad:
       DESC_ERR, O keeps its fill, no K or V read, the DESC count; the
       work area ending at the scratchpad's end runs, O and read bytes
       checked; a head mask keeping no head: OK, nothing read or written.
     - model
   * - test_attn_many_stream_macro (0x9F12)
     - m
     - One streamed command beyond the resident bound: 16 heads of D 32, a
       keep list of 400 of 440 tokens (the resident work area, 563,968
       bytes, is larger than the scratchpad), KL_HEADS keeping two heads,
       8 queries at list positions 377 to 384 with CAUSAL (13 chunks of
       32, the causal merge of the last two), BF16 output, stressed memory:
       O, read bytes against the traffic formula; cycles printed ("STREAM
       MACRO").
     - model; the AXI read record
   * - test_attn_many_stream_macro_cols (0x9F12)
     - m
     - The command of test_attn_many_stream_macro with 24 queries at list
       positions 183 to 206: a block of more queries than ARRAY_COLS (two
       column tiles of QK^T, two column blocks of the grouped PV, two row
       groups of the passes; 7 chunks of 32, the causal merge of the last
       two): O (the differing (query, head) rows named), read bytes
       against the traffic formula; "STREAM MACRO" printed.
     - model; the AXI read record
   * - test_attn_prefill_target (0x9F11)
     - m
     - MANY, 64 queries over 256 tokens, 4 heads, D 64, INT8 keys, 100-cycle
       latency, CAUSAL clear, then CAUSAL at Q_POS0 64 (a middle command of
       a 256-token prompt) and at Q_POS0 0 (the attention sequencer page's
       command): O of the three runs; each causal run at most 0.60 of the
       causal-off cycles; figures printed ("PREFILL TARGET"). Two parts,
       ``off`` (the causal-off run) and ``causal`` (the two causal runs),
       one simulator process each after reset and the function-table load,
       same operands from the same seed; the combine step compares the
       causal runs' cycles with the causal-off run's.
     - target of the attention sequencer page; model
   * - test_attn_prefill_util (0x9F11)
     - m
     - The causal-off command of test_attn_prefill_target (same operands
       from the same seed): O, and MAC utilization (MACs of QK^T and PV
       over 512 times the command's cycles) at least 0.50; figures printed
       ("PREFILL TARGET"). Its run is the part ``off`` of
       test_attn_prefill_target (``PARTS_OF``), run once for both modules;
       this module's line is the combine step that checks the utilization.
     - target of the attention sequencer page; model
   * - test_attn_cascade_job (0xCA5C)
     - s, m
     - One encoder job of three layers (Q, K, V projections, MANY ATTN with
       IMP_EN, output projection, two feed-forward matmuls with GELU), a
       head and a token SELECT after the warm-up layer and after the second
       layer; pruned layers on the kept rows only (keep-list M, HM_N and
       HM_K) and ATTN with KL_TOKENS and KL_HEADS: every layer's Q, O and
       output, K and V tensors, slots and table image; no AXI read of a
       pruned token's row or a pruned head's block after its SELECT.
     - model; the AXI read record
   * - test_attn_cascade_decode (0xCA5D)
     - s
     - The same layers as decode steps over a K/V cache (single-query ATTN,
       M = 1 projections with HM_N and HM_K after the SELECTs), four layers,
       warm-up two: outputs, cache rows, slots, table image; no read of a
       pruned token's cache row or a pruned head's block after its SELECT.
     - model; the AXI read record

Unit test benches and pytest suites
-----------------------------------

The scratchpad, DMA and command processor benches, their environments and
their tests are described in :doc:`testplan_units`, the protocol checkers'
self-test benches above; the runner runs each of their tests on each
configuration the test names (both, except the DMA throughput test,
macrocell only, and the command processor's semaphore overflow test,
smallcell only). The SELECT engine bench (``dv/tests/unit/topk``:
``nh_select`` alone with the scratchpad lane, the issue port and the update
streams driven by the bench, on both comparator counts, 2 and 8) runs
random selects, ties and ordered inputs, edge values of k, pruned
candidates and warm-up, table updates with the image compared with the
model, aborts and descriptor and poison errors, against the selection rule
written in the bench, and asserts that its stimulus classes were hit.
``dv/model/test_model.py`` checks the reference model's
encoders, ring and job execution, DMA transfers and numerics (the INT32
accumulators against onnxruntime); ``dv/model/test_imp_model.py`` its
SELECT-class commands, FP32 additions, selection rule, gathers, scatters,
head masks and keep-list matmuls; ``dv/model/test_mass_model.py`` the
probability-mass selection against an exact-rational formulation of its
definitions (the specification's example, hand-worked cases, all-zero,
all-equal and special scores, P = 65536, a cap below ``n*``, bin edges,
subnormals, random sets) and its descriptor errors through the model; ``dv/model/test_attn_model.py`` the ATTN
numerics against float64 within the page's bound, keep lists, importance
orders, descriptor errors and refetch errors; ``dv/model/test_ext_model.py``
the gather and scatter window row by row, the grouped MATMUL against an
einsum per group, the nibble planes against the INT8 product, the
transposed output, and every window and mode-word descriptor error;
``dv/model/test_attn_mm_model.py`` the MATMUL extensions of the attention
sequencer (A_GKMAJOR, B_GSTRIDE, ACC_C, FP_PATH, IMP_HEAD, GROUP_SKIP)
against NumPy and their descriptor errors; ``dv/model/test_vec_att_model.py``
the four VEC sub-operations against a scalar float32 formulation, their
regions and descriptor errors; ``dv/model/test_attn_compose_model.py`` that
the sub-commands of the page's single-query sequence, run by the model's own
DMA, MATMUL and VEC semantics, give exactly the ATTN's output rows and
importance tables (dense, keep list with head mask, BF16 with IMP_EN);
``dv/model/test_attn_compose_nibble_model.py`` the same for NIBBLE (flags
none, some and all heads, with the low-plane rerun);
``dv/model/test_attn_many_model.py`` the MANY path: every (query, head) row
against float64 within the page's bound over its block's positions, the
blocks and their ``n_b``, list-position queries and the causal rule with a
keep list, the token and head importance orders of the pairs against scalar
float32 loops, the per-row NIBBLE recompute, the MANY work area, the MANY
descriptor errors, the release's built set and a refetch error in pair
order; ``dv/model/test_attn_stream_model.py`` MANY with KV_STREAM: the bit
and the reserved bits beside it, the streamed work area against the
attention page's figures and its independence of H, T' and NQ, its
descriptor errors and bound, the same results with and without the bit,
the traffic rows and a failing chunk fetch in a middle pair; ``dv/model/test_ecc_model.py`` the double-bit errors (a DMA store of
a poisoned word at three severity pairs: events, counts, WSTRB-zero beat,
abort; a clean write clearing the poison; a poisoned ACC_C partial: events,
status, the tile not determined) against expectations written out from the
fault table; ``dv/model/test_fp8_model.py`` the FP8 widening of every
code against the format definitions, ml_dtypes and onnxruntime, FP8
commands against the BF16 commands on the widened operands and against
float64, special values and the FP8 descriptor checks (:doc:`model`, "Self-tests");
``dv/checks/test_fp8_env_cases.py`` that the FP8 cases of the environment
pass their float64 and onnxruntime checks on the model's results and fail
them on a model with a wrong widening (formats swapped, E4M3 subnormals
flushed, NaN taken as a number); ``dv/model/test_fp8_out_model.py`` the FP8
output conversion against a table of all codes with the nearest-even choice
by exact comparison and the FP8 outputs of ARRAY and VEC commands through
the model (:doc:`model`, "Self-tests"); ``dv/checks/test_fp8_out_env_cases.py``
that the FP8-output cases with their FP32 twins pass their checks on the
model's results (row-major and C_TRANS) and that the twin check and the
float64 bound fail on a model whose conversion overflows to NaN or
infinity or flushes subnormals, and that the directed boundary values tell
apart each of those, a rounding through BF16, ties away from zero and a
signed NaN; ``dv/checks/test_sw_header.py`` checks
the C register header against the Verilog definitions and
``dv/checks/test_sw_driver.py`` compiles the C driver with warnings as
errors.

Cover points
------------

Protocol checkers (SystemVerilog ``cover property``, read from the coverage
database of a coverage build):

* ``nh_axi4_chk``: ``c_rd_interleave`` (R beats of two IDs back to back
  inside a burst), ``c_aw_wait``, ``c_w_wait``, ``c_ar_wait`` (each manager
  channel held by back-pressure), ``c_err_resp`` (an R beat with SLVERR or
  DECERR), ``c_b_err_resp`` (an error B), ``c_w_zero_strobe`` (a W beat with
  WSTRB zero: abort drain or poisoned data), ``c_ar_4k_end`` (a read burst
  ending on a 4 KiB boundary), ``c_rd_pool_full``, ``c_wr_pool_full`` (every
  read or write ID of the pool in flight).
* ``nh_axil_chk``: ``c_w_before_aw``, ``c_aw_before_w``,
  ``c_aw_w_together`` (the three write orders), ``c_slverr`` (a SLVERR
  read), ``c_b_slverr`` (a SLVERR write), ``c_r_wait``, ``c_b_wait``
  (responses held by back-pressure), ``c_rd_wr_contend`` (a read and a
  write waiting at once on an idle port).

Unit checkers (the comment above each statement in its checker says what it
reaches):

* ``nh_cmdproc_chk``: ``c_abort``, ``c_attn_running``, ``c_irq``,
  ``c_pick_back_to_back``, ``c_requeue``, ``c_two_cpl``;
  ``nh_cp_queue_chk``: ``c_read_injected``.
* ``nh_dma_chk``: ``c_ar_cap_burst``, ``c_aw_cap_burst``, ``c_ar_stall``,
  ``c_full_group``, ``c_kl_wait``, ``c_quiesce``; ``nh_dma_klist_chk``:
  ``c_full_lookahead``, ``c_failed_row``; ``nh_dma_walk_chk``:
  ``c_kl_fail``, ``c_skip_during_rows``.
* ``nh_spad_chk``: ``c_all_lanes_read``, ``c_dbe_event``;
  ``nh_spad_arb_chk``: ``c_conflict``, ``c_scrub``; ``nh_spad_bank_chk``:
  ``c_fwd_s4``, ``c_fwd_s5``, ``c_rmw_wb``, ``c_rmw_wb_cancel``,
  ``c_scrub_slot_lost``; ``nh_spad_evt_chk``: ``c_two_events``.
* ``nh_opseq_klhdr_chk``: ``c_header_read``, ``c_zero_rows``;
  ``nh_opseq_kloop_chk``: ``c_a_cont``, ``c_b_rotated``,
  ``c_grouped_pruned``, ``c_grouped_short``, ``c_pruned_walked``,
  ``c_zero_group``; ``nh_opseq_pace_chk``: ``c_lead_paired``,
  ``c_lead_a_alone`` (macrocell only: the B-lead mode).
* ``nh_regs_chk``: ``c_ctrl_held_by_other``, ``c_wd_expiry``.
* ``nh_imp_upd_chk``: ``c_hazard_hold``; ``nh_select_chk``:
  ``c_select_busy``; ``nh_topk_chk``: ``c_emit_full``; ``nh_topk_cov``:
  ``c_no_pass``, ``c_one_pass``, ``c_two_passes``, ``c_four_passes``,
  ``c_keep_all``, ``c_midpoint``, ``c_pass_fifo_a``, ``c_pass_fifo_b``,
  ``c_tie_budget_used``, ``c_tie_select_split``, ``c_tie_word_split``.
* ``nh_attn_chk``: ``c_cpl``, ``c_offer_wait``, ``c_sub_taken``;
  ``nh_attn_route_chk``: ``c_owned`` (needs the sequencer enabled at the
  top level); ``nh_attn_many_cov`` (from the sequencer's ports: a QK^T
  sub-command of MANY is the plain MATMUL with C_TRANS, an LA the grouped
  MATMUL of the low plane): ``c_many_skip_chunk`` (a QK^T of a CAUSAL
  command without a keep list whose ``n_b`` leaves at least one numeric
  chunk of keys out), ``c_many_partial_block`` (a QK^T of fewer than
  ARRAY_ROWS queries), ``c_many_refetch_overlap`` (a QK^T or MANY PV taken
  by the ARRAY engine while the LA of a flagged row is outstanding on it);
  test_attn_many_random aims at the first two, test_attn_many_nibble_imp at
  the third (MANY with NIBBLE, not built in this release).
* ``nh_eng_port_chk``: ``c_ready_waited`` (a command taken on an engine's
  issue port after ``cmd_ready`` waited for it; one point summed over the
  engines' ports).

78 cover points in all. Which were hit in the last coverage run, and why
the others were not, is on the code coverage page (:doc:`coverage`,
"Results").

Memory agent (counted per test and printed at its end): read bursts
returned out of order (``rd_out_of_order``) and interleaved
(``rd_interleave``), read bursts ending on a 4 KiB boundary
(``rd_4k_end``), reads and writes answered SLVERR, DECERR or dropped, W
beats with partial strobes (``w_partial_strobe``) and with WSTRB zero
(``w_zero_strobe``), B responses out of order (``b_out_of_order``).

The cover properties are compiled into every build; ``make test`` does not
collect their counts. The runner's ``--coverage`` mode reads them from the
coverage database and lists the cover points hit and not hit.

Formal proofs
-------------

``make formal`` runs every task of the SymbiYosys files in ``dv/formal``
(k-induction prove tasks and cover tasks) and fails unless every task ends
in ``PASS``; ``dv/formal/README.rst`` lists each property, its parameters
and the matching concurrent assertion of the bound checkers. Proved: the
common cells ``nh_fifo_flop``, ``nh_fifo_rf``, ``nh_rf_1r1w``,
``nh_skid_buf``, ``nh_arb_rr``, ``nh_arb_prio_rr``, ``nh_cdc_req_ack``, the
two views of ``nh_cg_reg``, and the injection control of the command queue
storage ``nh_cp_queue`` (``inj_done`` one cycle after each injected write,
an all-zero read select reads zero). Not proved, checked in simulation
only: the read-back and parity of the command queue entries
(``nh_cp_queue_chk``: ``a_read_data``, ``a_par_clean``,
``a_par_injected``), the queue's pointers and occupancy in the scoreboard
(``nh_cmdproc_chk``), the DMA burst ID pools and in-flight counts
(``nh_axi4_chk``: ``a_ar_id_free``, ``a_aw_id_free``, ``a_rd_inflight``,
``a_wr_inflight``) and the top-k partition FIFOs.

Known failures
--------------

Tests that fail against the current RTL stay in the suite and are listed,
one line and a reason each, in ``dv/known_failures.txt``; the runner reports
them as KNOWN, and names any that pass again and any listed name that
matches no test.

Results
-------

This page records no run. A run of the runner prints one line per test and
configuration, the figures that the target tests measure (the DMA read
ratio, the matmul cycles, the watchdog-to-interrupt latency, the command
processor's issue rates) and the pass and fail counts.

Not covered yet
---------------

BF16 and the standalone vector operations are tested where the sections
above say so. Attention, progressive precision and low-plane refetch errors
have the tests of "Attention sub-commands and attention", which fail on this
release's RTL (no attention sequencer): they are written and run, not
verified. MANY (prefill) as the sequencer builds it (dense keys, keep
lists, head masks, CAUSAL with Q_POS0, partial query blocks, INT8 and BF16
output) is tested by test_attn_many_random, test_attn_many_abort and, in
the macrocell, test_attn_prefill_target and test_attn_prefill_util, whose
model runs that set. MANY with NIBBLE or IMP_EN, which the sequencer
completes with DESC_ERR, is tested against the page's whole MANY by
test_attn_many_nibble_imp, test_attn_many_abort_nibble_imp,
test_attn_many_refetch_slverr and test_attn_cascade_job, listed in
``dv/known_failures.txt``: written and run, not verified. MANY with
KV_STREAM is tested by test_attn_many_stream_random, _both, _slverr,
_abort and _desc_errors (smallcell) and test_attn_many_stream_macro
and _macro_cols (macrocell) against the model's MANY numerics with the
streamed work area (_macro_cols, a block of more queries than ARRAY_COLS,
is a listed known failure);
the streamed form has no NIBBLE and no IMP_EN (descriptor errors, tested
as such), so the low-plane refetch and the importance updates are not
tested with KV_STREAM; the read bytes are checked on the K and V tensors'
address ranges only (a read elsewhere during the command is not
attributed). The importance-table,
selector, gather and keep-list tests above are written; ties at the k-th
score, the keep-list race and aborts with gathered reads outstanding are
verified only where those tests pass (see ``dv/known_failures.txt``). The
probability-mass SELECT tests (test_select_mass_random, _edges, _errors,
_abort and _cycles) are written against the model's reading of the
specification; on an RTL without MASS they fail and are listed in
``dv/known_failures.txt``. The checksum unit is built and
bound to its checkers (``nh_opseq_chk``, ``nh_accum_chk``) in every compute
test, and each of those tests compares the final FLT_STATUS with the model,
which raises no CHECKSUM event, so a false checksum event fails them.
test_checksum_inj corrupts a PE's product or accumulator through the
checksum injection registers and shows the CHECKSUM event raised, with the
job aborted. The self-tests of the protocol
which raises no CHECKSUM event, so a false checksum event fails them; no
test makes an accumulator or a drained sum wrong, so the suite does not
show a CHECKSUM event being raised. The self-tests of the protocol
checkers break 19 of their rules; the others (payload stability of B, AR
and R on AXI4 and of AW, W, AR and B on AXI4-Lite, the burst attributes,
AW alignment and 4 KiB, the W runaway and queue limits, the in-flight
limits, B for an ID with no burst, AW ID reuse, AR ID range, W and AR one
at a time on AXI4-Lite, R without AR, BRESP codes) are not shown firing.
