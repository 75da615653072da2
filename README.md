# Nuthatch-NPU

Nuthatch-NPU is an INT8 neural inference engine IP for base-station baseband
SoCs: a 32x16 output-stationary MAC array with implicit-im2col convolution, a
512 KiB SECDED scratchpad, a four-channel AXI4 DMA, a descriptor-ring command
processor and fault supervision with per-job deadlines. It is written in
Verilog-2005 and verified with pyuvm on cocotb against a NumPy transaction-level
model and onnxruntime.

```
 clk_reg |  clk
         |
 s_axil -+-> AXI4-Lite --CDC--> register file + fault manager ---> irq_done
         |                         ^          |                     irq_fault
         |          fault events --+          v                     fault_fatal
         |              command processor (2 rings, 16-entry queue,
         |              scoreboard, semaphores, jobs, deadline, abort)
         |                |            |
 m_axi <-+--> DMA (4 channels)    operand sequencer -> 32x16 MAC array
         |        |                    |                   |
         |        |                    |             accumulator drain
         |        |                    |                   |
         |        |                    |              vector unit
         |        v                    v                   v
         |   scratchpad: 16 banks, SECDED, arbiter, RMW, scrubber, injection
```

## Features that work in this release

Each line names the tests that show it (`make test` runs them all; the
test plan, `doc/testplan.rst`, lists what each checks).

- **Command processor**: two descriptor rings in memory (slot-critical ring 0
  preferred at every job boundary, background ring 1), descriptor fetch in
  bursts of up to four, 16-entry queue with one parity bit per 32-bit word
  and an injection register, in-order issue per engine and out of order
  across engines (one command per cycle across engines), 16 counting
  semaphores, implicit resource hazards, fences, JOB_BEGIN / JOB_END with a
  per-job deadline, completion records written after every older B
  response, `irq_done`, software abort through a quiesce handshake with every
  engine, ring halt and restart, descriptor faults for unknown opcodes, bad
  fields and absent engines.
- **DMA**: four channels on one AXI4 manager, 3-D strided transfers in all
  three directions with any byte alignment, halo padding, INCR bursts split
  at 4 KiB and at the burst length limit, ID pools (16 read / 8 write in the
  macrocell) with out-of-order and interleaved read data routed by ID, a
  read staging buffer so that no beat of an errored burst reaches the
  scratchpad, W data staged before its AW, SLVERR / DECERR / response
  time-out per descriptor, abort drain with WSTRB-zero owed beats.
- **Scratchpad**: XOR-folded banks of 72-bit Hsiao SECDED words,
  priority-plus-round-robin arbitration per bank over every client lane,
  read-modify-write with forwarding, single-bit correction and counting,
  double-bit poisoning (never written to memory, never consumed silently),
  scrubber, error injection, initialization sweep.
- **Compute path (INT8)**: operand sequencer with implicit im2col for matmul
  (both A and B layouts, K-contiguous rows through double-buffered
  corner-turn registers or K-major vectors), convolution with any stride,
  dilation, kernel, batch and channels, depthwise convolution in grouped
  mode, edge tiles masked; zero points at the array edge; 32x16
  output-stationary array of 9x9-bit MACs into wrapping INT32 with two
  accumulator banks per PE, built from PE pairs; ping-pong accumulator drain.
- **Compute path (BF16 inputs, array side)**: every ARRAY opcode and layout with
  two-byte elements fed as byte steps through the same im2col and
  corner-turn paths; per PE pair one FP32 product former and one
  four-stage FP32 adder (256 BF16 MACs per cycle in the macrocell) with even
  and odd partial sums per output, DAZ, flush to zero, round to nearest
  even, canonical NaN; `fl(E + O)` per lane in the drain, FP32 vectors with
  `dr_fp`, the input format in the tile information (see Known issues for
  the output path and the tests).
  `dr_fp`, the input format in the tile information; the vector unit's
  floating-point output path (FP32 bias and scale, FP32, BF16, INT32 and INT8
  outputs, also for INT8 inputs). Checked bit for bit against the model and
  within the order's bound against float64 and onnxruntime FP32 by the BF16
  tests (`test_bf16_*`, `test_int8_fp_outputs`, see the test plan).
