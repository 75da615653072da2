Architecture
============

Nuthatch-NPU is an inference engine for base-station baseband SoCs. It runs
INT8 matrix multiply and strided, dilated and depthwise convolution on a 32x16
output-stationary MAC array with a checksum over every output tile, moves
tensors with a four-channel AXI4 DMA into a 512 KiB SECDED scratchpad, takes
its work from two descriptor rings in memory and supervises every job with a
deadline, watchdogs and a fault manager. This page gives the block structure,
the clock domains, the job model, memory ordering, flow control and error
handling. Interfaces between units are fixed in :doc:`interfaces`; descriptor
formats and numerics in :doc:`descriptors`; the register map in
:doc:`registers`.

Block diagram
-------------

::

   clk_reg domain |  clk (core) domain
                  |
   s_axil ------> nh_axil_slave --CDC--> nh_regfile + nh_fault_mgr --> irq_done
                  |                        ^    |                      irq_fault
                  |       fault events ----+    |                      fault_fatal
                  |                             v
                  |          nh_cmdproc: rings, fetch, 16-entry queue, scoreboard,
                  |          semaphores, fences, jobs, deadline, abort
                  |            |  engine issue ports (DMA0..3, ARRAY, VECTOR,
                  |            |  SELECT, ATTN)
                  |            v
   m_axi <------->|  nh_dma (4 channels       nh_opseq --> nh_mac_array --> nh_accum
                  |  + command processor       |  (im2col,      32x16 PEs      | drain,
                  |    memory port,            |   corner turn,                | tile sums
                  |    gather, scatter)        |   checksum) <-----------------+
                  |     |                      |                               v
                  |     |   nh_select:         |                          nh_vector
                  |     |   nh_imptab <--------|-------- token and head --(bias, requant,
                  |     |   + nh_topk          |         importance        VEC operations,
                  |     |     |                |                           attention ops)
                  |     v     v                v                               |
                  |  nh_spad: 16 banks x 72-bit words, SECDED, per-bank arbiter, RMW,
                  |           forwarding, scrubber, error injection  <---------+
                  |
                  |  nh_attn: expands ATTN into DMA, ARRAY and VECTOR sub-commands
                  |           on the issue ports of the engines it owns

Units and folders
-----------------

================ ============== ==================================================
Unit             Folder         Function
================ ============== ==================================================
common cells     rtl/common     synchronizers, CDC bridge, FIFOs, skid buffer,
                                arbiters, RAM and clock-gate wrappers, SECDED,
                                parity, prefix sum, leading-zero count
register port    rtl/regs       AXI4-Lite subordinate (clk_reg), access bridge,
                                register file (clk)
fault manager    rtl/fault      per-source status, mask, severity, counters,
                                first-error capture, engine watchdogs
command proc.    rtl/cmdproc    rings, descriptor fetch, queue with parity,
                                scoreboard, semaphores, hazards, jobs, abort
DMA              rtl/dma        four channels, 3-D transfers, halo, AXI4
                                manager with ID pools, error and timeout handling;
                                bursts capped at ``MAX_BURST_BEATS`` per
                                configuration
scratchpad       rtl/spad       banks, ECC, arbitration, RMW, scrub, injection
operand seq.     rtl/opseq      tile and k-step loops, implicit im2col,
                                corner-turn registers, zero points (own
                                scratchpad lane), skew, checksum of the
                                operands and its compare
MAC array        rtl/array      32x16 PEs in pairs, each PE a multiplier
                                and an accumulator with two banks
accumulator      rtl/accum      drain of finished tiles, bank credits, sum
                                of each drained tile for the checksum
vector unit      rtl/vector     six-stage lanes: bias, requantization, clip,
                                output store; VEC operations, function table,
                                row reductions, attention operations
importance tab.  rtl/imptab     FP32 token and head scores, not-pruned bits,
                                IMP_CLEAR, IMP_STORE, IMP_LOAD, IMP_ADD
top-k selector   rtl/topk       quick-select, compaction, keep-list write (with
                                the importance tables the SELECT engine)
attention seq.   rtl/attn       expansion of ATTN into DMA, ARRAY and VECTOR
                                sub-commands, refetch queue
top level        rtl/top        nh_npu_top and the configuration wrappers
================ ============== ==================================================

