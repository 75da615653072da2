Register map
============

The register port is an AXI4-Lite subordinate on ``clk_reg`` with 32-bit
data and 12-bit byte addresses. Offsets and encodings are defined in
``rtl/include/nh_regs.vh`` and, with the same names, in ``sw/nh_npu_regs.h``.
The registers live in the core domain (``nh_regfile`` and, for the fault
block 0x100..0x1FC and ``WDOG_LIMIT``, ``nh_fault_mgr``); see
:doc:`units/regs` and :doc:`units/fault`.

Access rules
------------

* Every register is 32 bits wide. Address bits 1:0 are ignored: an access
  to offset ``4n+k`` is an access to ``4n``.
* ``WSTRB`` applies to every writable bit: a bit in byte ``b`` is written
  (or, for W1C, W1 and W1S bits, acted on) only when ``WSTRB[b]`` is 1.
* Reserved bits (not listed in the field tables) read 0 and ignore writes.
* A write to a read-only register, or to read-only bits, has no effect and
  answers OKAY.
* An access to an offset not listed in the map below answers SLVERR (read
  data 0) and has no effect. Within the fault block the unlisted offsets
  0x124..0x13C and 0x1C0..0x1FC are unmapped, so are 0x018..0x01C,
  0x028..0x03C, 0x05C, 0x07C, 0x08C..0x0FC, 0x20C..0x23C, 0x260..0x27C,
  0x28C, 0x294..0x2FC, 0x324..0x33C and 0x354..0xFFC.
* Reads have no side effects.
* The port serves one access at a time: AW and W in either order, then one
  B; or AR, then one R. No AW, W or AR is accepted while an access is open
  (from its first handshake to its B or R handshake); when both a read and
  a write are waiting, they alternate. At the port, a read takes 10 or 11
  ``clk_reg`` cycles from the AR handshake on ``s_axil_*`` to RVALID with a
  100 MHz register clock and a 400 MHz core clock, by the phase of the two
  clocks, and a write as many from its last AW or W handshake to BVALID
  (see :doc:`units/regs`; measured by ``test_reg_latency``).
* A hardware event that sets a W1C bit in the same cycle as a software
  clear of that bit leaves the bit set.

Access types:

====== ====================================================================
Type   Meaning
====== ====================================================================
RO     read only
RW     read and write; reads return the last value written
W1C    write 1 to clear; writing 0 has no effect
W1     write 1 to trigger an action; reads 0
W1S    write 1 to set (arm); cleared by hardware when the action is done;
       writing 0 has no effect
====== ====================================================================

Summary
-------

