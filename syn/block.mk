# Synthesis and timing (included by the top-level Makefile).
#   make syn-blocks   Yosys synthesis to ASAP7 cells and OpenSTA setup timing
#                     at 2.5 ns, slow corner, of each block below; prints one
#                     line per block and fails when a report is missing or
#                     unparsable or a block has negative setup slack
#   make syn-block-B  one block B of SYN_BLOCKS
#   make synth        the same for a whole configuration (SYNTH_TOP, the
#                     macrocell by default) with the RAM wrappers' arrays
#                     above the flop limit mapped to the fakeram macros and
#                     the top-level constraints
#   make pnr          layout of the smallcell, unit by unit, with the stock
#                     OpenROAD flow, and its sign-off check
# Needs FLOW_HOME (the OpenROAD flow and its ASAP7 platform).

BUILD        ?= build
FILELIST     ?= rtl/nh_npu.f
SYN_FILELIST ?= $(FILELIST)
SYN_BUILD    ?= $(BUILD)/syn
SYN_PERIOD   ?= 2500
SYN_PATHS    ?= 1

ASAP7_DIR    ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB    := $(ASAP7_DIR)/lib/NLDM
# Slow-corner RVT standard cells: the platform's WC_NLDM_LIB_FILES.
SYN_DFF_LIB  := $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYN_LIBS     := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(SYN_DFF_LIB) \
                $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
# SRAM macros of the platform used by the RAM wrappers' macro branch.
SYN_MACRO_LIBS := $(ASAP7_LIB)/fakeram7_256x32.lib \
                  $(ASAP7_LIB)/fakeram7_2048x39.lib \
                  $(ASAP7_LIB)/fakeregfile_128x64.lib
