Fault manager
=============

``nh_fault_mgr`` (``rtl/fault``) collects the fault events of every unit and
of the watchdogs, keeps the per-source fault state, owns the fault block of
the register map (0x100..0x1FC and WDOG_LIMIT at 0x200) and drives
``flt_abort``, ``flt_fatal`` and the fault interrupt. It sits inside
``nh_regs`` (see :doc:`regs`); the source list is in :doc:`../faults` and
the register fields in :doc:`../registers`.

Parameters: ``FLT_PORTS`` (external event ports, packed vectors),
``ENG_NUM`` (watchdogs, ``NH_ENG_NUM``) and ``CTRL_ENG`` (the watchdog of
the command processor, ``NH_ENG_CTRL``). Elaboration stops unless
``FLT_PORTS`` and ``ENG_NUM`` are at least 1 and ``CTRL_ENG`` is below
``ENG_NUM``.

Blocks
------

* Input registers: every external event port (``flt_valid``, ``flt_src``,
  ``flt_job``, ``flt_no_job``, ``flt_info``) is registered on entry; the
  no-job flag travels above the job id as bit 8 of the job field into the
  capture (``FLT_FIRST_JOB``); the payload registers
  of a port load only with its ``flt_valid``. The manager accepts an event
  on every port in every cycle.
* ``nh_watchdog``: one 32-bit stall counter per engine, a registered
  compare with WDOG_LIMIT, a pending vector and one event register. Its
  output is an internal event port with index ``FLT_PORTS``, after the
  external ports.
* Decode (stage 2): for each of the 32 sources, the number of valid ports
  carrying that source this cycle (so several events of one source in one
  cycle all count); per port the severity and mask of its source; the
  lowest valid port's source, job and info for the capture.
* State (stage 3): sticky status, saturating 16-bit counters, first-error
  capture, the ``flt_abort`` and ``flt_irq`` pulse registers and the
  ``flt_fatal`` register.
* Register sub-port: ``rg_valid`` with write flag, address, data and
  strobes from stage 1 of ``nh_regfile``; writes take effect at the end of
  that cycle; read data and error are registered and valid one cycle later.

Pipeline and latencies
----------------------

=========== =============================================================
Cycle       Event on an external port in cycle t
=========== =============================================================
t           ``flt_valid`` high at the port
t+1         input registers
t+2         stage-2 registers (per-source counts, severity, capture choice)
t+3         FLT_STATUS, counters and capture updated; ``flt_abort`` pulse
            (abort or fatal severity), ``flt_fatal`` rises (fatal),
            ``flt_irq`` pulse (source unmasked in FLT_MASK)
t+4         IRQ_STATUS bit 1 set in ``nh_regfile``; ``irq_fault`` high when
            IRQ_MASK bit 1 is set; ``fault_fatal`` high (one more register
            after ``flt_fatal``)
=========== =============================================================

``flt_abort`` thus answers an event 3 cycles after its ``flt_valid``;
the command processor's boundary window needs it within 6 (see
:doc:`cmdproc`, "Fault events"). Severity 3 is treated as fatal.
``flt_abort`` pulses for every cycle with
an accepted abort or fatal event, whether or not a job runs; an event while
no job runs is recorded and counted only, because the command processor has
nothing to abort (see :doc:`../faults`).

Sticky status: a new event and a W1C of the same bit in one cycle leave the
bit set. First-error capture: FLT_CLEAR empties the capture before the
event of the same cycle is considered, so that event is captured.
Counters saturate at 0xFFFF and clear only at reset.

Watchdogs
---------

Per engine ``e``: the counter clears in a cycle with ``eng_busy[e]`` low
or progress of ``e``, otherwise counts up and stops at WDOG_LIMIT. It
therefore counts only the consecutive cycles in which the engine is busy
without progress, and never while the engine is idle. The compare
``count >= WDOG_LIMIT`` (limit nonzero) is registered; its rising edge is
one expiry, queued in a pending vector. The lowest pending engine leaves as
the event register (source WATCHDOG, info = engine index, job =
``cp_job_id``), one per cycle; expiries of other engines in the same cycle
follow in the next cycles.