====== ================== ====== ============ ========================================
Offset Name               Access Reset        Meaning
====== ================== ====== ============ ========================================
0x000  ID                 RO     0x4E484E50   identification, ASCII "NHNP"
0x004  VERSION            RO     0x00000100   version 1.0
0x008  CFG0               RO     config       array rows and columns
0x00C  CFG1               RO     config       AXI data width and scratchpad size
0x010  CFG2               RO     config       banks, bursts in flight, comparators
0x014  CFG3               RO     config       vector lanes, heads, tokens
0x020  CTRL               RW/W1  0x00000000   enable, software abort
0x024  STATUS             RO     see below    engine state
0x040  RING0_BASE_LO      RW     0x00000000   ring 0 base address 31:6
0x044  RING0_BASE_HI      RW     0x00000000   ring 0 base address 39:32
0x048  RING0_SIZE         RW     0x00000000   ring 0 entries
0x04C  RING0_PROD         RW     0x00000000   ring 0 producer index (doorbell)
0x050  RING0_CONS         RO     0x00000000   ring 0 consumer index
0x054  RING0_STATE        RO     0x00000000   ring 0 state
0x058  RING0_CTRL         RW/W1  0x00000000   ring 0 enable, restart
0x060  RING1_BASE_LO ...  ...    ...          ring 1, same layout at 0x060..0x078
0x080  IRQ_STATUS         W1C    0x00000000   interrupt status, sticky
0x084  IRQ_MASK           RW     0x00000000   interrupt enables
0x088  IRQ_RAW            RO     0x00000000   read-only copy of IRQ_STATUS
0x100  FLT_STATUS         W1C    0x00000000   sticky fault status per source
0x104  FLT_MASK           RW     0xFFFFFFFF   fault interrupt enable per source
0x108  FLT_SEV0           RW     0x65545555   severities of sources 0..15
0x10C  FLT_SEV1           RW     0x00000009   severities of sources 16..31
0x110  FLT_FIRST_SRC      RO     0x00000000   first-error capture: valid, source
0x114  FLT_FIRST_JOB      RO     0x00000000   first-error capture: job id
0x118  FLT_FIRST_LO       RO     0x00000000   first-error capture: info 31:0
0x11C  FLT_FIRST_HI       RO     0x00000000   first-error capture: info 39:32
0x120  FLT_CLEAR          W1     0x00000000   clears the first-error capture
0x140  FLT_COUNT0 + 4n    RO     0x00000000   event count of source n, n = 0..31
0x200  WDOG_LIMIT         RW     0x00000000   engine watchdog limit, core cycles
0x204  AXI_TIMEOUT        RW     0x00000000   AXI burst response timer, core cycles
0x208  QUIESCE_LIMIT      RW     0x00000000   abort drain limit, core cycles
0x240  SCRUB_CTRL         RW     0x00000000   scrubber enable and interval
0x244  INJ_CTRL           RW/W1S 0x00000000   ECC error injection
0x248  INJ_ADDR           RW     0x00000000   injection word address or bank
0x24C  ECC_SBE_COUNT      RO     0x00000000   corrected single-bit errors
0x250  ECC_DBE_COUNT      RO     0x00000000   double-bit errors
0x254  SPAD_PRIO          RW     0x000001BE   scratchpad client priorities
0x258  KL_BASE            RW     0x00000000   keep-list slot 0 scratchpad address
0x25C  KL_SHIFT           RW     0x00000006   log2 of the keep-list slot size
0x280  CMDQ_INJ           RW/W1S 0x00000000   command queue parity injection
0x284  CSUM_INJ           RW/W1S 0x00000000   checksum fault injection
0x288  CSUM_INJ_MASK      RW     0x00000000   checksum injection XOR mask
0x290  LS_INJ             RW/W1S config       lockstep comparator self-test
0x300  PERF_BUSY0 + 4n    RO     0x00000000   busy cycles of engine n, n = 0..8
0x340  PERF_AXI_RD        RO     0x00000000   AXI R beats
0x344  PERF_AXI_WR        RO     0x00000000   AXI W beats
0x348  PERF_AR_STALL      RO     0x00000000   cycles with ARVALID high, ARREADY low
0x34C  PERF_CYCLES        RO     0x00000000   core cycles
0x350  PERF_CTRL          W1     0x00000000   clears the performance counters
====== ================== ====== ============ ========================================

Identification and configuration
--------------------------------

``ID`` (0x000, RO) reads ``NH_ID_VALUE`` = 0x4E484E50. ``VERSION`` (0x004,
RO) reads ``NH_VERSION_VALUE`` = 0x00000100: major 15:8 = 1, minor 7:0 = 0.

The configuration registers return the parameters of ``nh_npu_top`` (values
for macrocell / smallcell):

======== ======= ============ =========================== =================
Register Bits    Field        Parameter                   Value
======== ======= ============ =========================== =================
CFG0     15:0    rows         ARRAY_ROWS                  32 / 4
CFG0     31:16   cols         ARRAY_COLS                  16 / 4
CFG1     15:0    axi_bits     AXI_DATA_W                  256 / 64
CFG1     31:16   spad_kb      SPAD_KB                     512 / 16
CFG2     7:0     banks        SPAD_BANKS                  16 / 4
CFG2     15:8    rd_bursts    RD_BURSTS                   16 / 4
CFG2     23:16   wr_bursts    WR_BURSTS                   8 / 2
CFG2     31:24   comparators  SEL_CMPS                    8 / 2
CFG3     7:0     vec_lanes    VEC_LANES                   32 / 4
CFG3     15:8    heads        MAX_HEADS                   16 / 4
CFG3     31:16   tokens       MAX_TOKENS                  4096 / 256
======== ======= ============ =========================== =================

