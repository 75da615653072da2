Test plan
=========

This page lists the top-level tests of Nuthatch-NPU, what each checks, the
configuration it runs on, its fixed seed and the requirements it covers, and
the cover points the environment defines. Unit test benches, formal proofs,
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
  WSTRB.
* Register agent (``NhRegAgent``): cocotbext-axi's ``AxiLiteMaster`` on
  ``clk_reg``, whose period is a configurable multiple of the core period
  with a random phase, with random stalls on all five channels.
* Ring and job builder (``NhJobBuilder``): places data, descriptors (from
  the model's encoders) and completion-record slots in the memory of the
  agent and of the model alike. ``NhArrayCase`` generates a random MATMUL,
  CONV or DWCONV with its operands, parameter records, DMA transfers and
  the independent INT32 reference from onnxruntime.
* Scoreboard (``NhScoreboard``): compares the memory image with the model's
  byte for byte where the model says the bytes are determined (the model's
  mask leaves out the cycle count of completion records and what an aborted
  job or a failed burst may have written), completion records, ring
  registers and the fault manager's first-error capture.
* Interrupt monitor (``NhIrqMonitor``): time-stamps every change of
  ``irq_done``, ``irq_fault`` and ``fault_fatal``.
* Watchdog (``NhWatchdog``): fails the test when it runs past its cycle
  limit; the runner also stops a test at a wall-clock limit.
* Protocol checkers (``dv/assertions``): ``nh_axi4_chk`` on ``m_axi_*`` and
  ``nh_axil_chk`` on ``s_axil_*``, bound to ``nh_npu_top`` by
  ``nh_top_binds.sv``; they are disabled until the first reset (before it
  the design holds random values) and while their domain's reset input is
  low. A failing assertion stops the simulation and fails the test.

Every test starts from random initial state (Verilator ``--x-assign
unique --x-initial unique``, ``+verilator+rand+reset+2`` on a fixed seed per
configuration) with assertions on. Random stimulus uses a numpy Generator
seeded with the test's named seed; the cocotb seed is derived from the test
name. Expected values come from the model (``dv/model``) or from
onnxruntime, never from the design.

Running
-------

``python3 dv/run_tests.py [--config smallcell|macrocell|all] [-k PATTERN]``
builds each configuration once and runs every ``dv/tests/test_*.py``. It
prints one line per test (PASS, FAIL, or KNOWN for a failure listed in
``dv/known_failures.txt``), the number of known failures, the listed tests
that now pass, and ``N passed, N failed``; it exits non-zero when a failure
not listed occurs. A test that crashes, times out, reports no result or
cannot be built is a failure.

Tests
-----

Configuration is smallcell unless stated. "Model" means the memory image,
the completion records, the ring registers and, where faults occur, the
first-error capture are compared with the model.

test_regs (seed ``SEED_REGS`` 0x5E61)
   ID and VERSION values; CFG0 to CFG3 against the configuration table and
   the model; reset values of FLT_MASK, FLT_SEV0/1, FLT_STATUS and
   IRQ_STATUS; random values through every RW register and their writable
   masks (IRQ_MASK, FLT_MASK, FLT_SEV0/1, WDOG_LIMIT, AXI_TIMEOUT,
   QUIESCE_LIMIT, RING_BASE_LO/HI, RING_SIZE of both rings); RO registers
   unchanged by writes; W1C of IRQ_STATUS and FLT_STATUS (a 0 write leaves
   them), IRQ_RAW ahead of the mask, irq_fault following status and mask,
   FLT_CLEAR of the first-error capture; SLVERR for reads and writes of
   unmapped offsets and normal service afterwards. Register clock ratio
   drawn from the seed (1.1 to 6.5), 35 % stall probability on every
   AXI4-Lite channel. Covers: register port in its own clock domain,
   AXI4-Lite back-pressure, unmapped addresses answer SLVERR.

test_single_job (0x51A1)
   JOB_BEGIN, a DMA read of an unaligned block into the scratchpad, a fenced
   DMA write to another unaligned address, JOB_END with IRQ_EN. Completion
   record (job id, status OK), irq_done and its W1C clear, IRQ_STATUS,
   RING_CONS and idle state, STATUS not busy, model. Covers: rings, jobs,
   completion records, done interrupt, unaligned DMA ends.

test_many_jobs (0x3A7B)
   Ring sizes 8 and 16; two priority rounds in which a long ring-1 job runs
   while a second ring-1 job and then a ring-0 job are queued: the
   completion-record writes must come in the order long job, ring-0 job,
   second ring-1 job. Then ten short jobs alternate between the rings;
   both indices wrap. Every record and the model. Covers: two rings,
   ring-0 priority at job boundaries, no preemption inside a job, wrap.

test_semaphores (0x5E3A)
   A chain DMA0 read, DMA1 write back, DMA2 read again, DMA3 write out,
   ordered only by semaphores 1 to 3 (long read latency makes a missing
   wait visible); a matmul whose three loads signal one counting semaphore
   that three NOPs take before the MATMUL, which signals the semaphore the
   result DMA waits on. Model. Covers: semaphore scoreboard, concurrent
   engines, counting semaphores.

test_fences (0xFE7C)
   The same kind of chain ordered by a FENCE descriptor and by the FENCE
   header flag, and a fenced matmul with its fenced result write. Model.
   Covers: fences.

test_gemm_random (0x6E33)
   Ten random matmuls (M up to 24, N up to 20, K up to 40, so edge tiles in
   every dimension of the 4x4 array), both layouts of A and B, signed and
   unsigned operands, A and per-column B zero points, bias, per-channel
   requantization (multiplier, shift, output zero point, saturation), clip,
   three or more INT32 outputs; memory with random latency, stalls on all
   channels, reordering and interleaving. Model, and INT32 results bit for
   bit against onnxruntime's MatMulInteger. Covers: INT8 matmul, numerics,
   ring to memory end to end.

test_conv_random (0xC0F1)
   Eight random convolutions: kernel 1 to 3, stride 1 to 2, dilation 1 to
   2, batch 1 to 2, halo padding inserted by the DMA with the input zero
   point as pad byte (C = 8 or 16) or a pre-padded input at an 8-byte pixel
   pitch (any C), both weight layouts, zero points, bias, requantization,
   INT8 and INT32 outputs. Model, and INT32 results against onnxruntime's
   ConvInteger. Covers: strided and dilated convolution, implicit im2col,
   DMA halo padding, batch, edge tiles.

test_dwconv_random (0xD3C7)
   Eight random depthwise convolutions, same ranges, per-channel B zero
   points. Model, and INT32 results against ConvInteger with one group per
   channel. Covers: depthwise convolution.

test_dma_random (0xD4A1)
   Eight jobs of 3-D transfers: random row length, rows, planes and strides
   with any byte alignment, rows placed across 4 KiB boundaries, MAX_LEN 0
   to 255, halo padding with a random pad byte, scratchpad-to-scratchpad
   copies, scratchpad address wrap, all four channels; stressed memory.
   Model. Covers: 3-D strided transfers, unaligned ends, burst split rule,
   zero padding, four channels on one manager.

test_abort_sw (0xAB07)
   A ring-0 job with reads and writes in flight on all channels (short
   bursts, long latency) and a ring-1 job behind it; CTRL.abort once writes
   are under way. No write lands after the abort point (every W beat of a
   burst accepted after it, and every W beat after it, has WSTRB zero; the
   point is the answer of the register write plus a grace of 16 core
   cycles); every burst answered; STATUS not busy and not aborting; ring 0
   halted with RING_CONS = RING_PROD; irq_fault; first-error capture
   (SW_ABORT, job id) and FLT_STATUS against the model; no completion
   record; the ring-1 job completes; after RING_CTRL.restart a new job
   completes. Covers: abort drains every engine to a clean idle, no write
   after abort with reads outstanding.

test_deadline (0xDEAD)
   A job whose deadline (3,000 cycles) is far shorter than its traffic:
   DEADLINE fault against the model, irq_fault no earlier than the
   deadline, no write after the fault, engines idle, ring halted; after a
   restart a job with a generous deadline and one without complete.
   Covers: per-job deadline supervision, abort on deadline expiry.

test_cmdq_parity (0xC0DE)
   Two injections through CMDQ_INJ (different word and bit); each next job
   fails with CMDQ_PARITY (FLT_STATUS and first-error source against the
   model), writes no record, halts the ring; a clean job completes after the
   restart. Covers: command queue parity.

test_desc_errors (0xDE5C)
   With DESC at log severity, eleven jobs each carrying one illegal
   descriptor (unknown opcode, reserved GATHER bit, zero sizes, unaligned A,
   zero stride, BF16 input, SELECT, VEC and ATTN not present, wrong job id,
   JOB_BEGIN inside a job) before a valid copy: every record's status (DESC_ERR or
   NO_ENGINE) and the DESC fault count against the model. At the default
   severity a bad descriptor aborts its job (ring halted, no record); a
   descriptor outside a job is a fault while no job runs; ring states and
   fault records against the model. Covers: descriptor errors, NO_ENGINE,
   fault severities, counters.

