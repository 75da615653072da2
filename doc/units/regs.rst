Register port and register file
===============================

The register block connects the AXI4-Lite port on ``clk_reg`` to the
registers in the core domain. ``nh_regs`` (``rtl/regs``) instantiates:

============== ========= ===================================================
Module         Domain    Function
============== ========= ===================================================
nh_axil_slave  clk_reg   AXI4-Lite subordinate: channel holding registers,
                         read/write alternation, B and R responses
nh_reg_bridge  both      request and response across ``nh_cdc_req_ack``
nh_regfile     clk       registers of :doc:`../registers` except the fault
                         block; read mux; fault register sub-port
nh_perf_cnt    clk       performance counters (inside nh_regfile)
nh_reg_inj     clk       SCRUB_CTRL, INJ_CTRL, INJ_ADDR, ECC counters,
                         SPAD_PRIO, KL_BASE, KL_SHIFT, CMDQ_INJ, CSUM_INJ,
                         CSUM_INJ_MASK, LS_INJ (inside nh_regfile)
nh_fault_mgr   clk       fault block registers, event ports, watchdogs
                         (see :doc:`fault`)
============== ========= ===================================================

Parameters of ``nh_regs``: the configuration parameters of ``nh_npu_top``
(``ARRAY_ROWS``, ``ARRAY_COLS``, ``AXI_DATA_W``, ``SPAD_KB``,
``SPAD_BANKS``, ``RD_BURSTS``, ``WR_BURSTS``, ``SEL_CMPS``, ``VEC_LANES``,
``MAX_TOKENS``, ``MAX_HEADS``), read back through CFG0..CFG3 and checked at
elaboration against their field widths, ``FLT_PORTS``, the number of
fault event ports, and ``CP_LOCKSTEP`` (0 or 1, checked at elaboration),
read back as LS_INJ bit 31.

Ports
-----

``nh_regs`` has the AXI4-Lite port ``s_axil_*`` (12-bit addresses), the
core-domain signals of "Register file to command processor", "Scratchpad
control" and the performance pulses of :doc:`../interfaces`, and:

=================== ============================ ==========================
Signal              Width                        Meaning
=================== ============================ ==========================
clk, rst            1                            core clock and its reset
clk_reg, rst_reg    1                            register clock and reset
spad_init_done      1                            STATUS.init_done
eng_busy            NH_ENG_NUM                   busy level per engine, CTRL
                                                 (bit 8) is the command
                                                 processor's ``cp_busy``
eng_progress        NH_ENG_NUM                   progress pulse per engine;
                                                 CTRL (bit 8) is the command
                                                 processor's ``cp_progress``
                                                 (command issue, retirement
                                                 or descriptor fetched)
flt_valid/src/job/  FLT_PORTS x (1, 5, 8, 40)    fault event ports, port p
info                                             at ``[p*width +: width]``
flt_abort           1                            pulse to the command
                                                 processor
flt_fatal           1                            level to the command
                                                 processor
irq_done, irq_fault 1                            registered level outputs
fault_fatal         1                            ``flt_fatal`` registered
                                                 once more
=================== ============================ ==========================

The busy levels feed both the PERF_BUSY counters and the watchdogs. The
fault manager's CTRL watchdog counts as progress the command processor's
own pulse and every other engine's pulse (see :doc:`fault`,
"Watchdogs"), so it expires when the command processor holds work while
nothing moves anywhere (for example a semaphore wait that no command will
signal), and not merely because a fence or one long command keeps it
busy. The integrator assigns the fault event ports; the first-error
capture prefers the lowest port index, so the command processor's port is
best placed at index 0.

AXI4-Lite subordinate
---------------------

The subordinate serves one access at a time, as the unit interface
specification requires: AW and W in either order, then one B; or AR, then
one R. Each of AW, W and AR has a one-entry holding register with a full
flag. While nothing is held, an offer register decides whether AW and W
or AR are ready; it turns to the other kind in the cycle after only that
kind shows a valid, and after each access to the other kind if it is
waiting, so a stream of reads cannot lock out writes or the reverse. Once
AW (or W) is held, only the other half of the write is ready; once AR is
held, nothing is ready. All three readies are functions of registers only.

