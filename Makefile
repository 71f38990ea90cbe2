SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec

TOP ?= mw_gpsdo_top
FILELIST ?= rtl/mw_gpsdo.f
LINT_LISTS ?= $(wildcard rtl/*.f)
SDC ?= syn/mw_gpsdo.sdc
BUILD ?= build
KIT = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist
MACRO_MODELS = $(addprefix dv/macros/,$(addsuffix .v,$(SRAM_MACROS))) dv/macros/mw_sram_2p_model.v
COVERAGE_MIN ?= 90
COVERAGE_JOBS ?= 2
# tests left out of coverage, all run by make test (COVERAGE_SKIP= runs them all): the chain
# tests, which take many minutes each under Verilator, the known failing loop_handover_edge,
# and unit tests of 20 s or more that hit no line, branch or cover point the other tests miss
COVERAGE_SKIP ?= chain_steer chain_measure chain_steer_seed5 chain_long chain_fifo_full chain_period_cut \
  chain_period_cut_step chain_gen_alias chain_gen_alias_small multi_gap multi_close multi_early \
  multi_twelve multi_late_write multi_measure multi_single_move multi_single_reuse multi_outage multi_steer \
  multi_dac_sat multi_signal_loss multi_cn0 multi_kp_rounding \
  cold_basic cold_wrap cold_early_start cold_early_wait loop_handover_edge \
  timing_steps_1s timing_periods timing_offsets timing_random_edges \
  timing_offsets_seed5 timing_early_edge_step timing_cable_sign timing_resets \
  disc_holdover_steer_gain disc_period_change disc_holdover_slew disc_holdover disc_holdover_pullin \
  disc_loop loop_cn0 loop_handover loop_closed acq_full
# closed-loop tests of further seeds and long signal outages, outside CI: make test-long runs them
LONG_TESTS ?= loop_weak_seed2 loop_weak_seed3 multi_early_seed13 \
  loop_modes_blank_5s loop_modes_blank_5s_seed2 loop_modes_blank_10s loop_modes_blank_1s_seed2 \
  loop_modes_lost loop_modes_lost_seed2 loop_modes_alias_seed2 loop_modes_alias_seed3 \
  loop_modes_narrow_step_seed2 loop_modes_range_seed2 loop_modes_range_seed3 \
  loop_weak_35_seed2 loop_weak_35_seed3 loop_weak_36 loop_weak_36_seed2 loop_weak_36_seed3 \
  loop_weak_37 loop_weak_37_seed2 loop_weak_37_seed3 loop_weak_38_seed2
FORMAL_PROOFS ?= $(wildcard dv/formal/*/*.sby)

# units whose mutants run in CI
MUTANT_UNITS ?= mw_timebase mw_timebase_count mw_timebase_sched mw_timebase_target mw_pps mw_dac_spi \
  mw_dump_fifo mw_loop_seq mw_loop_engine \
  mw_loop_bitsync mw_loop_filter mw_loop_lock \
  mw_time_solution mw_sol_median mw_discipline mw_disc_loop mw_disc_math \
  mw_track_channel mw_track_bank mw_regs mw_regs_status \
  mw_acq_ctrl mw_acq_peak mw_acq_search mw_acq_noncoh mw_acq_prop mw_acq_front
MUTANT_TABLE ?= dv/mutants/mutants.tsv

# top-level test of the synthesized netlist, and its file list without the RTL
GLS_TEST ?= top_regs_reset
GLS_LIST ?= dv/tb/top/top.f
GLS_FILELIST = $(CURDIR)/$(BUILD)/gls/gls.f

# units of the layout, and cores for each
include syn/units.mk
PNR_CORES ?= 2