test_axi_errors (0xAE55)
   SLVERR on a DMA read burst, DECERR on a DMA write burst, SLVERR on the
   fetch of a descriptor inside a job (the eighth, so that the descriptors
   fetched with it are inside the job whatever the burst grouping) and
   DECERR on a completion-record write: each fault
   record (source, job, burst address where specified) and FLT_STATUS
   against the model, ring halted, engines idle, clean job after the
   restart. Covers: SLVERR and DECERR reported per descriptor, fault
   records.

test_axi_timeout (0x7103)
   A read burst whose response never comes: DMA_TIMEOUT within the
   programmed AXI_TIMEOUT (plus 64 cycles) of the AR, as first error against
   the model; the drain cannot finish, so QUIESCE is recorded and
   fault_fatal rises and stays high until reset; after reset a clean job
   passes. Covers: response timeouts, fatal faults.

test_reset_traffic (0x4E5E)
   Two resets of both domains in the middle of traffic (random point, random
   length): checkers quiet, every register at its reset value, outputs low,
   then a clean job matches a model started from the memory left by the
   reset. Covers: reset under traffic.

test_matmul_target (macrocell, 0x3800)
   INT8 256x256x256 matmul with operands resident (loaded by a first job),
   per-channel requantized INT8 output: cycles from issue to completion
   from the ARRAY engine's busy-cycle counter, printed with the job
   record's cycle count, at most 38,000; result against the model.
   Covers: the matmul target.

