export SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(SYN_DIR)/units.mk

# unit
ifeq ($($(PNR_UNIT)_TOP),)
$(error PNR_UNIT must name a unit of units.mk)
endif
export DESIGN_NAME = $($(PNR_UNIT)_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM = ihp-sg13g2

# netlist and constraints
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)/mw_gpsdo.sdc

# corners
export CORNERS = slow fast

# SRAM macros of the unit
export SRAM_KIT = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
UNIT_MACROS = $($(PNR_UNIT)_MACROS)
ifneq ($(UNIT_MACROS),)
export ADDITIONAL_LEFS = $(foreach m,$(UNIT_MACROS),$(SRAM_KIT)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(UNIT_MACROS),$(SRAM_KIT)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(UNIT_MACROS),$(SRAM_KIT)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(UNIT_MACROS),$(SRAM_KIT)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(UNIT_MACROS),$(SRAM_KIT)/lib/$(m)_fast_1p32V_m55C.lib)
endif

# floorplan
UNIT_DIE = $($(PNR_UNIT)_DIE)
ifneq ($(UNIT_DIE),)
export DIE_AREA = 0 0 $(UNIT_DIE)
export CORE_AREA = 25 25 $(foreach edge,$(UNIT_DIE),$(shell expr $(edge) - 25))
else
export CORE_UTILIZATION ?= 45
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 20 20
export PDN_TCL = $(SYN_DIR)/pdn.tcl

# repair
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.0
export TNS_END_PERCENT = 100
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1
