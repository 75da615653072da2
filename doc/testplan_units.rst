Unit test plan: scratchpad, DMA, command processor, SELECT engine and attention sequencer
========================================================================================

The scratchpad (``nh_spad``), the DMA (``nh_dma``) and the command processor
(``nh_cmdproc``) have unit test benches of their own in
``dv/tests/unit/spad``, ``dv/tests/unit/dma`` and ``dv/tests/unit/cmdproc``.
The protocol checkers' self-test benches (``dv/tests/unit/axi4_chk`` and
``dv/tests/unit/axil_chk``) are described in :doc:`testplan`. Each folder
holds a ``unit.toml`` (top-level module, source list with the bound
checkers, include path, one parameter table per configuration), the
environment classes (one class per file) and one pyuvm test per
``test_*.py``. A test names the configurations it runs in with a
module-level ``CONFIGS`` tuple and its fixed seed with a named ``SEED_*``
constant. The benches are written from the specification (Unit interfaces,
Descriptors, the scratchpad, DMA and command processor unit pages and the
architecture of the block); the RTL is read only for port and parameter
names.

Build and run
-------------

``dv/run_tests.py`` (``make test``, see :doc:`testplan`) runs every unit
bench: it reads each ``unit.toml``, builds each configuration of the unit
once and runs every ``test_*.py`` of the folder on each configuration its
``CONFIGS`` names, one report line per test and configuration, under the
unit's name (``spad/test_spad_scrub``, ``dma/test_dma_abort``);
``-k dma/`` selects one bench. Each configuration of a unit is built with
Verilator through cocotb's Python runner from the ``unit.toml`` source
list and its parameter table, with ``--assert``,
``--x-assign unique --x-initial unique`` and two build jobs, and each test
runs with ``+verilator+rand+reset+2`` and a fixed Verilator seed per
configuration (1711 smallcell, 2903 macrocell), so every run starts from
the same random initial state. A failing concurrent assertion of a bound
checker stops the simulation and fails the test.

Checkers compiled in: scratchpad bench ``nh_spad_chk``,
``nh_spad_arb_chk``, ``nh_spad_bank_chk``, ``nh_spad_evt_chk`` and the
common-cell checkers (``nh_arb_rr_chk``, ``nh_arb_prio_rr_chk``,
``nh_fifo_flop_chk`` and the others of ``nh_common_binds.sv``); DMA bench
the same plus ``nh_dma_chk`` and ``nh_axi4_chk`` bound to ``nh_dma``
(``nh_dma_binds.sv``) and ``nh_axi4_chk`` bound to the harness's AXI4
manager port (``nh_dma_harness_binds.sv``); command processor bench
``nh_cmdproc_chk`` and ``nh_cp_queue_chk`` (``nh_cmdproc_binds.sv``) and the
common-cell checkers.

Parameters: the ``unit.toml`` of the scratchpad and DMA benches build the
scratchpad with ``OPB_LANES`` 1 (smallcell) and 2 (macrocell), one lane
fewer than ``nh_npu_top`` gives it (the zero-point lane of the operand
sequencer, :doc:`interfaces`); the other sizes are those of the
configurations. The command processor bench builds ``nh_cmdproc`` with
``AXI_DATA_W`` 64 (smallcell) and 256 (macrocell) and ``ENG_PRESENT``
``9'h13F``.

Scratchpad bench
----------------

Environment (``dv/tests/unit/spad``):

* ``SpadClientAgent``, one per client port (DMA, OPA, OPB, VEC, SEL): a
  request queue per lane; a request is held stable until granted; requests
  change after the rising edge, grants and responses are sampled at the
  falling edge.
* ``SpadCtrlAgent``: scrub enable and interval, injection arm, priorities,
  the running job (``job_active`` high, ``job_id`` 0xA5 throughout);
  monitors ``inj_done`` and ``spad_init_done``.
* ``SpadEventMonitor``: the fault event port with ``ecc_sbe`` and
  ``ecc_dbe`` (exactly one pulse, of the event's kind, in the event's
  cycle; ``flt_job`` the running job's id and ``flt_no_job`` low, or 0 and
  high with no job; info layout).
* ``SpadScoreboard`` with ``SpadRef``: the transaction-level reference.
  Grants are applied in grant order to a dictionary of words (zero after
  the sweep) with byte-mask merge; each word carries the code bits flipped
  by injection, and ``SpadSecded`` (the Hsiao (72,64) columns built from
  the code definition of the scratchpad unit page) decides whether a read
  returns corrected data (SBE), poison (DBE) or clean data. Each read's
  response is expected on its lane exactly ``NH_SPAD_RD_LAT`` cycles after
  its grant and at no other time; events are matched by kind, client and
  word address, no earlier than six cycles after the access's grant; scrub
  events are checked against the reference word and a scrub SBE repairs it.

Both configurations, all tests:

======================== ======== ============================================= ===================
Test                     Seed     Checks                                        Requirement
======================== ======== ============================================= ===================
test_spad_init_sweep     0x1217   requests pending from reset; no grant before  zero sweep after
                                  ``spad_init_done``; it rises exactly ROWS     reset
                                  cycles after the first cycle with ``rst`` low
                                  and never falls; every word reads zero with
                                  no ECC event