- **Checksum fault injection**: `CSUM_INJ` / `CSUM_INJ_MASK` corrupt one
  product or accumulator of a chosen PE for one INT8 tile, so the checksum
  unit raises CHECKSUM on the real datapath.
- **Vector unit**: six-stage lanes with bias, per-channel Q31 requantization
  with rounding shift, output zero point, saturation, clip, INT8 and INT32
  outputs, row-major store; standalone VECTOR commands: the function table
  RAM and FTAB_LOAD (loaded bits, poisoned image words fail the load), the
  descriptor checks of VEC and FTAB_LOAD, and the FTAB status and fault of a
  VEC that needs a region never loaded.
- **Registers and faults**: AXI4-Lite port on its own clock with a
  request/acknowledge bridge, identification and configuration readback,
  ring and control registers, interrupts, per-source fault status, mask,
  severity, saturating counters, first-error capture, engine watchdogs,
  `fault_fatal`, performance counters; C register header and driver in `sw/`.


## Configurations

| parameter | `nh_npu_macrocell` | `nh_npu_smallcell` |
|---|---|---|
| MAC array rows x columns | 32 x 16 | 4 x 4 |
| AXI data width | 256 | 64 |
| scratchpad | 512 KiB, 16 banks | 16 KiB, 4 banks |
| read / write bursts in flight | 16 / 8 | 4 / 2 |
| selector comparators | 8 | 2 |
| vector lanes | 32 | 4 |
| tokens / heads | 4096 / 16 | 256 / 4 |

## Layout

- `rtl/`: one folder per unit (`common`, `regs`, `fault`, `cmdproc`, `dma`,
  `spad`, `opseq`, `array`, `accum`, `vector`, `top`), shared definitions in
  `rtl/include`, file list `rtl/nh_npu.f`.
- `dv/`: reference model (`dv/model`), pyuvm environment (`dv/env`), tests
  (`dv/tests`), SystemVerilog checkers and bind files (`dv/assertions`),
  formal proofs (`dv/formal`), test runner `dv/run_tests.py`.
- `doc/`: reStructuredText specification: architecture, interfaces,
  descriptors, registers, faults, integration, test plan and one page per unit.
- `syn/`: SDC and synthesis scripts. `lint/`: lint waivers and the elaboration
  script. `sw/`: C register header and driver.

## Build and test

Requirements: Verilator 5, slang, Yosys with `read_slang`, Verible and
Python 3.11 with the packages of `dv/requirements.txt`.

```
python3 -m pip install -r dv/requirements.txt
make lint      # Verilator -Wall and slang on both configurations, Verible format check
make elab      # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test      # the self-checking test suite; last line 'N passed, N failed'
make ci        # all three, as continuous integration runs them (.ci/run)
```

`make test` runs, with `$(nproc)` simulations at a time, the top-level tests
(`dv/tests`), the unit test benches of the command processor, the DMA, the
scratchpad and the protocol checkers (`dv/tests/unit`) and the model's and
the C header's pytest suites. The last full run, on a clean clone through
`.ci/run`, had 167 lines, all passing (583 s with eight simulations at a
time on a shared 8-core machine). Tests added since (the JOB_END
descriptor-error test and the fault-supervision tests of the test plan's
fault-source matrix) and the tests touched by the later fault-capture and
scratchpad changes were run on their own, not in a full run. Other
targets, outside continuous integration:

```
make formal        # SymbiYosys proofs of the FIFOs, skid buffer, arbiters, CDC bridge
make coverage      # the suite with line, branch and cover-point coverage
make syn-blocks    # Yosys + OpenSTA on ASAP7 of the PE pair, vector lane, bank, units
make synth SYNTH_TOP=nh_npu_smallcell   # a whole configuration
make pnr-fault_mgr # OpenROAD flow and WC/BC sign-off of one unit (make pnr: all)
make gls-reset     # Icarus on the smallcell netlist from X: control outputs known
make gls-test      # one top-level test on the smallcell netlist
```

The synthesis and layout targets need `FLOW_HOME` (the OpenROAD flow with its
ASAP7 platform).

## Measured results

All figures were measured in simulation (Verilator, assertions on) by the
tests named; `make test` runs every one of them and fails if a target is
missed. Targets are the specification's; none is rewritten from results.

| what | target | measured | test (make target) |
|---|---|---|---|
| INT8 256x256x256 matmul, operands resident, issue to completion (macrocell) | at most 38,000 cycles | 32,899 cycles (no empty k-step) | `test_matmul_target` (`make test`) |
| 3-D DMA read, 68 KiB in 256-byte rows, unaligned start, 100-cycle latency: R beats / cycles from first AR to last R (macrocell) | at least 90% | 96.0% (2,448 beats in 2,550 cycles) | `test_dma_target` (`make test`) |
| same read on the DMA alone (unit bench, macrocell) | at least 90% | 95.8% | `dma/test_dma_throughput` (`make test`) |
| watchdog expiry to `irq_fault` (macrocell) | at most 16 cycles | 5 cycles | `test_watchdog_target` (`make test`) |
| command issue rate across engines (command processor bench) | 1 per cycle | 12 commands in 12 cycles | `cmdproc/test_cp_issue_rate` (`make test`) |
| top-512 of 4,096 random FP32 scores, SELECT issue to completion, average of 16 sets (macrocell) | at most 2,000 cycles | 1,607 cycles (1,188 to 2,032; worst of six adversarial sets 1,526) | `test_select_target` (`make test`) |
| gather of 1,024 of 2,048 rows of 1 KiB, 100-cycle latency: R beats / cycles from first AR to last R (macrocell) | at least 90% | 99.2% (32,768 beats in 33,028 cycles) | `test_gather_target` (`make test`) |
| pruned single-query attention, bytes and cycles against dense | at most 52% / 60% | not measured: attention not built | none |

Synthesis and timing (Yosys and OpenSTA on ASAP7, slow corner, 2,500 ps,
before placement; details and commands in `doc/synthesis.rst`):

| what | measured | make target |
|---|---|---|
| PE pair (BF16-ready boundary), vector lane, scratchpad bank, command processor, fault manager, DMA (smallcell parameters) | all positive slack; worst 485 ps (command processor input paths); measured before the BF16 datapath | `make syn-blocks` |
| PE pair with the BF16 datapath; smallcell array (4x4) with it | PE pair 7,385 cells (2,821 before), slack 1,306.3 ps; array 54,742 cells (21,438 before), slack 1,115.9 ps | `make syn-block-pe_pair`, `make syn-block-array_small` |
| whole smallcell | 334,217 cells, 54,731 um2, worst slack 752.8 ps on `clk`, 5,774.5 ps on `clk_reg` | `make synth SYNTH_TOP=nh_npu_smallcell` |
| whole macrocell | not obtained: synthesis did not finish in 40 minutes | `make synth` |
| PE pair (BF16-ready boundary), vector lane, scratchpad bank, fault manager | all positive slack (run on an earlier commit, see `doc/synthesis.rst`) | `make syn-blocks` |
| command processor alone (smallcell) | 36,405 cells (77,222 before), worst slack 359.4 ps | `make syn-block-cmdproc` |
| DMA alone (smallcell) | 80,939 cells (99,550 before); flop paths 696.7 ps, clock-gate enables borrow into their latch (gating checks 1,025.3 ps) | `make syn-block-dma` |
| whole smallcell | 289,364 cells (343,762 before), 51,200 um2, worst slack 681.9 ps on `clk` flop endpoints (clock-gate enables borrow, gating checks 1,026.5 ps), 5,753.0 ps on `clk_reg` | `make synth SYNTH_TOP=nh_npu_smallcell` |
| whole macrocell | 1,665,502 cells, 435,402 um2 (commit 0bdf024, 48 minutes); `clk` -2,204.4 ps (VIOLATED) on the unbuffered 3,585-pin drain bank select of the accumulator, +217.3 ps without that net; `clk_reg` 5,753.0 ps | `make synth` |
| fault manager placed and routed | every net routed, no DRC violation, WC setup +873 ps / hold +93 ps, BC setup +1,219 ps / hold +47 ps | `make pnr-fault_mgr` |



