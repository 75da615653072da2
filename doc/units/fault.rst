Fault manager
=============

``nh_fault_mgr`` (``rtl/fault``) collects the fault events of every unit and
of the watchdogs, keeps the per-source fault state, owns the fault block of
the register map (0x100..0x1FC and WDOG_LIMIT at 0x200) and drives
``flt_abort``, ``flt_fatal`` and the fault interrupt. It sits inside
``nh_regs`` (see :doc:`regs`); the source list is in :doc:`../faults` and
the register fields in :doc:`../registers`.

Parameters: ``FLT_PORTS`` (external event ports, packed vectors) and
``ENG_NUM`` (watchdogs, ``NH_ENG_NUM``).

Blocks
------

* Input registers: every external event port (``flt_valid``, ``flt_src``,
  ``flt_job``, ``flt_info``) is registered on entry. The manager accepts
  an event on every port in every cycle.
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

Severity 3 is treated as fatal. ``flt_abort`` pulses for every cycle with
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
or ``eng_progress[e]`` high, otherwise counts up and stops at WDOG_LIMIT.
The compare ``count >= WDOG_LIMIT`` (limit nonzero) is registered; its
rising edge is one expiry, queued in a pending vector. The lowest pending
engine leaves as the event register (source WATCHDOG, info = engine index,
job = ``cp_job_id``), one per cycle; expiries of other engines in the same
cycle follow in the next cycles.

Expiry to ``irq_fault``, counted from the cycle in which the counter
reaches the limit (cycle t):

=========== =============================================================
Cycle       Watchdog path
=========== =============================================================
t           stall counter equals WDOG_LIMIT
t+1         compare registered (rising edge detected)
t+2         watchdog event register valid
t+3         stage-2 registers
t+4         ``flt_irq`` pulse, FLT_STATUS bit 11 set
t+5         ``irq_fault`` high
=========== =============================================================

5 core cycles, within the 16 cycles required, measured in the register
block smoke bench. It requires FLT_MASK bit 11 and IRQ_MASK bit 1 set. When
several engines expire in the same cycle, the first event already raises
``irq_fault``; the other engines' events follow one per cycle for status,
counting and capture.

The counter is 32 bits and runs only while the engine is busy; a lowered
limit below a running count reads as reached in the next cycle.

Timing
------

The stage-2 decode compares a 5-bit source per port against each source
and adds at most ``FLT_PORTS+1`` one-bit terms per source; the stage-3
counter update is one 16-bit add with saturation. The watchdog's 32-bit
compare and its 32-bit increment run in parallel in one cycle, and the
pending queue works on the registered compare in the next.