Progress of an engine is its ``eng_progress`` pulse (a DMA channel: a
burst or fill handed over or completed; ARRAY: the operand sequencer or
the vector unit moved data of an ARRAY command; VECTOR: a completion).
CTRL (engine 8, busy = ``cp_busy``) is the command processor. Its own
progress pulse is ``eng_progress[8]``, the command processor's
``cp_progress``: a command issued, a descriptor retired or a fetched
descriptor written into the queue. The fault
manager additionally counts every other engine's progress pulse as
progress of CTRL: while the command processor waits on a fence, a
semaphore or a job's last command, the engine it waits for moves data, and
that wait is not a stall of CTRL. CTRL's watchdog therefore expires only
when the command processor holds work (``cp_busy``: a job open, commands
queued, a fetch or a record write outstanding, an abort draining) and no
engine and no issue or retirement made progress for WDOG_LIMIT cycles, for
example a semaphore wait that no command will signal. An open job whose
ring is empty (software has not yet written the next descriptors) also
counts as a CTRL stall, and so does a descriptor fetch slower than the
limit; WDOG_LIMIT has to exceed those waits.

Expiry to ``irq_fault``, counted from the cycle in which the counter
reaches the limit (cycle t, the cycle after the WDOG_LIMIT-th consecutive
stalled cycle):

=========== ===========================================================
Cycle       Watchdog path (register that changes at the start of it)
=========== ===========================================================
t           stall counter equals WDOG_LIMIT; compare is combinational
t+1         ``hit_reg`` (registered compare); its rising edge is an
            expiry and enters the pending pick
t+2         watchdog event register (``ev_valid_reg``), the fault
            manager's port ``FLT_PORTS``
t+3         stage-2 registers (``st2_irq_reg``: some valid port's source
            is unmasked)
t+4         ``flt_irq`` pulse (``irq_reg``), FLT_STATUS bit 11 set
t+5         ``irq_fault`` high (``irq_fault_reg`` in ``nh_regfile``,
            driven straight to the top-level output)
=========== ===========================================================

Watchdog expiry to ``irq_fault``: 5 core cycles, by construction: stages
``hit_reg``, ``ev_valid_reg`` (``nh_watchdog``), ``st2_irq_reg``,
``irq_reg`` (``nh_fault_mgr``) and ``irq_fault_reg`` (``nh_regfile``), one
register each, with no wait or handshake between them; the
specification's limit is 16 cycles. It holds with FLT_MASK bit 11 and
IRQ_MASK bit 1 set.
When several engines expire in the same cycle, the first event already
raises ``irq_fault`` at t+5; the other engines' events follow one per cycle
for status, counting and capture (a new expiry of an engine whose
previous expiry is still pending merges with it, which takes a limit of a
few cycles and several engines expiring together). An event on an external port in the same
cycle as the watchdog event does not delay it: every port is decoded in
parallel.

The counter is 32 bits and runs only while the engine is busy; a lowered
limit below a running count reads as reached in the next cycle.

Timing
------

The stage-2 decode compares a 5-bit source per port against each source
and adds at most ``FLT_PORTS+1`` one-bit terms per source; the stage-3
counter update is one 16-bit add with saturation. The watchdog's 32-bit
compare and its 32-bit increment run in parallel in one cycle, and the
pending queue works on the registered compare in the next.

Checker
-------

``nh_regs_chk``, bound to every ``nh_regs`` by ``nh_regs_binds.sv``
(concurrent SVA, from the first reset on):

* ``a_count_only_stalled``, per engine: a watchdog counter is nonzero only
  in the cycle after one in which its engine was busy without progress
  (for CTRL: busy with no progress pulse of any engine), so an idle or
  progressing engine never counts.
* ``a_wd_engine``: a watchdog event names an engine below ``NH_ENG_NUM``.
* ``a_wd_irq_latency``: four cycles after an expiry (the rising edge of
  the registered compare, one cycle after the counter reached the limit)
  ``irq_fault`` is high when FLT_MASK bit 11 allowed it at the decode and
  IRQ_MASK bit 1 allows it: five cycles from the count reaching the limit.
* Covers: an expiry; CTRL busy while another engine's progress holds its
  watchdog.

The committed tests do not show these assertions failing: no test runs
the checker against a faulty copy of the block. ``test_watchdog_target``
measures the same expiry-to-``irq_fault`` latency at the top level against
the specification's limit of 16 cycles, and ``test_watchdog_progress``
checks that no watchdog expires while engines progress.

