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
   Constraints of a block synthesized on its own: ``clk`` at 2,500 ps,
   ``clk_reg`` at 10,000 ps where the block has it (the register unit),
   and input and output delays on every other port (see below).
``syn/nh_npu.sdc``
   Constraints of a whole configuration and of each unit laid out on its
   own: ``clk`` at 2,500 ps, ``clk_reg`` at 10,000 ps where the design has
   that port; every port in its domain (the register-port domain has
   ``s_axil_*`` and its reset, ``rst_reg_n`` at the top level or the
   synchronized ``rst_reg`` of the register unit laid out alone; an error
   if such a port has no ``clk_reg``); as the latest arrival 40% of the
   period as input and output delay, as the earliest (hold) a registered
   neighbour: 0 ps of input delay (a flop's output changing at the edge)
   and -35 ps of output delay (a flop's hold time at the fast corner, at
   most about 32 ps); a two-times buffer driving each input and about four
   gate loads on each output. Every path between the two clocks (the
   register bridge's two toggles into their synchronizers and its two held
   words, ``s_data_reg`` to ``d_data_reg`` and ``d_ack_data_reg`` to
   ``s_ack_data_reg``) is bounded to one destination period of data path
   delay (``set_max_delay -ignore_clock_latency``, OpenSTA's form of
   ``-datapath_only``): 2,500 ps into ``clk``, 10,000 ps into
   ``clk_reg``; hold is not checked across the crossing
   (:doc:`integration`, "Clocks").
``syn/unit_params.py``
   Elaborates the smallcell with slang and prints every overridable
   parameter of one instance (a path below ``nh_npu_smallcell``), as
   ``NAME=VALUE`` for ``syn/synth.tcl`` or as the flow's
   ``VERILOG_TOP_PARAMS``. The block targets and the unit layouts take
   their parameters from it, so each builds the netlist that the smallcell
   holds at that place.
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
``syn/orfs/config.mk``, ``syn/orfs/map_rams.tcl``, ``syn/orfs/signoff.tcl``, ``syn/orfs/hold_repair.tcl``
   OpenROAD flow configuration of the smallcell, whole or one unit at a
   time; the memory mapping step that it runs after reading the design;
   the check of a finished layout; and a hook of the clock tree and global
   route steps that lets the timing repair insert buffers up to half the
   instance count (the tool's default, 20%, stopped the register unit's
   hold repair: the 0 ps minimum input delay, a neighbour whose clock is
   taken as ideal, leaves every port-to-flop path short by about the
   unit's clock insertion delay).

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
   (``FLATTEN=0``) and ``abc`` maps one module at a time. With the
   hierarchy kept, ``read_slang`` elaborates one module body per instance
   unless instance caching is on: the macrocell then has 1,555 modules
   (each of the 1,024 PE halves, the 256 PE pairs, 32 vector lanes and 16
   scratchpad banks its own module), each mapped by its own ``abc``
   process that reads the Liberty files again. A run of that form on the
   shared machine had mapped 764 modules after 28 minutes when it was
   stopped; two earlier ones did not finish in 30 to 40 minutes.
   ``syn/synth.tcl`` therefore reads the design with
   ``--disable-instance-caching=false``: instances with the same parameters
   share one module, ``abc`` maps each distinct module once (about 100 in
   the macrocell), and the cell report multiplies by the instance counts.
   On the smallcell both forms give the same design within 0.05% of the
   cells (343,762 per instance, 343,595 shared; same area and slack, on
   commit ce2d5b8). Logic is not optimized across module ports, which
   makes the timing slightly pessimistic.

``make pnr``
   The stock OpenROAD flow on the smallcell. The smallcell synthesizes to
   far more than 40,000 cells (see below), so each unit, a child of
   ``nh_npu_top`` with the smallcell parameters (``PNR_UNITS``: regs,
   cmdproc, cp_lscmp, dma, spad, opseq, array, accum, vector, select, attn;
   the command processor's lockstep pair is laid out as its parts: one
   ``nh_cmdproc`` copy, laid out once for the two identical copies, and the
   comparator ``nh_cp_lscmp``; no other unit is repeated), is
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
   Each unit gets the parameters of its instance in the smallcell from
   ``syn/unit_params.py``, written to ``unit_params/<unit>.mk`` in the
   work folder and made again when a source changes. The check also
   prints the worst setup and hold paths from the register-domain inputs
   and across the clock crossing at each corner, and lists the inputs from
   which no path is checked. The core utilization is 40%, 20% for the
   register unit (about 1,000 ports on a small core). The configuration
   has ``SYNTH_HDL_FRONTEND = slang``,
   ``SYNTH_ARGS = -noabc``, ``CORNER = WC``, ``CORNERS = WC BC`` with the
   macro Liberty files in both corners, ``MACRO_PLACE_HALO = 2 2``, an
   empty ``ADDER_MAP_FILE``, the clock period for ``abc`` set directly (the
   flow's extraction does not read a period given through a variable), and
   the flow's limit on inferred flop memories raised to 8,192 bits (set
   for the command queue of 16 descriptors of 512 bits when it was one
   inferred array; its entries are now separate clock-gated registers). ``SYNTH_CANONICALIZE_TCL`` runs
   ``syn/orfs/map_rams.tcl`` after the design is read.

Block constraints
-----------------

A unit (register unit, command processor, fault manager, DMA and the
other blocks with 40% in ``syn/block.mk``) has registered ports on both
sides, as at the top level, and takes the top-level 40% of the period of
its domain as input and output delay. The PE halves, the PE pair, the
vector lane, the function table (``nh_vec_ftab``) and the scratchpad bank
sit inside a unit with their ports wired to the unit's flops and take 10%
(a flop's clock-to-output and local wiring); their port paths are timed
again, with the logic around them, in ``make synth``. The minimum port
delays and the clock crossing bounds are those of ``syn/nh_npu.sdc``; the
block report times setup only. The synchronous resets of a block (``rst``,
and ``rst_reg`` of the register unit, which is classified with
``clk_reg``) are not timed before placement: they are unbuffered until
then; the layout times them.

Block parameters: each block has the parameters of its instance in the
smallcell (``SYN_INST`` in ``syn/block.mk``), read by
``syn/unit_params.py`` from the elaborated smallcell; a repeated block's
instances all have the same parameters. ``SYN_PARAMS_B="NAME=VALUE ..."``
on the command line replaces them (another configuration's block). The
derived values differ from the block settings of earlier releases for the
command processor (``ENG_PRESENT`` 9'h1FF, with the SELECT and ATTN
engines, against the default 9'h13F), the fault manager and register unit
(``FLT_PORTS`` 7, against 5), the vector unit (``MAX_HEADS`` 4 and
``MAX_TOKENS`` 256, against the macrocell's 16 and 4,096), the scratchpad
bank (six client lanes, against five) and the row-reduction unit
(``TAG_W`` 1, against 8); block figures taken with the old values are not
of the smallcell's netlists and are not kept below.

Measured results
----------------

This release
~~~~~~~~~~~~

Sign-off runs
^^^^^^^^^^^^^

Run on the design of commit ``157a8ba`` on the shared 8-core machine under
heavy load (load average about 35), with ``BUILD`` set to a folder of its
own and ``TMPDIR=/tmp``; each figure names the make target that measured it.

Whole smallcell, ``make synth SYNTH_TOP=nh_npu_smallcell``. Yosys finished
(7,853 s wall, 1,380 s CPU, 1.9 GB peak); the target then failed in its
timing step, because the constraints' search for a reference leaf flop of
``clk`` stopped with an error on the pins of hierarchical instances (the
target keeps the hierarchy). With ``syn/nh_npu.sdc`` corrected to look
through the hierarchy (commit ``0931b02``; the delays, bounds and the flop
chosen on a flat netlist are unchanged), the target's timing and summary
commands were run on their own on the same netlist (6 min 53 s, 3.4 GB), and
the summary line passed the target's check: 958,065 cells, of them 144,215
flops, 676 clock-gate latches and 30 SRAM macros (24 ``fakeram7_256x32``,
6 ``fakeregfile_128x64``), 145,000 um2; total negative slack 0. Worst
slack per path group: ``clk`` 0.0 ps (met: the latch borrow of the DMA W
builder's tag FIFO clock-gate enables, from the command processor's
``abort_req`` register; 489.0 ps borrowed of 1,231.6 ps allowed), gated
clock checks 729.8 ps, the bounded clock crossing (``path delay``)
2,351.8 ps, ``clk_reg`` 5,796.5 ps. On flop endpoints of ``clk``
(OpenSTA on the same netlist, libraries and constraints, ``report_checks
-path_delay max -to [all_registers -edge_triggered -data_pins]``) the worst
slack is +140.7 ps: from the attention VEC operations' opcode register
(``u_vector/u_seq/u_att/op_reg``) through the attention walk's start, an
operand reader's valid and the store's order take into the row register of
another operand reader (``u_att/u_rd/g_walk[0].u_src``). The earlier figure
(853,797 cells, +340.7 ps on flop endpoints) is of an earlier design.

Gate-level simulation of this netlist (:doc:`gls`, "Results"): ``make
gls-reset`` passed (every control output known from inside the reset to
2,048 core cycles after it; its ``+no_reset`` self-test failed as it
must), ``make gls-test GLS_INIT=x`` passed; ``make gls-test`` from random
state was not run. No RTL change was needed.

Layout of the command processor (``make pnr-cmdproc``, one copy of the
lockstep pair, 40% utilization): the flow's
synthesis gives 41,130 cells and 7,586 um2, above the 40,000 cells of the
layout rule in the flow's count (37,843 in ``make syn-block-cmdproc``).
Floorplan, placement (357 input and 4,406 output buffers), clock tree
synthesis and global routing finished. After clock tree synthesis (521
hold buffers, 43,726 instances): worst setup +137.5 ps, hold +0.0 ps
after repair. After global routing, on the global route's estimated
parasitics: worst setup +85.2 ps (WC, from the ``cmd_ready[4]`` input
through the scheduler's pick, 20 cell levels, into ``u_sched.s2_is_je``),
worst hold +2.0 ps (BC, the input ``ring_base[54]`` into its register), no
setup or hold violation; no overflow in the congestion report (19.6% of
the routing resources used); 43,073 nets. Detailed routing was ended by a
termination signal from outside the flow after 42 min 43 s, in its first
iteration (80% of it done, 8,750 violations open), with 17.8 GB
resident, far above the 5.8 to 9.4 GB of the three layouts above. There is therefore no final database and no sign-off check
(result: not reached). Wall time to that point 3 h 23 min (global routing
1 h 46 min, of it 1 h 27 min in the router's pin access). The run was not
repeated: its detailed routing needs more memory than the shared machine
had free, and a run takes more than three hours here.

Unit blocks with the smallcell's parameters
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The blocks whose parameters changed when they were first derived from the
smallcell (``syn/unit_params.py``), and the register unit, a block of its
own since then, run one at a time with ``make syn-block-B`` (flattened,
``nice -n 10``, ``TMPDIR=/tmp``) on the design of commit e64af59 with
its constraints (the register-domain inputs on ``clk_reg``, the bounded
crossing, the minimum port delays; the block report times setup only):

============  ===============================  ==========  =======  ======  ==========
Block         Derived parameters that changed  Slack (ps)  Cells    Macros  Area (um2)
============  ===============================  ==========  =======  ======  ==========
cmdproc       ``ENG_PRESENT`` 511 (9'h1FF)     +453.9      38,729   0       7,420
fault_mgr     ``FLT_PORTS`` 7                  +1,014.7    12,348   0       1,670
regs          (new block; ``FLT_PORTS`` 7)     +1,058.5    18,714   0       2,620
spad_bank     ``LANES`` 6                      +1,356.2    3,591    6       2,570
vec_red       ``TAG_W`` 1                      +913.3      23,929   0       2,930
============  ===============================  ==========  =======  ======  ==========

Lockstep pair (``make syn-block-cp_lscmp``, smallcell parameters
``AXI_DATA_W`` 64, ``DELAY`` 2, flattened, ``TMPDIR=/tmp``, on the design
of the lockstep change): the comparator with the shadow's input delay lines
has 8,744 cells (2,497 flops), 1,510 um2, slack +983.6 ps (in2reg; reg2reg
+1,884.5, the one-stage compare from the delay-line and shadow output
registers to the mismatch flags; reg2out +1,390.7). The block ``cmdproc``
is now the main copy (``u_top.u_cmdproc.u_main``, the same module and
parameters as the figure in the table); on the design of the lockstep
change it has 37,974 cells, 7,360 um2, slack +359.8 ps (in2reg; reg2reg
+607.7, reg2out +1,345.5, clock gating +1,189.5). The table's figure is
of an earlier ``nh_cmdproc`` (before the wait-distance detector); the
lockstep change does not touch ``nh_cmdproc``, and the difference was not
traced further. The shadow copy is the same netlist. The pair is
therefore about 2 x 37,974 + 8,744 = 84,692 cells and 2 x 7,360 + 1,510 =
16,230 um2 in the smallcell, 2.2 times the single command processor (the
sum of the block figures; the whole pair was not synthesized as one
block). The register
unit and the fault manager now have eight fault event ports (``FLT_PORTS``
8, the comparator's port) and the register unit the LS_INJ register; their
figures in the table are of seven ports and were not measured again.

Worst slack per path group (ps): cmdproc in2reg 453.9 (from an engine's
``cmd_ready`` through the pick into the issue stage's ``s2_idx``),
reg2reg 675.6 (a command queue entry's clock-gate enable), reg2out
1,346.2, clock gating 1,189.5; fault_mgr in2reg 1,014.7, reg2reg
1,810.4, reg2out 1,391.5; regs in2reg 1,058.5, reg2reg 1,816.8 (the
crossing paths are in this group, each against its 2,500 or 10,000 ps
bound), reg2out 1,389.6; spad_bank in2out 1,356.2, in2reg 1,436.9,
reg2out 1,466.1, reg2reg 1,546.8; vec_red in2reg 975.7, reg2reg 913.3,
reg2out 2,137.2. With its SELECT and ATTN issue logic the command
processor stays under the 40,000 cells of the layout rule in this
synthesis (the flow's own synthesis counts differently).

The whole vector unit (``make syn-block-vector``, its parameters now
``MAX_HEADS`` 4 and ``MAX_TOKENS`` 256 as in the smallcell, against the
macrocell's 16 and 4,096 of every earlier figure of this block, which
are therefore not kept) was first run flattened: it was stopped after 56
minutes, 27 of them in ``abc``, without a result. Run again with the
hierarchy kept (``FLATTEN=0 make syn-block-vector``, 10.5 minutes, 2.0 GB;
logic is not optimized across module ports, so the figure is somewhat
pessimistic): 532,050 cells, of them 63,155 flops and 186 clock-gate
latches, 2 macros, 71,200 um2;
worst slack -553.3 ps (VIOLATED, total negative slack -256.5 ns), in2reg:
from the ``abort_req`` input (40% input delay, 103 loads unbuffered before
placement: 234 ps) through the attention walk's start and idle terms, an
operand reader's state (``u_att/u_rd/g_walk[1].u_src``), the order valid
into the store's ``ord_take``, back into the attention sequencer's take
and the row counter ``u_att/u_rows/r_reg``; in2out +122.5, reg2reg +241.4
(from the attention operation register ``op_reg`` into the same row
counter), reg2out +1,308.0, clock gating +885.2. Not fixed in the RTL;
the unit is also thirteen times the 40,000 cells of the layout rule.

Operand sequencer with FP8 inputs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make syn-block-opseq`` (smallcell parameters, flattened, 40% port
delays), one run each on the same machine: the design before FP8 37,716
cells, 5,950 um2, +88.0 ps (in2out, ``abort_req`` to ``csum_inj_taken``);
with the FP8 emitter 38,604 cells, 6,033 um2, -6.7 ps (VIOLATED, the same
in2out path through the tile information's INT4 upper-half test); with the
FP8 emitter and that test formed with the tile order entry 38,499 cells,
6,020 um2, +94.2 ps (the same in2out path; in2reg 583.2, reg2out 645.4,
reg2reg 446.8, clock gating 1,189.5). :doc:`units/opseq`, "Timing", has
the paths.

Vector lane with one FP32 multiplier and adder
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The lane's drain path (add, then multiply) and the VEC items (multiply,
then add) share one FP32 multiplier and one adder per lane, and the
function results of EXP, RECIP and RSQRT enter the clip directly (the
vector unit page, "Lane datapath, reduction tree and operation classes").
Both designs were run in the same series of runs (flattened, ``nice``,
``TMPDIR=/tmp``), the one before this change on an exported copy of its
commit:

===========================  =============================  ==========  ======  =====  ==========
Target                       Design                         Slack (ps)  Cells   Flops  Area (um2)
===========================  =============================  ==========  ======  =====  ==========
``make syn-block-vec_lane``  before (the VEC items' own     +820.5      23,633  1,630  2,974
                             multiplier and adder)
``make syn-block-vec_lane``  one multiplier and adder       +678.6      18,591  1,172  2,320
===========================  =============================  ==========  ======  =====  ==========

``FLATTEN=0 make syn-block-vector`` (the whole unit with the smallcell's
parameters, hierarchy kept, 40% port delay, its function table as two
macros), same series of runs: before, 532,684 cells, 71,300 um2, worst slack
-484.4 ps (VIOLATED, total negative slack -210.7 ns); after, 507,801
cells (24,883 fewer), 68,100 um2, worst slack -584.1 ps (VIOLATED, total
negative slack -269.4 ns). In both the worst path is the one of the
earlier run above, outside the lanes: in2reg from ``abort_req`` through
the attention walk, an operand reader, the store's ``ord_take`` and back
into the attention row counter ``u_att/u_rows/r_reg``; the 100 ps between
the two runs lie in ``nh_vec_store``, which this change does not touch
(its module was mapped to 14,175 and 14,193 cells). reg2reg +302.2 and
+213.8 (``u_att/op_reg`` into the same row counter), in2out +82.8 and
+81.8, reg2out +1,323.3 and +1,304.5, clock gating +887.0 and +871.8.
The runs took 66 and 27 minutes on the loaded machine.

The whole unit on this release's design (the shared lane multiplier and
adder, the direct function results, the overlapped row passes, the
pipelined reduction tree, the whole-word transposed store, ATT_IMP's DELTA
and STREAM and the one-head IMP_HEAD together; ``FLATTEN=0 make
syn-block-vector``, 21 minutes of Yosys wall time, 0.5 GB): 536,863 cells,
71,800 um2, worst slack -532.8 ps (VIOLATED, total negative slack
-387.1 ns), in2reg from ``abort_req`` through the attention walk into the
attention row counter ``u_att/u_rows/r_reg`` as above; in2out +174.4,
reg2out +1,304.5, reg2reg +198.3, clock gating +907.1. Of the cells, the
attention VEC operations with their own datapath are still the largest
part (``make syn-block-vec_att``: 169,623 cells, 22,500 um2, +541.8 ps on
this release's design). On the same design ``make syn-block-cmdproc`` (the
pair's main copy) gives 37,843 cells, 7,350 um2, +417.0 ps, and ``make
syn-block-regs`` (LS_INJ, eight fault ports) 19,379 cells, 2,700 um2,
+1,090.0 ps.

The attention VEC operations as control words through the lanes (their
own datapath ``nh_vec_att_dp`` and the row unit's own FP32 units removed;
:doc:`units/vector`, "Lane datapath, reduction tree and operation
classes"), one series of runs on the loaded machine, the design before the
change (commit 157a8ba) and after it:

===================================  ======  ===================  ==========
Target                               Design  Cells, area          Slack (ps)
===================================  ======  ===================  ==========
``FLATTEN=0 make syn-block-vector``  before  536,998, 71,800 um2  -518.6
``FLATTEN=0 make syn-block-vector``  after   443,666, 60,200 um2  -731.0
``make syn-block-vec_att``           before  169,613              +495.0
``make syn-block-vec_att``           after   107,516              +1,065.9
``make syn-block-vec_att_lane``      after   29,300               +1,017.4
===================================  ======  ===================  ==========

The whole unit is 93,332 cells (17.4%) smaller. Its worst path is the
in2reg path above (from ``abort_req`` at 40% of the period through the
attention walk into ``u_att/u_rows/r_reg``), 212 ps worse with the added
load on ``abort_req``; reg2reg fell from +198.3 to +31.4 ps (the
row-reduction unit's input select). The per-module statistics of the
before run (hierarchy kept, cells of each instance with its submodules)
put the attention datapath ``u_att/u_dp`` at 123,272 cells (thirteen FP32
multipliers and sixteen FP32 adders), the function evaluation unit at
85,306 (four lanes of 16,848, the 128-word working set 9,121), the four
lanes at 77,812, the multi-pass sequencer at 26,804 (its two operand FIFOs
in flops, 22,138), the stream engine's walks at 38,821 and the attention
operations' own readers at 27,220.

Worst slack per path group (ps), before: in2out 1,297.2, in2reg 820.5
(``clip_lo`` into the conversion's sticky bit), reg2out 1,424.0, reg2reg
950.8; after: in2out 1,341.0, in2reg 678.6 (``st_en[5]``, an input at
10% of the period, through the multiplier's operand select into its
partial products), reg2out 1,467.8, reg2reg 910.6. The lane is 5,042
cells and 654 um2 smaller: 20,168 cells for the smallcell's four lanes,
161,344 for the macrocell's 32.

Vector unit: abort boundary register and shared reads
------------------------------------------------------

The vector unit registers ``abort_req`` at its boundary (``abort_q``,
:doc:`units/vector`, "Abort, busy and quiesce"); the attention lanes
convert on the stream engine's conversion of B; the attention operations'
three operand readers are built without the row-group walk (``nh_vec_src``
parameter ``GROUPS`` 0); every operand reader keeps one poisoned word
address per lane instead of one per FIFO entry; the store forms the
incoming vector's beats once for all slots. Smallcell parameters,
flattened blocks, one series of runs on the loaded machine (before: this
release's design; the figures marked * are those of :doc:`units/vector`
and the known issues, measured on the same design in an earlier series):

===================================  ======  ========  ==========
Target                               Design  Cells     Slack (ps)
===================================  ======  ========  ==========
``make syn-block-vec_src``           before  7,143     +1,184.0
``make syn-block-vec_src``           after   6,659     +1,177.8
``make syn-block-vec_src`` GROUPS 0  after   4,740     +1,339.0
``nh_vec_store`` (as a block, 10%)   before  14,238    +1,504.4
``nh_vec_store`` (as a block, 10%)   after   13,072    +1,492.9
``make syn-block-vec_att_lane``      before  29,300*   +1,017.4*
``make syn-block-vec_att_lane``      after   26,058    +1,092.7
``make syn-block-vec_att``           before  107,516*  +1,065.9*
``make syn-block-vec_att``           after   98,126    +1,044.7
``make syn-block-vec_eng``           before  74,403*   not rerun
``make syn-block-vec_eng``           after   73,697    +667.8
``FLATTEN=0 make syn-block-vector``  before  441,354   -683.2
``FLATTEN=0 make syn-block-vector``  after   426,237   +148.2
===================================  ======  ========  ==========

The whole unit (hierarchy kept, 40% port delay) meets 2,500 ps after the
change: worst slack +148.2 ps (reg2reg, from the stream engine's
``k_lnorm`` register into an adder register of a reduction lane,
``u_seq/u_eng/u_red``, logic this change did not edit; +198.0 ps before),
in2reg +278.3 ps (from ``dr_data`` into a lane's register 1), in2out
+436.9 ps (``abort_req`` to ``vec_req_valid``, the one gate of the
request valid), reg2out +1,124.7 ps, gated clocks +1,189.5 ps; 58,100 um2
(59,900 before). Before, the worst path (-683.2 ps) ran from
``abort_req`` through the attention walk, an operand reader and the
store's take into the attention row counter. ``abort_req`` now drives only
the boundary gates (the request valid, the store's grants into the
readers' delay lines, the ``quiesced`` flop), so no in2reg path from it is
among the worst; the rest of the unit takes ``abort_q``.

``nh_vec_store`` has no block target: it was run as the ``vec_src`` block
with ``SYN_TOP_vec_src=nh_vec_store`` and its instance's parameters
(``SYN_PARAMS_vec_src``, from ``syn/unit_params.py``), 10% port delay.
The stream engine gains the select in front of its conversion of B (the
attention lanes' scores) and loses the readers' per-entry addresses; the
attention operations lose one conversion and the row-group walks of their
three readers. The function evaluation unit is unchanged (68,256 cells,
``make syn-block-vec_fnu``, not rerun). The three sub-units that the aim
of about 40,000 cells per sub-unit names stay above it: the attention
operations (98,126), the stream engine (73,697) and the function
evaluation unit (68,256).

The whole unit's hierarchical runs (``FLATTEN=0 make syn-block-vector``,
the ``.stat`` file of each run; cells of each instance with its
submodules) per sub-unit:

==============================================  =======  =======
Instance                                        Before   After
==============================================  =======  =======
``u_core`` drain path and pipeline              238,696  236,445
``u_core/u_pipe`` lane pipeline                 199,559  198,713
``u_core/u_pipe/u_fnu`` function evaluation     84,022   83,408
``u_core/u_pipe/g_lane`` four lanes             77,384   77,180
``u_core/u_pipe/u_mpass`` (its FIFOs: 25,000)   27,027   26,999
``u_core/u_out`` head sums, corner turn, store  28,570   27,280
``u_core`` parameter prefetch and issue         10,517   10,404
``u_seq`` VECTOR side                           202,115  189,234
``u_seq/u_att`` attention operations            113,373  101,644
``u_seq/u_att/u_lane`` lane interface           30,856   25,911
``u_seq/u_att/u_adm`` admission and readers     30,423   23,688
``u_seq/u_att/u_ctl`` control and row scalars   27,355   27,286
``u_seq/u_att/u_out`` item select, tokens       24,739   24,759
``u_seq/u_eng`` stream engine                   84,032   82,857
``u_seq/u_eng/u_walk`` walks and conversions    37,369   37,344
``u_seq/u_eng/u_red`` reduction unit            31,844   30,799
==============================================  =======  =======

Figures of instances this change did not edit (the function evaluation
unit, the reduction unit) differ between the runs by a few hundred cells.
Of the reduction, most is in the attention operations (-11,729: the
conversion, the readers' row groups and per-entry addresses); what keeps
the sub-units above the aim is mostly arithmetic and storage the
specification fixes (the function evaluation unit's per-lane 128-word
selects and FP32 units, the lanes' integer and FP32 paths, the attention
operations' own readers beside the stream engine's, the multi-pass
sequencer's operand FIFOs).

Layout of the register unit (``make pnr-regs``, on the design of commit
01c5e6f with the port constraints below; the fault manager with seven fault
ports is inside it): the flow's synthesis gives 18,411 cells and 2,592 um2;
the core is at 20% utilization (``NH_CORE_UTIL_regs``). Result: ``regs
signoff: result PASS`` (``syn/orfs/signoff.tcl`` on the routed, extracted
database):

* WC: setup +716.7 ps, hold +27.3 ps; BC: setup +1,098.0 ps, hold +10.5 ps;
* 19,187 signal nets, none unrouted, no detailed-route violation (the
  detailed router's eighth iteration ended with 0 from 4,703 after its
  first);
* of the 533 inputs, ten have no checked path: the two low address bits
  and the three protection bits of each AXI4-Lite address channel, which
  the slave ignores;
* 257 hold buffers after clock tree synthesis (231 endpoints), and the
  flow's 523 input and 399 output buffers;
* wall time 3 hours 18 minutes on the shared, heavily loaded machine
  (detailed routing 2 hours 31 minutes), detailed routing's peak memory
  9.4 GB.

The port delays are taken from the clock arrival at a reference leaf of the
unit's own tree (``nh_npu.sdc``, ``-reference_pin``): the neighbouring unit's
flop is a leaf of the same balanced tree at the top level, so its edge
comes with the same insertion delay as the unit's own leaves. The earlier
attempts of this layout took the port delays from the ideal clock edge, so
that after clock tree synthesis each input had to be held past the unit's
whole insertion delay: about 5,000 to 5,700 hold buffers (1,174 to 1,441
endpoints, worst -149 ps before repair) crowded the input edge, and global
routing ended with congestion at 40% and at 20% utilization in all three
attempts.

Layout of the accumulator (``make pnr-accum``, the same flow and
constraints, 40% utilization; the unit is unchanged since the register
unit's run): the flow's synthesis gives 12,592 cells and 1,684 um2.
Result: ``accum signoff: result PASS``: WC setup +804.6 ps, hold +22.0 ps;
BC setup +1,134.4 ps, hold +7.8 ps; 12,734 signal nets, none unrouted, no
detailed-route violation; every one of the 264 inputs has a checked path;
no hold violation after clock tree synthesis (no hold buffer); 51 minutes
of wall time, detailed routing's peak memory 6.1 GB.

Layout of the lockstep comparator (``make pnr-cp_lscmp``, the same flow and
constraints, 40% utilization, on this release's design): the flow's
synthesis gives 9,111 cells and 1,536 um2. Result: ``cp_lscmp signoff:
result PASS``: WC setup +810.4 ps, hold +15.0 ps; BC setup +1,165.8 ps,
hold +0.8 ps; 13,103 signal nets, none unrouted, no detailed-route
violation; every one of the 2,105 inputs has a checked path; no hold
violation after clock tree synthesis; 39 minutes of wall time, detailed
routing's peak memory 5.8 GB.

The register unit's netlist timed with the top-level constraints
(``syn/nh_npu.sdc``, OpenSTA, slow-corner libraries, ideal clocks): ``report_checks
-from [get_ports rst_reg]`` reports a setup path (+5,814.6 ps, into the
AXI4-Lite slave's ``busy_reg``) and a hold path (+38.3 ps) in the
``clk_reg`` group, where the constraints before gave "No paths found";
the held request word (``u_bridge.u_cdc.s_data_reg`` into the request
registers on ``clk``) is checked against its 2,500 ps bound (+2,354.0
ps), the response word (``d_ack_data_reg`` into ``axil_rsp_rdata`` on
``clk_reg``) against 10,000 ps (+9,853.9 ps), and both toggles into their
synchronizers likewise (+2,351.5 and +9,851.8 ps). Of the 533 inputs, ten
have no checked path: the two low address bits and the three protection
bits of each AXI4-Lite address channel, which the slave ignores.

``make synth`` (macrocell) on the design of commit 157a8ba (this release
before its FP8 inputs, probability-mass select, attention sequencer split
and the attention VEC operations on the lanes): Yosys finished in about
two hours on the loaded machine; the target's timing step first stopped
on the constraints' reference-leaf search, which did not descend into a
netlist with hierarchy (fixed in ``syn/nh_npu.sdc``), and was then run by
the target's commands on the same netlist (OpenSTA, 18.7 GB). Result:
5,797,652 cells, of them 547,943 flops and 6,986 clock-gate latches, 168
SRAM macros (64 ``fakeram7_2048x39``, 104 ``fakeregfile_128x64``),
990,000 um2. Setup VIOLATED: ``clk`` -878.5 ps (total negative slack
-9,576 ns), from the accumulator's drain bank register
``u_accum/arr_dr_bank[0]``, one flop with 2,097 loads (2,350 ps on that
net before placement buffers it), through the array's drain select
``dr_data`` into the accumulator's ``vin_data_reg``; gated-clock checks
-34.0 ps (the clock-gate enables of the accumulator banks in the MAC
array, borrowing the half period into their latch); ``clk_reg``
+5,796.5 ps; the crossing paths +2,351.3 ps. The RTL of that design held
one copy of the bank select per column (``shift_bank_reg``, ``ARRAY_COLS``
flops of one value), which Yosys merged into one flop with every load; a
layout would buffer the net, this synthesis does not (fixed since, below).

Drain select of the macrocell array, fixed in the RTL: the drain control
now registers its per-column copies of the drain shift and bank select as
flops of their own (``nh_dup_reg``, a ``keep`` attribute on each copy's
register, so synthesis does not merge equal copies), and each copy drives
one column of the array: the bank clock-gate enables of that column's 32
PEs and, for the bank select, that column's four 32-bit words of the
drained-vector select (:doc:`units/accum`, :doc:`units/array`). The cycle
behaviour is unchanged. The block ``array_macro`` (``nh_array_accum``: the
array and the drain control connected as ``nh_npu_top`` connects them,
macrocell parameters ``ARRAY_ROWS=32 ARRAY_COLS=16 VEC_LANES=32``,
hierarchy kept as ``make synth`` keeps it, 10% port delay) times the path
from the drain control through the array back into the drain control::

   make syn-block-array_macro SYN_PATHS=10

=======  =========  ===========  ===========  ===========  ==============
Design   Cells      reg2reg      gated clock  in2reg       TNS
=======  =========  ===========  ===========  ===========  ==============
before   1,948,027  -893.7 ps    -34.0 ps     0.0 ps       -6,833,101.5 ps
after    1,948,094  +723.1 ps    +699.0 ps    0.0 ps       0.0 ps
=======  =========  ===========  ===========  ===========  ==============

Before: the design of this release before the change (the same run
reproduces the whole macrocell's failing paths): from
``u_accum/arr_dr_bank[0]``, one flop with 2,097 loads (2,350.1 ps on its
net), through the array's drain select into an entry of the drain
control's output FIFO (the whole macrocell's report ends the same path in
``vin_data_reg``, -878.5 ps there); the gated-clock check -34.0 ps at the
bank registers' clock gates. After: every reported reg2reg path is the PE
pair's second BF16 clock stage (from the FP32 adder's stage register into
a bank register, +723.1 ps); the gated-clock checks keep 699.0 ps; the
in2reg 0.0 ps is a latch borrow (584.9 ps) of a bank clock-gate enable
from the injection column input ``inj_col`` through the array's
per-column injection decode (224 loads per decoded column before
placement, in2reg at 10% of the period here; in the configurations
``inj_col`` is a held register of the operand sequencer), reg2out
+1,853.9 ps. reg2out and in2reg are the same before and after. The worst
path into the checksum input register ``vin_data_reg`` after the change is
+1,477.9 ps, from a lane's FP32 adder (``report_checks -to`` that register
on the same netlist), so the drain select's path into it has at least
that slack. From the copies (``report_checks -from`` their flops on the same
netlist): a bank-select copy drives 132 loads (244.2 ps on its net) and
its worst path is a bank register's clock-gate enable, at the latch at
371.0 ps, +879.0 ps before the latch opens (no time borrowed); a shift
copy drives 97 loads (182.4 ps), its worst enable at 307.8 ps, +942.2 ps.
Before, the enables from the merged bank flop borrowed the whole half
period. Before,
the merge had left three flops for the 32 copies (one bank select for the
whole array, one shift for each half of the columns); the 16 bank-select
and 16 shift flops after are 29 more (67 cells in all). Yosys took 17
minutes (before) and 24 minutes (after) with the hierarchy kept (the pair
mapped once), OpenSTA about 10 minutes with ``SYN_PATHS=10``; a separate
OpenSTA run on the after netlist with wider reports peaked at 6.7 GB, on
the shared machine. The whole macrocell (``make synth``) was not
synthesized with the change.

Whole configurations on the design of commit 14b241d (the function
evaluation unit's area change, the attention VEC operations, the VECTOR
window's first-item bound, the K buffer row stride and the split DMA and
importance-table modules came after it, so they are not in these
netlists), run on clean copies of that commit with the targets' commands:

* ``make synth`` (macrocell): finished, 98 minutes of Yosys wall time on
  the shared machine. 4,203,632 cells, of them 400,803 flops and 5,946
  clock-gate latches, and 168 SRAM macros (64 ``fakeram7_2048x39``, 104
  ``fakeregfile_128x64``); 792,156 um2, of which 146,093 um2 sequential.
  Setup met on both clocks: ``clk`` +179.9 ps on flop endpoints (from the
  command processor's ``abort_req`` register into the fill counter of the
  operand sequencer's A-side group FIFO, ``u_fetch_a/u_grp_fifo``), the
  summary's ``clk 0.0`` being the latch borrow of late clock-gate enables
  (the DMA W builder's tag FIFO, from ``abort_req``), clock gating checks
  +404.3 ps, ``clk_reg`` +5,753.0 ps. The flop-endpoint figure comes from
  OpenSTA on the same netlist, libraries and constraints with
  ``report_checks -path_delay max -to [all_registers -edge_triggered
  -data_pins]``. So the -181.7 ps path of the earlier run (below) is fixed
  in the RTL, as is every earlier failing path.
* ``make synth SYNTH_TOP=nh_npu_smallcell``: 688,156 cells, 102,300 flops,
  434 clock-gate latches, 30 SRAM macros, 107,000 um2 (24 minutes). Setup
  met: ``clk`` +500.3 ps on flop endpoints (measured as above; from
  ``abort_req`` into the same FIFO's counter, then +507.1 ps into the
  row-reduction unit's lane adder), the summary's 0.0 ps the same latch
  borrow, clock gating checks 774.5 ps, ``clk_reg`` 5,753.0 ps. This
  netlist passed ``make gls-reset`` and ``make gls-test GLS_INIT=x``
  (:doc:`gls`).

Block figures of the later units are in their sections below and in the
units' pages; the attention VEC operations (``make syn-block-vec_att``,
smallcell lanes): 165,658 cells, 22,000 um2, +445.5 ps with ATT_IMP's
DELTA and STREAM (157,331 cells, 21,000 um2, +458.2 ps before them; the
vector unit page, "Attention VEC operations"); neither
configuration was synthesized with them. The unit blocks measured with the
parameters of their smallcell instances are under "Unit blocks with the
smallcell's parameters" below.

Row operations overlapped, pipelined reduction tree, transposed VEC store
of whole words: the blocks these change, with the smallcell's parameters
(10% port delay, flattened, ``TMPDIR=/tmp``), run on the design before
these changes and on this one, each on a loaded machine:

=========  ===================================  ===================================  ============================
Block      Before (cells, um2, worst slack)     After (cells, um2, worst slack)      Make target
=========  ===================================  ===================================  ============================
vec_red    23,929, 2,930, +913.3 ps (reg2reg)   28,253, 3,550, +813.4 ps (in2reg)    ``make syn-block-vec_red``
vec_src    5,088, 716, +1,405.0 ps (in2out)     7,143, 967, +1,184.0 ps (in2out)     ``make syn-block-vec_src``
vec_eng    63,317, 8,170, +671.5 ps (in2reg)    74,403, 9,570, +704.2 ps (in2reg)    ``make syn-block-vec_eng``
=========  ===================================  ===================================  ============================

The reduction unit grows by its tree adder (one for four lanes), the
comparator tree and the maximum's delay to the sum's latency, and the
second set's operand selects (its worst path: ``in_set`` through the
selects into a lane adder's alignment); the operand reader by the row-group
walk's counters; the stream engine (which holds three readers and the
reduction unit) by these, the row-pass controller's second set of scalars
and the group fields of the items. The whole vector unit with the hierarchy
kept (``FLATTEN=0 make syn-block-vector``, smallcell parameters, 40% port
delay), on the same two designs: before 532,684 cells, 71,300 um2, worst
slack -484.4 ps (VIOLATED, in2reg from ``abort_req``; reg2reg +302.2 ps,
TNS -210.7 ns); after 549,845 cells, 73,400 um2, -632.1 ps (VIOLATED,
in2reg from ``abort_req`` into a lane of the attention reader's
``nh_vec_src``; reg2reg +77.6 ps, from the attention operations' opcode
register through that reader's request and the store's take back into
its row counter; TNS -459.2 ns). Both worst paths run through the
attention reader's copy of ``nh_vec_src``, whose row-group inputs are tied
to zero: with the hierarchy kept those constants are not propagated into
it, so its row-group walk stays in the netlist; the flat syntheses of the
configurations would remove it, and were not run. In the smallcell
``VEC_LANES`` equals ``ARRAY_COLS``, so the corner-turn buffer keeps its
size; in the macrocell it doubles to 32 column words (1,024 more flops).
The 32-lane reduction unit was not synthesized again.

Earlier runs of this release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Design with the VEC stream engine, the function evaluation and row-reduction
units, the attention sequencer (not enabled), the DMA's shared keep-list
reader and window, the operand sequencer's mode word and the reworked MAC
array (commit 76ab907; the later operand sequencer fields A_GKMAJOR,
B_GSTRIDE, GROUP_SKIP and the attention tile information are not in it),
run on a clean copy of that commit:

* ``make synth`` (macrocell): 4,052,669 cells, 136 SRAM macros, 762,000
  um2 (Yosys 35 minutes of wall time). Worst setup slack: ``clk`` -181.7
  ps (VIOLATED, total negative slack -101.8 ns), ``clk_reg`` 5,753.0 ps,
  clock gating checks 389.7 ps. The worst paths start at the VEC engine's
  row-first flag (``rfirst_reg`` of ``nh_vec_eng``) and run through the
  row-reduction unit's partial-sum index and bypass select (``acc_k``,
  ``acc_byp``: one AND gate driving 192 loads, unbuffered before placement,
  1,373 ps of slew) into the first stage of a lane adder (``s1_small_al``
  of ``nh_vec_fpadd``). Not fixed in the RTL: forming the bypass select in
  each lane, or registering the row-first flag one cycle earlier, removes
  the fanout. The drain-to-checksum path of the run below (-1,662.5 ps) is
  gone: the drained vector is registered before the checksum tree.
* ``make synth SYNTH_TOP=nh_npu_smallcell`` (same commit): 633,629 cells,
  30 SRAM macros (four scratchpad banks of six ``fakeram7_256x32`` each, the
  importance table and the function table on two ``fakeregfile_128x64``
  each, the two selector FIFOs on one each: the architecture's eight RAMs,
  tiled by the wrapper; the function table is now read, so synthesis keeps
  it), 98,900 um2 (11 minutes of wall time). Setup met on both clocks: the
  summary's ``clk`` 0.0 ps is the latch borrow of late clock-gate enables
  (clock gating checks 768.8 ps), ``clk_reg`` 5,753.0 ps; the flop-endpoint
  slack was not extracted on this run. The per-module table below is of the
  earlier design.

Final design of the previous figures (commit 82ad4e9: the SELECT engine, the keep-list readers of
the DMA and the operand sequencer, the BF16 datapath, the floating-point
lanes and the function-table load engine, the per-column drain bank select
and the per-pair-column injection gating), run on a clean copy of that
commit with the targets' commands:

* ``make synth SYNTH_TOP=nh_npu_smallcell``: 460,467 cells, 28 SRAM macros,
  74,100 um2 (16 minutes of wall time on the shared machine). Setup met:
  ``clk`` 685.1 ps on flop endpoints (from the command processor's
  ``abort_req`` register into the semaphore decrement register
  ``dec_sem_reg``; reported with ``report_checks -to [all_registers
  -edge_triggered -data_pins]`` on the same netlist), ``clk_reg``
  5,753.0 ps, clock gating checks 1,002.2 ps; the summary's ``clk 0.0`` is
  the latch borrow of late clock-gate enables described below.
* ``make synth`` (macrocell): 3,467,770 cells, 134 SRAM macros (64
  ``fakeram7_2048x39``, 70 ``fakeregfile_128x64``), 666,000 um2 (Yosys 40
  minutes of wall time). Worst setup slack: ``clk`` -1,662.5 ps
  (VIOLATED, total negative slack -103,533 ns), ``clk_reg`` 5,753.0 ps,
  clock gating checks 513.7 ps. The worst paths start at a drain shift
  register copy (``arr_dr_shift[0]`` of ``nh_accum``, one per column,
  fanning out to that column's accumulators) and run through the drained
  accumulator data into the first adder stages of the checksum tree
  (``u_vsum``, ``nh_csum_tree``) in one cycle. Not fixed in this release.
  This figure was taken with the corrected reset exception of
  ``syn/preplace.sdc`` (below); the target's own first OpenSTA run, with the
  exception as it was, reported -2,081.6 ps on the reset synchronizer's
  unbuffered net (2,210 loads) into the operand sequencer's group FIFO.

``syn/preplace.sdc`` named the reset synchronizer flops one level too high
for a hierarchical netlist (they sit in the ``u_sync`` cell of
``nh_reset_sync``): the exception matched the synchronizer instances, not
their flops, so reset paths were timed before placement against the
constraint file's intent. The pattern now names the flops; the smallcell
figure above is unchanged by it (its worst path is not a reset path).

The design of commit d18d95d (before the last two changes; its drain bank
select was already one register per column) synthesized as a macrocell to
3,468,569 cells and 666,295 um2 (64 ``fakeram7_2048x39`` and 70
``fakeregfile_128x64`` macros; Yosys 40 minutes of wall time; the first
OpenSTA run was stopped by the out-of-memory killer while simulation builds
filled the machine, the second took 4 minutes). Worst setup slack: ``clk``
-3,078.1 ps (VIOLATED), every reported path from the operand sequencer's
held injection target register ``inj_tgt`` (and mask) through the
injection XOR and the INT8 adder into the accumulators: that net reached
all 512 PEs unbuffered. The drain bank select of the earlier run
(-2,204.4 ps) no longer appears. Commit 82ad4e9 gates the target and mask
once per pair column in the array.

ASAP7 slow corner (RVT, SS), 2,500 ps core clock, before placement (ideal
clocks, no wire load); cells count every standard cell and macro, area
includes the macros. "Before" is the design of commit ce2d5b8 (the queue
of whole descriptors, per-engine issue registers, no AXI register slices),
"after" this release.

``make syn-block-dma`` (the DMA alone, smallcell parameters, flattened):
99,550 cells and 14,100 um2 before (commit 54a116e), 80,939 cells and
12,600 um2 after: the read staging buffer and three FIFOs of the read
staging and W-builder paths became clock-gated register files
(:doc:`units/dma`, "Buffer sizes and RAMs per configuration"); the rest of
the DMA is unchanged. Slack: reg2reg 696.7 ps, reg2out 1,372.2 ps, clock
gating checks 1,025.3 ps; the summary's in2reg 0.0 ps is a latch path: the
staging buffer's word clock enable, from the ``abort_req`` input (40%
input delay) through the R path's write decision, reaches the gate latch
192.6 ps after it opens and borrows that time from the gating check.

DMA area, second attempt (commit 4be3ffa against the release design of
commit cf2e281). Per-module cells from ``FLATTEN=0 make syn-block-dma
SYN_BUILD=<folder>``: the block target with the hierarchy kept, so that the
cell report (``<folder>/dma/nh_dma.v.stat``) has one section per module;
each row is the cells of one instance including its submodules, times the
instance count:

==========================  ======  ==========  ==========
Module                       Inst.      Before       After
==========================  ======  ==========  ==========
``nh_dma`` (whole)               1     123,210      76,135
``nh_dma_chan``                  4      72,488      33,240
\ ``nh_dma_walk``                4      19,716      18,948
\ ``nh_dma_err``                 4       4,564       6,296
\ keep-list reader               4      34,176          --
\ command queue                  4      10,328   (in chan)
``nh_dma_klist`` (shared)        1          --       5,629
``nh_dma_rd``                    1      15,104      14,693
\ staging buffer                 1       8,041       7,677
``nh_dma_wr``                    1      17,277       8,541
\ W buffer                       1      12,550       4,704
``nh_dma_lanes``                 1       8,451       3,656
``nh_dma_wbld``                  1       4,560       4,590
``nh_dma_tmr``                   2       2,370       2,368
``nh_dma_issue``                 1       1,439       1,451
``nh_dma_fill``                  1         871         871
==========================  ======  ==========  ==========

What changed (:doc:`units/dma`): one keep-list reader shared by the four
channels instead of one per channel (a channel takes it for one keep-list
descriptor; others wait), and its row addresses from a shift-and-add stride
accumulator over the index gaps instead of two 16 x 16 multipliers and a
three-stage pipeline (the reader alone: 8,544 cells per channel before,
5,629 once); the W buffer, the lane issuer's data and tail FIFOs, the
filled-burst queue and the reader's FIFOs as clock-gated register files
(``nh_rf_1r1w``, ``nh_fifo_rf``); the two-entry command queue of a channel
as a one-entry holding register (the channel's own logic, register included,
is 1,999 cells against 926 plus the queue's 2,582 before); the error merge's
keep-list failure in a candidate register of its own (a timing fix: the run
before it, at 74,387 cells, failed in2reg by 127 ps from ``abort_req``
through the builder's ready, the AR/builder arbitration, the burst handshake
and the keep-list failure's sequence number into the first compare stage; it
costs about 430 cells per channel). The ``make syn-block-dma`` target itself
(flattened, so ``abc`` optimizes across the module ports) on the same
commit: 69,773 cells and 12,000 um2 (80,939 and 12,600 um2 before the
keep-list readers, 135,454 and 18,900 um2 with them and before the
staging-buffer rework), timing met: reg2out 1,372.2 ps, clock gating checks
995.0 ps, reg2reg 484.0 ps (from the realigner's pointer ``ab_ptr_reg`` to
the clock-gate enable latch of a lane data FIFO entry); the summary's in2reg
0.0 ps is the latch borrow of the staging buffer's word clock enables
described above. On flop endpoints (``report_checks -to [all_registers
-edge_triggered -data_pins]`` on the same netlist) in2reg is 453.6 ps (the
``axi_timeout`` input to the read timer's expiry flag ``rd_exp_valid``) and
reg2reg 1,076.8 ps (a walk's burst page register).

The DMA stays above the 40,000 cells of the layout rule: the best figure is
76,135 cells (hierarchy kept). The shared part alone (staging buffer and W
buffer, which the smallcell must build from flops because its eight RAMs
are taken, the R path, the builder, the lanes, the timers and the shared
reader) is about 43,000 cells, and each channel keeps its own 3-D walk
(about 4,700 cells: next-row and next-plane address registers and adders,
the burst split, the pad walk, the output registers), error merge and
descriptor registers (about 8,300 cells per channel). Below 40,000 would
need the walks shared behind the issue arbitration (one walk engine with
per-channel state, one burst per cycle for all channels) and smaller
staging and W buffers (fewer bursts in flight in the smallcell); neither
was attempted.

``make synth SYNTH_TOP=nh_npu_smallcell`` (hierarchy kept, instance
caching; 23 minutes on the shared, heavily loaded machine, 6 minutes of
CPU): 289,364 cells before 343,762, of them 52,373 flops, 125 clock-gate
latches and 24 ``fakeram7_256x32`` macros (the four scratchpad banks, six
each); 51,200 um2 before 56,000. Worst setup slack: ``clk`` 681.9 ps on
flop endpoints (from the scheduler's ``done_reg`` through the pick into
the semaphore decrement register ``dec_sem_reg``; before: 752.8 ps, from
the input ``m_axi_arready``, a path the AXI register slice has removed),
``clk_reg`` 5,753.0 ps (before 5,774.5 ps); clock gating checks 1,026.5 ps;
total negative slack 0. The target's summary line reads ``clk 0.0``: the
enables of some clock gates (the W builder's tag FIFO, from ``abort_req``)
arrive after the gate latch opens at the falling edge, and OpenSTA reports
a path into a transparent latch against its opening edge, borrowing the
rest (192 ps here) from the following gating check, which keeps 1,026.5 ps.
The flop endpoints were reported separately from the same netlist with
``report_checks -to [all_registers -edge_triggered -data_pins]``.

The netlist is of commit 867a2dd; the AR stall counter pulse moved into
the AXI4 slice after it (one flop and one gate more), not synthesized.

Per module (cells of all instances of each unit and submodule; "Inst." is
the instance count; the report of the run is
``build/syn/nh_npu_smallcell/nh_npu_smallcell.v.stat``, summed here over
the hierarchy). Before: commit ce2d5b8 with one module per instance;
after: this release:

======================  ======================  ======  ==========  ==========
Unit                    Submodule                Inst.      Before       After
======================  ======================  ======  ==========  ==========
``nh_npu_smallcell``                                 1     343,762     289,364
``nh_accum``                                         1       4,824       4,840
\                       ``nh_csum_tree``             1       1,046       1,046
\                       ``nh_fifo_flop``             1       2,749       2,765
``nh_cmdproc``                                       1      78,423      39,185
\                       ``nh_cp_fetch``              1       3,866       2,795
\                       ``nh_cp_flt``                1       1,329       1,329
\                       ``nh_cp_issue``              1      10,109       3,104
\                       ``nh_cp_job``                1       1,577       1,577
\                       ``nh_cp_queue``              1      47,240      17,563
\                       ``nh_cp_sched``              1      13,477      11,992
``nh_dma``                                           1     102,384      84,418
\                       ``nh_arb_rr``                1          35          35
\                       ``nh_dma_chan``              4      34,184      34,184
\                       ``nh_dma_fill``              1         875         875
\                       ``nh_dma_issue``             1       1,427       1,427
\                       ``nh_dma_lanes``             1       8,395       8,398
\                       ``nh_dma_rd``                1      29,294      14,709
\                       ``nh_dma_tmr``               2       2,370       2,370
\                       ``nh_dma_wbld``              1       8,182       4,603
\                       ``nh_dma_wr``                1      17,064      17,259
``nh_mac_array``                                     1      26,718      26,718
\                       ``nh_pe_pair``               8      26,704      26,704
``nh_opseq``                                         1      40,418      40,476
\                       ``nh_opseq_cmd``             1       2,824       2,826
\                       ``nh_opseq_kloop``           1       1,745       1,773
\                       ``nh_opseq_operands``        1      30,522      30,550
\                       ``nh_opseq_ti``              1       2,807       2,807
\                       ``nh_opseq_tile``            1       2,512       2,512
``nh_regs``                                          1      18,441      18,452
\                       ``nh_axil_slave``            1         397         397
\                       ``nh_fault_mgr``             1      12,002      12,020
\                       ``nh_reg_bridge``            1         568         568
\                       ``nh_regfile``               1       5,471       5,464
``nh_reset_sync``                                    2          14          14
\                       ``nh_sync2``                 2          10          10
``nh_spad``                                          1      23,174      23,111
\                       ``nh_spad_arb``              1       2,064       2,065
\                       ``nh_spad_bank``             4      16,360      16,336
\                       ``nh_spad_evt``              1       1,647       1,607
\                       ``nh_spad_init``             1          52          52
\                       ``nh_spad_inj``              1         427         427
\                       ``nh_spad_rsp``              1       2,403       2,403
\                       ``nh_spad_scrub``            1         213         213
``nh_vector``                                        1      49,361      49,395
\                       ``nh_vec_cmd``               1         706         706
\                       ``nh_vec_lane``              4      34,484      34,484
\                       ``nh_vec_param``             1       3,900       3,934
\                       ``nh_vec_store``             1       8,907       8,907
``nh_axi4_slice``                                    1          --       1,967
\                       ``nh_skid_buf``              5          --       1,967
``nh_axil_slice``                                    1          --         783
\                       ``nh_skid_buf``              5          --         783
======================  ======================  ======  ==========  ==========

The ``nh_opseq`` rows are of that run's netlist (commit 867a2dd), before
the later operand sequencer features and its area changes; its current
figures are under "Operand sequencer area, second attempt" below.

``make synth`` (the macrocell ``nh_npu_macrocell``, hierarchy kept,
instance caching), on the design of commit 0bdf024 (this release's command
processor, AXI register slices and synthesis script; the W-builder and
drain FIFOs of the DMA became ``nh_fifo_rf`` after it and are
``nh_fifo_flop`` in this netlist, and the command processor's offer
register still had a clock gate): Yosys finished in 48 minutes of wall
time on the shared, heavily loaded machine (260 s of its own CPU time,
447 s spent in ``abc``; 0.93 GB peak), OpenSTA in under 2 minutes (about 5
GB; a first attempt was stopped by the out-of-memory killer while other
jobs filled the machine, and the second was run by hand with the target's
command and files). Result: 1,665,502 cells, of them 163,384 flops, 35
clock-gate latches and 82 SRAM macros (64 ``fakeram7_2048x39``, 18
``fakeregfile_128x64``), 435,402 um2. Worst setup slack: ``clk``
-2,204.4 ps (VIOLATED; total negative slack -62,637 ns), ``clk_reg``
5,753.0 ps, clock gating checks 1,189.5 ps. The target therefore fails.

Every violating path starts at one flop: ``shift_bank_reg`` of
``nh_accum`` (its output ``arr_dr_bank``, the drain bank select), which
drives 3,585 pins in the 512
PE accumulators of the array. With the hierarchy kept, ``abc`` buffers
nets only inside a module, so the net is one unbuffered driver: 2,872 ps
of slew-limited delay on the flop output alone before the accumulators'
drain multiplexers and the checksum tree (``nh_csum_tree``,
``u_vsum``), arriving at 4,697 ps. Placement's buffering would shorten
it, but a select that fans out across the array should be distributed
through a register tree (one register per row or column group), as the
architecture's rule on array-wide signals asks; that belongs to the
accumulator and array (not changed here). With that one net taken out for
analysis only (``set_false_path -from`` the flop, in a separate OpenSTA
run on the same netlist), the worst flop path of ``clk`` is +217.3 ps:
from the command processor's ``abort_req`` register into the W builder's
current-burst registers (``cb_dst_reg``) of the DMA.

Function evaluation unit area
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The function evaluation unit's registers with enables (working-set words,
decode, select and evaluation stages, row-path delay line) as ``nh_cg_reg``
cells, one 128-word select per lane instead of a 64-word select per slot
with both words registered, and the PASS argument in ``c0``'s place beside
the multiplier (:doc:`units/vector`, "Function evaluation unit"). Blocks
run with the targets' commands (``make syn-block-vec_fnu``, ``make
syn-block-vec_fnu_lane``, ``make syn-block-vec_ftws``; ``FLOW_HOME`` set,
``TMPDIR=/tmp``), 10% port delay, flattened; "before" is the same targets
on the design without these changes (commit 14b241d):

============  ==========================  ===========  =======  ===========
Block         Design                      Slack (ps)   Cells    Area (um2)
============  ==========================  ===========  =======  ===========
vec_fnu       before, 4 lanes             863.3        92,819   12,900
vec_fnu       after, 4 lanes              569.1        68,256   10,600
vec_fnu_lane  before                      1,016.1      14,385   1,830
vec_fnu_lane  after                       984.2        13,123   1,670
vec_ftws      before                      1,778.7      28,150   4,700
vec_ftws      after                       899.0        8,874    3,070
============  ==========================  ===========  =======  ===========

Worst slack per path group after (ps): ``vec_fnu`` in2reg 569.1, reg2reg
793.5, reg2out 1,828.8, clock gating 1,189.5; ``vec_fnu_lane`` in2reg
984.2, reg2reg 1,232.7, reg2out 2,142.6, clock gating 1,189.5;
``vec_ftws`` in2reg 932.0, reg2reg 899.0, reg2out 1,923.8, clock gating
1,189.5. The reg2reg paths of ``vec_fnu`` and ``vec_ftws`` end at clock-gate
latches, timed against the latch's opening at half the period. The
``vec_fnu`` netlist holds 153 clock-gate latches (``DLLx1``) with their AND
gates and 10,811 of its 12,600 flops on the gated clocks; the 1,789 others
are control flops and the registers of ``nh_vec_fpmul`` and
``nh_vec_fpadd``, which keep their enables. In this flattened netlist
``abc`` buffers ``clk`` where it enters the gates' AND cells but not at
their latches; a zero-delay gate-level simulation of it therefore shows
gated-clock pulses at the falling edge (:doc:`units/vector`, "Function
evaluation unit"). The other flattened blocks with clock gates were not
examined for it.

The 32-lane unit of the macrocell (``make syn-block-vec_fnu
SYN_PARAMS_vec_fnu=LANES=32 FLATTEN=0``) was not synthesized on this
design; the earlier design's figure is in :doc:`units/vector`.

After the function unit's abort input (the lane path and the row path
both clearing on an abort, as built then; the row path's clearing was taken
out again before the commit that lands, see :doc:`units/vector`, "Function
evaluation unit") and the split of ``nh_vector`` and ``nh_vec_eng``, same
flow and target: ``make syn-block-vec_fnu`` (4 lanes, 10%
port delay): 68,783 cells, 10,700 um2, worst slack 673.1 ps (in2reg: from
``abort_req`` to the enable latch of an evaluation register's clock gate;
in2out 1,732.2, reg2out 1,753.6, reg2reg 716.8, clock gating 1,189.5),
against 68,256 cells and 569.1 ps in the table above. The unit's structure
and area are unchanged in this release; the vector page states the
structure it should take.
``make syn-block-vec_eng`` on the same design (split into
``nh_vec_eng``, ``nh_vec_eng_walk`` and ``nh_vec_eng_item``; the reduction
unit's input selects by ``pr_sel``): 63,580 cells, 8,190 um2, worst slack
717.7 ps (in2reg: from ``pr_sel`` into the first stage of a row-reduction
lane adder; in2out 1,072.1, reg2out 1,005.5, reg2reg 794.3), against 62,835
cells and 728.8 ps before.

Vector unit datapath: attention operations and row reductions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target structure of the vector unit's arithmetic (one FP32 multiplier
and one adder per lane for every operation, one reduction tree) is in
:doc:`units/vector`, "Lane datapath, reduction tree and operation
classes", with what is built. Blocks run with the targets' commands
(``FLOW_HOME`` set, ``TMPDIR=/tmp``, ``SYN_BUILD`` a build folder of
one's own); "before" is the figure of the design before these changes as
the pages record it:

============  ============================  ===========  =======  ===========
Block         Design                        Slack (ps)   Cells    Area (um2)
============  ============================  ===========  =======  ===========
vec_att       before                        561.6        155,576  20,700
============  ============================  ===========  =======  ===========

``make syn-block-vec_att`` was started on the changed design and ended
without a result on the shared machine. Not run:
``make syn-block-vec_lane`` (the lane is unchanged in this step), the
macrocell parameters of any of these blocks. The aims of the review, the
whole smallcell vector unit at most 120,000 cells with no sub-unit above
40,000 and the 2,500 ps period met, are not reached: the lane's two FP32
paths and the attention datapath's own units (``nh_vec_att_dp``, since removed) were still
built side by side (:doc:`units/vector`, "Status in this release").

Earlier runs
~~~~~~~~~~~~

Measured on the design of commit 54a116e, ASAP7 slow corner (RVT, SS),
2,500 ps core clock, before placement (ideal clocks, no wire load). Slack
is the worst setup slack over all path groups; cells count every standard
cell and macro; area includes the macros. The rows of the scratchpad
bank, the command processor and the fault manager of these runs, built
with other parameters than their smallcell instances have, are left out.

``make syn-blocks`` (all blocks met timing; the target passed):

============  ============================  ===========  =======  ======  ===========
Block         Module and parameters         Slack (ps)   Cells    Macros  Area (um2)
============  ============================  ===========  =======  ======  ===========
pe_mul        ``nh_pe_mul``                 1,632.8      894      0       109
pe_acc        ``nh_pe_acc``                 1,688.5      775      0       96
pe_pair       ``nh_pe_pair``                1,596.3      2,821    0       355
vec_lane      ``nh_vec_lane``               831.8        8,667    0       1,080
dma           ``nh_dma`` smallcell          568.6        99,550   0       14,100
============  ============================  ===========  =======  ======  ===========

With the keep-list readers of the DMA (gather, scatter, head masks; one
reader per channel with two 16 x 16 multipliers, a four-word index
look-ahead and a four-entry row address FIFO), ``make syn-block-dma`` gives
135,454 cells, 18,900 um2 and a worst slack of 180.6 ps (in2reg, from the
``axi_timeout`` input to the read timer's expiry flag ``rd_exp_valid``;
reg2reg 770.2 ps, from a keep-list word FIFO pointer through the index
multiplier; reg2out 1,372.2 ps), against 100,130 cells, 14,100 um2 and
573.0 ps for the same run on the design before them. The other blocks of
the table were not rerun.

Worst slack per path group (ps), same run:

============  ========  ========  ========  ========
Block         in2reg    reg2reg   reg2out   in2out
============  ========  ========  ========  ========
pe_mul        2,131.6   1,632.8   2,133.1   --
pe_acc        1,688.5   1,893.2   2,073.1   1,850.1
pe_pair       1,992.1   1,596.3   2,075.1   1,819.9
vec_lane      1,093.4   1,184.5   935.9     831.8
dma           568.6     1,134.4   1,372.2   --
============  ========  ========  ========  ========

BF16 datapath (``make syn-block-pe_pair``, ``make syn-block-array_small``;
the smallcell array ``nh_mac_array`` with ``ARRAY_ROWS=4 ARRAY_COLS=4
DR_ROWS=1`` is the block ``array_small``). Before: the design of commit
ce2d5b8 (INT8 only; ``pe_mul`` and ``pe_acc`` as in the table above);
after: the BF16 datapath and checksum injection. The other blocks of the
table above were not run again.

============  ==========================  ===========  =======  ===========
Block         Design                      Slack (ps)   Cells    Area (um2)
============  ==========================  ===========  =======  ===========
pe_pair       INT8 only                   1,596.3      2,821    355
pe_pair       with BF16                   1,306.3      7,385    889
array_small   INT8 only                   1,505.7      21,438   2,730
array_small   with BF16                   1,115.9      54,742   6,660
pe_mul        with BF16                   1,582.6      890      111
pe_acc        with BF16                   1,662.5      1,751    208
============  ==========================  ===========  =======  ===========

With BF16 the worst paths of the pair and of the array start at the
injection target and mask inputs (held registers of the operand sequencer,
broadcast to every PE) and run through the injection XOR and the INT8
adder into an accumulator bank (in2reg: 1,306.3 ps in the pair, 1,115.9 ps
in the 4x4 array, where the broadcast fans out to 16 PEs); the worst
register-to-register path is the FP32 adder's alignment and add stage
(1,434.9 ps in the pair; in the array the rounding stage into a partial-sum
register, 1,274.7 ps). In the macrocell the injection inputs fan out to 512
PEs; that broadcast was not timed.
The BF16 datapath multiplies the array's cells by about 2.6: per pair the
product former, the four-stage FP32 adder and the four odd-partial-sum
registers with their drain chain. The macrocell array (256 pairs) and the
whole configurations were not synthesized again.

MAC array area
~~~~~~~~~~~~~~

The layout rule asks every smallcell unit of ``make pnr`` to be at or under
40,000 cells; the 4x4 array with the BF16 datapath had 54,742. The array
and the pair were reworked for area without a change of function, rate or
bit-exact order of accumulation (:doc:`units/array`): the pair's FP32
accumulation in two clock stages (one register in the adder, after the
alignment and add, instead of three), one write per PE and cycle into its
banks (INT8 sum, adder result or the first k-step's ``+0``) instead of a
priority multiplexer per bank, an AND-OR partial-sum read, one drain chain
per bank (the bank select only at the array's top rows instead of in every
PE), clock gates instead of hold multiplexers on the bank, operand, flag
and product registers, Brent-Kung prefix adders (``nh_add_bk``) for the
accumulator add, the significand add, the rounding increment and the
product exponent, the carry-save multiplier ``nh_mul_csa`` instead of the
generic multiplier map, one injection XOR per PE instead of two, one
AND-OR bank read select per PE for the INT8 base and the FP32 partial sum,
and the FP32 adder's magnitude compare on the raw operands (DAZ applied to
the swapped significands).

Whole blocks, flattened, as the targets run them (before: commit cf2e281;
after: this design)::

   make syn-block-pe_pair
   make syn-block-array_small

============  ==========  ===========  =======  ===========
Block         Design      Slack (ps)   Cells    Area (um2)
============  ==========  ===========  =======  ===========
pe_pair       before      1,422.0      7,133    867
pe_pair       after       718.1        4,711    615
array_small   before      1,115.9      54,742   6,660
array_small   after       531.9        37,124   4,840
============  ==========  ===========  =======  ===========

The pe_pair figures before are those of a rerun of commit cf2e281 (the
table above has the pair before the per-pair-column injection gating).

Per module, hierarchy kept: the commands of ``make syn-block-array_small``
(same script, parameters, libraries and constraints) run with ``FLATTEN=0``
in the environment, so that ``abc`` maps one module at a time and no logic
is optimized across module ports; cells of one instance and of all
instances:

================================  ======  ===========  ==========  ===========  ==========
Module                            Inst.   Before/inst  Before      After/inst   After
================================  ======  ===========  ==========  ===========  ==========
``nh_pe_mul`` (own)               16      890          14,240      79           1,264
``nh_mul_csa`` (with its adder)   16      --           --          594          9,504
``nh_pe_acc`` (own)               16      1,751        28,016      836          13,376
``nh_add_bk`` (accumulator)       16      --           --          215          3,440
``nh_pe_bf16`` (own)              8       680          5,440       350          2,800
``nh_add_bk`` (exponent)          8       --           --          48           384
``nh_fp32_add`` (own)             8       2,197        17,576      1,273        10,184
``nh_add_bk`` (significand)       8       --           --          162          1,296
``nh_add_bk`` (rounding)          8       --           --          189          1,512
``nh_lzc``                        8       57           456         57           456
``nh_clock_gate``                 176     --           --          3            528
``nh_mac_array`` (own)            1       144          144         712          712
Total                                                  65,872                   45,456
================================  ======  ===========  ==========  ===========  ==========

With the hierarchy kept an adder with a constant operand (the rounding
increment) keeps its full network, and the flat figures are lower. Worst
setup slack with the hierarchy kept: 1,233.9 ps before, 494.8 ps after.

Result: the smallcell array is 37,124 cells, 32% below the 54,742 before
and within the 40,000 of the layout rule (the pair 4,711 against 7,133);
it has not been laid out (``make pnr-array`` not run). Both blocks keep
positive slack at 2,500 ps. The worst paths of the pair (in2reg 718.1 ps
from the injection target input, reg2reg 788.2 ps from the first-k-step
clear register) end at the enable latch of a bank register's clock gate,
which OpenSTA times against the latch's opening edge at half the period;
the gating checks keep 1,189.5 ps. In the array the worst in2reg path
(531.9 ps, from ``inj_col``) is of the same kind, and the worst
flop-to-flop path (542.9 ps) is the FP32 adder's first clock stage, from
the partial-sum read select through the read, compare, swap, alignment and
add into the adder's stage register.

INT4 weights at double rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The INT4 datapath of the pair and the array (:doc:`units/array`, "INT4
weights at double rate": the 9x5 multiplier of the second weight, its
product register, the second 32-bit adder into the odd bank registers, the
10-bit B link and the ``k_i4`` flag register per PE). Before: the design of
the commit that moved the sequencer's datapath into ``nh_opseq_datapath``
(INT8 and BF16 only); after: with INT4. Both run on the same machine with
the same flow::

   make syn-block-pe_pair SYN_BUILD=<folder>
   make syn-block-array_small SYN_BUILD=<folder>

============  ==========  ===========  =======  ===========
Block         Design      Slack (ps)   Cells    Area (um2)
============  ==========  ===========  =======  ===========
pe_pair       before      563.2        4,902    631
pe_pair       after       644.0        5,942    749
array_small   before      531.4        37,738   4,910
array_small   after       493.4        46,715   5,890
============  ==========  ===========  =======  ===========

Both blocks keep positive slack at 2,500 ps (pair: in2reg 659.9, reg2reg
644.0 ps after; array: in2reg 493.4, reg2reg 586.7 ps after, against
531.4 and 636.6 before); the INT4 stages are not the worst paths. The
smallcell array grows by 8,977 cells (about 560 per PE: the 9x5
carry-save multiplier with its 14-bit adder, the 32-bit Brent-Kung adder,
15 flops and the odd-register write multiplexer) to 46,715, above the
40,000 cells of the layout rule: with INT4 the smallcell array is not
within that rule, and it has not been laid out.

Sharing between the INT8, INT4 and BF16 paths of the pair, one attempt in
two forms, each measured with ``make syn-block-pe_pair`` (flattened, 10%
port delay) on the same loaded machine against the design without it
(5,942 cells, 644.0 ps, measured again in the same series):

* The two bank reads of a PE as two AND-OR selects, the even registers'
  (the INT8 adder's base) and the odd registers' (the INT4 second adder's
  base), with their OR as the FP32 adder's partial-sum read, in place of
  the four-way read and the INT4 base multiplexer: 6,008 cells, 652.9 ps
  (66 more).
* The FP32 adder's 28-bit significand add done by the left PE's INT4
  second adder (idle in BF16 steps), with 2:1 multiplexers on that adder's
  operands: 6,096 cells, 685.8 ps (154 more).

Neither is in the design: the multiplexers that let one adder serve two
formats cost more cells than the adder they save. Stand-alone with the
same script (flattened, not flow targets): a 32-bit Brent-Kung add of an
18-bit sign-extended product maps to 169 cells, the 9x9 carry-save
multiplier to 523 and the 9x5 one to 279; a merged 9x10 multiplier that
forms a x w0 and a x w1 in INT4 steps and a x b otherwise was estimated,
not built, at about the cells of the two it would replace (its INT8 mode
needs a 4:2 stage and gating after the two row groups). The INT4 array
therefore stays at 46,715 cells (``make syn-block-array_small``, not run
again on this design, whose pair is unchanged), above the 40,000 of the
layout rule; the second product and sum per PE are what 1,024 MACs per
cycle ask for, so the rule is not met by sharing within the pair.

Operand sequencer (``make syn-block-opseq SYN_BUILD=<folder>``, smallcell
parameters, 40% port delay), before and after INT4 on the same machine:
36,247 cells, 5,760 um2, worst slack 158.9 ps (in2out, ``abort_req`` to
``csum_inj_taken``; reg2reg 576.5 ps) before; 37,590 cells, 5,910 um2,
worst slack 88.4 ps (the same in2out path; reg2reg 271.3 ps) after. The
worst register path after runs from the tile order FIFO's read select
(``ts_col0``) through the INT4 upper-half test (``N - n0 > ARRAY_COLS``)
of the tile information's room check, the emitter's fire and the tile
information push into a FIFO entry's clock-gate enable latch (timed
against the latch's opening edge); carrying that test with the tile from
the tile loop would take it off the path. The accumulator has no block of
its own in the flow; it is timed only inside the whole configurations,
which were not synthesized with INT4.

With the column head mask of heads with columns only, the tile of no row
and no column of a command without output rows and the BF16 record
zero-point check with its early end (same target, same machine): 37,847
cells, 5,950 um2, worst slack 215.9 ps (the same in2out path); the worst
register path (298.4 ps) is the one above, from the tile order FIFO's read
select to the tile information FIFO's clock-gate enable latch.

Function table block (``make syn-block-vec_ftab``, ``nh_vec_ftab`` with
the smallcell's 16 KiB scratchpad addresses, 10% port delay), run on the
design that added it: worst slack 1,812.1 ps (in2reg 1,893.6, reg2reg
2,042.8, reg2out 1,812.1, in2out 1,914.9), 560 cells, no macro, 87 um2. The
table RAM has no reader in this release, so synthesis removes it with its
write path; the figure is the load engine's (counters, delay line, loaded
bits). The vector lane was rerun on the same design, unchanged: 919.6 ps,
16,795 cells, 2,120 um2 (its figures with the floating-point path are in the
vector unit page).

VEC operand reader and vector former blocks (``make syn-block-vec_src``,
``nh_vec_src`` with the smallcell parameters: one VEC scratchpad lane, 16 KiB;
``make syn-block-vec_unpack``, ``nh_vec_unpack`` with 4 lanes and one
scratchpad lane; 10% port delay; neither module is instantiated in this
release): reader worst slack 1,799.0 ps (in2reg 1,850.1, reg2out 1,845.7,
reg2reg 1,799.0), 4,787 cells, no macro, 688 um2; former worst slack 1,676.1
ps (in2out 1,785.6, in2reg 1,846.5, reg2out 1,676.1, reg2reg 1,820.7), 1,673
cells, 238 um2. Input conversion (``make syn-block-vec_incvt``,
``nh_vec_incvt`` with 4 lanes, not instantiated either): worst slack 1,685.0
ps (in2out 1,866.2, in2reg 1,685.0, reg2out 2,022.8, reg2reg 2,011.8), 1,091
cells, 146 um2.
The vector lane was rerun on the same design, unchanged: 919.6 ps, 16,795
cells, 2,120 um2.

``make syn-block-attn`` (the attention sequencer alone, smallcell
parameters, no RAM, 40% port delays): worst slack +312.5 ps (in2reg, from
an owned engine's ``cmd_ready`` through the pick into a head set of the
refetch queue), reg2reg 1,022.4 ps, reg2out 1,268.1 ps, in2out 375.5 ps;
17,287 cells, 2,420 um2. The command fields (one 512-bit register), the offer
register (512 bits) and the descriptor builder's word multiplexers are most
of it. The macrocell parameters were not synthesized as a block. With
MANY, NIBBLE and IMP_EN (this release): 42,385 cells, 5,800 um2, worst
slack +79.3 ps (in2reg, a DMA channel's ``cmd_ready`` into the decode P
register's head offset), reg2reg 844.9 ps, reg2out 1,174.6 ps, in2out
387.4 ps; the earlier release's MANY on the same machine 32,695 cells,
4,496 um2, +97.7 ps. Split into modules of the coding standard's size,
with one completion tracking, error state, offer register and K and V
chunk stream shared by the decode and the MANY scheduler, ``H*TP`` on the
MANY multiplier and the scratchpad addresses at ``BADDR_W + 1`` bits
(attention sequencer page, "Implementation"): 31,278 cells, 4,230 um2,
worst slack +252.8 ps (in2reg, an owned engine's ``cmd_ready`` through the
decode pick into a head set of the refetch queue), reg2reg 676.0 ps,
reg2out 1,224.2 ps, in2out 374.7 ps; the design before the split gave
42,355 cells, 5,790 um2 and +104.2 ps in the same series of runs.
With MANY's KV_STREAM form (its first run: 37,483 cells, 5,040 um2, worst
slack +301.3 ps) and the streamed scheduler's row-group correction (the
row group goes only with a VEC pick): 37,358 cells, 5,040 um2, 4,735
flops, worst slack +289.4 ps (in2reg, the ``cmd_ready`` of DMA channel 2
into the MANY scheduler's pass-2 count ``p2h_rem_reg``), reg2reg 867.5
ps, reg2out 1,227.0 ps, in2out 376.7 ps (one run of ``make
syn-block-attn``).

Operand sequencer block (``make syn-block-opseq``, ``nh_opseq`` with the
smallcell parameters: 4 x 4 array, 16 KiB in four banks, one A lane, one B
lane and the parameter lane; 40% port delay), run on the design with the
B lead and the MATMUL mode word: worst slack 88.0 ps (in2out 88.0, in2reg
482.9, reg2out 816.5, reg2reg 1,293.2), 45,851 cells, no macro, 6,280 um2.
The same block run on the sources before both changes: 117.5 ps (in2out
117.5, in2reg 725.1, reg2out 821.9, reg2reg 1,464.9), 44,509 cells, 6,080
um2. The worst path is the combinational ``abort_req`` to
``csum_inj_taken`` (the injection is taken only by a k-step that fires,
and abort holds every k-step), which the 40% input and output delays leave
with 20% of the period; the worst input-to-register path is a descriptor
field through the acceptance-cycle checks into the fault info register.
In the smallcell the B lead is constant off (its ROW sides are not paced),
so synthesis removes its logic; the macrocell was not synthesized again.

With the command intake moved into ``nh_opseq_intake`` and the edge skew
on ``nh_delay_line`` (the same logic; the block is flattened), the same
target on this release's design, both runs in one series on the loaded
machine: 38,244 cells, 6,000 um2, worst slack 127.0 ps (in2out, the same
``abort_req`` path; in2reg 441.7, reg2out 739.2, reg2reg 564.2) against
38,444 cells, 6,020 um2, 108.8 ps (in2reg 497.1, reg2out 622.2, reg2reg
509.0) before; the differences are those of the mapping, not of the logic.

Operand sequencer area, second attempt (commit 13a839e against the design
of commit 320fb4c, which has the attention extensions). ``make
syn-block-opseq`` (flattened, 40% port delays): 51,716 cells and 6,980 um2
before, worst slack 149.5 ps (in2out, ``abort_req`` to
``csum_inj_taken``; in2reg 565.5, reg2out 832.9, reg2reg 1,311.2); after:
36,753 cells and 5,800 um2, worst slack 163.7 ps on the same path (in2reg
636.5, reg2out 795.7, reg2reg 582.4, clock gating checks 1,189.5). The
reg2reg figure is now a clock-gate enable latch (a group queue entry of an
operand side, from the k loop's queue head), timed against the latch's
opening at the falling edge with no time borrowed; no path borrows. The
earlier figure of 51,745 cells and 165.5 ps in :doc:`units/opseq` is of
the same design in an earlier run. Per-module cells from ``FLATTEN=0 make
syn-block-opseq SYN_BUILD=<folder>`` (the block target with the hierarchy
kept; each row is one instance including its submodules):

===============================  ==========  ==========
Module                               Before       After
===============================  ==========  ==========
``nh_opseq`` (whole)                 56,060      39,776
``nh_opseq_operands``                36,103      23,204
\ ``nh_opseq_fetch`` (A side)        14,165       8,351
\ \ response queue                    6,495       2,321
\ \ group queue                         661         266
\ ``nh_opseq_fetch`` (B side)        14,046       8,460
\ ``nh_opseq_csum``                   3,842       3,056
\ \ expected-sum FIFO                 1,226         440
\ ``nh_opseq_emit``                   3,198       2,485
\ \ group queue                       1,159         421
\ ``nh_opseq_zp``                       786         786
\ ``nh_opseq_pace``                      30          30
``nh_opseq_ti``                       4,293       2,273
\ tile information FIFO               3,026       1,008
``nh_opseq_cmd``                      3,847       3,593
``nh_opseq_tile``                     3,822       3,691
``nh_opseq_kloop``                    3,705       3,541
``nh_opseq_klhdr``                    2,826       2,832
tile order FIFO                       1,365         543
===============================  ==========  ==========

What changed (:doc:`units/opseq`, "Operand sides, lanes and the
corner-turn register"): every FIFO of the unit (the two 16-entry response
queues of 76 bits, the group queues, the tile information FIFO, the tile
order FIFO and the expected-sum FIFO) is an ``nh_fifo_rf`` clock-gated
register file instead of ``nh_fifo_flop``, with the same ports and timing;
the push selects of the response queues and of the tile information FIFO
leave out the abort term (an abort empties them at the same edge), without
which the entries' gate enables, from the ``abort_req`` input, borrowed up
to 80 ps into their latches. The corner-turn loader rotates each lane's
queue head once for all group kinds, so that the COL and COL2 lines take
fixed bytes of the rotated word instead of an eight-way byte select per
line and a pair select per byte (about 1,000 cells per side); a formal
equivalence check of the old and new ``nh_opseq_fetch`` (Yosys
``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct``) proved the two
equal for the smallcell A and B sides and the macrocell A (32 lines, four
lanes) and B (16 lines, two lanes) sides. The four 4-bit stride and
dilation factors of the setup products have 4-bit multiplier registers
(``nh_opseq_smul`` with ``MW`` 4; the cycle count depends on the factor's
value only). The tile, k-loop and header rows differ by the run-to-run
variation of ``abc`` only (no change there). Neither the macrocell nor the
whole smallcell was synthesized again with these changes.

VEC stream engine (``make syn-block-vec_eng``, ``nh_vec_eng`` with the
smallcell parameters: 4 lanes, 4 array columns, one scratchpad lane, 16 KiB;
10% port delay; it holds the three operand readers, vector formers, the two
input conversions and the row-reduction unit), run on the design that added
it: worst slack 887.1 ps (in2out 1,794.6, in2reg 1,423.6, reg2out 1,039.2,
reg2reg 887.1), 56,121 cells, no macro, 7,302 um2. The vector lane with the
VEC floating-point path, same run: 841.5 ps (in2out 1,297.2, in2reg 841.5,
reg2out 1,424.0, reg2reg 896.3), 23,440 cells, 2,960 um2 (16,795 cells
before the VEC path). The input conversion's INT32 rounding register and the
readers' wider word counts were not rerun as blocks of their own.

``make synth SYNTH_TOP=nh_npu_smallcell`` (met timing; the target passed):
334,217 cells, of them 52,912 flops and 24 ``fakeram7_256x32`` macros
(the four scratchpad banks, six each), 54,731 um2. Worst setup slack:
``clk`` 752.8 ps, ``clk_reg`` 5,774.5 ps; total negative slack 0.

``make synth`` (the macrocell, ``nh_npu_macrocell``): no result on that
design. The hierarchical run then elaborated one module per instance and
maps the 1,024 PE halves of the 32x16 array one module at a time; it had
not reached the end of ``abc`` after 40 minutes, when it was stopped; a
flat run was stopped after more than half an hour in ``abc`` (see "This
release" for the run with instance caching).

Failing paths
-------------

The macrocell fails at ``clk`` (-2,204.4 ps) on the drain bank select net
of the accumulator, described under "This release"; it is not fixed in
this release. No block and no clock of the smallcell has a negative slack
before placement. The tightest smallcell paths, which have the least
margin for placement and wiring, are:

- ``make synth SYNTH_TOP=nh_npu_smallcell``, ``clk``, 681.9 ps: from the
  command processor's ``done_reg`` through the pick into the semaphore
  decrement register ``dec_sem_reg``. The path of the earlier runs from
  the input ``m_axi_arready`` through the DMA's AR arbitration is gone:
  the AXI register slice captures the ready.
- Clock-gate enables that borrow into their latch (W-builder tag FIFO and
  staging buffer words of the DMA, from ``abort_req``): reported 0.0 ps
  against the latch's opening edge, about 1,025 ps at the gating check.
- ``make syn-blocks``, dma, in2reg, 568.6 ps: from the ``abort_req``
  input (40% input delay) to a channel's ``planes_left_reg``.
- ``make syn-blocks``, vec_lane, in2out, 831.8 ps: from the input
  ``s6_zp`` to the output ``s6_result``: the lane's last stage is
  combinational, and the store captures its result into its output slots.

Not run
-------

- ``make syn-blocks`` as a whole: the blocks were run one at a time as
  their units changed (command processor, DMA, SELECT engine, PE pair and
  the 4x4 array, vector lane, function table and the three VEC read-side
  blocks). With the parameters derived from the smallcell, the blocks
  whose parameters changed (command processor, fault manager, scratchpad
  bank, row-reduction unit, whole vector unit) and the new register-unit
  block were run ("Unit blocks with the smallcell's parameters"); the
  other blocks, whose derived parameters equal their earlier settings,
  were not run again. The DMA block
  was run again on its second area attempt (69,773 cells flattened, 76,135
  with the hierarchy kept, timing met; "DMA area, second attempt" above).
- ``make pnr`` over all units: not run. With the smallcell parameters,
  the minimum port delays and the reference-leaf port constraints, the
  register unit, the accumulator and the lockstep comparator pass their
  sign-off (``make pnr-regs``, ``make pnr-accum``, ``make pnr-cp_lscmp``,
  above); no other unit has been laid out to sign-off. The command
  processor's layout (``make pnr-cmdproc``) was started on commit
  ``157a8ba`` and did not reach its sign-off check ("Sign-off runs"
  above); the SELECT engine and the operand sequencer (``make
  pnr-select``, ``make pnr-opseq``) were not started. Earlier layout figures (the fault
  manager of the first release, with five fault ports) are not of the
  smallcell's netlist and are not kept.
- Gate-level simulation of the synthesized smallcell netlist of commit
  ``157a8ba``: ``make gls-reset`` and ``make gls-test GLS_INIT=x`` pass;
  ``make gls-test`` from random state (the default) was not run (its build
  grows with the square of the flop count; :doc:`gls`).
- Hold timing before placement: not meaningful with ideal clocks; hold is
  checked only by the layout's sign-off check.
- The layout's DRC with KLayout (the flow's ``drc`` target): not run; the
  sign-off check counts the detailed router's violations only.
