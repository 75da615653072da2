# OpenROAD flow configuration of the smallcell (ASAP7) for make pnr.
# NH_UNIT selects what is laid out: empty for the whole nh_npu_smallcell, or
# one unit of it (a child of nh_npu_top, with the smallcell parameters), each
# in its own flow variant. The same constraints serve both.
# Run from the repository root:
#   make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/orfs/config.mk \
#     WORK_HOME=build/orfs NH_UNIT=<unit> finish
# The RAM wrappers' arrays above the flop limit become the platform's fakeram
# macros in the memory mapping step below; every other array is flops.
NH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# Units: the module and its instance in the smallcell (a path below
# nh_npu_smallcell). A unit is laid out with the parameters of that
# instance, which syn/unit_params.py reads from the smallcell elaborated by
# slang (every overridable parameter, as nh_npu_top derives and passes it)
# into a make fragment of the flow's work folder; the fragment is made
# again when a source file or the script changes.
NH_TOP_regs       = nh_regs
NH_INST_regs      = u_top.u_regs
# The command processor is a lockstep pair of two identical copies: one copy
# is laid out once (the main copy's parameters), the comparator apart.
NH_TOP_cmdproc    = nh_cmdproc
NH_INST_cmdproc   = u_top.u_cmdproc.u_main
NH_TOP_cp_lscmp   = nh_cp_lscmp
NH_INST_cp_lscmp  = u_top.u_cmdproc.g_lockstep.u_cmp
NH_TOP_dma        = nh_dma
NH_INST_dma       = u_top.u_dma
NH_TOP_spad       = nh_spad
NH_INST_spad      = u_top.u_spad
NH_TOP_opseq      = nh_opseq
NH_INST_opseq     = u_top.u_opseq
NH_TOP_array      = nh_mac_array
NH_INST_array     = u_top.u_array
NH_TOP_accum      = nh_accum
NH_INST_accum     = u_top.u_accum
NH_TOP_vector     = nh_vector
NH_INST_vector    = u_top.u_vector
NH_TOP_select     = nh_select
NH_INST_select    = u_top.u_select
NH_TOP_attn       = nh_attn
NH_INST_attn      = u_top.u_attn
# The fault manager, the largest part of the register unit, can also be laid
# out on its own.
NH_TOP_fault_mgr  = nh_fault_mgr
NH_INST_fault_mgr = u_top.u_regs.u_fault_mgr

NH_UNIT ?=
export PLATFORM        = asap7
export DESIGN_NICKNAME = nh_npu_smallcell
ifeq ($(NH_UNIT),)
export DESIGN_NAME     = nh_npu_smallcell
export FLOW_VARIANT    = whole
else
ifeq ($(NH_TOP_$(NH_UNIT)),)
$(error NH_UNIT=$(NH_UNIT) is not a unit of the smallcell)
endif
export DESIGN_NAME        = $(NH_TOP_$(NH_UNIT))
export FLOW_VARIANT       = $(NH_UNIT)
endif

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export VERILOG_FILES        = $(addprefix $(NH_ROOT)/, \
                                $(filter %.v,$(shell cat $(NH_ROOT)/rtl/nh_npu.f)))
export VERILOG_INCLUDE_DIRS = $(NH_ROOT)/rtl/include
export SDC_FILE             = $(NH_ROOT)/syn/nh_npu.sdc

# Parameters of the unit's instance (see above).
ifneq ($(NH_UNIT),)
NH_PARAMS_MK := $(abspath $(or $(WORK_HOME),.))/unit_params/$(NH_UNIT).mk
$(NH_PARAMS_MK): $(VERILOG_FILES) $(wildcard $(NH_ROOT)/rtl/include/*.vh) \
                 $(NH_ROOT)/syn/unit_params.py
	@mkdir -p $(dir $@)
	@cd $(NH_ROOT) && params=$$(python3 syn/unit_params.py --format dict \
	  '$(NH_INST_$(NH_UNIT))') && \
	  echo "export VERILOG_TOP_PARAMS = $$params" > $@
include $(NH_PARAMS_MK)
endif
# The constraints set the period through a variable, which the flow's
# period extraction does not read: the core clock period for abc.
export ABC_CLOCK_PERIOD_IN_PS = 2500

# Flop arrays outside the RAM wrappers are flops by the architecture (the
# RAM wrappers alone map to macros): the largest is the command queue, 16
# descriptors of 512 bits. The flow's limit on inferred memories is raised to
# it; the wrappers' macro arrays are mapped before that check.
export SYNTH_MEMORY_MAX_BITS = 8192

# SRAM macros: views, and the mapping of the wrappers' macro arrays to them.
NH_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS        = $(foreach m,$(NH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS        = $(foreach m,$(NH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export SYNTH_CANONICALIZE_TCL = $(NH_ROOT)/syn/orfs/map_rams.tcl
export NH_RAM_LIB             = $(NH_ROOT)/syn/asap7/fakeram.lib.txt
export NH_RAM_MAP             = $(NH_ROOT)/syn/asap7/fakeram_map.v

# Slow corner for optimization, slow and fast corners for sign-off.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# No adder cell mapping: adders go through the carry-lookahead map and abc.
export ADDER_MAP_FILE :=

# Timing repair after clock tree synthesis and global routing may insert
# buffers up to half the instance count (hold buffers on the port paths;
# see the hook).
export NH_HOLD_BUFFER_PERCENT = 50
export PRE_CTS_TCL            = $(NH_ROOT)/syn/orfs/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(NH_ROOT)/syn/orfs/hold_repair.tcl

# Floorplan and placement. The register unit has about 1,000 ports on a
# small core (about 2,600 um2 of cells); its sign-off layout was made at
# 20% utilization, which leaves room along the input edge.
NH_CORE_UTIL_regs = 20
export CORE_UTILIZATION  = $(or $(NH_CORE_UTIL_$(NH_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2
