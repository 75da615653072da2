Synthesis and timing
====================

The reference flow targets ASAP7 with the core clock at 400 MHz (2,500 ps)
and the register clock at 100 MHz (10,000 ps). Three make targets
synthesize, time and lay out the design with the standard tools: Yosys
(``read_slang`` front end, ASAP7 cell mapping), OpenSTA (setup timing at
the slow corner) and the OpenROAD flow (layout of the smallcell). All of
them need ``FLOW_HOME``, the OpenROAD flow with its ASAP7 platform; their
outputs go to ``build/syn`` and ``build/orfs``.

Files
-----

``syn/synth.tcl``
   Yosys script for one top module: reads the file list through
   ``read_slang``, runs ``synth`` with the flow's Kogge-Stone carry map and
   without its generic ``abc`` pass, maps the memories of the RAM wrappers'
   macro branch to the SRAM macros when asked, maps flops with
   ``dfflibmap`` to the slow-corner RVT sequential library and logic with
   ``abc`` and the flow's speed script to the slow-corner RVT libraries (the
   platform's ``WC_NLDM_LIB_FILES``), with the platform's
   ``DONT_USE_CELLS``, and writes the netlist and a cell report. The
   design is flattened unless ``FLATTEN=0``, which keeps the module
   hierarchy so that ``abc`` maps one module at a time.
``syn/sta.tcl``
   OpenSTA script: reads the Liberty files and the netlist, links, reads
   the constraints, checks them (no unclocked flop, no flop on two clocks,
   no combinational loop), and reports the worst setup path of each path
   group (``report_checks -path_delay max``), ``report_wns``,
   ``report_tns`` and the worst slack.
``syn/block.sdc``
   Constraints of a block synthesized on its own: ``clk`` at 2,500 ps and
   input and output delays on every other port (see below).
``syn/nh_npu.sdc``
   Constraints of a whole configuration and of each unit laid out on its
   own: ``clk`` at 2,500 ps, ``clk_reg`` at 10,000 ps where the design has
   that port, the two asynchronous to each other, 40% of the period as
   input and output delay on every port of each domain, a two-times buffer
   driving each input and about four gate loads on each output.
``syn/preplace.sdc``
   Added to ``syn/nh_npu.sdc`` for timing before placement: paths from the
   reset synchronizers are not timed, because their nets are buffered only
   at placement. It stops with an error if it finds no synchronizer.
``syn/asap7/fakeram.lib.txt``, ``syn/asap7/fakeram_map.v``
   Yosys memory library (``memory_libmap``) of the platform's
   ``fakeram7_256x32``, ``fakeram7_2048x39`` and ``fakeregfile_128x64``
   macros, and the map from its cells to the macro instances.
``syn/block.mk``
   Makefile fragment with the targets below; the top-level Makefile
   includes it.
``syn/orfs/config.mk``, ``syn/orfs/map_rams.tcl``, ``syn/orfs/signoff.tcl``
   OpenROAD flow configuration of the smallcell, whole or one unit at a
   time; the memory mapping step that it runs after reading the design;
   and the check of a finished layout.

Targets
-------

``make syn-blocks``
   Synthesizes and times each block of the table below on its own and
   prints one line per block: worst setup slack, cells, SRAM macros, area,
   total negative slack and the worst slack of each path group. It fails
   when a report section is missing or unparsable, when the constraint
   check reports anything (an unclocked flop, a loop), or when a block has
   negative slack. ``make syn-block-B`` runs one block ``B``. Reports:
   ``build/syn/B/sta.rpt``, with the netlist and its cell report
   (``.stat``) beside it. The command of each block (from
   ``syn/block.mk``)::

      TMPDIR=/tmp TOP=<module> PARAMS="<overrides>" FILELIST=rtl/nh_npu.f \
        DFF_LIB=... LIBS=... DONT_USE=... PERIOD=2500 NETLIST=... \
        yosys -q -c syn/synth.tcl
      TOP=<module> NETLIST=... LIBS=... SDC=syn/block.sdc PORT_PCT=<10|40> \
        sta -no_init -no_splash -exit syn/sta.tcl

``make synth``
   The same for a whole configuration, ``SYNTH_TOP`` (default
   ``nh_npu_macrocell``; ``make synth SYNTH_TOP=nh_npu_smallcell`` for the
   smallcell), with ``syn/nh_npu.sdc`` and ``syn/preplace.sdc``; the path
   groups are the two clocks. Arrays of the RAM wrappers above the flop
   limit (4,096 bits) are mapped to the fakeram macros by
   ``memory_libmap``, which tiles them in width and depth at the least
   macro area; every other array is flops. The hierarchy is kept
   (``FLATTEN=0``): a flat run of the macrocell did not finish ``abc`` in
   half an hour on a shared machine, while module-by-module mapping
   finishes in minutes. Logic is therefore not optimized across module
   ports, which makes the timing slightly pessimistic.