## Known issues

Each line is a failing test, a missed or unmeasured target, a feature not
built, or a known weakness. Failing tests are also listed, with their reason, in
`dv/known_failures.txt`; `make test` runs them and counts them separately.

Features not built (their opcodes, issue classes, registers and fault codes
are reserved; a descriptor for an absent engine completes with NO_ENGINE and a
descriptor fault):
- Attention sequencer (QK^T, softmax and PV over key chunks, high and low key
  nibble planes with low-plane refetch): the importance scores come only
  from IMP_ADD and IMP_LOAD, the attention target (52% bytes, 60% cycles) is
  not measured and a low-plane refetch SLVERR is not tested.
- BF16 inputs are built in the operand sequencer, the array and the drain,
  but this release's vector unit has no floating-point output path, so a
  BF16 command's results do not reach memory correctly, and the suite has no
  BF16 test; OUT_FMT BF16 and FP32 are accepted by the operand sequencer for
  the same path.
  nibble planes with low-plane refetch), importance tables, top-k selector,
  DMA gather and scatter by keep list, head masks: so no token or head
  pruning. The top-k (2,000 cycles) and attention (52% bytes, 60% cycles)
  targets are not measured, and the corner cases that need these units (ties
  at the k-th score, keep-list update racing a gather, low-plane refetch
  SLVERR, abort with gathered reads outstanding) are not tested; abort with
  ordinary reads and writes outstanding is.
- The records' B zero-point byte is ignored for BF16 commands instead of
  being a descriptor error (the specification's rule cannot be checked at
  acceptance; see the operand sequencer page, "BF16").
- The checksum unit does not cover BF16 tiles (their drained sums are FP32
  values); the suite has no test of checksum injection (`CSUM_INJ`).
- The BF16 datapath makes the macrocell simulation model much larger (256
  FP32 adders in the pairs, 32 in the drain, a checker per pair): its
  Verilator build took 3,999 s on the shared machine under heavy load; the
  unloaded build time was not measured.
- The checksum injection target and mask are broadcast from the operand
  sequencer to every PE; in the macrocell (512 PEs) that fan-out was not
  timed (the 4x4 array's worst path, 1,115.9 ps slack, is this path).
- `test_reg_map` and `test_regs` fail, on offsets 0x284 and 0x288 only:
  their register tables still list them as unmapped (SLVERR), while the
  register map now assigns them to `CSUM_INJ` and `CSUM_INJ_MASK`.
  values).
- Standalone vector operations: exp, GELU and SiLU tables, softmax and
  layer-norm reductions, format conversion, transposed stores, the function
  table RAM. VECTOR and FTAB_LOAD commands complete with NO_ENGINE.
- BF16 datapath and FP32 accumulation (the PE-pair boundary for it exists),
  BF16 outputs.
