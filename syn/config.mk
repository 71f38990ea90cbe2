export DESIGN_NAME = mw_gpsdo_top
export DESIGN_NICKNAME = mw_gpsdo
export PLATFORM = ihp-sg13g2

# design and constraints
export SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export PROJECT_ROOT := $(abspath $(SYN_DIR)/..)
export SYNTH_NETLIST_FILES ?= $(PROJECT_ROOT)/build/synth/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)/mw_gpsdo.sdc

# corners
export CORNERS = slow fast

# SRAM macros
export SRAM_KIT = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_KIT)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_KIT)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(m)_fast_1p32V_m55C.lib)

# floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 20 20
export PDN_TCL = $(SYN_DIR)/pdn.tcl

# repair
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.0
export TNS_END_PERCENT = 100
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1
