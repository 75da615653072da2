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

# Units and their smallcell parameters (derived as nh_npu_top derives them).
NH_TOP_regs       = nh_regs
NH_PARAMS_regs    = ARRAY_ROWS 4 ARRAY_COLS 4 AXI_DATA_W 64 SPAD_KB 16 SPAD_BANKS 4 \
                    RD_BURSTS 4 WR_BURSTS 2 SEL_CMPS 2 VEC_LANES 4 MAX_TOKENS 256 \
                    MAX_HEADS 4 FLT_PORTS 5
NH_TOP_cmdproc    = nh_cmdproc
NH_PARAMS_cmdproc = AXI_DATA_W 64
NH_TOP_dma        = nh_dma
NH_PARAMS_dma     = AXI_DATA_W 64 AXI_ID_W 3 RD_BURSTS 4 WR_BURSTS 2 SPAD_KB 16 \
                    MAX_BURST_BEATS 16
NH_TOP_spad       = nh_spad
NH_PARAMS_spad    = SPAD_KB 16 SPAD_BANKS 4 DMA_LANES 1 OPA_LANES 1 OPB_LANES 2 \
                    VEC_SP_LANES 1
NH_TOP_opseq      = nh_opseq
NH_PARAMS_opseq   = ARRAY_ROWS 4 ARRAY_COLS 4 VEC_LANES 4 SPAD_KB 16 SPAD_BANKS 4 \
                    OPA_LANES 1 OPB_LANES 2
NH_TOP_array      = nh_mac_array
NH_PARAMS_array   = ARRAY_ROWS 4 ARRAY_COLS 4 DR_ROWS 1
NH_TOP_accum      = nh_accum
NH_PARAMS_accum   = ARRAY_ROWS 4 ARRAY_COLS 4 VEC_LANES 4
NH_TOP_vector     = nh_vector
NH_PARAMS_vector  = ARRAY_ROWS 4 ARRAY_COLS 4 VEC_LANES 4 SPAD_KB 16 VEC_SP_LANES 1
NH_TOP_select     = nh_select
NH_PARAMS_select  = SEL_CMPS 2 MAX_TOKENS 256 MAX_HEADS 4 SPAD_KB 16
NH_TOP_attn       = nh_attn
NH_PARAMS_attn    = ARRAY_ROWS 4 SPAD_KB 16 MAX_TOKENS 256 MAX_HEADS 4 WADDR_W 11 BADDR_W 14
# The fault manager, the largest part of the register unit, can also be laid
# out on its own (it has the same parameters in both configurations).
NH_TOP_fault_mgr    = nh_fault_mgr
NH_PARAMS_fault_mgr = FLT_PORTS 5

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
export VERILOG_TOP_PARAMS = $(NH_PARAMS_$(NH_UNIT))
endif

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export VERILOG_FILES        = $(addprefix $(NH_ROOT)/, \
                                $(filter %.v,$(shell cat $(NH_ROOT)/rtl/nh_npu.f)))
export VERILOG_INCLUDE_DIRS = $(NH_ROOT)/rtl/include
export SDC_FILE             = $(NH_ROOT)/syn/nh_npu.sdc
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

# Floorplan and placement.
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2
