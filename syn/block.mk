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
# Needs FLOW_HOME (the OpenROAD flow, for the ASAP7 platform files).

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

# Blocks: top module, parameter overrides and port delay in percent of the
# period. The scratchpad bank has 32 rows (2,304 bits) so that its RAM stays
# flops; the DMA has the smallcell parameters; the others have their
# defaults (macrocell values). Units (command processor, fault manager, DMA)
# take the top-level 40% on their registered ports; the PE, the array, the
# vector lane and the bank sit inside a unit with their ports wired to the
# unit's flops, and take 10% (a flop's clock-to-output and local wiring).
SYN_BLOCKS := pe array2x2 vec_lane spad_bank cmdproc fault_mgr dma
SYN_TOP_pe             := nh_pe
SYN_PARAMS_pe          :=
SYN_PORT_PCT_pe        := 10
SYN_TOP_array2x2       := nh_mac_array
SYN_PARAMS_array2x2    := ARRAY_ROWS=2 ARRAY_COLS=2 DR_ROWS=1
SYN_PORT_PCT_array2x2  := 10
SYN_TOP_vec_lane       := nh_vec_lane
SYN_PARAMS_vec_lane    :=
SYN_PORT_PCT_vec_lane  := 10
SYN_TOP_spad_bank      := nh_spad_bank
SYN_PARAMS_spad_bank   := ROWS=32
SYN_PORT_PCT_spad_bank := 10
SYN_TOP_cmdproc        := nh_cmdproc
SYN_PARAMS_cmdproc     :=
SYN_PORT_PCT_cmdproc   := 40
SYN_TOP_fault_mgr      := nh_fault_mgr
SYN_PARAMS_fault_mgr   :=
SYN_PORT_PCT_fault_mgr := 40
SYN_TOP_dma            := nh_dma
SYN_PARAMS_dma         := AXI_DATA_W=64 AXI_ID_W=3 RD_BURSTS=4 WR_BURSTS=2 SPAD_KB=16
SYN_PORT_PCT_dma       := 40

# One summary line from an OpenSTA report ($1): worst slack overall and of
# the flop-to-flop group; exits 1 when a section is missing or a slack is
# not a number.
SYN_SUMMARY = awk -v blk=$(2) ' \
  /^== check_setup/ { sec = "setup"; seen["setup"] = 1; next } \
  /^== / { sec = $$2; seen[sec] = 1; next } \
  sec == "setup" && NF > 0 { setup_msgs++ } \
  /^Path Group:/ { grp = $$3 } \
  /slack \((MET|VIOLATED)\)/ { paths++; if (grp == "reg2reg") r2r = $$1 } \
  sec == "report_worst_slack" && /^worst slack max/ { ws = $$4 } \
  sec == "report_tns" && /^tns max/ { tns = $$3 } \
  END { \
    num = "^-?[0-9]+(\\.[0-9]+)?$$"; \
    if (!seen["setup"] || !seen["report_checks"] || !seen["report_wns"] || \
        !seen["report_tns"] || !seen["report_worst_slack"] || paths == 0 || \
        ws !~ num || tns !~ num || setup_msgs > 0) { \
      printf "%-10s ERROR: report incomplete or constraint check failed (%s)\n", blk, FILENAME; \
      exit 1 } \
    if (r2r == "") r2r = "none"; \
    printf "%-10s worst setup slack %8.1f ps (%s)  reg2reg %8s ps  TNS %9.1f ps\n", \
      blk, ws, (ws < 0 ? "VIOLATED" : "MET"), r2r, tns }' $(1)

.PHONY: syn-blocks $(addprefix syn-block-,$(SYN_BLOCKS))

syn-blocks: $(addprefix syn-block-,$(SYN_BLOCKS))
	@echo "== block timing at $(SYN_PERIOD) ps, ASAP7 slow corner"
	@fail=0; for b in $(SYN_BLOCKS); do \
	  test -s $(SYN_BUILD)/$$b/summary.txt || { echo "$$b: no summary"; fail=1; continue; }; \
	  cat $(SYN_BUILD)/$$b/summary.txt; \
	  grep -q -e VIOLATED -e ERROR $(SYN_BUILD)/$$b/summary.txt && fail=1; \
	done; exit $$fail