test_spad_latency        0x1A7    isolated reads on every lane; write on one    read latency
                                  lane and read of the word on another lane     NH_SPAD_RD_LAT,
                                  granted the next cycle (full and partial      forwarding
                                  writes): exact latency, new data
test_spad_arb_priority   0xA4B    every lane requests one bank; each grant goes priority plus round
                                  to the highest programmed priority among      robin
                                  requesters and within it to the first
                                  requester after the last granted lane; reset
                                  priorities, reversed order, all equal; one
                                  grant per cycle
test_spad_throughput     0x7B0    each lane streams to its own bank: every      full throughput on
                                  request granted in the cycle presented; one   distinct banks, RMW
                                  lane streaming partial writes to one bank:    rate
                                  grants 3 on, 3 off
test_spad_rmw_races      0x3A3    X (partial, full) then Y (read, partial,      RMW with forwarding
                                  full) on another client's lane 1 to 4 cycles
                                  later, grant distance checked, then a third
                                  client's read; storms of partial writes from
                                  every lane to one word with reads right
                                  after; no lost update
test_spad_ecc_bits       0xECC    single-bit error at each of the 72 code bits  SECDED, poison,
                                  and double-bit error at each pair (b, b+1 mod fault events
                                  72) by word injection on a full write;
                                  corrected data or poison, one SBE/DBE event
                                  with the reading client and address,
                                  ``inj_done`` at grant + 2; partial write onto
                                  an SBE word repairs it, onto a DBE word
                                  writes nothing, full write clears
test_spad_inj_modes      0x1A1    bank mode (other banks not injected),         error injection
                                  word and bank selectors out of range, re-arm
                                  replaces, bit index above 71, equal bits with
                                  double, partial write to a poisoned word is
                                  no write, injection on a partial-write
                                  write-back
test_spad_ecc_flood      0xF100D  single-bit errors in two words and a double-  no event lost
                                  bit error in one word of every bank, streamed
                                  reads from every lane mixed with clean
                                  traffic: one event per read of a bad word,
                                  none lost or extra, latency kept
test_spad_scrub          0x5C2B   single-bit errors on eight consecutive walk   scrubber
                                  positions found in walk order at interval 40
                                  (events at least 40 cycles apart, not before
                                  interval x position), words read clean
                                  afterwards (written back); a double-bit word
                                  reported by the scrubber and still poisoned;
                                  random traffic with the scrubber at interval
                                  0
test_spad_random_traffic 0x5A11   random reads, full and partial writes (empty  random traffic with
                                  mask included) with gaps on all lanes over a  scoreboard
                                  48-word pool with hot words; no ECC event
test_spad_reset_traffic  0x7E5E   reset with traffic pending, an armed          reset under traffic
                                  injection and a stored error: no response or
                                  event from the second reset cycle, sweep
                                  again (exact timing, no early grant), words
                                  zero, injection cleared, fresh traffic
                                  correct
======================== ======== ============================================= ===================

DMA bench
---------

Harness ``nh_dma_harness`` (``dv/tests/unit/dma/nh_dma_harness.v``): the
real ``nh_spad`` behind ``nh_dma``; the testbench reaches the scratchpad
through the vector client lanes (``tb_*``); the operand and selector lanes
are idle; ``SPAD_PRIO`` is the specification's reset value.

Environment (``dv/tests/unit/dma``):

* Memory: the shared memory agent ``NhMemAgent`` of ``dv/env`` (cocotbext-axi
  channel drivers and memory, per-burst latency, out-of-order and
  interleaved R across IDs, out-of-order B, random stalls on all five
  channels, SLVERR, DECERR and dropped responses by address region).
* ``DmaEngineAgent``: the four engine issue ports (descriptor held until
  ``cmd_ready``), completions per channel in order, ``abort_req``,
  ``quiesced``; ``cmd_ready`` must be low from the second cycle of an abort.
* ``DmaCpAgent``: the command processor memory port, one read and one write
  at a time.
* ``DmaSpadPort``: scratchpad loads and dumps through the ``tb_*`` lanes.
* ``DmaFaultMonitor``: the DMA and scratchpad fault event ports.
* ``DmaAxiObserver``: AR/AW handshakes with the cycle their VALID rose, W
  beats with WSTRB, R and B handshakes, RREADY-low cycles, the DMA's
  scratchpad write grants.
* ``DmaScoreboard``: runs ``model.nh_dma_model.transfer`` at submission on
  the model's memory and scratchpad images, with the memory agent's error
  map; checks each channel's completion statuses in order, the fault events
  (source, job, info), the AR and AW bursts against the burst split rule
  (bursts after a failing one optional), the memory image and the
  scratchpad image over the bytes the model determines.
* Every test also checks the performance pulses: ``axi_rd_beat`` and
  ``axi_wr_beat`` counts equal the R and W handshakes and ``axi_ar_stall``
  the cycles with ARVALID high and ARREADY low (Performance counters).

Both configurations unless stated; memory "stressed" means latency 2 to 40
(reads) and 1 to 30 (B), stalls on every channel with probability 0.15,
reordering and interleaving.

