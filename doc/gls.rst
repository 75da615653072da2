Gate-level simulation
=====================

The sign-off list of the requirements ("Verification and sign-off") asks
that the synthesized netlist of the smallest configuration pass one
top-level test, and that, started from unknown values in Icarus, it leave
reset with every control output known. Two make targets run these checks on
the netlist of ``make synth SYNTH_TOP=nh_npu_smallcell`` (see
:doc:`synthesis`) with Icarus Verilog and the ASAP7 cell models. Both are
outside the per-landing checks, like ``make pnr``.

Files
-----

``dv/gls/gls.mk``
   Makefile fragment with the two targets, included by the top-level
   Makefile after ``syn/block.mk``.
``dv/gls/nh_gls_wrap.py``
   Port adapter. The synthesis script splits every port into single-bit
   ports (``splitnets -ports``), so the netlist's ``nh_npu_smallcell`` has
   ports such as ``\m_axi_awaddr[3]``. The script reads the port list of
   the netlist's top module and writes ``nh_gls_smallcell``, a module with
   the RTL's vector ports connected bit by bit, by name, to the netlist. It
   adds no logic, and fails on a missing top module or a gap in a vector's
   bits.
``dv/gls/fakeram7_256x32.v``, ``dv/gls/fakeregfile_128x64.v``
   Simulation models of the SRAM macros. The platform's model of
   ``fakeram7_256x32`` merges a write into the old word with a bitwise OR,
   and the platform ships no model with the pins of ``fakeregfile_128x64``,
   so both are modeled here, as the memory library of the synthesis flow
   (``syn/asap7/fakeram.lib.txt``) declares them, and pessimistically: read
   data is X after a cycle without enable (a netlist that relied on the
   macro holding its output would show X), a register-file read of the word
   written at the same edge is X, and an unknown enable or address makes
   every word it may have written X. Contents start X.