$(addprefix syn-block-,$(SYN_BLOCKS)): syn-block-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_BUILD)/$*
	@rm -f $(SYN_BUILD)/$*/summary.txt
	@echo "synthesis: $* ($(SYN_TOP_$*) $(SYN_PARAMS_$*))"
	@TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) TOP=$(SYN_TOP_$*) FILELIST=$(SYN_FILELIST) PARAMS="$(SYN_PARAMS_$*)" \
	  DFF_LIB=$(SYN_DFF_LIB) LIBS="$(SYN_LIBS)" DONT_USE="$(SYN_DONT_USE)" \
	  PERIOD=$(SYN_PERIOD) NETLIST=$(SYN_BUILD)/$*/$(SYN_TOP_$*).v \
	  yosys -q -l $(SYN_BUILD)/$*/yosys.log -c syn/synth.tcl > /dev/null 2>&1 || \
	  { grep -m5 -i error $(SYN_BUILD)/$*/yosys.log; exit 1; }
	@TOP=$(SYN_TOP_$*) NETLIST=$(SYN_BUILD)/$*/$(SYN_TOP_$*).v LIBS="$(SYN_LIBS)" \
	  SDC=syn/block.sdc PORT_PCT=$(SYN_PORT_PCT_$*) PATHS=$(SYN_PATHS) \
	  sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/$*/sta.rpt 2>&1 || \
	  { tail -5 $(SYN_BUILD)/$*/sta.rpt; exit 1; }
	@$(call SYN_SUMMARY,$(SYN_BUILD)/$*/sta.rpt,$*) > $(SYN_BUILD)/$*/summary.txt || \
	  { cat $(SYN_BUILD)/$*/summary.txt; exit 1; }

# Whole configuration. The built-in abc script of Yosys keeps the run of the
# macrocell within half an hour; the blocks use the flow's speed script.
SYNTH_TOP ?= nh_npu_macrocell
SYNTH_DIR := $(SYN_BUILD)/$(SYNTH_TOP)

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/summary.txt
	@echo "synthesis: $(SYNTH_TOP)"
	@TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) TOP=$(SYNTH_TOP) FILELIST=$(SYN_FILELIST) PARAMS="" \
	  DFF_LIB=$(SYN_DFF_LIB) LIBS="$(SYN_LIBS)" DONT_USE="$(SYN_DONT_USE)" \
	  MACRO_LIBS="$(SYN_MACRO_LIBS)" RAM_LIB=syn/asap7/fakeram.lib.txt \
	  RAM_MAP=syn/asap7/fakeram_map.v ABC_SCRIPT=default \
	  PERIOD=$(SYN_PERIOD) NETLIST=$(SYNTH_DIR)/$(SYNTH_TOP).v \
	  yosys -q -l $(SYNTH_DIR)/yosys.log -c syn/synth.tcl > /dev/null 2>&1 || \
	  { grep -m5 -i error $(SYNTH_DIR)/yosys.log; exit 1; }
	@TOP=$(SYNTH_TOP) NETLIST=$(SYNTH_DIR)/$(SYNTH_TOP).v \
	  LIBS="$(SYN_LIBS) $(SYN_MACRO_LIBS)" SDC="syn/nh_npu.sdc syn/preplace.sdc" \
	  PATHS=5 sta -no_init -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/sta.rpt 2>&1 || \
	  { tail -5 $(SYNTH_DIR)/sta.rpt; exit 1; }
	@$(call SYN_SUMMARY,$(SYNTH_DIR)/sta.rpt,$(SYNTH_TOP)) > $(SYNTH_DIR)/summary.txt || \
	  { cat $(SYNTH_DIR)/summary.txt; exit 1; }
	@grep -E 'Chip area|cells$$|fakeram|fakereg' $(SYNTH_DIR)/$(SYNTH_TOP).v.stat | head -8
	@cat $(SYNTH_DIR)/summary.txt
	@! grep -q -e VIOLATED -e ERROR $(SYNTH_DIR)/summary.txt