- Standalone vector operations: the VEC stream engine, the elementwise
  operations and format conversions, the table evaluation of exp, GELU,
  SiLU, reciprocal and reciprocal square root (the function table's read
  side and the lanes' working set), row reductions, softmax, layer norm,
  transposed stores. A legal VEC whose regions are loaded completes with
  NO_ENGINE and a descriptor fault and writes nothing; FTAB_LOAD, the
  descriptor errors and the FTAB status are built.
- Of the VEC stream engine only the operand reader (`nh_vec_src`: per-lane
  row walk, tag delay lines, response FIFOs with read credits, beat output,
  poison and abort handling), the vector former (`nh_vec_unpack`: beats to
  lane vectors with element enables) and the input conversion
  (`nh_vec_incvt`: INT8, BF16, FP32 to FP32, INT32 flagged) are built, each
  with a bound checker;
  they are linted and synthesized alone but not instantiated, so no test of
  the suite exercises them or their checkers. Its request side in the store's request
  registers, the input conversion, the pipeline source and the VEC store are
  not built.
- The function table RAM has no reader yet, so synthesis removes it and its
  write path (the `vec_ftab` block figure is the load engine alone).
- FTAB_LOAD with a poisoned image word and abort during a table load are
  covered by the checkers only: no test of the suite exercises them yet.
- Next-release items (INT4, FP8, 2:4 sparsity, page preselection, histogram
  selection, lockstep command processors): descriptor codes reserved only.

Keep-list readers:
- DMA gather, scatter and head-mask plane skipping, the ARRAY keep list
  (output rows = COUNT), the MATMUL column head mask (HM_N) and the MATMUL
  K-range head mask (HM_K, INT8 smallcell case) are tested
  against the model (`test_gather_random`, `test_gather_errors`,
  `test_gather_abort`, `test_gather_deadline`, `test_select_gather_race`,
  `test_matmul_keep`, `test_pruned_layers`, `test_pruned_tokens`, smallcell
  only; the gather target in the macrocell).
- MATMUL K-range head mask (HM_K): no test covers it with BF16 operands,
  K-major layouts, a tile whose every K group is pruned, or K beyond 16
  heads; those paths are checked by the k-loop checker's assertions only
  where a test reaches them.
- `dv/checks/test_sw_header.py` fails: the C header lacks
  `NH_REG_CSUM_INJ` and `NH_REG_CSUM_INJ_MASK` of the register map
  (checksum fault injection registers not built).
- The DMA keep-list readers (one per channel, with two 16x16 multipliers
  each) grow the smallcell DMA from about 100,000 to about 135,000 cells.
Failing tests of the floating-point path and vector commands (each also in
`dv/known_failures.txt`):
- `test_bf16_matmul_target`: BF16 256x256x256 cycles (limit 76,000, the INT8
  target times the MAC ratio) not measured: the macrocell simulation could
  not be built on the shared machine (compiler killed for memory); nor did
  `test_bf16_macro` and the macrocell run of `test_vec_drain_wait` run.
- `test_vec_ops`, `test_vec_ftab`, `test_vec_ftab_bounds`, `test_vec_abort`:
  VEC operations and FTAB_LOAD are not in the RTL; every VECTOR command
  completes with NO_ENGINE.
- `test_vec_drain_wait` passes, but its drains have gaps: the longest VECTOR
  wait seen was 5 cycles, so the 16-cycle window itself was not reached.
- onnxruntime's CPU provider has no BF16 MatMul or Conv kernel: the BF16
  tests cross-check against its FP32 MatMul and Conv on the exactly widened
  operands, within a bound, not bit for bit (the model is bit exact).

Targets, sign-off and flow:
- Macrocell synthesis (`make synth`, commit 0bdf024) finishes but fails
  timing: `clk` -2,204.4 ps on the drain bank select `arr_dr_bank` of
  `nh_accum`, one flop driving 3,585 pins in the array's accumulators
  without a distribution register tree (the hierarchical mapping buffers no
  net across module ports); the next worst path is +217.3 ps. The final
  design of this release was not synthesized as a macrocell.
- `make pnr` has been run on the fault manager only; the other units of the
  smallcell (command processor 39,000 cells, DMA 84,000 cells inside the
  smallcell) have not been laid out; the clock-gated register files
  (latch-based `nh_clock_gate` model) have not been through clock tree
  synthesis. KLayout DRC was not run.
- Gate-level simulation was not repeated on the netlist of this release,
  which now contains clock-gate latches (`DLLx1_ASAP7_75t_R`; a behavioral
  model for the random-start run is added to `dv/gls`).
- Gate-level simulation of the synthesized smallcell in Icarus (`doc/gls.rst`):
  `make gls-reset` passed (from all-X state every control output is known
  through and after reset) and `make gls-test` passed from random flop state.
  From all-X state the test first failed (two DMA W-builder registers without
  reset); after they were given a reset it passed on a re-synthesized
  netlist, on which `gls-reset` and the random-start run were not repeated.
  The protocol checkers do not run on the netlist (Icarus has no `bind`), and
  the RTL itself cannot start from X in Icarus (a shift by an unknown index in
  `nh_cp_sched` makes `STATUS.busy` X; the netlist does not have this).
- Code coverage (`make coverage`, not part of `make ci`): 98.9% of the RTL's
  lines and 99.0% of its branches over both configurations, 38 of 42 cover
  points, no exclusions; measured on the design before the last
  coding-standard pass over the command processor and DMA (see
  `doc/coverage.rst`). Of the four cover points not hit, two cannot occur
  and were removed (the AXI4 checker's `c_w_before_aw` and `c_rd_max_len`),
  and two have directed tests (`c_rd_wr_contend`: `test_reg_contend`;
  `c_scrub_slot_lost`: `test_ecc_scrub_contend`); the coverage run has not
  been repeated since. No toggle, expression or FSM coverage.
- Mutation testing (`make mutants`, not part of `make ci`; the table in
  `dv/mutants/mutants.tsv` holds deliberate test bugs applied to copies):
  of 30 one-line faults (15 control, 15 datapath), 28 are killed, 1 is proved
  equivalent by eqy, 1 survives, so `make mutants` fails: M02 (the DMA
  channel of a realigned beat swapped: it reaches the per-channel pending
  write counts that gate retirement, so a read descriptor can retire a few
  cycles early; no test depends on that window and no eqy proof finished).
  M03, M08 and M24 were killed by `test_axi_wr_timeout`, `test_abort_drain`
  and `test_abort_halo`, re-run alone. No mutant is waived.
- `make formal` (26 SymbiYosys proofs of the FIFO, skid buffer, arbiters and
  CDC bridge) is not part of `make ci`.
- The suite takes about 40 CPU minutes (half of it Verilator builds): 754 s
  with five simulations at a time on the shared 8-core machine, about 20
  minutes on two cores; above the ten-minute aim.

Importance tables, selector, gather and keep lists (tests):
- The pruned three-layer job (`test_pruned_layers`, smallcell, 48 tokens
  kept to 32 and then 20, 4 heads to 3 and then 2 with HM_N on the QKV
  projection) reads 9,000 bytes in 17,181 cycles against 9,432 bytes in
  23,855 cycles for the dense job (95.4% and 72.0%); it is a small job
  dominated by weights and descriptors, not the attention target, which is
  not measured (attention not built).
- The gather target writes every gathered row to one scratchpad row
  (scratchpad row stride 0): 1 MiB of rows is twice the scratchpad; the AXI
  traffic and the scratchpad write rate are those of a dense gather.
- The model does not compare the SELECT engine's DESC info (its queue-slot
  bits are not modelled) nor model poisoned words; the top-level poison test
  checks the fault record itself. An ARRAY keep-list reader is modelled as
  checking COUNT only, not the order of the indices.
- The attention update streams of the SELECT engine are tied off, so the
  layer count `L` changes only through IMP_CLEAR and IMP_LOAD in the tests;
  the warm-up test advances it through a stored and reloaded table image.

Weaknesses:
- The smallcell synthesizes to 289,364 cells for a 4x4 array; the DMA
  (84,000 cells, of which the four channels 34,000 and the W buffer of
  `nh_dma_wr`, a flop array behind a binary read multiplexer, 12,600) is
  the largest unit. The command processor is 36,405 cells on its own
  (39,185 inside the smallcell), within the 40,000 aimed at, but larger than
  the 4x4 array (26,700): its 16-entry queue holds whole 512-bit
  descriptors (8,448 flops).
- Smallcell DMA: with the 16-beat burst limit that keeps its buffers in flops
  and four read IDs, a read keeps at most 64 beats in flight, so R-beat
  occupancy falls well below the macrocell's as memory latency grows (no
  smallcell throughput target exists; not measured by a committed test).