``dv/gls/DFFHQx4_ASAP7_75t_R.v``
   Behavioral model of the flop cell of the netlist (144,215 instances in
   this release's smallcell at commit ``157a8ba``, 102,300 at commit
   ``14b241d``, 53,074 in the first release's), for the test
   run from random state: with
   ``+gls_random_init`` each instance starts at a pseudo-random 0 or 1
   (Icarus's ``$urandom``, the same sequence in every run), without it at
   X. The platform's model of the cell is a UDP, whose state cannot be set.
``dv/gls/nh_gls_reset_tb.sv``
   Reset test bench (below).
``dv/gls/test_gls_job.py``, ``dv/gls/nh_gls_xmon.py``, ``dv/gls/nh_gls_run.py``
   The single-job test on the netlist, the unknown-value monitor of its
   outputs, and the script that builds the netlist with cocotb's Icarus
   runner and runs the test.

Cell models: the platform's UDP-based models
(``platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v`` under
``FLOW_HOME``), in which every flop starts X; not the flow's behavioral
``dff.v``, which is written for Verilator. The test run from random state
replaces only the sequential library file by the flop model above. The
models are of the typical corner; the netlist is mapped to the slow-corner
libraries of the same cells, which have the same functions. Icarus runs without timing
(``specify`` blocks off): this is a functional check of the netlist, not a
timing check. Icarus reports ``sorry: ifnone with an edge-sensitive path``
for the asynchronous set/reset flop ``DFFASRHQNx1``; the netlist has none.

The netlist of this release's smallcell instantiates 24 ``fakeram7_256x32``
macros (the four scratchpad banks of 512 words of 72 bits, each tiled two
deep and three wide) and 6 ``fakeregfile_128x64`` macros (arrays above the
flop limit); every other array is flops. The first release's netlist had
the 24 ``fakeram7_256x32`` macros only.

Commands
--------

``make gls-reset``
   Builds the netlist if it is missing or older than an RTL file (through
   ``make synth SYNTH_TOP=nh_npu_smallcell``), writes the adapter, compiles
   the netlist with the reset test bench and runs it::

      python3 dv/gls/nh_gls_wrap.py <netlist> nh_npu_smallcell nh_gls_smallcell \
        build/gls/nh_gls_smallcell.v
      iverilog -g2012 -I rtl/include -s nh_gls_reset_tb -f <+timescale+1ps/1ps> \
        -o build/gls/reset/sim.vvp dv/gls/nh_gls_reset_tb.sv \
        build/gls/nh_gls_smallcell.v dv/gls/fakeram7_256x32.v \
        dv/gls/fakeregfile_128x64.v <netlist> <cell models>
      vvp -n build/gls/reset/sim.vvp

   The test bench drives ``clk`` at 2,500 ps and ``clk_reg`` at 10,000 ps
   with an unrelated phase from time zero, holds both resets low for 64 core
   cycles, and keeps every AXI4 and AXI4-Lite input idle (VALID low, READY
   high, payload zero). Four register-clock edges after time zero (the
   reset synchronizers assert two edges after their input falls, the
   synchronous resets act at the next edge) it starts sampling every output
   at each falling edge of its clock, through the rest of the reset, the
   release of ``rst_reg_n`` and then ``rst_n``, and 2,048 core cycles after
   the release (past the scratchpad's initialization sweep of 512 cycles).
   The 13 control outputs (``m_axi_awvalid``, ``m_axi_wvalid``,
   ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``, ``irq_done``,
   ``irq_fault``, ``fault_fatal``, ``s_axil_awready``, ``s_axil_wready``,
   ``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``) must be 0 or 1
   at every sample; the check names each one that was X or Z with the time
   of its first unknown sample and fails (``$fatal``). The 24 payload
   outputs (addresses, IDs, lengths, attributes, data, strobes, WLAST,
   responses) are qualified by a VALID and are only reported, unless
   ``GLS_RESET_ARGS=+strict``. Other arguments: ``+payload_x`` drives the
   idle inputs' payload X instead of zero; ``+check_cycles=N``;
   ``+no_reset`` keeps both resets high, the check's self-test: it must
   then fail.

``make gls-test``
   Builds the netlist and the adapter as above, then::

      python3 dv/gls/nh_gls_run.py --build build/gls/test-random --netlist <netlist> \
        --wrapper build/gls/nh_gls_smallcell.v --cells "<cell models>" --init random

   which compiles the adapter, the macro models, the netlist and the cell
   models with cocotb's Icarus runner (top level ``nh_gls_smallcell``) and
   runs ``test_gls_job``: the body of the top-level test
   ``test_single_job`` unchanged (JOB_BEGIN, an unaligned DMA read of 205
   bytes into the scratchpad and a DMA write of them back to another
   unaligned address, JOB_END with its completion record and ``irq_done``;
   random stalls on every AXI channel and on the register port; the memory
   image, the record, the ring registers, the interrupt status and its W1C
   clear, and the fault record checked against the reference model). The
   script exits non-zero unless the test ran and passed.

   Initial state (``GLS_INIT``): ``random`` (the default) starts every flop
   at a pseudo-random value, as the RTL runs start (Verilator's
   ``--x-initial unique``); ``GLS_INIT=x`` uses the platform's flop models,
   in which every flop starts X. RAM words start X in both. An X start is
   more pessimistic than silicon: a flop without reset whose X reaches
   logic that cancels it (``a & ~a`` after mapping) stays X in simulation
   where any real value gives a known result.

   The environment is the top-level one with one more difference, forced by
   the simulator: the SystemVerilog protocol checkers are not bound (Icarus
   has neither ``bind`` nor concurrent assertions). In their place the
   unknown-value monitor (``NhGlsXMon``) checks at each falling clock edge
   out of reset that every control output is 0 or 1, and that the payload
   of every channel whose VALID is high is known (WDATA in the byte lanes
   whose WSTRB bit is set); the memory agent's own checks of W beat counts
   and WLAST stay on.

Outputs are under ``build/gls`` (``BUILD/gls``; ``GLS_BUILD`` overrides
it). Synthesis of the smallcell takes several minutes, and gate-level
simulation of its 958,065 cells (this release, commit ``157a8ba``) is slow, so both targets
reuse a netlist that is newer than the RTL. To reuse one that is older (the RTL changed
after it was synthesized), name it an old file:
``make -o build/syn/nh_npu_smallcell/nh_npu_smallcell.v gls-reset``.

Results
-------

This release
~~~~~~~~~~~~

Measured on commit ``157a8ba`` (this release's RTL) on the shared 8-core
machine under heavy load (load average about 35 through the runs, so wall
times are long against CPU times), with ``BUILD`` set to a folder of its
own; ``FLOW_HOME`` the OpenROAD flow, ``TMPDIR=/tmp``.

Netlist: ``make synth SYNTH_TOP=nh_npu_smallcell``. Yosys finished (7,853 s
wall, 1,380 s CPU, 1.9 GB peak), but the target then stopped in its timing
step: the constraints' search for a reference leaf flop of ``clk`` met the
pins of hierarchical instances, which have no library cell, and OpenSTA
ended with an error (``get_property -object_type must be specified``).
With the constraints corrected to look through the hierarchy (commit
``0931b02``, no change to any delay or bound), the target's timing and
summary commands were run on the same netlist (6 min 53 s, 3.4 GB):
958,065 cells, of them 144,215 flops (all ``DFFHQx4_ASAP7_75t_R``), 676
clock-gate latches (``DLLx1_ASAP7_75t_R``) and 30 macros (24
``fakeram7_256x32``, 6 ``fakeregfile_128x64``), 145,000 um2; timing met
(:doc:`synthesis`, "Sign-off runs").

``make -o <netlist> gls-reset``: **passed**, 46 min 20 s wall (892 s CPU,
9.2 GB peak), compilation included. All 13 control outputs were 0 or 1 at
every sample, from 38,750 ps (inside the reset) to 2,048 core cycles after
the release at 205,000 ps. All 24 payload outputs were X at every sample
(VALIDs low), as at commit ``14b241d``. Self-test (``vvp -n
<reset build>/sim.vvp +no_reset +check_cycles=64`` on the same compiled
simulation, 7 min wall, 4.0 GB): **failed as it must**, naming 11 control
outputs, all but ``m_axi_bready`` and ``m_axi_rready``. ``+payload_x`` was
not run.

``make -o <netlist> gls-test GLS_INIT=x`` (every flop starts X):
**passed**, 47 min 9 s wall, of which 706 s build and 2,121 s simulation
for 7,917 ns (9.2 GB peak): 3 read and 3 write bursts, the memory image,
the completion record and the registers as the reference model expects,
and 3,079 core and 536 register cycles checked by the unknown-value monitor
with no unknown sample. No RTL change was needed for either check.

``make gls-test`` with the default ``GLS_INIT=random``: **not run** on this
netlist. Its build time grows with the square of the number of behavioral
flop instances (1,140 s for 53,074); extrapolated, not measured, the build
for 144,215 would take about 8,400 s, past the time available.

Commit 14b241d
~~~~~~~~~~~~~~

An earlier design of this release, measured on commit ``14b241d`` on a
shared 8-core machine, with ``BUILD`` set to a folder of its own;
``FLOW_HOME`` the OpenROAD flow, ``TMPDIR=/tmp``.

Netlist: ``make synth SYNTH_TOP=nh_npu_smallcell`` in 24 min 17 s wall
(1,427 s CPU, 2.4 GB peak): 688,156 cells, of them 102,300 flops (all
``DFFHQx4_ASAP7_75t_R``), 434 clock-gate latches (``DLLx1_ASAP7_75t_R``)
and 30 macros (24 ``fakeram7_256x32``, 6 ``fakeregfile_128x64``), 107,000
um2. Timing (summary line): ``clk`` 0.0 ps, met: the worst paths run from
``abort_req`` of the command processor's job unit into the clock-gate
latches of the DMA's tag FIFO (``u_dma/u_wbld/u_tag_fifo``, an
``nh_fifo_rf``), where the latch's time borrowing leaves zero slack; the
gated-clock checks 774.5 ps; ``clk_reg`` 5,753.0 ps. The report lists only
the worst paths of each group, so the slack of the flop endpoints of
``clk`` was not extracted on this run. No per-unit table was taken from the
Yosys report.

``make gls-reset`` (``make -o <netlist>``, on the netlist above):
**passed**, 11 min 58 s wall (679 s CPU, 6.6 GB peak), compilation
included. All 13 control outputs were 0 or 1 at every sample, from 38,750
ps (inside the reset) to 2,048 core cycles after the release at 205,000 ps.
All 24 payload outputs were X at every sample, VALIDs low: the 12 of the
first release and now also the AXI4 size, burst, lock, cache, protection
and QoS fields, which in this release leave through the register slices of
``m_axi_*`` (registers with enables and no reset) instead of being
constants. The self-test (``+no_reset``) and ``+payload_x`` were not run on
this netlist.

``make gls-test GLS_INIT=x`` (every flop starts X): **passed**, 16 min 29 s
wall, of which 154 s build and 716 s simulation for 7,917 ns (6.6 GB peak):
3 read and 3 write bursts, the memory image, the completion record and the
registers as the reference model expects, and 3,079 core and 536 register
cycles checked by the unknown-value monitor with no unknown sample.

``make gls-test`` with the default ``GLS_INIT=random``: **not run** on
this release. Its build time grows with the square of the number of
behavioral flop instances (1,140 s for the first release's 53,074 flops);
with 102,300 it would take over an hour, more than the time available. A
first attempt was stopped during its compilation, and a parallel run of
``make gls-reset`` beside it was ended by the machine's memory limit (its
compilation needs about 6.6 GB) and then run again alone (result above).

First release
~~~~~~~~~~~~~

Measured on the design as it stood when its netlist was synthesized, on a
shared machine under heavy load (wall times are long against CPU times).

Netlist: ``make synth SYNTH_TOP=nh_npu_smallcell`` in 8 min 33 s (7 min 39 s
CPU): 336,293 cells, of them 53,074 flops (all ``DFFHQx4_ASAP7_75t_R``) and
24 macros, 54,900 um2; worst setup slack ``clk`` 752.8 ps, ``clk_reg``
5,774.5 ps (met).

``make gls-reset``: **passed**, in two runs of the target of 6 min 52 s and
7 min 52 s wall (5 min 15 s and 7 min 49 s CPU), compilation (42 s, 3.4 GB)
included; three runs of the simulation side by side took 16 min wall each.
All 13 control outputs were 0 or 1 at every sample, from 38,750 ps (inside
the reset) to 2,048 core cycles after the release. Twelve payload outputs
were X at every sample: ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``,
``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_arid``,
``m_axi_araddr``, ``m_axi_arlen``, ``s_axil_bresp``, ``s_axil_rdata``,
``s_axil_rresp``; their registers have enables and no reset, and their
VALIDs were low. The other payload outputs (size, burst, lock, cache,
protection, QoS) are constants. With ``+payload_x``: the same result,
passed. Self-test ``+no_reset +check_cycles=64``: failed as it must, naming
11 control outputs, all but ``m_axi_bready`` and ``m_axi_rready``, whose
flops load 1 at every edge outside reset.

``make gls-test`` (``GLS_INIT=random``): **passed.** Build 1,140 s: Icarus's
compilation time grows with the square of the number of behavioral flop
instances (chains of 8,000 and 16,000 flops: 5 s and 61 s; the platform's
UDP model: 1 s for 8,000), and the same build with the UDP models took
100 s. Simulation 203 s wall
for 7,472 ns (2,989 core cycles; register clock 5.74 core periods, drawn
from the test's seed): 3 read and 3 write bursts, the memory image, the
completion record, the ring registers, IRQ_STATUS, the W1C clear of
``irq_done``, STATUS and the fault record as the model expects, and 2,901
core and 505 register cycles checked by the unknown-value monitor with no
unknown sample.

``make gls-test GLS_INIT=x``: **failed** on the netlist measured above.
At core cycle 1,749 (4,372 ns), after the read descriptor has filled the
scratchpad and as the write descriptor starts, ``m_axi_awvalid`` is X. The
X starts in the DMA's W-buffer builder (``nh_dma_wbld``): its beat counter
``cb_k_reg`` and group flag ``cb_grp2_reg`` are control state without
reset. When the first burst is taken, the RTL loads the counter with zero;
in the netlist the next-state logic of ``cb_k_reg[1]`` reaches zero only
through the cancellation of the old bit with its own complement, so the bit
stays X while the old value is X. From there the X reaches the group flag,
bit 0 of the scratchpad read address while ``dma_req_valid`` is high, the
scratchpad arbiter's grant and ``dma_req_ready``, and the DMA's write
state. It is not a functional error of the netlist (any real starting value
gives the RTL's result), but the standard's rule that control state is
reset would remove it. Run time to the failure about 12 min wall.

After the two registers were given a reset, ``make gls-test GLS_INIT=x``
on a netlist synthesized from that design (343,762 cells, 24 macros,
``clk`` slack 752.8 ps, met; synthesis 14 min wall): **passed.** Build
48 s, simulation 633 s wall for the same 7,472 ns: the same checks as
above, and the unknown-value monitor found no unknown sample in 2,901 core
and 505 register cycles. ``make gls-reset`` and ``GLS_INIT=random`` were not
repeated on this netlist.

For reference, the RTL of the same test in Icarus from X stops earlier, at
the first STATUS read: STATUS.busy is X, through ``wr_oh`` in
``nh_cp_sched``, a shift of the one-bit write valid by an index formed
from flops without reset, which Verilog makes X whatever the shifted value.
The netlist does not have this problem (a mapped shifter of a zero gives
zero).

Not run or not covered
----------------------

- Timing: no SDF back-annotation; the layout's timing is checked by the
  sign-off of ``make pnr`` (:doc:`synthesis`), not here.
- The macrocell netlist: not simulated.
- The SystemVerilog protocol checkers and the other bound assertions are
  not run on the netlist (no ``bind`` or concurrent assertions in Icarus);
  the unknown-value monitor and the memory agent's checks are.
- Only the one test above runs on the netlist; the rest of the suite runs
  on the RTL in Verilator (``make test``).
- First release: the test from all-X state failed on the first netlist
  and passed on the second, after the DMA change (see Results); on the
  second netlist the reset check and the test from random state were not
  run.
- This release (commit ``157a8ba``): the reset check, its ``+no_reset``
  self-test (failing as it must) and the test from all-X state were run
  and behaved as required; the test from random state and the reset
  check's ``+payload_x`` variant were not run (see Results). On commit
  ``14b241d`` the reset check and the test from all-X state passed.
- ``make synth`` fails when the netlist misses timing, and with it the
  netlist step of both targets; a netlist from a failed timing run can be
  used with ``make -o``.