======================== ======== ============================================= ===================
Test                     Seed     Checks                                        Requirement
======================== ======== ============================================= ===================
test_dma_align_sweep     0xA11C   both directions: every memory start and end   unaligned ends, 3-D
                                  offset and every scratchpad start and end     strided transfers
                                  offset within a beat, then multi-row multi-
                                  plane unaligned strides; stressed memory;
                                  four channels
test_dma_burst_split     0xB5B1   rows crossing 4 KiB boundaries at several     burst split rule
                                  phases, MAX_LEN 0, 1, 2, 3, 7, 15, 31, 63,
                                  255, both directions: AR/AW exactly the rule,
                                  beat aligned, never across 4 KiB
test_dma_halo            0x4A10   all 16 combinations of zero/nonzero top,      halo padding
                                  bottom, left, right margins, one and two
                                  planes, random pad byte; neighbouring bytes
                                  untouched
test_dma_s2s             0x5252   scratchpad to scratchpad, offsets, odd        scratchpad to
                                  strides, source and destination wrapping the  scratchpad
                                  scratchpad end; no AXI traffic
test_dma_id_pool         0x1D     latency 60 to 90 (R) and 40 to 60 (B),        16 reads / 8 writes
                                  reorder and interleave: channel IDs inside    in flight on
                                  the pool, no reuse while outstanding, peak    distinct IDs
                                  exactly RD_BURSTS / WR_BURSTS, every ID
                                  reused
test_dma_axi_errors      0xE44    SLVERR and DECERR on R and on B at the first  error reporting per
                                  and a middle burst: status, one DMA_RD /      descriptor
                                  DMA_WR event with job and the failing AxADDR,
                                  failed read burst writes nothing, the channel
                                  goes on
test_dma_rd_late_error   0x1A7E   OKAY on the first beat, SLVERR or DECERR from failed read burst
                                  the second beat: error status and DMA_RD      writes none of its
                                  event with the AxADDR, no byte of the burst   data
                                  in the scratchpad
test_dma_desc_err        0xDE5    zero sizes, DIR 3, GATHER, SCATTER, halo with descriptor checks
                                  DIR 1 and 2, reserved bits of w2, w4, w7,
                                  w14, w15 (the model's legality check
                                  decides): DESC_ERR in order, one DESC event
                                  with the job, nothing written; legal
                                  transfers around them complete
test_dma_timeout         0x71E    dropped R and dropped B with AXI_TIMEOUT 400: response timeouts
                                  TIMEOUT status and DMA_TIMEOUT event;
                                  recovery with more bursts than the pool on
                                  every channel; command processor read of a
                                  dropped burst answers SLVERR
test_dma_abort           0xAB07   abort with reads and writes in flight (slow   abort drains, no
                                  memory, W stalled): no AR/AW requested after  write after abort
                                  the abort, no W beat with nonzero WSTRB
                                  presented after it, no scratchpad write,
                                  every burst answered before ``quiesced``
                                  rises on all channels, ``quiesced`` falls
                                  with ``abort_req``, clean work afterwards;
                                  two rounds
test_dma_cp_port         0xC9     descriptor-sized reads (1 to 4 descriptors)   command processor
                                  and 16-byte record writes beside channel      memory port
                                  traffic: data, RLAST, OKAY, strobes; IDs
                                  RD_BURSTS / WR_BURSTS; SLVERR read and DECERR
                                  write passed through
test_dma_four_channels   0x4C4    ten random descriptors per channel (all       four channels at
                                  directions, halo, MAX_LEN) concurrently on    once
                                  stressed memory
test_dma_poison          0x9015   double-bit word in a scratchpad-to-memory     poisoned data never
                                  source: POISON status and event, that W beat  written to memory
                                  with WSTRB zero, scratchpad DBE event with
                                  client DMA, channel goes on
test_dma_reset_traffic   0x7E57   rst_n pulsed with reads, writes and           reset under traffic
                                  scratchpad-to-scratchpad copies in flight on
                                  all channels: afterwards no AR, AW or
                                  completion and busy low until new commands,
                                  the scratchpad sweeps to zero, new transfers
                                  in every direction on every channel correct
test_dma_throughput      0x7090   macrocell only: 64 KiB 3-D read, 256-byte     DMA throughput
                                  rows, row stride 384, plane stride 7168,      target (at least
                                  start 5 bytes past a beat, latency 100, no    90%)
                                  stalls: R beats over cycles from the first AR
                                  to the last R beat, printed; fails below 90%
======================== ======== ============================================= ===================

Interpretations
---------------

* ``abort_req``: the DMA's outputs come from flops, so the checks start the
  cycle after ``abort_req`` rises: ``cmd_ready`` may still be high in that
  first cycle, and an AR, AW or W whose VALID was already high before the
  abort completes unchanged (AXI keeps the payload stable until READY).
* A command processor read of a dropped burst is expected to end with a
  last beat answered SLVERR.
* The info fields of the DMA's events are those of the Fault sources
  table: the failing burst's AxADDR for DMA_RD, DMA_WR, DMA_TIMEOUT and
  POISON (for POISON the AXI burst the poisoned word was bound for), the
  descriptor's MEM field for DESC.