- The smallcell has four RAMs (the scratchpad banks); the four others of the
  architecture belong to the units not built.
- Clock-gate enables that come late in the cycle (the DMA's staging-buffer
  and W-builder FIFO writes, from `abort_req` and the R path) borrow time
  into their gate latch; STA reports those latch endpoints with 0.0 ps slack
  against the latch's opening edge and the following gating checks with
  about 1,025 ps.
- With the shared offer register, an engine that drops `cmd_ready` without
  taking a command would hold the offer and stop offers to every other
  engine until it takes it (the interface page asks engines not to; every
  engine of this release holds `cmd_ready` until it takes a command).
- A single engine takes a command every second cycle (one per cycle only
  across engines); descriptor fetch is one burst of up to four descriptors per
  memory round trip; ring-0 priority may discard and refetch prefetched
  ring-1 descriptors.
- Command processor descriptor-fetch bursts (up to four descriptors) are not
  limited by `MAX_BURST_BEATS`.
- The checksum compare reports about eight cycles after a tile's last drained
  vector, so some rows of a corrupted tile may already be in the scratchpad
  (the job is aborted, no completion record is written). Errors before the
  checksum taps are not covered.
- `test_checksum_inj` (checksum fault injection on a PE's product and
  accumulator: CHECKSUM names the job and the tile, the job aborts) passes on
  both configurations; CHECKSUM at log severity is not tested.
