Synthesis and timing
====================

The reference flow targets ASAP7 with the core clock at 400 MHz (2,500 ps)
and the register clock at 100 MHz. Three targets synthesize and time the
design with the standard tools: Yosys (``read_slang`` front end, ASAP7 cell
mapping), OpenSTA (setup timing), and the OpenROAD flow (layout of the
smallcell). All of them need ``FLOW_HOME``, the OpenROAD flow with its
ASAP7 platform; their outputs go to ``build/syn`` and ``build/orfs``.

Files
-----

``syn/synth.tcl``
   Yosys script for one top module: reads the file list through
   ``read_slang``, runs ``synth -flatten`` with the flow's Kogge-Stone
   carry map, maps the memories of the RAM wrappers' macro branch to the
   SRAM macros (whole configurations only), maps flops with ``dfflibmap``
   to the slow-corner RVT sequential library and logic with ``abc`` to the
   slow-corner RVT libraries (the platform's ``WC_NLDM_LIB_FILES``), with
   the platform's ``DONT_USE_CELLS``, and writes the netlist and a cell
   report.
``syn/sta.tcl``
   OpenSTA script: reads the Liberty files and the netlist, links, reads
   the constraints, checks them (no unclocked flop, no combinational
   loop), and reports the worst setup path of each path group
   (``report_checks -path_delay max``), ``report_wns``, ``report_tns`` and
   the worst slack.
``syn/block.sdc``
   Constraints of a block synthesized on its own: ``clk`` at 2,500 ps and
   input and output delays on every other port (see below).
``syn/nh_npu.sdc``
   Top-level constraints: both clocks, asynchronous to each other, and 40%
   of the period as input and output delay on every port of each domain.
``syn/preplace.sdc``
   Added to ``syn/nh_npu.sdc`` for timing before placement: the
   synchronized resets are not timed (their nets are buffered only at
   placement), and the path groups.
``syn/asap7/fakeram.lib.txt``, ``syn/asap7/fakeram_map.v``
   Yosys memory library (``memory_libmap``) of the platform's
   ``fakeram7_256x32``, ``fakeram7_2048x39`` and ``fakeregfile_128x64``
   macros, and the map from its cells to the macro instances.
``syn/block.mk``
   Makefile fragment with the targets below; the top-level Makefile
   includes it.
``syn/orfs/config.mk``, ``syn/orfs/map_rams.tcl``
   OpenROAD flow configuration of the smallcell, and the memory mapping
   step it runs after reading the design.

Targets
-------

``make syn-blocks``
   Synthesizes and times each block of the table below on its own and
   prints one line per block: worst setup slack, worst flop-to-flop slack
   and total negative slack. It fails when a report section is missing or
   unparsable, when the constraint check reports an unclocked flop or a
   loop, or when a block has negative slack. ``make syn-block-B`` runs one
   block ``B``. Reports: ``build/syn/B/sta.rpt``; netlists and cell
   counts beside them.

   Commands per block (from ``syn/block.mk``)::

      TMPDIR=/tmp TOP=<module> PARAMS="<overrides>" FILELIST=rtl/nh_npu.f \
        DFF_LIB=... LIBS=... DONT_USE=... PERIOD=2500 NETLIST=... \
        yosys -q -c syn/synth.tcl
      TOP=<module> NETLIST=... LIBS=... SDC=syn/block.sdc PORT_PCT=<10|40> \
        sta -no_init -no_splash -exit syn/sta.tcl

``make synth``
   The same for a whole configuration, ``SYNTH_TOP`` (default
   ``nh_npu_macrocell``), with ``syn/nh_npu.sdc`` and ``syn/preplace.sdc``.
   Arrays of the RAM wrappers above the flop limit (4,096 bits) are mapped
   to the fakeram macros by ``memory_libmap``, which tiles them in width
   and depth at the least macro area; every other array is flops. The
   built-in abc script of Yosys is used here (the blocks use the flow's
   speed script) to keep the run of the macrocell short.

``make pnr`` (smallcell)
   The stock OpenROAD flow with ``syn/orfs/config.mk``::

      make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/orfs/config.mk \
        WORK_HOME=build/orfs synth

   ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``, ``CORNER = WC``,
   ``CORNERS = WC BC`` with the macro Liberty files in both corners,
   ``MACRO_PLACE_HALO = 2 2``, an empty ``ADDER_MAP_FILE``, and the
   top-level constraints. ``SYNTH_CANONICALIZE_TCL`` runs
   ``syn/orfs/map_rams.tcl`` after the design is read, which maps the
   wrappers' macro arrays to the macros with the same memory library.

Block constraints
-----------------

A unit (command processor, fault manager, DMA) has registered ports on
both sides, as at the top level, and takes the top-level 40% of the period
as input and output delay. The PE, the 2x2 array, the vector lane and the
scratchpad bank sit inside a unit with their ports wired to the unit's
flops and take 10% (a flop's clock-to-output and local wiring); their port
paths are timed again, with the logic around them, in ``make synth``.
The synchronous reset is not timed before placement: it is unbuffered
until then.

Block parameters: the PE and the vector lane with their defaults; the
array as ``nh_mac_array`` with 2 rows, 2 columns and one drain row; the
scratchpad bank with 32 rows (2,304 bits, so its RAM stays flops); the
command processor and the fault manager with their defaults (macrocell
values); the DMA with the smallcell parameters (64-bit AXI, 3-bit ID,
4 read and 2 write bursts, 16 KiB scratchpad).

Measured results
----------------

RESULTS_TABLE

Failing paths
-------------

FAILING_PATHS

Not yet run
-----------

NOT_RUN