test_dma_target (macrocell, 0x9000)
   One channel reads 17 x 16 rows of 256 bytes (68 KiB) at row stride 320
   and a non-contiguous plane stride from an unaligned start, at a fixed
   100-cycle read latency without R back-pressure: R beats of the transfer
   over the cycles from its first AR to its last R beat, observed on the
   port, printed, at least 0.90; data against the model. Covers: the DMA
   target.

Cover points
------------

Protocol checkers (SystemVerilog ``cover property``, read from the coverage
database of a coverage build):

* ``c_rd_interleave``: R beats of two IDs back to back inside a burst.
* ``c_aw_wait``, ``c_w_wait``, ``c_ar_wait``: each manager channel held by
  back-pressure.
* ``c_err_resp``: an R beat with SLVERR or DECERR.
* ``c_w_before_aw``: an AXI4-Lite W accepted before its AW.
* ``c_slverr``: an AXI4-Lite SLVERR read response.
* ``c_r_wait``: an AXI4-Lite R held by back-pressure.

Memory agent (counted per test and reported at its end): read bursts
returned out of order (``rd_out_of_order``) and interleaved
(``rd_interleave``), read bursts ending on a 4 KiB boundary
(``rd_4k_end``), reads and writes answered SLVERR, DECERR or dropped, W
beats with partial strobes (``w_partial_strobe``) and with WSTRB zero
(``w_zero_strobe``), B responses out of order (``b_out_of_order``).

Known failures
--------------

Tests that fail against the current RTL stay in the suite and are listed,
one line and a reason each, in ``dv/known_failures.txt``; the runner reports
them as KNOWN and names any that pass again.

Not covered yet
---------------

Attention, importance tables, top-k selection, gather and scatter, BF16,
progressive precision, ECC injection and scrubbing, watchdog expiry timing
and the checksum unit belong to later releases and have no top-level test
here; the corresponding requirements (ties at the k-th score, keep-list
races, low-plane refetch errors, double-bit errors during a buffer swap,
abort with gathered reads outstanding) are not yet verified.