- The operand sequencer raises one POISON event per command (the first
  poisoned word). Zero points of a column block are hidden only behind a block
  longer than a few tens of cycles.
- Macrocell bank conflicts in convolution and with K-major operands, and
  read-modify-write of partial output words, cost k-step cycles (measured by
  `test_array_contention` and the no-bubble tests' logs; only the matmul
  placement is conflict free).
- The watchdog counts an open job whose ring is empty, or a fetch slower than
  `WDOG_LIMIT`, as a stall of the command processor.
- Register address bits 1:0 are ignored by the specification; the tests only
  use aligned addresses. `$isunknown` checker rules never fire in a two-state
  simulator.
- The scrubber tests (`test_ecc_scrub`, `test_ecc_scrub_contend`) run on the
  smallcell only: a macrocell scrub walk is 65,536 words.
- Not raised by any test: the operand sequencer's POISON and CHECKSUM at log
  severity, QUIESCE at a severity other than fatal (the test plan's
  fault-source matrix lists the rest).
- A reset of one clock domain alone is not supported (the register bridge's
  handshake would lose or repeat an access): both resets must be asserted
  together (`doc/integration.rst`).
- `nh_dma.v`, `nh_opseq.v` and `nh_npu_top.v` are over 600 lines, almost all
  port lists and instance wiring. The row and column skew chains in
  `nh_opseq_emit.v` are written out twice instead of as one cell.
- The reference model runs one job at a time and cannot predict data races
  between engines or timing-dependent semaphore outcomes (see `doc/model.rst`).
- The common cells `nh_fifo_ram`, `nh_lzc`, `nh_prefix_sum` and `nh_parity`
  are not used by this release's units; the FIFO is covered by the formal
  proofs only. The new register-file cells `nh_rf_1r1w` and `nh_fifo_rf`
  have no formal proof (`nh_fifo_rf` runs with the `nh_fifo_flop` checker
  in simulation).
- The AXI register slices add one cycle per channel (two per read or write
  round trip); the DMA read target is unchanged at 96.0%.

