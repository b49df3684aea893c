# Mealworm-FTL on IHP SG13G2, OpenROAD flow configuration

MW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
MW_SYN  := $(MW_ROOT)/syn
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# Design, one unit or the whole top
export DESIGN_NAME     ?= mw_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export PLATFORM         = ihp-sg13g2
export WORK_HOME       ?= $(MW_ROOT)/build/syn

# Sources as listed for simulation, with the macro selection modules
MW_SOURCES := $(filter-out +%,$(shell cat $(MW_ROOT)/rtl/mw.f))
export VERILOG_FILES = $(addprefix $(MW_ROOT)/,$(MW_SOURCES)) \
                       $(MW_SYN)/mw_sram_1p_macro.sv \
                       $(MW_SYN)/mw_sram_2p_macro.sv
export VERILOG_INCLUDE_DIRS = $(MW_ROOT)/rtl
export VERILOG_DEFINES      = -D MW_SRAM_MACROS
export SDC_FILE             = $(MW_SYN)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# Keep the module hierarchy through mapping. ABC buffers each netlist that it maps for the
# wire-load model of that netlist's area, which for a flat mw_top is the largest in the library.
export SYNTH_HIERARCHICAL = 1

# SRAM macros that the RAM wrappers can select
MW_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist \
            RM_IHPSG13_1P_256x64_c2_bm_bist \
            RM_IHPSG13_1P_512x64_c2_bm_bist \
            RM_IHPSG13_1P_1024x64_c2_bm_bist \
            RM_IHPSG13_1P_2048x64_c2_bm_bist \
            RM_IHPSG13_2P_64x32_c2 \
            RM_IHPSG13_2P_256x32_c2_bm_bist \
            RM_IHPSG13_2P_512x32_c2_bm_bist \
            RM_IHPSG13_2P_1024x32_c2_bm_bist
export ADDITIONAL_LEFS      = $(foreach m,$(MW_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(MW_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(MW_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(MW_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(MW_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# Timing corners
# Synthesis maps against the slow corner, the one that sets the clock.
export CORNERS   = slow fast
export LIB_FILES = $(PLATFORM_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(ADDITIONAL_SLOW_LIBS)

# Floorplan and placement
# A unit of few cells and many ports would get a core at 35% utilization too small for its pins
# at the placer's pitch of two tracks, or for the power ring. Such a unit is placed on a square
# die of a given side instead (um), with the same core margin.
MW_DIE_SIDE_mw_axi_mux   = 520
MW_DIE_SIDE_mw_die_erase = 160
MW_DIE_SIDE := $(MW_DIE_SIDE_$(DESIGN_NAME))
ifneq ($(MW_DIE_SIDE),)
  export DIE_AREA  = 0 0 $(MW_DIE_SIDE) $(MW_DIE_SIDE)
  export CORE_AREA = 20 20 $(shell expr $(MW_DIE_SIDE) - 20) $(shell expr $(MW_DIE_SIDE) - 20)
else
  export CORE_UTILIZATION ?= 35
endif
export PLACE_DENSITY    ?= 0.60
export CORE_MARGIN       = 20
export MACRO_PLACE_HALO  = 20 20
export PDN_TCL           = $(MW_SYN)/pdn.tcl
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 0.2

# Reset timing and the hold repair limit, from placement on, and the reset buffers for the
# clock tree stage
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(MW_SYN)/flow_hooks.tcl
export PRE_CTS_TCL                      = $(MW_SYN)/cts_hooks.tcl
export PRE_GLOBAL_ROUTE_TCL             = $(MW_SYN)/flow_hooks.tcl