``make pnr``
   The stock OpenROAD flow on the smallcell. The smallcell synthesizes to
   far more than 40,000 cells (see below), so each unit, a child of
   ``nh_npu_top`` with the smallcell parameters (``PNR_UNITS``: regs,
   cmdproc, dma, spad, opseq, array, accum, vector; none is repeated), is
   laid out on its own from the one configuration and the one constraint
   file, then checked by ``syn/orfs/signoff.tcl``::

      make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/orfs/config.mk \
        WORK_HOME=build/orfs NH_UNIT=<unit> finish
      make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/orfs/config.mk \
        WORK_HOME=build/orfs NH_UNIT=<unit> RUN_SCRIPT=syn/orfs/signoff.tcl run

   ``make pnr-U`` runs one unit ``U``; ``make pnr-fault_mgr`` lays out the
   fault manager, the largest part of the register unit, on its own. The
   check reads the final database and its extracted parasitics and fails
   on a negative setup or hold slack at the WC or BC corner, on a signal
   net without routing, or on a violation left by the detailed router.
   The configuration has ``SYNTH_HDL_FRONTEND = slang``,
   ``SYNTH_ARGS = -noabc``, ``CORNER = WC``, ``CORNERS = WC BC`` with the
   macro Liberty files in both corners, ``MACRO_PLACE_HALO = 2 2``, an
   empty ``ADDER_MAP_FILE``, the clock period for ``abc`` set directly (the
   flow's extraction does not read a period given through a variable), and
   the flow's limit on inferred flop memories raised to 8,192 bits, the
   command queue (16 descriptors of 512 bits), which the architecture
   builds of flops. ``SYNTH_CANONICALIZE_TCL`` runs
   ``syn/orfs/map_rams.tcl`` after the design is read.

Block constraints
-----------------

A unit (command processor, fault manager, DMA) has registered ports on
both sides, as at the top level, and takes the top-level 40% of the period
as input and output delay. The PE halves, the PE pair, the vector lane, the
function table (``nh_vec_ftab``) and the scratchpad bank sit inside a unit with their ports wired to the unit's
flops and take 10% (a flop's clock-to-output and local wiring); their port
paths are timed again, with the logic around them, in ``make synth``. The
synchronous reset of a block is not timed before placement: it is
unbuffered until then.

Block parameters: the PE halves (``nh_pe_mul``, ``nh_pe_acc``), the PE
pair (``nh_pe_pair``) and the vector lane with their defaults; the
scratchpad bank with the smallcell size (512 rows of 72 bits, five client
lanes), its RAM mapped to six ``fakeram7_256x32`` macros; the command
processor (64-bit AXI), the fault manager and the DMA (64-bit AXI, 3-bit
ID, 4 read and 2 write bursts, 16 KiB scratchpad) with the smallcell
parameters.

Measured results
----------------

Measured on the design of commit 54a116e, ASAP7 slow corner (RVT, SS),
2,500 ps core clock, before placement (ideal clocks, no wire load). Slack
is the worst setup slack over all path groups; cells count every standard
cell and macro; area includes the macros.

``make syn-blocks`` (all blocks met timing; the target passed):

============  ============================  ===========  =======  ======  ===========
Block         Module and parameters         Slack (ps)   Cells    Macros  Area (um2)
============  ============================  ===========  =======  ======  ===========
pe_mul        ``nh_pe_mul``                 1,632.8      894      0       109
pe_acc        ``nh_pe_acc``                 1,688.5      775      0       96
pe_pair       ``nh_pe_pair``                1,596.3      2,821    0       355
vec_lane      ``nh_vec_lane``               831.8        8,667    0       1,080
spad_bank     ``nh_spad_bank`` 512 rows     1,356.2      3,591    6       2,570
cmdproc       ``nh_cmdproc`` smallcell      485.0        77,222   0       11,000
fault_mgr     ``nh_fault_mgr``              1,024.6      10,535   0       1,450
dma           ``nh_dma`` smallcell          568.6        99,550   0       14,100
============  ============================  ===========  =======  ======  ===========

Worst slack per path group (ps), same run:

============  ========  ========  ========  ========
Block         in2reg    reg2reg   reg2out   in2out
============  ========  ========  ========  ========
pe_mul        2,131.6   1,632.8   2,133.1   --
pe_acc        1,688.5   1,893.2   2,073.1   1,850.1
pe_pair       1,992.1   1,596.3   2,075.1   1,819.9
vec_lane      1,093.4   1,184.5   935.9     831.8
spad_bank     1,436.9   1,546.8   1,466.1   1,356.2
cmdproc       485.0     1,271.1   1,384.4   --
fault_mgr     1,024.6   1,868.2   1,391.5   --
dma           568.6     1,134.4   1,372.2   --
============  ========  ========  ========  ========

Function table block (``make syn-block-vec_ftab``, ``nh_vec_ftab`` with
the smallcell's 16 KiB scratchpad addresses, 10% port delay), run on the
design that added it: worst slack 1,812.1 ps (in2reg 1,893.6, reg2reg
2,042.8, reg2out 1,812.1, in2out 1,914.9), 560 cells, no macro, 87 um2. The
table RAM has no reader in this release, so synthesis removes it with its
write path; the figure is the load engine's (counters, delay line, loaded
bits). The vector lane was rerun on the same design, unchanged: 919.6 ps,
16,795 cells, 2,120 um2 (its figures with the floating-point path are in the
vector unit page).

``make synth SYNTH_TOP=nh_npu_smallcell`` (met timing; the target passed):
334,217 cells, of them 52,912 flops and 24 ``fakeram7_256x32`` macros
(the four scratchpad banks, six each), 54,731 um2. Worst setup slack:
``clk`` 752.8 ps, ``clk_reg`` 5,774.5 ps; total negative slack 0.

``make synth`` (the macrocell, ``nh_npu_macrocell``): no result. The
hierarchical run maps the 1,024 PE halves of the 32x16 array one module at
a time, at about five seconds each on the shared machine, and had not
reached the end of ``abc`` after 40 minutes, when it was stopped; a flat
run was stopped after more than half an hour in ``abc``. The macrocell's
timing, cell count and area are therefore not known.

``make pnr-fault_mgr`` (the fault manager on its own, 40% core
utilization), on the design of commit 54a116e: 10,424 cells and 1,439 um2
after the flow's synthesis. Every stage of the flow completed (synthesis,
floorplan, placement, clock tree, global and detailed routing, finish;
41 minutes on the shared machine), and the sign-off check passed:

=======  ==================  =================
Corner   Setup WNS (ps)      Hold WNS (ps)
=======  ==================  =================
WC       873.2               92.7
BC       1,218.8             46.6
=======  ==================  =================

10,591 signal nets, none unrouted; no detailed-route violation and no
antenna violation. An earlier run on commit d605a5d (before the capture
registers of the fault manager were given a reset) passed as well (WC
setup 775.5 ps and hold 93.6 ps, BC setup 1,200.8 ps and hold 43.8 ps).

Failing paths
-------------

No block and no clock of the smallcell has a negative slack before
placement, so there is no failing path to pipeline. The tightest paths,
which have the least margin for placement and wiring, are:

- ``make synth SYNTH_TOP=nh_npu_smallcell``, ``clk``, 752.8 ps: from the
  input ``m_axi_arready`` (40% input delay) through the DMA's AR
  arbitration into every channel's 3-D walk (``planes_left_reg``): about
  750 ps of logic behind an unregistered AXI ready.
- ``make syn-blocks``, cmdproc, in2reg, 485.0 ps: from an engine's
  ``cmd_ready`` input (40% input delay) to the semaphore decrement
  register ``dec_sem_reg`` of the scheduler.
- ``make syn-blocks``, dma, in2reg, 568.6 ps: from the ``abort_req``
  input (40% input delay) to a channel's ``planes_left_reg``.
- ``make syn-blocks``, vec_lane, in2out, 831.8 ps: from the input
  ``s6_zp`` to the output ``s6_result``: the lane's last stage is
  combinational, and the store captures its result into its output slots.

Not run
-------

- ``make synth`` of the macrocell: not finished (see above).
- ``make pnr`` over all units: not run. Only the fault manager was laid
  out; the other units are far larger (after ``make syn-blocks`` the
  command processor has 77,222 cells and the DMA 99,550) and were not
  started on the shared machine.
- Gate-level simulation of the synthesized smallcell netlist (one
  top-level test, and reset from unknown initial values in Icarus): not
  run; no target builds it yet.
- Hold timing before placement: not meaningful with ideal clocks; hold is
  checked only by the layout's sign-off check.
- The layout's DRC with KLayout (the flow's ``drc`` target): not run; the
  sign-off check counts the detailed router's violations only.