Not covered by the DMA bench: scatter and gather (a later release),
poisoned data on scratchpad-to-scratchpad transfers and the command
processor port during an abort.

Command processor bench
-----------------------

``nh_cmdproc`` alone (``unit.toml``: its nine modules, ``nh_cmdproc_chk``,
``nh_cp_queue_chk`` and the common-cell checkers). Environment (``dv/tests/unit/cmdproc``):

* ``CpMemAgent``: the command processor memory port in the role of the DMA
  and memory: ``cp_rd_ready`` and ``cp_wr_ready`` from flops with random
  back-pressure, R beats after a random latency with random gaps, B after a
  random latency, SLVERR regions; every accepted request is answered, also
  during an abort, and optionally one accepted just before an abort is
  dropped.
* ``CpEngineAgent``: the eight engine issue ports: ``cmd_ready`` with
  per-engine random back-pressure, completions in acceptance order after
  random delays (or held until the test releases them), ``quiesced`` after
  a random delay during an abort (or never).
* ``CpFaultAgent``: the fault manager's side: records every event and
  answers abort- and fatal-severity events with ``flt_abort`` within six
  cycles, using the reference model's fault manager state for the
  severities.
* ``CpRegAgent``: ring registers, enables, abort, restart, injection and
  quiesce limit; monitors the consumer indices, ring states and status
  outputs.
* ``CpScoreboard``: every descriptor placed in a ring is followed from its
  fetch to its retirement against the ordering rules of the unit page
  (per-engine order, fences and barriers, semaphores, implicit hazards, one
  job at a time); records, fault events and ring registers are compared
  with the reference model stepped through the same rings.

Both configurations unless stated:

======================== ======== ============================================= ===================
Test                     Seed     Checks                                        Requirement
======================== ======== ============================================= ===================
test_cp_order            0xD0E    four jobs of random commands over DMA0..3,    in-order issue per
                                  ARRAY and VECTOR, random FENCE flags and      engine, out of
                                  descriptors, FTAB_LOAD then VEC, semaphore    order across
                                  pairs, random back-pressure and completion    engines
                                  delays: every acceptance against the rules;
                                  younger commands overtook older ones of
                                  other engines
test_cp_issue_rate       0x1551   engines always ready, queue filled behind a   issue rate
                                  FENCE: twelve commands over DMA0..3, ARRAY
                                  and VECTOR within 12 cycles, twelve to DMA1
                                  within 23 cycles; both figures printed
test_cp_semaphores       0x5E3A   semaphores cleared at JOB_BEGIN, a count of   semaphores, fences,
                                  three taken by three engines, FENCE behind a  JOB_END
                                  slow command, JOB_END after every older
                                  completion and after its B response
test_cp_sem_overflow     0xF1F    smallcell only: 256 signals of one semaphore  semaphore
                                  at DESC log severity: DESC event with the     saturation
                                  mask, record status DESC_ERR
test_cp_ring             0x217C   ring 0 of 7 entries across 4 KiB, ring 1 of   ring fetch and wrap
                                  64: every burst's start, length and end
                                  (ring end, page, JOB_END, free entries),
                                  one retirement per cycle
test_cp_ring_priority    0x9210   a ring 0 job arriving while ring 1 runs with  ring 0 priority at
                                  its next job prefetched runs next (requeue);  job boundaries
                                  both rings doorbelled together: ring 0 first
test_cp_desc_errors      0xDE5D   unknown opcode, nonzero CTRL body words,      descriptor checks
                                  JOB_BEGIN inside a job, wrong job id, SELECT
                                  and ATTN (absent): DESC events with the
                                  descriptor address; at abort severity the job
                                  aborts; a descriptor outside a job aborts
                                  nothing
test_cp_parity           0xC0D1   parity injection on words 2 and 15: entry not command queue
                                  offered, CMDQ_PARITY with the descriptor      parity
                                  address, job aborted, ring halted, restart
test_cp_fetch_error      0xFE7C   SLVERR on one beat (then the last beat) of a  fetch errors
                                  fetch burst inside a running job: nothing of
                                  the burst issued, FETCH with the AxADDR, job
                                  aborted, the other ring's job goes on
test_cp_record_error     0x4EC3   SLVERR on the record write: CPL_WRITE with    record write errors
                                  the record address; abort severity aborts
                                  the job, log severity retires it
test_cp_deadline         0xDEAD   a 300-cycle deadline with a command that      deadline
                                  never completes: DEADLINE 300 cycles after
                                  JOB_BEGIN's issue, abort, ring halted; a job
                                  without a deadline runs longer
test_cp_abort            0xAB0C   software abort with commands in flight on     abort sequence
                                  several engines: no offer during the abort,
                                  quiesce handshake, dropped or answered
                                  memory request, ring halted, other ring goes
                                  on; an abort with no job active
test_cp_quiesce_timeout  0xE5C    QUIESCE_LIMIT 300 with ARRAY never quiesced:  quiesce limit
                                  QUIESCE event with bit 4, ``flt_fatal``,
                                  command processor halted until reset
