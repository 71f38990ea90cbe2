# noise figure of the tracking and loop engine, outside CI

NOISE_DIR = $(BUILD)/noise-figure
NOISE_SECONDS ?= 100
NOISE_JOBS ?= 2
NOISE_RUN = $(NOISE_DIR)/obj/Vtb_loop_noise +verilator+seed+1 +verilator+rand+reset+2

.PHONY: noise-figure

# one closed-loop run a C/N0 point, NOISE_JOBS at a time, then the check against the formulas
noise-figure:
	@rm -rf $(NOISE_DIR) && mkdir -p $(NOISE_DIR)
	@start=$$(date +%s); \
	PYTHONPATH=dv/model python3 dv/model/gen_noise.py stimulus --out $(NOISE_DIR) --seconds $(NOISE_SECONDS) || exit 1; \
	verilator --binary $(subst {top},tb_loop_noise,$(subst {filelist},dv/tb/loop/loop_noise.f,$(subst {obj},$(NOISE_DIR)/obj,$(subst {out},$(NOISE_DIR),$(VERILATOR_FLAGS))))) \
	  -CFLAGS -O2 > $(NOISE_DIR)/build.log 2>&1 || { tail -20 $(NOISE_DIR)/build.log; exit 1; }; \
	xargs -P $(NOISE_JOBS) -I RUN sh -c '$(NOISE_RUN) +out=$(NOISE_DIR)/RUN > $(NOISE_DIR)/RUN/run.log 2>&1' \
	  < $(NOISE_DIR)/runs.txt || true; \
	for run in $$(cat $(NOISE_DIR)/runs.txt); do \
	  grep -qx 'TEST PASSED' $(NOISE_DIR)/$$run/run.log || { echo "noise-figure: run $$run did not finish"; \
	    tail -5 $(NOISE_DIR)/$$run/run.log; exit 1; }; \
	done; \
	PYTHONPATH=dv/model python3 dv/model/gen_noise.py check --out $(NOISE_DIR) | tee $(NOISE_DIR)/figure.log \
	  && status=0 || status=$$?; \
	echo "noise-figure: $$(( $$(date +%s) - start )) s"; exit $$status
