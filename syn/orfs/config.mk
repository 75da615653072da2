# OpenROAD flow configuration of the smallcell for make pnr (ASAP7).
# Run from the repository root:
#   make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/orfs/config.mk \
#     WORK_HOME=build/orfs <stage>
# The RAM wrappers' arrays above the flop limit (the four scratchpad banks
# and the DMA write buffer) are mapped to the platform's fakeram macros by
# the memory mapping step below; every other array is flops.
NH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM          = asap7
export DESIGN_NAME       = nh_npu_smallcell
export DESIGN_NICKNAME   = nh_npu_smallcell

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_FILES      = $(addprefix $(NH_ROOT)/, \
                              $(filter %.v,$(shell cat $(NH_ROOT)/rtl/nh_npu.f)))
export VERILOG_INCLUDE_DIRS = $(NH_ROOT)/rtl/include
export SDC_FILE           = $(NH_ROOT)/syn/nh_npu.sdc

# SRAM macros: views, and the mapping of the wrappers' macro arrays to them.
NH_MACROS = fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(NH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(NH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export SYNTH_CANONICALIZE_TCL = $(NH_ROOT)/syn/orfs/map_rams.tcl
export NH_RAM_LIB  = $(NH_ROOT)/syn/asap7/fakeram.lib.txt
export NH_RAM_MAP  = $(NH_ROOT)/syn/asap7/fakeram_map.v

# Slow corner for optimization, slow and fast corners for sign-off.
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# No adder cell mapping: adders go through the carry-lookahead map and abc.
export ADDER_MAP_FILE :=

# Floorplan and placement.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2