# The platform's DONT_USE_CELLS.
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Blocks: top module, the instance of it in the smallcell (SYN_INST, a path
# below nh_npu_smallcell), port delay in percent of the period, and whether
# the RAM wrappers' macro arrays become SRAM macros. Each block is built
# with the parameters of that instance: syn/unit_params.py elaborates the
# smallcell with slang and reads every overridable parameter of the instance,
# so the block is the netlist that the smallcell holds there (the values
# nh_npu_top and the wrappers between derive, not a retyped copy). All
# instances of a repeated block have the same parameters. SYN_PARAMS_B on
# the command line replaces the derived parameters of block B ("NAME=VALUE
# ...", for instance another configuration's).
# Units (register unit, command processor, fault manager, DMA and the
# others with 40%) take the top-level 40% on their registered ports. The two
# halves of a PE (multiplier with the operand links, two-bank accumulator),
# the PE pair, the vector lane, the function table and the scratchpad bank
# sit inside a unit with their ports wired to the unit's flops, and take 10%
# (a flop's clock-to-output and local wiring). The bank's RAM and the
# function table's are SRAM macros.
SYN_BLOCKS := pe_mul pe_acc pe_pair array_small vec_lane vec_ftab vec_src vec_unpack vec_incvt \
              vec_eng vec_att vec_att_lane vector vec_fnu vec_fnu_lane vec_ftws vec_red \
              vec_mpass spad_bank \
              regs cmdproc cp_lscmp \
              fault_mgr dma imptab topk topk_hist select attn opseq
# Blocks of the macrocell's parameters, run one at a time on request (make
# syn-block-B), not by syn-blocks: each takes far longer than the smallcell
# blocks (array_macro: 17 to 24 minutes of Yosys on a loaded machine, then
# OpenSTA of about 1.9 million cells, about 10 minutes with SYN_PATHS 10;
# OpenSTA on that netlist peaked at 6.7 GB in a run with wider reports).
SYN_BLOCKS_MACRO := array_macro
SYN_TOP_pe_mul         := nh_pe_mul
SYN_INST_pe_mul        := u_top.u_array.g_row[0].g_pair[0].u_pair.g_pe[0].u_mul
SYN_PORT_PCT_pe_mul    := 10
SYN_TOP_pe_acc         := nh_pe_acc
SYN_INST_pe_acc        := u_top.u_array.g_row[0].g_pair[0].u_pair.g_pe[0].u_acc
SYN_PORT_PCT_pe_acc    := 10
SYN_TOP_pe_pair        := nh_pe_pair
SYN_INST_pe_pair       := u_top.u_array.g_row[0].g_pair[0].u_pair
SYN_PORT_PCT_pe_pair   := 10
SYN_TOP_array_small    := nh_mac_array
SYN_INST_array_small   := u_top.u_array
SYN_PORT_PCT_array_small := 10
SYN_TOP_vec_lane       := nh_vec_lane
SYN_INST_vec_lane      := u_top.u_vector.u_core.u_pipe.g_lane[0].u_lane
SYN_PORT_PCT_vec_lane  := 10
SYN_TOP_vec_ftab       := nh_vec_ftab
SYN_INST_vec_ftab      := u_top.u_vector.u_seq.u_ftab
SYN_PORT_PCT_vec_ftab  := 10
SYN_RAMS_vec_ftab      := 1
SYN_TOP_vec_src        := nh_vec_src
SYN_INST_vec_src       := u_top.u_vector.u_seq.u_vops.u_eng.u_walk.g_walk[0].u_src
SYN_PORT_PCT_vec_src   := 10
SYN_TOP_vec_unpack     := nh_vec_unpack
SYN_INST_vec_unpack    := u_top.u_vector.u_seq.u_vops.u_eng.u_walk.g_walk[0].u_unpack
SYN_PORT_PCT_vec_unpack := 10
SYN_TOP_vec_incvt      := nh_vec_incvt
SYN_INST_vec_incvt     := u_top.u_vector.u_seq.u_vops.u_eng.u_walk.g_cvt[0].u_incvt
SYN_PORT_PCT_vec_incvt := 10
SYN_TOP_vec_eng        := nh_vec_eng
SYN_INST_vec_eng       := u_top.u_vector.u_seq.u_vops.u_eng
SYN_PORT_PCT_vec_eng   := 10
# The whole vector unit, its function table as a macro; it sits between
# registered unit ports, so 40% as for the units.
SYN_TOP_vector         := nh_vector
SYN_INST_vector        := u_top.u_vector
SYN_PORT_PCT_vector    := 40
SYN_RAMS_vector        := 1
# Function evaluation unit: the whole unit, one of its lanes and its working
# set (inside the vector unit: 10%).
SYN_TOP_vec_fnu        := nh_vec_fnu
SYN_INST_vec_fnu       := u_top.u_vector.u_core.u_pipe.u_fnu
SYN_PORT_PCT_vec_fnu   := 10
SYN_TOP_vec_fnu_lane   := nh_vec_fnu_lane
SYN_INST_vec_fnu_lane  := u_top.u_vector.u_core.u_pipe.u_fnu.g_lane[0].u_lane
SYN_PORT_PCT_vec_fnu_lane := 10
SYN_TOP_vec_ftws       := nh_vec_ftws
SYN_INST_vec_ftws      := u_top.u_vector.u_core.u_pipe.u_fnu.u_ws
SYN_PORT_PCT_vec_ftws  := 10
# Attention VEC operations (readers, datapath, row scalars, token beats),
# inside the vector unit.
SYN_TOP_vec_att        := nh_vec_att
SYN_INST_vec_att       := u_top.u_vector.u_seq.u_vops.u_att
SYN_PORT_PCT_vec_att   := 10
# ATT_P2 and ATT_IMP on the lanes: input conversion, lane items, ATT_IMP's
# partials (inside nh_vec_att).
SYN_TOP_vec_att_lane   := nh_vec_att_lane
SYN_INST_vec_att_lane  := u_top.u_vector.u_seq.u_vops.u_att.u_dp.u_lane
SYN_PORT_PCT_vec_att_lane := 10
# Multi-pass sequencing (SILU, GELU) with its two operand FIFOs (inside the
# vector unit: 10%).
SYN_TOP_vec_mpass      := nh_vec_mpass
SYN_INST_vec_mpass     := u_top.u_vector.u_core.u_pipe.u_mpass
SYN_PORT_PCT_vec_mpass := 10
# Row-reduction unit of the VEC stream engine.
SYN_TOP_vec_red        := nh_vec_red
SYN_INST_vec_red       := u_top.u_vector.u_seq.u_vops.u_eng.u_rred.u_red
SYN_PORT_PCT_vec_red   := 10
SYN_TOP_spad_bank      := nh_spad_bank
SYN_INST_spad_bank     := u_top.u_spad.g_bank[0].u_bank
SYN_PORT_PCT_spad_bank := 10
SYN_RAMS_spad_bank     := 1
# Register unit: AXI4-Lite slave and the bridge's source side on clk_reg,
# register file and fault manager on clk.
SYN_TOP_regs           := nh_regs
SYN_INST_regs          := u_top.u_regs
SYN_PORT_PCT_regs      := 40
# The command processor: one copy of the lockstep pair (the main copy; the
# shadow is the same module with the same parameters), and the pair's
# comparator with the shadow's input delay lines, a unit of its own.
SYN_TOP_cmdproc        := nh_cmdproc
SYN_INST_cmdproc       := u_top.u_cmdproc.u_main
SYN_PORT_PCT_cmdproc   := 40
SYN_TOP_cp_lscmp       := nh_cp_lscmp
SYN_INST_cp_lscmp      := u_top.u_cmdproc.g_lockstep.u_cmp
SYN_PORT_PCT_cp_lscmp  := 40
SYN_TOP_fault_mgr      := nh_fault_mgr
SYN_INST_fault_mgr     := u_top.u_regs.u_fault_mgr
SYN_PORT_PCT_fault_mgr := 40
SYN_TOP_dma            := nh_dma
SYN_INST_dma           := u_top.u_dma
SYN_PORT_PCT_dma       := 40
SYN_RAMS_dma           := 1
# SELECT engine units, smallcell parameters, RAMs as macros: the importance
# tables (table RAM, update pipeline, table commands), the top-k selector
# (partition FIFOs, pivot ranking, keep-list writer) and the whole engine
# (both, with the issue port and the descriptor checks).
SYN_TOP_imptab         := nh_imptab
SYN_INST_imptab        := u_top.u_select.u_imptab
SYN_PORT_PCT_imptab    := 40
SYN_RAMS_imptab        := 1
SYN_TOP_topk           := nh_topk
SYN_INST_topk          := u_top.u_select.u_topk
SYN_PORT_PCT_topk      := 40
SYN_RAMS_topk          := 1
# The selector's mass-select histogram (lanes, scans, product), inside the
# selector: its inputs come from the selector's flops and the FIFO slices'
# read data, its outputs go to the selector's flops and the slices' ports
# (10%; the whole selector's run covers the RAM paths with the macros).
SYN_TOP_topk_hist      := nh_topk_hist
SYN_INST_topk_hist     := u_top.u_select.u_topk.u_hist
SYN_PORT_PCT_topk_hist := 10
# Operand sequencer, smallcell parameters (4 x 4 array, 16 KiB in 4 banks,
# one A lane, one B lane and the parameter lane): all flops, no RAM.
SYN_TOP_opseq          := nh_opseq
SYN_INST_opseq         := u_top.u_opseq
SYN_PORT_PCT_opseq     := 40
SYN_TOP_select         := nh_select
SYN_INST_select        := u_top.u_select
SYN_PORT_PCT_select    := 40
SYN_RAMS_select        := 1
# Attention sequencer, smallcell parameters (no RAM): setup checks, slot and
# record reads and writes, sub-command scheduler and descriptor builder.
SYN_TOP_attn           := nh_attn
SYN_INST_attn          := u_top.u_attn
SYN_PORT_PCT_attn      := 40
# The macrocell's MAC array with its drain control (nh_array_accum, a block
# wrapper connecting nh_mac_array and nh_accum as nh_npu_top does), so that
# the drain select's paths from the drain control through the array back
# into it are timed. Its parameters are the macrocell's own
# (nh_npu_macrocell sets them on nh_npu_top, which passes them unchanged);
# they are given here because the slang elaboration of the whole macrocell
# that syn/unit_params.py runs takes about half an hour and 11 GB. The
# hierarchy is kept, as make synth keeps it (the pair is mapped once); the
# array's ports come from the sequencer's skew registers and the drain's
# go to the vector unit's registers (10%).
SYN_TOP_array_macro    := nh_array_accum
SYN_FILES_array_macro  := syn/blocks/array_macro.f
SYN_FIXED_PARAMS_array_macro := ARRAY_ROWS=32 ARRAY_COLS=16 VEC_LANES=32
SYN_FLATTEN_array_macro := 0
SYN_PORT_PCT_array_macro := 10

# Memory mapping settings of synth.tcl and the macro Liberty files of sta.tcl.
SYN_RAM_ENV = MACRO_LIBS="$(SYN_MACRO_LIBS)" RAM_LIB=syn/asap7/fakeram.lib.txt \
              RAM_MAP=syn/asap7/fakeram_map.v
SYN_RAM_ENV_1 = $(SYN_RAM_ENV)
SYN_STA_LIBS_1 = $(SYN_MACRO_LIBS)

# One summary line from an OpenSTA report ($(1)) and a Yosys cell report
# ($(3), its last section: the whole design) of block $(2): worst setup
# slack, cells, macros, area, total
# negative slack and the worst slack of each path group (the clocks at the
# top level; in2reg, reg2reg, reg2out and in2out for a block). Exits 1 when
# a section is missing, a figure is not a number, or the constraint check
# reports anything.
SYN_SUMMARY = awk -v blk=$(2) ' \
  FNR == 1 { file++ } \
  file == 2 && /^=== / { macros = 0; next } \
  file == 2 && / cells$$/ { cells = $$1; area = $$2; next } \
  file == 2 && /^ +[0-9]+ +[-0-9.E+]+ +fake/ { macros += $$1; next } \
  file == 2 { next } \
  /^== check_setup/ { sec = "setup"; seen["setup"] = 1; next } \
  /^== / { sec = $$2; seen[sec] = 1; next } \
  sec == "setup" && NF > 0 { setup_msgs++ } \
  /^Path Group:/ { grp = $$3 } \
  /slack \((MET|VIOLATED)\)/ { paths++; if (!(grp in gs)) { gs[grp] = $$1; gl = gl " " grp } } \
  sec == "report_worst_slack" && /^worst slack max/ { ws = $$4 } \
  sec == "report_tns" && /^tns max/ { tns = $$3 } \
  END { \
    num = "^-?[0-9]+(\\.[0-9]+)?$$"; \
    if (!seen["setup"] || !seen["report_checks"] || !seen["report_wns"] || \
        !seen["report_tns"] || !seen["report_worst_slack"] || paths == 0 || \
        ws !~ num || tns !~ num || cells !~ /^[0-9]+$$/ || setup_msgs > 0) { \
      printf "%-16s ERROR: report incomplete or constraint check failed\n", blk; \
      exit 1 } \
    n = split(gl, g, " "); groups = ""; \
    for (i = 1; i <= n; i++) groups = groups sprintf("  %s %.1f", g[i], gs[g[i]]); \
    printf "%-16s slack %8.1f ps %-8s cells %7d  macros %3d  area %8.0f um2  TNS %.1f ps |%s\n", \
      blk, ws, (ws < 0 ? "VIOLATED" : "MET"), cells, macros, area, tns, groups }' $(1) $(3)

.PHONY: syn-blocks $(addprefix syn-block-,$(SYN_BLOCKS) $(SYN_BLOCKS_MACRO))

syn-blocks: $(addprefix syn-block-,$(SYN_BLOCKS))
	@echo "== block timing at $(SYN_PERIOD) ps, ASAP7 slow corner"
	@fail=0; for b in $(SYN_BLOCKS); do \
	  test -s $(SYN_BUILD)/$$b/summary.txt || { echo "$$b: no summary"; fail=1; continue; }; \
	  cat $(SYN_BUILD)/$$b/summary.txt; \
	  grep -q -e VIOLATED -e ERROR $(SYN_BUILD)/$$b/summary.txt && fail=1; \
	done; exit $$fail

# A block's sources are SYN_FILELIST unless it names its own (SYN_FILES_B);
# its parameters are derived from its smallcell instance unless it gives
# them (SYN_FIXED_PARAMS_B) or the command line does (SYN_PARAMS_B);
# SYN_FLATTEN_B 0 keeps its hierarchy.
$(addprefix syn-block-,$(SYN_BLOCKS) $(SYN_BLOCKS_MACRO)): syn-block-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_BUILD)/$*
	@rm -f $(SYN_BUILD)/$*/summary.txt $(SYN_BUILD)/$*/sta.rpt $(SYN_BUILD)/$*/*.stat
	@$(if $(filter command line,$(origin SYN_PARAMS_$*)), \
	  echo "$(SYN_PARAMS_$*)", \
	  $(if $(SYN_FIXED_PARAMS_$*), \
	  echo "$(SYN_FIXED_PARAMS_$*)", \
	  python3 syn/unit_params.py --filelist $(SYN_FILELIST) '$(SYN_INST_$*)')) \
	  > $(SYN_BUILD)/$*/params.txt
	@echo "synthesis: $* ($(SYN_TOP_$*) $$(cat $(SYN_BUILD)/$*/params.txt))"
	@TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) TOP=$(SYN_TOP_$*) \
	  FILELIST=$(or $(SYN_FILES_$*),$(SYN_FILELIST)) \
	  $(if $(SYN_FLATTEN_$*),FLATTEN=$(SYN_FLATTEN_$*)) \
	  PARAMS="$$(cat $(SYN_BUILD)/$*/params.txt)" $(SYN_RAM_ENV_$(SYN_RAMS_$*)) \
	  DFF_LIB=$(SYN_DFF_LIB) LIBS="$(SYN_LIBS)" DONT_USE="$(SYN_DONT_USE)" \
	  PERIOD=$(SYN_PERIOD) NETLIST=$(SYN_BUILD)/$*/$(SYN_TOP_$*).v \
	  yosys -q -l $(SYN_BUILD)/$*/yosys.log -c syn/synth.tcl > /dev/null 2>&1 || \
	  { grep -m5 -i error $(SYN_BUILD)/$*/yosys.log; exit 1; }
	@TOP=$(SYN_TOP_$*) NETLIST=$(SYN_BUILD)/$*/$(SYN_TOP_$*).v \
	  LIBS="$(SYN_LIBS) $(SYN_STA_LIBS_$(SYN_RAMS_$*))" \
	  SDC=syn/block.sdc PORT_PCT=$(SYN_PORT_PCT_$*) PATHS=$(SYN_PATHS) \
	  sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/$*/sta.rpt 2>&1 || \
	  { tail -5 $(SYN_BUILD)/$*/sta.rpt; exit 1; }
	@$(call SYN_SUMMARY,$(SYN_BUILD)/$*/sta.rpt,$*,$(SYN_BUILD)/$*/$(SYN_TOP_$*).v.stat) \
	  > $(SYN_BUILD)/$*/summary.txt || { cat $(SYN_BUILD)/$*/summary.txt; exit 1; }