Every issue class of the command processor has its engine in both
configurations (``ENG_PRESENT`` 9'h1FF): SELECT and IMP_CLEAR go to the
SELECT engine (``nh_select``: the importance tables and the top-k
selector), ATTN to the attention sequencer, VEC and FTAB_LOAD to the vector
unit. The checksum unit is built: the operand sequencer and the accumulator
drain compare each INT32 output tile with the product of its operand sums
(:doc:`units/accum`, "Checksum"). The command processor is a lockstep pair
in both configurations (a shadow copy two cycles behind, its outputs
compared with the main copy's; :doc:`units/cmdproc`, "Lockstep pair"). The
FP8 inputs (E4M3, E5M2) of the ARRAY commands are built, widened to BF16 in
the operand sequencer (:doc:`units/opseq`, "FP8"). The other features of the
next release (2:4 sparsity, page preselection, histogram selection) have
reserved codes only; the README lists them.

Configurations
--------------

``nh_npu_macrocell`` and ``nh_npu_smallcell`` only set the parameters of
``nh_npu_top`` (table in :doc:`interfaces`). Derived widths are computed in
each module and an illegal combination stops elaboration.

Clocks and resets
-----------------

``clk`` (core, 400 MHz) and ``clk_reg`` (register port, 100 MHz) are
unrelated. The only crossing is the register access bridge: one access in
flight, request and acknowledge as toggles through two-flop synchronizers,
address and data held stable while they cross. Each reset input is
synchronized in its own domain by ``nh_reset_sync``; every flop uses the
synchronous reset of its domain. After reset the scratchpad writes a zero
word with valid check bits to every word, all banks in parallel; the command
processor fetches nothing before this sweep is done.

Job model
---------

Software writes descriptors into ring 0 (slot-critical) or ring 1
(background) and rings the doorbell by writing the producer index. The
command processor fetches descriptors in bursts of up to four into a
16-entry queue, issues them in order per engine and out of order across
engines, and retires them in ring order. A job runs from JOB_BEGIN (job id,
deadline) to JOB_END (completion record, interrupt). One job executes at a
time; at each job boundary ring 0 is taken first if it has work. There is no
preemption inside a job: a ring 0 job waits until the running ring 1 job
ends.

Memory ordering
---------------

* An engine completes a command only when its results are visible: every
  scratchpad write granted by the scratchpad, every AXI write answered by its
  B response.
* Within a scratchpad bank, accesses are served in grant order, and a write
  is visible to every access granted after it (forwarding covers the
  read-modify-write pipeline).
* Between commands of different engines, order is what software states with
  semaphores and fences, plus the implicit resource hazards the command
  processor derives from the opcodes (keep-list slots, importance tables,
  function table).
* Commands of one engine issue in order but may overlap: a command may read
  its operands before an older command of the same engine has written its
  results (ACC_C partial reads excepted), so a data dependency between
  commands of one engine needs a FENCE or a semaphore, as between engines.
* JOB_END is a fence: the completion record is written after every command
  of the job has completed, and the consumer index and ``irq_done`` follow the
  record's B response.

Flow control
------------

Every unit boundary is a registered valid/ready interface. The MAC array
never stalls: operands carry valid bits, a missing operand is a bubble, and
the operand sequencer starts a tile only with a free accumulator bank
(credits). The vector pipeline has no stall inside; it accepts a drained
vector only with a credit for its output buffer. Scratchpad read responses
have a fixed latency and no back-pressure; clients reserve room before they
read.

Errors and abort
----------------

Every unit reports fault events (source, job, address) to the fault manager,
which keeps per-source sticky status, counters and the first-error capture,
and decides by each source's severity whether to log, abort the job or raise
``fault_fatal``. An abort (software request, deadline expiry or an
abort-severity fault) stops issue and raises ``abort_req`` to every engine;
each engine drops its work, writes nothing more and reports ``quiesced``. The
DMA issues no new AR or AW, sends the W beats it owes with WSTRB zero and
drops read data. The command processor then flushes the queue, clears
semaphores and hazards, halts the aborted ring (its pending descriptors are
discarded) and goes on with the other ring. An aborted job writes no
completion record: its record is the first-error capture and ``irq_fault``.
If the engines do not quiesce within ``QUIESCE_LIMIT`` cycles the fault is
fatal.

Timing and implementation
-------------------------

The core clock target is 400 MHz at the ASAP7 slow corner (2.5 ns): one
multiplier or one wide adder per pipeline stage, RAM outputs registered
before ECC decode, crossbars and wide multiplexers pipelined, unit outputs
registered. RAMs sit behind ``nh_ram_sp`` and ``nh_ram_1r1w``, which build
arrays of at most 4,096 bits from flops and map larger ones to the
platform's RAM macros. The DMA's read staging buffer and W
buffer hold one largest burst per ID of their pools; the configuration's
burst cap (``MAX_BURST_BEATS``: 256 in macrocell, 16 in smallcell) keeps
them flops in smallcell (64 x 64 and 32 x 72 bits), so the DMA has no RAM
there; in macrocell they are two RAMs of 256 beats. No divide or
modulo operator is applied to a signal: counters walk strides.