A write is launched toward the bridge when both its AW and W are held; a
read when its AR is held. The B or R handshake frees the holding registers
and closes the access. ``BVALID`` and ``RVALID`` with their payloads come
from registers and stay until the handshake; an error response is SLVERR
with read data 0. AWPROT and ARPROT are ignored.

Clock-domain crossing
---------------------

``nh_reg_bridge`` packs {write, address, write data, strobes} (49 bits)
into ``nh_cdc_req_ack``. The source side captures the word and flips a
request toggle; the toggle crosses through ``nh_sync2``; the destination
edge detector captures the held word into a core-domain register and
pulses ``reg_req_valid``. The register file answers with one
``reg_rsp_valid`` pulse carrying {error, read data} (33 bits), which
crosses back the same way as an acknowledge toggle. Both data words are
held stable by their source registers from before the toggle flips until
the other side has captured them, so every bit arrives settled; only the
two toggles pass through synchronizers. One access is in flight; nothing
else crosses between the domains.

Both resets must be asserted together: a reset of one domain alone would
lose the toggle state of an access in flight.

Register file pipeline
----------------------

======== ====================================================================
Stage    Work
======== ====================================================================
1        request registered; write decode; every register write takes
         effect at the end of this cycle; fault block requests go to
         ``nh_fault_mgr`` on the sub-port
2        local read mux registered; ``nh_fault_mgr`` registers its read data
3        response registered (local or fault data) and ``reg_rsp_valid``
======== ====================================================================

``reg_rsp_valid`` follows ``reg_req_valid`` by exactly three core cycles.
The read mux is a case over the 12-bit word offset with the ring and
PERF_BUSY register groups decoded first; the fault block (0x100..0x200)
is decoded inside ``nh_fault_mgr``, which also answers its own unmapped
offsets with an error.

Latency of one access, counted from the registers on its path, with
``clk_reg`` at 100 MHz and ``clk`` at 400 MHz: from the AR handshake, one
``clk_reg`` edge launches the request (``req_valid_reg``) and one flips the
request toggle; the core domain takes seven core cycles (two synchronizer
stages and the edge detect, three register-file stages, the acknowledge
toggle), two or three ``clk_reg`` cycles depending on the phase of the two
clocks; three ``clk_reg`` edges bring the acknowledge back (two
synchronizer stages and ``s_ack``) and one more sets RVALID. That is 8 or
9 ``clk_reg`` cycles from the AR handshake at ``nh_axil_slave`` to RVALID.
The port's input and output register slices add one ``clk_reg`` cycle
each, so at ``s_axil_*`` a read takes 10 or 11 ``clk_reg`` cycles from the
AR handshake to RVALID (``test_reg_latency`` checks it). A write takes the
same from its last AW or W handshake to BVALID; an access that finds the
offer on the other kind waits one more ``clk_reg`` cycle.

Control outputs
---------------

Every output to the other units is a register. ``sw_abort``,
``ring_restart``, ``inj_arm``, ``cmdq_inj_arm`` and ``ls_inj_arm`` are
one-cycle pulses in the cycle after the stage-1 write (``ls_inj_arm`` only
with ``CP_LOCKSTEP`` = 1); ``ls_inj_grp`` is the LS_INJ group field, and
the comparator's ``ls_inj_done`` pulse clears LS_INJ bit 0 (a write of 1 in
the cycle of a done arms again). ``csum_inj_arm`` is the level of
CSUM_INJ bit 0, set by a write of 1 and cleared by the operand sequencer's
``csum_inj_taken`` pulse (a write of 1 in the cycle of a take arms again);
``csum_inj_tgt``, ``csum_inj_row``, ``csum_inj_col`` and ``csum_inj_mask``
are the register fields (``nh_reg_inj``). ``irq_done`` and ``irq_fault`` are
registered from the next state of the IRQ_STATUS and IRQ_MASK bits, so they rise one
cycle after ``cp_irq_done`` or ``flt_irq``. The performance events and
busy levels are registered once before counting.

Verification
------------

The committed tests of the block are written from :doc:`../registers` and
:doc:`../faults` and run at the top level (register access rules, reset
values, interrupts, fault reporting of the engines' events); the
common-cell checkers, the AXI4-Lite protocol checker and ``nh_regs_chk``
(watchdog counting and the expiry-to-``irq_fault`` latency, see
:doc:`fault`, "Checker") are bound in every run. The block has no unit
test bench of its own.