Macrocell reads CFG0 = 0x00100020, CFG1 = 0x02000100, CFG2 = 0x08081010,
CFG3 = 0x10001020; smallcell reads 0x00040004, 0x00100040, 0x02020404,
0x01000404.

Control and status
------------------

``CTRL`` (0x020):

==== ====== ===== ========================================================
Bit  Access Reset Meaning
==== ====== ===== ========================================================
0    RW     0     enable: the command processor fetches descriptors only
                  while set
1    W1     0     abort: writing 1 sends one ``sw_abort`` pulse to the
                  command processor, which aborts the running job; reads 0
==== ====== ===== ========================================================

``STATUS`` (0x024, RO): every bit is a live view of a core-domain level.

===== ============ ======================================================
Bits  Field        Meaning
===== ============ ======================================================
0     init_done    the scratchpad has finished its zero sweep after reset
1     busy         the command processor holds work (``cp_busy``)
2     fatal        a fatal fault occurred (``flt_fatal``); held until reset
3     aborting     an abort is draining the engines (``cp_aborting``)
15:8  job_id       id of the current or last job (``cp_job_id``)
16    job_active   a job is running (``cp_job_active``)
===== ============ ======================================================

Rings
-----

Ring ``r`` (0 slot-critical, 1 background) has its registers at
``0x040 + 0x20*r`` plus the field offset:

====== =========== ====== ===== ============================================
Offset Name        Access Reset Meaning
====== =========== ====== ===== ============================================
+0x00  BASE_LO     RW     0     bits 31:6: ring base address bits 31:6;
                                bits 5:0 read 0 (64-byte aligned)
+0x04  BASE_HI     RW     0     bits 7:0: ring base address bits 39:32
+0x08  SIZE        RW     0     bits 15:0: number of 64-byte entries,
                                1..65535; program it before enabling
+0x0C  PROD        RW     0     bits 15:0: producer index, the entry after
                                the last one software has written
                                (0..SIZE-1, wrapping to 0 after SIZE-1);
                                writing it is the doorbell
+0x10  CONS        RO     0     bits 15:0: consumer index, the entry after
                                the last retired descriptor
+0x14  STATE       RO     0     bits 1:0: ``NH_RING_ST_*``: 0 idle,
                                1 running, 2 halted
+0x18  CTRL        RW/W1  0     bit 0 (RW) enable; bit 1 (W1) restart:
                                writing 1 sends one ``ring_restart`` pulse,
                                which returns a halted ring to idle; reads 0
====== =========== ====== ===== ============================================

Entry ``i`` of the ring is at byte address ``base + 64*i``. The ring is
empty when PROD equals CONS; software leaves one entry free, so a ring of
SIZE entries holds at most SIZE-1 descriptors. An abort of a job halts its
ring and moves CONS to PROD (the pending descriptors are discarded);
software then writes RING_CTRL with restart set. The ring outputs reach the
command processor as ``ring_base`` (40 bits per ring), ``ring_size``,
``ring_prod`` and ``ring_enable``; CONS and STATE read ``ring_cons`` and
``ring_state``.

Interrupts
----------

Two interrupt sources, each with a sticky status bit:

* bit 0 done: set by the ``cp_irq_done`` pulse (a JOB_END with IRQ_EN
  retired);
* bit 1 fault: set by the fault manager when it accepts an event of a
  source whose ``FLT_MASK`` bit is 1 (``flt_irq``).

====== =========== ====== ===== ============================================
Offset Name        Access Reset Meaning
====== =========== ====== ===== ============================================
0x080  IRQ_STATUS  W1C    0     bits 1:0: the sticky bits, before the
                                mask; write 1 to bit n clears it (also
                                when bit n is masked)