test_cp_fatal            0xFA7A   SW_ABORT at fatal severity: drain, then       fatal fault
                                  halted with ``abort_req``, ``cp_aborting``
                                  and ``cp_busy`` low; nothing fetched after
======================== ======== ============================================= ===================


SELECT engine bench
-------------------

Top level ``nh_select`` alone (``dv/tests/unit/topk``), with the
parameters of each shipped configuration: ``SEL_CMPS`` 2, 256 tokens, 4
heads, 16 KiB (smallcell) and ``SEL_CMPS`` 8, 4,096 tokens, 16 heads,
512 KiB (macrocell), so both comparator counts are run. Compiled in: the
common-cell checkers and the selector's cover points ``nh_topk_cov``
(bound to ``nh_topk``).

Environment:

* ``SelPort``: the SELECT engine issue port (descriptor held until
  ``cmd_ready``, a random ``cmd_tag``), ``job_begin`` pulses, ``abort_req``,
  ``kl_base`` and ``kl_shift``, the idle update streams; it records issue
  handshakes, completions with status, fault events and ``quiesced``.
* ``SelSpad``: the ``sel`` scratchpad lane, a word image with a random
  grant per cycle (back-pressure), read data exactly ``NH_SPAD_RD_LAT``
  cycles after the grant, poisoned words on demand, a log of granted reads
  and writes.
* ``SelBaseTest``: expected keep lists from ``ref_select``, written in the
  bench from the specification (stable sort by score descending then index
  ascending, the first k, indices ascending; every candidate in warm-up or
  when k is at least the candidate count); the tables' contents and
  not-pruned bits after each command from the reference model's
  ``ImpTables``. Each select fills its slot with a pattern first and checks
  COUNT, HEAD_MASK, the zero bytes, every index and the untouched bytes past
  the list. It counts stimulus classes (ties straddling the k-th score, all
  equal, two values, sorted, reverse sorted, k = 1, k = c, k above c,
  pruned candidates, warm-up), and a test fails if a class it names was not
  hit.

Both configurations, all tests:

======================== ======== ============================================= ===================
Test                     Seed     Checks                                        Requirement
======================== ======== ============================================= ===================
test_topk_random         0x70C1   ten jobs of random T, H, uniform values or    top-k selection,
                                  uniform bit patterns; token, head and second  lower index wins
                                  token selects; grant probability 0.6
test_topk_ties           0x71E2   four values with k inside a run, all equal    ties straddling the
                                  (k = 1, 2, T/2, T - 1), two values, sorted,   k-th score
                                  reverse sorted, ties just below the k-th,
                                  three adjacent bit patterns
test_topk_edges          0x7ED6   k = T, above T, 65535, k = c after pruning,   exactly k, warm-up
                                  pruned candidates, k = 1, head select and the
                                  HEAD_MASK of a later token select; loaded
                                  images with L below and at W, negative, +inf
                                  and NaN scores; IMP_STORE against the model
test_topk_tables         0x7AB1   IMP_ADD of random, special (ties to even,     FP32 accumulation
                                  subnormal, overflow, infinities, NaN) and     in order, RNE
                                  tiny values, each range twice back to back,
                                  head updates; IMP_STORE image against the
                                  model after each group
test_topk_abort          0x7AB0   abort_req during a select and during          abort drains every
                                  IMP_STORE: no scratchpad grant from its rise, engine
                                  ``quiesced``, not busy, the slot header
                                  unchanged; a new job selects correctly