include tools/tools.mk
.DEFAULT_GOAL := all
include $(wildcard dv/tb/*/*.mk)

VERILATOR_FLAGS = --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  --top-module {top} -f {filelist} -Mdir {obj} -j 2
MW_VLT_BUILD = verilator --binary $(VERILATOR_FLAGS)
MW_VLT_RUN = {obj}/V{top} +verilator+seed+{seed} +verilator+rand+reset+2 +out={out} {plusargs}
MW_COV_BUILD = verilator --binary --coverage-line --coverage-user $(VERILATOR_FLAGS)
MW_COV_RUN = {obj}/V{top} +verilator+seed+{seed} +verilator+rand+reset+2 \
  +verilator+coverage+file+{out}/coverage.dat +out={out} {plusargs}
export MW_VLT_BUILD MW_VLT_RUN MW_COV_BUILD MW_COV_RUN

RUN_TESTS = python3 dv/run_tests.py $(if $(T),--only $(T))

.PHONY: all check-tools lint test test-long test-verilator elab formal coverage mutants synth pnr pnr-gls pnr-report clean
all: lint test elab

check-tools:
	@for tool in verilator verilator_coverage slang sby yosys $(CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

need = @for input in $(1); do test -f $$input || { echo "missing input: $$input"; exit 1; }; done

lint:
	$(call need,$(FILELIST))
	@test -n "$(LINT_LISTS)" || { echo "lint: no file list in rtl/"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@for list in $(LINT_LISTS); do \
	  echo "verilator lint: $$list"; \
	  verilator --lint-only -Wall --timing --top-module $(TOP) rtl/lint/mw_waivers.vlt \
	    $(addprefix -v ,$(MACRO_MODELS)) -f $$list; \
	  echo "slang: $$list"; \
	  slang -q --top $(TOP) -f rtl/lint/slang.args $(addprefix -v ,$(MACRO_MODELS)) -f $$list; \
	done

test:
	$(RUN_TESTS) --sim sim --build-dir $(BUILD)/test $(if $(T),,$(addprefix --skip ,$(LONG_TESTS)))

test-long:
	python3 dv/run_tests.py $(addprefix --only ,$(LONG_TESTS)) --sim sim --build-dir $(BUILD)/test-long

test-verilator:
	$(RUN_TESTS) --sim vlt --build-dir $(BUILD)/verilator

elab:
	$(call need,$(FILELIST))
	@mkdir -p $(BUILD)/elab
	$(ELAB_RECIPE)

formal:
	@proofs="$(FORMAL_PROOFS)"; \
	test -n "$$proofs" || { echo "formal: no dv/formal/*/*.sby"; exit 1; }; \
	mkdir -p $(BUILD)/formal; failed=0; \
	for proof in $$proofs; do \
	  name=$$(basename $$(dirname $$proof))_$$(basename $$proof .sby); \
	  if (cd $$(dirname $$proof) && sby -f -d $(CURDIR)/$(BUILD)/formal/$$name $$(basename $$proof)) \
	     > $(BUILD)/formal/$$name.log 2>&1 \
	     && test "$$(cut -d" " -f1 $(BUILD)/formal/$$name/status)" = PASS; then \
	    echo "PASS $$proof"; \
	  else \
	    echo "FAIL $$proof ($$(head -c 200 $(BUILD)/formal/$$name/status 2>/dev/null || echo no status))"; failed=1; \
	  fi; \
	done; exit $$failed

coverage:
	rm -rf $(BUILD)/coverage
	status=0; \
	$(RUN_TESTS) --sim cov --jobs $(COVERAGE_JOBS) $(addprefix --skip ,$(COVERAGE_SKIP) $(LONG_TESTS)) \
	  --build-dir $(BUILD)/coverage --results $(BUILD)/coverage/results.json || status=1; \
	python3 dv/coverage.py --results $(BUILD)/coverage/results.json --exclude dv/coverage_exclusions.txt \
	  --min $(COVERAGE_MIN) --out $(BUILD)/coverage || status=1; \
	exit $$status

mutants:
	$(call need,$(MUTANT_TABLE))
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --waived dv/mutants/waived.tsv \
	  --units "$(MUTANT_UNITS)" --build-dir $(BUILD)/mutants

synth:
	$(call need,$(FILELIST) $(SDC))
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RECIPE)

pnr: synth
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	-$(MAKE) --no-print-directory -k pnr-gls $(addprefix pnr-,$(PNR_UNITS))
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@$(PNR_SUMMARY)

pnr-gls:
	@mkdir -p $(BUILD)/gls
	grep -v '^-f rtl/' $(GLS_LIST) > $(GLS_FILELIST)
	python3 dv/run_tests.py --sim gls --only $(GLS_TEST) --build-dir $(BUILD)/gls \
	  && echo pass > $(BUILD)/gls/result.txt || echo fail > $(BUILD)/gls/result.txt

pnr-%:
	$(PNR_UNIT_RECIPE)

# A unit passes with every net routed, no design rule fault, no negative slack
# at either corner and the routed netlist proved equal to its RTL.
define PNR_SUMMARY
failed=0; \
echo "gate-level $(GLS_TEST): $$(cat $(BUILD)/gls/result.txt 2>/dev/null || echo no result)"; \
grep -qx pass $(BUILD)/gls/result.txt 2>/dev/null || failed=1; \
printf '%-14s %7s %7s %6s %4s %6s %6s %6s %6s %5s %4s %s\n' unit cells placed wiring drc \
  s_slow h_slow s_fast h_fast equiv min result; \
for unit in $(PNR_UNITS); do \
  awk -F= '{ value[$$1] = $$2 } \
    END { pass = value["stopped"] == "done" && value["wiring_faults"] == 0 && value["drc"] == 0 \
            && value["setup_slow"] >= 0 && value["hold_slow"] >= 0 && value["setup_fast"] >= 0 \
            && value["hold_fast"] >= 0 && value["equivalence"] == "0"; \
          split("wiring_faults drc setup_slow hold_slow setup_fast hold_fast", keys, " "); \
          for (key in keys) if (!(keys[key] in value)) pass = 0; \
          printf "%-14s %7s %7s %6s %4s %6s %6s %6s %6s %5s %4s %s\n", value["unit"], value["cells"], \
            value["placed_cells"], value["wiring_faults"], value["drc"], value["setup_slow"], \
            value["hold_slow"], value["setup_fast"], value["hold_fast"], value["equivalence"], \
            value["minutes"], pass ? "pass" : "FAIL at " (value["stopped"] == "" ? "an unfinished step" : value["stopped"]); \
          exit !pass }' $(BUILD)/pnr/$$unit/result.txt 2>/dev/null \
    || { test -f $(BUILD)/pnr/$$unit/result.txt || echo "$$unit: no result"; failed=1; }; \
done; \
exit $$failed
endef

clean:
	rm -rf $(BUILD)