0x084  IRQ_MASK    RW     0     bits 1:0: 1 lets the sticky bit drive its
                                interrupt output
0x088  IRQ_RAW     RO     0     bits 1:0: the same sticky bits, before the
                                mask; writes have no effect
====== =========== ====== ===== ============================================

``irq_done`` and ``irq_fault`` are registered level outputs equal to
IRQ_STATUS AND IRQ_MASK, bits 0 and 1; each rises one core cycle after the
event pulse that sets its status bit (if enabled) and falls in the same
cycle as the status bit or mask bit that a register write clears.
Unmasking a status bit that is already set raises the line. A set and a
clear of the same status bit in one cycle leave it set. Software that polls
reads IRQ_STATUS whatever the mask.

Fault manager
-------------

The fault sources and their default severities are listed in
:doc:`faults`. Source ``n`` is bit ``n`` of FLT_STATUS and FLT_MASK and
field ``n`` of the severity registers.

``FLT_STATUS`` (0x100, W1C, reset 0): bit ``n`` is set when an event of
source ``n`` is accepted, whatever its mask and severity. It stays set until
software writes 1 to it.

``FLT_MASK`` (0x104, RW, reset 0xFFFFFFFF): bit ``n`` = 1 lets an event of
source ``n`` set IRQ_STATUS bit 1 (fault). The mask does not change status,
counting, capture or severity handling.

``FLT_SEV0`` (0x108, RW, reset 0x65545555) and ``FLT_SEV1`` (0x10C, RW,
reset 0x00000009: SW_ABORT abort, LOCKSTEP fatal): 2 bits per source; source ``n`` < 16 at FLT_SEV0 bits
``2n+1:2n``, source ``n`` >= 16 at FLT_SEV1 bits ``2(n-16)+1:2(n-16)``.

===== ===================================================================
Value Severity
===== ===================================================================
0     log: recorded and counted only
1     abort: an accepted event sends a ``flt_abort`` pulse to the command
      processor, which aborts the running job
2     fatal: as abort, and ``flt_fatal`` (STATUS.fatal, ``fault_fatal``)
      rises and stays high until reset
3     treated as fatal
===== ===================================================================

The command processor ignores ``flt_abort`` while no job runs; the event is
still recorded and counted.

First-error capture: the first event accepted while the capture is empty is
held until software writes FLT_CLEAR bit 0. When events of several ports
arrive in one cycle, the capture takes the lowest port index (the watchdog
port last).

====== ============== ====== ===== =======================================
Offset Name           Access Reset Meaning
====== ============== ====== ===== =======================================
0x110  FLT_FIRST_SRC  RO     0     bit 31: the capture holds an event;
                                   bits 4:0: its source (``NH_FLT_*``)
0x114  FLT_FIRST_JOB  RO     0     bits 7:0: job id of the event; bit 8:
                                   the event was raised while no job ran
                                   (scratchpad events only; bits 7:0 then
                                   read 0)
0x118  FLT_FIRST_LO   RO     0     info bits 31:0 (address or detail)
0x11C  FLT_FIRST_HI   RO     0     bits 7:0: info bits 39:32
0x120  FLT_CLEAR      W1     0     bit 0: empties the capture (bit 31 of
                                   FLT_FIRST_SRC falls; the other capture
                                   registers keep their value until the
                                   next capture); reads 0
====== ============== ====== ===== =======================================

An event accepted in the same cycle as the FLT_CLEAR write is captured (the
clear takes effect first).

``FLT_COUNT0 + 4n`` (0x140..0x1BC, RO, reset 0): bits 15:0 count the
accepted events of source ``n``, saturating at 0xFFFF; bits 31:16 read 0.
Events of one source on several ports in one cycle all count. The counters
clear only at reset.