test_topk_errors         0x7E44   every descriptor check of the top-k selector  descriptor errors,
                                  page (DESC, info opcode and tag), SELECT,     poisoned data
                                  IMP_ADD, IMP_STORE before IMP_CLEAR of the
                                  job, IMP_LOAD of T = 0, tables unchanged;
                                  poisoned words read by IMP_ADD and IMP_LOAD
                                  (POISON, the word's byte address)
======================== ======== ============================================= ===================

Cover points (``nh_topk_cov``, read in the coverage mode): selects with no
partition pass, one, two or more and four or more; passes reading FIFO A
and FIFO B; a decision at the bad-pass limit (midpoint pivot next); a
keep-all select; ties at the k-th value kept and dropped in one final-pass
word and in one select; a select ending with its tie budget used up. A
coverage run of the smallcell bench (``python3 dv/run_tests.py --config
smallcell -k topk/ --coverage``) hit every one of them (the fewest, ties
kept and dropped in one word, five times); the macrocell bench was not run
with coverage. The six tests pass on both configurations.

The update streams of the attention sequencer are held idle here (the
sequencer is not built); ``imp_layer_done`` is not driven, so ``L`` changes
only through IMP_CLEAR and IMP_LOAD.

Attention sequencer bench
-------------------------

``dv/tests/unit/attn`` runs ``nh_attn`` alone (``unit.toml``: the
sequencer's modules ``nh_attn``, ``nh_attn_setup``, ``nh_attn_sched``,
``nh_attn_cpl``, ``nh_attn_fetch``, ``nh_attn_status``,
``nh_attn_offer``, the decode
scheduler ``nh_attn_seq`` with ``nh_attn_desc``, the MANY scheduler
``nh_attn_many`` with ``nh_attn_many_pick``, ``_pair``, ``_gw``, ``_rfq``,
``_rw`` and ``_desc``, and ``nh_fifo_flop``; compiled in:
``nh_attn_chk`` through ``nh_attn_binds.sv`` and the common-cell
checkers). The two configurations
are the array heights, scratchpad sizes and token and head counts of the
shipped designs (smallcell: 4 rows, 16 KiB, 256 tokens, 4 heads; macrocell:
32 rows, 512 KiB, 4,096 tokens, 16 heads). It is written from the
attention sequencer page (Descriptor, Terms, Work area, Single query
(decode), Order and overlap, Progressive precision (refetch queue), Many
queries (prefill), Ports, Abort, faults and watchdog, Extensions of other
units, VEC sub-operations), the ATTN section
of :doc:`descriptors` and :doc:`interfaces`; the RTL is read only for its
port and parameter names.

Environment:

* ``AttnBench``: one coroutine drives every input after the falling edge
  and samples every output once settled: the ATTN issue port as the command
  processor drives it (an offer loaded only while ``cmd_ready`` shows, held
  until taken, withdrawn with ``abort_req``; a random ``cmd_tag``),
  ``abort_req``, ``ftab_loaded``, ``imp_cleared``, ``kl_base`` and
  ``kl_shift``. It records every sub-command offer (first cycle, handshake
  cycle, engine, sixteen words), completions, fault events, ``busy``,
  ``progress``, ``quiesced``, ``att_own`` and ``imp_layer_done``, and flags
  protocol faults (an offer changed or withdrawn before it was taken, two
  offers at once, an offer or a granted scratchpad request while
  ``abort_req`` is high, a wrong ``att_cmd_tag``).
* ``EngineStub`` (six: DMA0..DMA3, ARRAY, VECTOR): a random ``cmd_ready``
  that, once raised, stays high until a command is taken (or, in the random
  test, is dropped again at random, which the issue-port rules allow); completions in
  acceptance order after a random latency (or one chosen per sub-command,
  or counted from the previous completion for an engine that runs one
  command at a time), with a chosen status per sub-command; the VECTOR stub
  pulses ``att_flag_valid`` with the chosen flags (decode: masked by the
  kept heads, as ATT_FLAG's ROW_MASK does; MANY: the rows of the row group)
  two cycles, or a chosen number of cycles, before the ATT_FLAG completes.
  Stubs drop their work on ``abort_req``.
* ``AttnSpad``: the sequencer's scratchpad lane, a byte image with a random
  grant per cycle, read data exactly ``NH_SPAD_RD_LAT`` cycles after the
  grant, poisoned words on demand, logs of granted reads and writes.
* ``AttnPlan`` (``attn_seq_model.py``): the independent model of the
  expansion. From the descriptor, the slot header, the parameter record and
  the flags it gives the work-area regions, every expected sub-command with
  all sixteen words (the fields the page lists, the unlisted ones zero),
  the sub-commands that may or may not be issued, the order rules as
  (sub-command, prerequisite issued or completed) pairs, and the record
  words. ``ManyPlan`` (``attn_many_model.py``) does the same for MANY
  (section "Many queries (prefill)"): blocks, pairs and row groups, the
  MANY work area and records, K and V chunks on alternating channels,
  QK, P1, FLAG, P2, PV, with NIBBLE the per-row refetch (KL per pair and
  chunk, LA, R1, P2R, PVR per flagged row) and with IMP_EN IMP(j) with
  INIT_FROM and TS; its rules add the flag pulse of an ATT_FLAG as an
  event (KL may follow the pulse), the in-order walk of every stream, the
  slot rule (QK(j) after every sub-command of pair ``j - 2``) and, with one
  kept head, PV(j) after the PVRs of pair ``j - 1``. ``attn_checks.py``
  holds the checks; ``AttnBaseTest`` issues one ATTN and applies them, and
  logs how many sub-commands matched an accepted alternative (below) and
  which.

Checks of every command that reaches the scheduler: each offered
sub-command is one of the expected ones, exact in every word, on the
right engine, and each expected one is issued once (a sub-command with at
most three wrong words is reported by field and keeps its place, so one
wrong field does not hide the order checks); no sub-command is offered
before the sub-commands its rule names completed (or were issued); no K or
V buffer is refilled before the sub-command reading its previous contents
completed (an independent double-buffer check); the scratchpad reads are
the slot header (with KL_TOKENS or KL_HEADS) and the two parameter words
only; the writes are exactly the QK^T and PV column records (and, with no
kept token, the zero word of every P row), whole words, before the first
offer, with the page's contents; ``att_own`` is K_CHAN, V_CHAN, ARRAY and
VECTOR from the cycle after the acceptance to the completion and zero after
it; ``busy`` over the same span; a ``progress`` pulse for every
sub-command issue (between the offer's first cycle and two cycles after
the take: the page does not say whether a sub-command is issued when
offered or when taken, and the sequencer pulses at the offer) and within
two cycles of every completion; at most four sub-commands
outstanding per owned engine; one completion, after every issued
sub-command completed, with OK or the first failing status in completion
order; ``imp_layer_done`` once with IMP_EN and OK, never otherwise. After a
failing completion nothing is offered later than two cycles after it (the
completion FIFO and the P register of the page's Implementation section);
a failing low-plane fetch raises one ``NH_FLT_REFETCH`` event with the
ATTN's job and ``K_LO + h*D/2``, any other failing sub-command no event of
the sequencer. Commands that fail before any sub-command (DESC_ERR, FTAB,
POISON): the status, one event (source, job, info) in the cycle of the
completion, no sub-command, no scratchpad write, no ``imp_layer_done``.

Readings taken where the page leaves a field open (each a comment in the
model):

* The K buffer of a low-plane fetch KL(h, c) and of its LA(h, c) is the
  parity of its place in the refetch sequence, not ``c mod 2``: the
  double-buffer rule runs over the sequence, and with ``c mod 2`` and an
  odd NC the first chunk of the next flagged head would overwrite the buffer
  that LA(h, NC-1) may still be reading.
* LA: A_SIGNED 0 (the low plane is unsigned; not listed) and B_SIGNED 1 (Q
  is int8; not listed either, but unsigned Q would give wrong scores).
* P2 of one flagged head: ROW_MASK 1 (row 0 of the one-row operation is
  head ``h``), the strides of P2 over the row set.
* R1: the page lists no row strides; with ROWS 1 they have no effect, and
  both zero and the ATT_P1 stride ``4*TP`` are accepted.
* PV GROUP_SKIP: the heads below ``min(H, 16)`` not in the head set; the
  final chunk copies the ATTN's OUT_SIGNED and OUT_ZP whatever its format.
* Every kept head flagged: V(0) and V(1) may be issued before the flags are
  known (optional), V(c) for ``c >= 2`` of the main stream does not exist.
* No kept token (``T' = 0``): one PV of chunk 0 over the kept heads, V(0)
  optional, no K, QK^T, pass 1, FLAG, P2 or IMP.
* Every DMA sub-command with KL_EN names KL_SLOT too.

MANY (``ManyPlan``):

* K(c) and V(c) with a keep list: the gather window of decode's K(c)
  (NUM = RC), or NUM = ``n_c`` of the fetch chunk; the design uses
  ``n_c`` in the last chunk.
* MANY bit of P1, P2, R1 and P2R: set with CAUSAL (their MANY field); of
  P2 also when a row of its group is flagged; a P2 of a group without
  flagged rows in a pair with some is accepted with MANY set too. R1 and
  P2R without CAUSAL are accepted with MANY set as well. The design sets
  MANY on R1 and P2R with CAUSAL only, and on P2 by the group's flags.
* FLAG: ROW_MASK the group's rows, COLS 1, no A (as decode's FLAG), MANY
  clear.
* R1, P2R and TS (one-row operations): the row strides (zero, the page
  lists none for R1 and TS; ``4*TP`` and ``TP`` as the passes) are both
  accepted. The design gives R1 and TS the A stride ``4*TP``.
* IMP(j): ROW_MASK every row of the pair (the page lists none), in the
  macrocell with more than 16 rows also the 16-bit mask (rows at or above
  16 always take part).
* No kept head: no sub-command, the records written or not, and with
  IMP_EN one TS with VALID 0 (the page's ``VALID = n_max`` would read
  delta words no IMP wrote; "every kept token gets one update per command"
  asks for the TS; the reference model adds the +0 updates too). The
  design writes the records and issues this TS.
* A failing LA, R1, P2R or PVR raises no event of the sequencer (the
  page's REFETCH event is decode's, of a failing low-plane fetch); the
  design does the same.

============================== ======== ======================================= ====================
Test                           Seed     Checks                                  Requirement
============================== ======== ======================================= ====================
test_attn_seq_dense            0xA7D0   one chunk, several with a short last    attention sequence,
                                        chunk, INT8 and BF16 output, IMP_EN, K  overlap of fetch and
                                        and V on all four channels; with a      compute
                                        one-at-a-time array (latency 60) K(c+1)
                                        offered before A(c) completes
test_attn_seq_keep             0xA7E1   keep lists (gather with the chunk       pruned rows and
                                        windows), pruned heads (pruned-form     heads never fetched
                                        fetches, GROUP_SKIP ROW_MASK), both, a
                                        mask keeping every head, IMP_EN with
                                        the list address, COUNT = 0
test_attn_seq_nibble           0xA7F2   flags none, some, all, with a keep      progressive
                                        list, one chunk; a refetch held 4,000   precision without
                                        cycles while the unflagged heads' P2    stalling other heads
                                        and every main PV issue
test_attn_seq_refetch_err      0xA803   SLVERR, DECERR, TIMEOUT on the first    a low-plane refetch
                                        and later chunks and the second flagged that returns SLVERR
                                        head (REFETCH event, nothing issued,
                                        DMA status); errors of K, QK^T, pass 1,
                                        V, PV, FLAG; a clean command after each
test_attn_seq_desc_errors      0xA814   every descriptor error of the page (37, descriptor errors,
                                        38 in the macrocell: a work area        poisoned data
                                        outside also by the eight bytes after
                                        each K buffer row alone, a MANY work
                                        area outside by NIBBLE's or IMP_EN's
                                        regions alone, NIBBLE with ``H*T'``
                                        above 65535 in the macrocell), FTAB
                                        with EXP2, RECIP or both missing,
                                        POISON of the slot header and of each
                                        parameter word, then a legal command
                                        and MANY with NIBBLE, IMP_EN and both,
                                        expanded
test_attn_seq_abort            0xA825   abort during the header reads, the      abort drains every
                                        record writes, pass 1, pass 2, the      engine
                                        refetch queue and with a QK^T held; no
                                        offer or grant from the rise, att_own
                                        low, quiesced in time and only after an
                                        outstanding header read was answered,
                                        no completion or event; a clean command
                                        after each
test_attn_seq_reset            0xA847   rst during the header reads, pass 1,    reset under traffic
                                        pass 2 and the refetch queue: no offer,
                                        no access, att_own low, not busy, no
                                        completion; a clean keep-list command
                                        after each
test_attn_seq_random           0xA836   240 random commands: H, D, T, keep      all of the above
                                        lists, masks, flags, IMP_EN, formats,
                                        channels, strides, stub latencies and
                                        readies, grants, engines dropping a
                                        raised ready (offers wait) on one
                                        command in four, an error on one
                                        command in eight
test_attn_seq_many_nibble_imp  0xA858   MANY with NIBBLE and IMP_EN, every      progressive
                                        sub-command word for word and the issue precision per row,
                                        rules: flags none, one row, every row,  importance of
                                        several pairs with the first pair's row prefill, a refetch
                                        and flag pulses 200 cycles ahead of     that returns SLVERR,
                                        their ATT_FLAG's completion, one kept   abort
                                        head, keep list with CAUSAL, head mask
                                        and BF16, each alone, no kept head; a
                                        held refetch (the other pair's QK^T,
                                        passes and PV and its own PV issued
                                        meanwhile, QK(2) after it); failing KL
                                        (REFETCH event), LA, R1, PVR; an abort
                                        with a KL outstanding; a clean command
                                        after each
test_attn_seq_many_random      0xA869   80 random MANY commands: H, D, T, NQ,   all of the above for
                                        Q_POS0, CAUSAL, keep lists, head masks, MANY
                                        flags per pair, IMP_EN, formats,
                                        channels, strides, stub regimes, errors
============================== ======== ======================================= ====================

Run (each configuration, ``python3 dv/run_tests.py --config smallcell -k
attn/ --jobs 3 --no-pytest`` and the same with ``--config macrocell``): all
ten tests pass in both. The random tests hit every stimulus class they
name (decode: keep lists, pruned heads, no, some and all heads flagged,
IMP_EN, BF16, refetch and other errors, an odd chunk count with a
refetch, one chunk; MANY: keep lists, pruned heads, CAUSAL, partial
blocks, no, some and every row of a pair flagged, one kept head with two
flagged pairs, IMP_EN with and without flags, BF16, refetch and other
errors, engines dropping ready, and in the macrocell two row groups per
block; the smallcell has one, ``VR = ARRAY_ROWS = 4``). Sub-commands
matched by an accepted alternative in those runs: R1 and TS with the A
stride ``4*TP``, and K and V of the last keep-list chunk with NUM =
``n_c`` (no other alternative was taken). Not covered here: the numerics
(the stubs compute nothing; that is the reference model's and the other
units' part), the scheduler's pick order among eligible sub-commands (not
checked: the checks are the page's issue rules), the scratchpad mux
``nh_attn_spmux`` and the top-level routing (not in this bench). A coverage
run of the ten tests (``python3 dv/run_tests.py --config smallcell -k
attn/ --coverage``, on the sequencer split into the modules above):
``rtl/attn`` 1,259 of 1,268 lines (99.3%) and 707 of 714 branches
(99.0%); below 90% only ``nh_attn_many_gw`` (11 of 14 lines),
whose steps to a second row group of a block do not exist in the
smallcell. Cover points: the three of ``nh_attn_many_cov`` (a causal chunk
skip, a partial block, a QK^T or PV taken with an LA outstanding) and the
waiting offer of ``nh_attn_chk`` are hit; ``nh_attn_chk``'s poisoned
header word with an abort is not. The macrocell bench was not run with
coverage. Measured, not checked (the page says "about ``22 + 4*H``"
cycles from the acceptance to the first sub-command offer with every
scratchpad access granted at once): 35, 43, 59 and 155 cycles for H = 1, 2,
4 and 16, that is ``27 + 8*H``, with every stub and grant ready in every
cycle (a one-off run of the dense case at T = 20 on an earlier design).
The checks were seen to fail when the model was given a wrong expected
field (ATT_INIT on the wrong chunk; INIT_FROM of the first head of a
block; the PVR's GROUP_SKIP one head too far) and a tightened order rule
(V(0) after the last pass 1; KL after its ATT_FLAG's completion instead
of the flag pulse; QK(j) after pair ``j - 1`` instead of ``j - 2``; with
one kept head PV(j) after the PVRs of pair ``j - 1`` completed instead of
issued; IMP(j) after PV(j)): each run of the MANY tests failed.
