# Commands of the team's synthesis, layout, simulation and equivalence tools.
# The Makefile names the steps; every tool invocation stands here.

SYNTH_TOOL ?= gatesyn
LAYOUT_TOOL ?= laypnr
SIM_TOOL ?= poppy
EQUIV_TOOL ?= eqcheck

# the team's tools that the CI targets call
CI_TOOLS = $(SYNTH_TOOL) $(SIM_TOOL)

# simulation, as templates that dv/run_tests.py fills in
MW_SIM_BUILD = $(SIM_TOOL) sim --lint-only -f {filelist} --top {top} --cache {out}/cache
MW_SIM_RUN = $(SIM_TOOL) sim -f {filelist} --top {top} --seed {seed} --cache {out}/cache +out={out} {plusargs}
export MW_SIM_BUILD MW_SIM_RUN

# design rules of the whole design
define ELAB_RECIPE
	$(SYNTH_TOOL) lint --top $(TOP) --rules chip --no-latches \
	  $(foreach f,$(MACRO_MODELS),--ours $(f)) $(foreach m,$(SRAM_MACROS),--blackbox $(m)) \
	  -f $(FILELIST) 2>&1 | tee $(BUILD)/elab/elab.log; test $${PIPESTATUS[0]} -eq 0
endef

# synthesis at the slow corner
define SYNTH_RECIPE
	$(SYNTH_TOOL) tools/synth.tcl $(TOP) $(FILELIST) $(SDC) $(BUILD)/synth > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -30 $(BUILD)/synth/synth.log; exit 1; }
	awk -v top=$(TOP) ' \
	  $$0 == "=== " top " ===" { in_top = 1 } \
	  in_top && $$NF == "cells" && !cells { cells = $$1 } \
	  /^timing: wns / { wns = $$3; tns = $$5; timed = 1 } \
	  END { if (!timed || cells == "") { print "synth: no timing or cell count in the log"; exit 1 } \
	        printf "worst slack %s ns  TNS %s ns  cells %s\n", wns, tns, cells; \
	        if (wns < 0) { print "synth: negative slack"; exit 1 } }' $(BUILD)/synth/synth.log
endef

# one unit of syn/units.mk through synthesis, the stock flow, its checks and equivalence
define PNR_UNIT_RECIPE
	SRAM_MACROS="$(SRAM_MACROS)" tools/pnr_unit.sh $* $($*_TOP) $(BUILD)/pnr/$* $(FILELIST) $(SDC) \
	  $(PNR_CORES) $($*_DEFINES)
endef

# gate-level simulation of the synthesized netlist from unknown values
MW_GLS_BUILD = $(SIM_TOOL) sim --lint-only -nospecify $(KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
  $(KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v $(CURDIR)/$(BUILD)/synth/$(TOP).v -f $(GLS_FILELIST) --top {top}
MW_GLS_RUN = $(SIM_TOOL) sim -nospecify $(KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
  $(KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v $(CURDIR)/$(BUILD)/synth/$(TOP).v -f $(GLS_FILELIST) --top {top} \
  --seed {seed} +out={out} {plusargs}
export MW_GLS_BUILD MW_GLS_RUN