``WDOG_LIMIT`` (0x200, RW, reset 0): engine watchdog limit in core cycles;
0 disables every watchdog. The watchdog of engine ``e`` (``NH_ENG_*``
order, CTRL is the command processor) counts consecutive core cycles in
which the engine is busy and shows no progress pulse; it clears when the
engine makes progress or is idle. CTRL's progress is any command issue or
retirement of the command processor or a progress pulse of any other
engine, so a fence or semaphore wait behind a working engine does not
count (see :doc:`units/fault`, "Watchdogs"). When the count reaches WDOG_LIMIT the
watchdog raises one WATCHDOG event (source 11) with info = ``e`` and job =
the current job id; it raises another only after its count has cleared and
reached the limit again (or after WDOG_LIMIT was raised above the count and
then lowered again). ``irq_fault`` rises 5 core cycles after the cycle in
which the count reaches the limit, when FLT_MASK bit 11 and IRQ_MASK bit 1
are set (the specification's limit is 16).

Timers and limits
-----------------

====== ============== ====== ===== =======================================
Offset Name           Access Reset Meaning
====== ============== ====== ===== =======================================
0x204  AXI_TIMEOUT    RW     0     ``axi_timeout`` to the DMA: cycles an
                                   AXI burst may wait for its response;
                                   0 disables the timer
0x208  QUIESCE_LIMIT  RW     0     ``quiesce_limit`` to the command
                                   processor: cycles an abort may take to
                                   drain the engines before the QUIESCE
                                   fault; 0 disables the limit
====== ============== ====== ===== =======================================

Scratchpad ECC, scrubber, injection and arbitration
---------------------------------------------------

``SCRUB_CTRL`` (0x240, RW, reset 0): bit 0 ``scrub_en``; bits 31:8
``scrub_interval``, core cycles between scrub reads.

``INJ_CTRL`` (0x244, reset 0):

====== ====== ==========================================================
Bits   Access Meaning
====== ====== ==========================================================
0      W1S    arm: writing 1 sends one ``inj_arm`` pulse to the
              scratchpad and sets this bit; the ``inj_done`` pulse (the
              injection happened) clears it
1      RW     bank mode: 1 injects on the next write to bank INJ_ADDR,
              0 on the next write to word address INJ_ADDR
2      RW     double: 1 flips both bits, 0 only the first
14:8   RW     first bit to flip, 0..71 (64..71 are check bits)
22:16  RW     second bit to flip
====== ====== ==========================================================

Fields written in the same write as the arm bit reach the scratchpad
together with the ``inj_arm`` pulse. A write with bit 0 = 0 changes only the
fields; change them only while the arm bit reads 0.

``INJ_ADDR`` (0x248, RW, reset 0): word address (word mode) or bank index
(bank mode), ``inj_addr``.

``ECC_SBE_COUNT`` (0x24C) and ``ECC_DBE_COUNT`` (0x250), RO, reset 0: count
the ``ecc_sbe`` and ``ecc_dbe`` pulses of the scratchpad, saturating at
0xFFFFFFFF; they clear only at reset.

``SPAD_PRIO`` (0x254, RW, reset 0x000001BE): 2-bit priority per client,
client ``c`` (``NH_SC_*``) at bits ``2c+1:2c``, higher wins; reset DMA 2,
OPA 3, OPB 3, VEC 2, SEL 1; bits 11:10 (scrubber) are stored but unused.

Keep-list slots
---------------

Slot ``s`` (0..15) of the keep lists starts at scratchpad byte address
``KL_BASE + (s << KL_SHIFT)``, wrapping modulo the scratchpad size (slot
layout: the descriptor format specification, "Keep-list slots").

``KL_BASE`` (0x258, RW, reset 0): bits 31:6 are the byte address of slot 0
(64-byte aligned); bits 5:0 read 0 and ignore writes. Every written bit of
31:6 reads back as written; the engines use the bits below the scratchpad
size (``kl_base``, ``log2(SPAD_KB * 1024)`` bits, bits 5:0 zero).

``KL_SHIFT`` (0x25C, RW, reset 6): bits 4:0 are log2 of the slot size in
bytes. A write (byte lane 0) stores bits 4:0 of the written value clamped
to ``NH_KL_SHIFT_MIN`` .. ``NH_KL_SHIFT_MAX`` (6..16): a smaller value stores
6, a larger one 16, and the register reads back the stored value
(``kl_shift``). Bits 31:5 read 0.

Both registers are read by the DMA and the operand sequencer when a command
that names a slot starts; software changes them only while no such command
is queued.

Command queue parity injection
------------------------------

``CMDQ_INJ`` (0x280, reset 0):

====== ====== ==========================================================
Bits   Access Meaning
====== ====== ==========================================================
0      W1S    arm: writing 1 sends one ``cmdq_inj_arm`` pulse to the
              command processor and sets this bit; ``cmdq_inj_done``
              clears it
12:8   RW     bit index 0..31 (``cmdq_inj_bit``)
19:16  RW     word index 0..15 of the descriptor (``cmdq_inj_word``)
====== ====== ==========================================================

Checksum fault injection
------------------------

A production safety diagnostic of the checksum unit, off after reset: it
corrupts one product or one accumulator of one PE for one INT8 tile, so that
the unchanged checksum compare raises CHECKSUM on the real datapath
(:doc:`faults`; :doc:`units/array`, "Checksum fault injection").

``CSUM_INJ`` (0x284, reset 0):

====== ====== ==========================================================
Bits   Access Meaning
====== ====== ==========================================================
0      W1S    arm: writing 1 sets this bit (``csum_inj_arm``, a level to
              the operand sequencer); it clears itself when the corrupted
              tile starts (``csum_inj_taken``). Writing 0 has no effect.
1      RW     target: 0 the PE's product of the tile's first k-step, 1
              the PE's accumulator after the tile's last k-step
12:8   RW     PE row 0..31 (a row at or above ``ARRAY_ROWS`` corrupts
              nothing)
20:16  RW     PE column 0..31 (a column at or above ``ARRAY_COLS``
              corrupts nothing)
====== ====== ==========================================================

``CSUM_INJ_MASK`` (0x288, RW, reset 0): the value XORed into the chosen
product (sign-extended to 32 bits) or accumulator. It must be nonzero for
the tile to be corrupted; with a zero mask the arm is taken and nothing
changes.

Timing: the arm is taken at the first k-step of the next INT8 tile that the
operand sequencer starts (BF16 tiles never take it; an armed register waits
for an INT8 tile). The sequencer registers the target, row, column and mask
at that moment, so a later write changes only the next injection. A second
arm is taken no earlier than about ``ARRAY_ROWS + ARRAY_COLS`` cycles after
the corrupted tile's last k-step. Software writes the mask and the fields
first and the arm last (one write may do both: the target and the arm share
byte 0). An abort does not clear an arm that has not been taken.

Lockstep comparator self-test
-----------------------------

A production safety diagnostic of the command processor's lockstep pair
(:doc:`units/cmdproc`, "Lockstep pair"): it makes the comparator see one
compared bit of the shadow copy inverted for one compare, so that boot
software can prove that the compare trees of every output group, the
mismatch and event registers and the fault manager's LOCKSTEP path work.
The two copies and the block's outputs are not changed.

``LS_INJ`` (0x290):

====== ====== ====== =======================================================
Bits   Access Reset  Meaning
====== ====== ====== =======================================================
0      W1S    0      arm: writing 1 sends one ``ls_inj_arm`` pulse to the
                     comparator and sets this bit; the comparator's
                     ``ls_inj_done`` pulse (the inverted compare happened)
                     clears it. Writing 0 has no effect. Without the pair
                     (bit 31 reads 0) a write of 1 is ignored and the bit
                     reads 0.
10:8   RW     0      group (``NH_LS_GRP_*``): 0 ENG (``abort_req``), 1 RD
                     (``cp_rd_valid``), 2 WR (``cp_wr_valid``), 3 FLT
                     (``flt_valid``), 4 STATUS (``cp_busy``): the group whose
                     self-test bit (in brackets) is inverted; 5..7 invert
                     nothing (the arm is taken, no event)
31     RO     config 1: the lockstep pair is built (``CP_LOCKSTEP`` = 1,
                     both shipped configurations, so LS_INJ resets to
                     0x80000000); 0: the command processor is a single copy
====== ====== ====== =======================================================

The group written together with the arm bit reaches the comparator with the
``ls_inj_arm`` pulse (both share the write; the group is byte lane 1, so the
write needs strobes 0 and 1). The arm is taken in the first cycle in which
the comparator compares (from the second core cycle after reset release,
which software cannot reach earlier), and the mismatch is recorded like any
other: FLT_STATUS bit 17, FLT_COUNT17, the first-error capture (source 17,
the job id shown by ``cp_job_id``, info bits 2:0 the group and bits 12:8
the group's mask bit ``1 << group``), ``irq_fault`` when FLT_MASK bit 17
and IRQ_MASK bit 1 are set, and the action of LOCKSTEP's severity. The
event reaches FLT_STATUS 4 core cycles after the ``ls_inj_done`` pulse
clears bit 0, well before a register read that follows the read that saw
bit 0 low (one read takes at least 10 ``clk_reg`` cycles).

Self-test sequence (boot software, no job running, or at any time with
LOCKSTEP at log severity):

#. Read LS_INJ. If bit 31 is 0, there is no pair: skip the test.
#. Save FLT_SEV1 and write it with bits 3:2 (LOCKSTEP) cleared: log
   severity, so the injected mismatch neither aborts a job nor sets
   ``fault_fatal``.
#. Write FLT_STATUS with bit 17 (W1C) and FLT_CLEAR with bit 0; read
   FLT_COUNT17 as ``c``.
#. For each group g = 0..4:

   a. write LS_INJ = ``(g << 8) | 1``;
   b. read LS_INJ until bit 0 reads 0 (a few core cycles; a poll budget
      of a few reads suffices);
   c. check FLT_STATUS bit 17 set, FLT_FIRST_SRC = 0x80000011 (valid,
      source 17), FLT_FIRST_LO = ``(1 << (8 + g)) | g`` and FLT_COUNT17 =
      ``c + g + 1`` (the counter saturates at 0xFFFF);
   d. write FLT_STATUS with bit 17 and FLT_CLEAR with bit 0.

#. Optionally write LS_INJ = ``(5 << 8) | 1``, wait for bit 0 low and check
   that FLT_STATUS bit 17 stayed clear and FLT_COUNT17 did not change (no
   false event).
#. If FLT_MASK bit 17 and IRQ_MASK bit 1 were set, write IRQ_STATUS with
   bit 1 (W1C) to clear the fault interrupt of the test.
#. Restore FLT_SEV1 (LOCKSTEP fatal at its reset value).

A failed check means the comparator cannot be trusted to detect a fault;
the block should then not be used for safety-relevant jobs. The driver's
``nh_npu_lockstep_selftest()`` (``sw/nh_npu.c``) runs this sequence.

Performance counters
--------------------

All RO, 32 bits, wrapping, reset 0. Each counts one per core cycle of its
event; an event shows in the counter two core cycles after it (the inputs
are registered first).

============= ============== ================================================
Offset        Name           Counts
============= ============== ================================================
0x300 + 4n    PERF_BUSY n    cycles with engine n busy, n = ``NH_ENG_*`` =
                             0..8 (DMA0..DMA3, ARRAY, VECTOR, SELECT, ATTN,
                             CTRL)
0x340         PERF_AXI_RD    AXI R beats (``axi_rd_beat``)
0x344         PERF_AXI_WR    AXI W beats (``axi_wr_beat``)
0x348         PERF_AR_STALL  cycles with ARVALID high and ARREADY low
                             at the ``m_axi_*`` port (``axi_ar_stall``)
0x34C         PERF_CYCLES    core cycles since reset or the last clear
0x350         PERF_CTRL      W1: bit 0 clears every counter above; reads 0
============= ============== ================================================
