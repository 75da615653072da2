# Gate-level simulation of the synthesized smallcell (included by the
# top-level Makefile, after syn/block.mk).
#   make gls-reset  Icarus simulates the netlist from unknown state through
#                   reset with idle AXI4 and AXI4-Lite inputs and fails when a
#                   control output is X or Z after the reset synchronizers
#                   have asserted (dv/gls/nh_gls_reset_tb.sv)
#   make gls-test   the single-job top-level test on the netlist, cocotb with
#                   Icarus (dv/gls/test_gls_job.py); flops start from random
#                   state as in the RTL runs, or X with GLS_INIT=x
# The netlist is that of make synth SYNTH_TOP=nh_npu_smallcell; it is
# synthesized when missing or older than an RTL file. To reuse a netlist
# without resynthesis, name it old: make -o <netlist> gls-reset.
# Needs FLOW_HOME (the ASAP7 cell models).

GLS_TOP      := nh_npu_smallcell
GLS_BUILD    ?= $(BUILD)/gls
GLS_NETLIST  ?= $(or $(SYN_BUILD),$(BUILD)/syn)/$(GLS_TOP)/$(GLS_TOP).v
GLS_WRAPPER  := $(GLS_BUILD)/nh_gls_smallcell.v
# The platform's UDP-based cell models: every flop starts X.
GLS_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v))
# Models of the SRAM macros that the smallcell netlist instantiates.
GLS_MODELS   := dv/gls/fakeram7_256x32.v dv/gls/fakeregfile_128x64.v
GLS_RTL      := $(shell sed -n 's/^\(rtl\/[^ ]*\.v\)$$/\1/p' $(FILELIST)) \
                $(wildcard rtl/include/*.vh)
GLS_RESET_ARGS ?=
GLS_INIT     ?= random

.PHONY: gls-reset gls-test

$(GLS_NETLIST): $(GLS_RTL)
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(GLS_TOP)

$(GLS_WRAPPER): $(GLS_NETLIST) dv/gls/nh_gls_wrap.py
	@mkdir -p $(GLS_BUILD)
	@python3 dv/gls/nh_gls_wrap.py $(GLS_NETLIST) $(GLS_TOP) nh_gls_smallcell $@

gls-reset: $(GLS_WRAPPER)
	@test -n "$(GLS_CELLS)" || { echo "gls-reset: no ASAP7 cell models (FLOW_HOME)"; exit 1; }
	@mkdir -p $(GLS_BUILD)/reset
	@echo "+timescale+1ps/1ps" > $(GLS_BUILD)/reset/cmds.f
	@echo "gls-reset: compiling $(GLS_NETLIST)"
	@iverilog -g2012 -I rtl/include -s nh_gls_reset_tb -f $(GLS_BUILD)/reset/cmds.f \
	  -o $(GLS_BUILD)/reset/sim.vvp dv/gls/nh_gls_reset_tb.sv $(GLS_WRAPPER) \
	  $(GLS_MODELS) $(GLS_NETLIST) $(GLS_CELLS) > $(GLS_BUILD)/reset/build.log 2>&1 || \
	  { grep -v 'sorry: ifnone' $(GLS_BUILD)/reset/build.log | head -20; exit 1; }
	@vvp -n $(GLS_BUILD)/reset/sim.vvp $(GLS_RESET_ARGS) > $(GLS_BUILD)/reset/sim.log 2>&1; \
	  rc=$$?; grep '^GLS RESET\|FATAL' $(GLS_BUILD)/reset/sim.log; \
	  test $$rc -eq 0 && grep -q '^GLS RESET: PASS' $(GLS_BUILD)/reset/sim.log

gls-test: $(GLS_WRAPPER)
	@python3 dv/gls/nh_gls_run.py --build $(GLS_BUILD)/test-$(GLS_INIT) \
	  --netlist $(GLS_NETLIST) --wrapper $(GLS_WRAPPER) --cells "$(GLS_CELLS)" \
	  --models "$(GLS_MODELS)" --init $(GLS_INIT)
