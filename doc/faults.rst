Fault sources
=============

Each source is one bit of ``FLT_STATUS`` (``NH_FLT_*`` in
``rtl/include/nh_defs.vh``) with a 2-bit severity (0 log, 1 abort the job,
2 fatal), an interrupt mask bit, a saturating 16-bit counter and a part in the
first-error capture (source, job id, 40-bit info). Default severities are the
reset values of ``FLT_SEV0`` and ``FLT_SEV1``.

====== ============== ========== ============================================= ===================
Bit    Source         Default    Raised by                                     Info field
====== ============== ========== ============================================= ===================
0      CMDQ_PARITY    abort      command processor: queue parity mismatch      descriptor address
                                 at issue
1      DESC           abort      command processor or engine: unknown opcode,  descriptor address
                                 illegal field, engine not present             (engine: see below)
2      FETCH          abort      command processor: descriptor read error      burst address
3      CPL_WRITE      abort      command processor: completion record write    record address
                                 error
4      DEADLINE       abort      command processor: job deadline expired       job's deadline
5      DMA_RD         abort      DMA: SLVERR or DECERR on a read burst         burst address
6      DMA_WR         abort      DMA: SLVERR or DECERR on a write burst        burst address
7      DMA_TIMEOUT    abort      DMA: per-burst response timer expired         burst address
8      SPAD_SBE       log        scratchpad: corrected single-bit error        client, word address
9      SPAD_DBE       abort      scratchpad: double-bit error                  client, word address
10     POISON         abort      consuming engine: data with a double-bit      see below
                                 error was consumed
11     WATCHDOG       abort      fault manager: engine busy without progress   engine index
12     CHECKSUM       abort      reserved: checksum unit (next release)
13     FTAB           abort      reserved: function table not loaded
14     QUIESCE        fatal      command processor: engines did not quiesce
                                 within QUIESCE_LIMIT after an abort
15     REFETCH        abort      reserved: attention low-plane refetch error
16     SW_ABORT       abort      command processor: software abort request     0
====== ============== ========== ============================================= ===================

Info of events raised by engines, which never see the descriptor's own
address: a DESC event of the DMA carries the descriptor's memory address
field (MEM), one of the operand sequencer the A address field. A POISON event
of the DMA carries the AXI burst address that the poisoned word was bound for
(the scratchpad's own SPAD_DBE event already names the word); one of the
operand sequencer or the vector unit carries the scratchpad byte address of
the poisoned word.

An event of severity abort or fatal aborts the running job (see
:doc:`architecture`, "Errors and abort"). A fatal event also sets
``fault_fatal``, which stays high until reset; the command processor stops
after the drain. An event while no job runs is recorded and counted only.