# Whole configuration, with the top-level constraints. The hierarchy is kept
# (abc maps one module at a time, which keeps the run of the macrocell
# short); module ports are therefore not optimized across.
SYNTH_TOP ?= nh_npu_macrocell
SYNTH_DIR := $(SYN_BUILD)/$(SYNTH_TOP)

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/summary.txt $(SYNTH_DIR)/sta.rpt $(SYNTH_DIR)/*.stat
	@echo "synthesis: $(SYNTH_TOP)"
	@TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) TOP=$(SYNTH_TOP) FILELIST=$(SYN_FILELIST) PARAMS="" \
	  DFF_LIB=$(SYN_DFF_LIB) LIBS="$(SYN_LIBS)" DONT_USE="$(SYN_DONT_USE)" \
	  $(SYN_RAM_ENV) FLATTEN=0 \
	  PERIOD=$(SYN_PERIOD) NETLIST=$(SYNTH_DIR)/$(SYNTH_TOP).v \
	  yosys -q -l $(SYNTH_DIR)/yosys.log -c syn/synth.tcl > /dev/null 2>&1 || \
	  { grep -m5 -i error $(SYNTH_DIR)/yosys.log; exit 1; }
	@TOP=$(SYNTH_TOP) NETLIST=$(SYNTH_DIR)/$(SYNTH_TOP).v \
	  LIBS="$(SYN_LIBS) $(SYN_MACRO_LIBS)" SDC="syn/nh_npu.sdc syn/preplace.sdc" \
	  PATHS=5 sta -no_init -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/sta.rpt 2>&1 || \
	  { tail -5 $(SYNTH_DIR)/sta.rpt; exit 1; }
	@$(call SYN_SUMMARY,$(SYNTH_DIR)/sta.rpt,$(SYNTH_TOP),$(SYNTH_DIR)/$(SYNTH_TOP).v.stat) \
	  > $(SYNTH_DIR)/summary.txt || { cat $(SYNTH_DIR)/summary.txt; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt
	@! grep -q -e VIOLATED -e ERROR $(SYNTH_DIR)/summary.txt

# Layout of the smallcell with the stock OpenROAD flow (outside the
# per-landing checks). The smallcell synthesizes to about 300,000 cells, far
# past the 40,000 of a whole-design layout, so each unit (PNR_UNITS, the
# children of nh_npu_top; the command processor pair as its two parts, one
# copy of nh_cmdproc, laid out once for both identical copies, and the
# comparator cp_lscmp) is laid out on its own from syn/orfs/config.mk and syn/nh_npu.sdc, and then
# checked by syn/orfs/signoff.tcl: setup and hold at the WC and BC corners on
# extracted parasitics, every signal net routed, no detailed-route violation.
# make pnr-U runs one unit U; make pnr-fault_mgr lays out the fault manager,
# the largest part of the register unit, on its own.
PNR_UNITS ?= regs cmdproc cp_lscmp dma spad opseq array accum vector select attn
PNR_WORK  ?= $(abspath $(BUILD)/orfs)
PNR_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath syn/orfs/config.mk) WORK_HOME=$(PNR_WORK)

PNR_PARTS  = $(PNR_UNITS) fault_mgr

.PHONY: pnr $(addprefix pnr-,$(PNR_PARTS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	@for u in $(PNR_UNITS); do cat $(PNR_WORK)/signoff_$$u.txt; done

$(addprefix pnr-,$(PNR_PARTS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_WORK)/signoff_$*.txt
	@echo "layout: $*"
	@TMPDIR=/tmp $(PNR_FLOW) NH_UNIT=$* finish > $(PNR_WORK)/flow_$*.log 2>&1 || \
	  { tail -20 $(PNR_WORK)/flow_$*.log; exit 1; }
	@$(PNR_FLOW) NH_UNIT=$* RUN_SCRIPT=$(abspath syn/orfs/signoff.tcl) \
	  RUN_LOG_NAME_STEM=signoff run > $(PNR_WORK)/signoff_$*.log 2>&1; \
	  grep '^signoff:' $(PNR_WORK)/signoff_$*.log | sed 's/^/$* /' > $(PNR_WORK)/signoff_$*.txt; \
	  cat $(PNR_WORK)/signoff_$*.txt; \
	  grep -q 'result PASS' $(PNR_WORK)/signoff_$*.txt
