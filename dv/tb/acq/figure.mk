# acquisition figure on the RTL of the acquisition unit at full size, outside CI

ACQ_FIGURE_DIR = $(BUILD)/acq-figure
ACQ_FIGURE_RATIO ?= 0x0100
ACQ_FIGURE_DWELL ?= 0x03ab
ACQ_FIGURE_RUN = $(ACQ_FIGURE_DIR)/obj/Vtb_acq_figure +verilator+seed+1 +verilator+rand+reset+2 \
  +out=$(ACQ_FIGURE_DIR) +ratio=$(ACQ_FIGURE_RATIO) +dwell=$(ACQ_FIGURE_DWELL) +count=10 +step=2

.PHONY: acq-figure acq-thresholds

# two harness runs in parallel, the even and the odd runs, so each gets five signals and five noise captures
acq-figure:
	@rm -rf $(ACQ_FIGURE_DIR) && mkdir -p $(ACQ_FIGURE_DIR)
	@start=$$(date +%s); \
	PYTHONPATH=dv/model python3 dv/model/gen_acq_figure.py stimulus --out $(ACQ_FIGURE_DIR) --jobs 2 || exit 1; \
	verilator --binary $(subst {top},tb_acq_figure,$(subst {filelist},dv/tb/acq/acq_figure.f,$(subst {obj},$(ACQ_FIGURE_DIR)/obj,$(subst {out},$(ACQ_FIGURE_DIR),$(VERILATOR_FLAGS))))) \
	  > $(ACQ_FIGURE_DIR)/build.log 2>&1 || { tail -20 $(ACQ_FIGURE_DIR)/build.log; exit 1; }; \
	$(ACQ_FIGURE_RUN) +first=0 > $(ACQ_FIGURE_DIR)/harness_even.log 2>&1 & even=$$!; \
	$(ACQ_FIGURE_RUN) +first=1 > $(ACQ_FIGURE_DIR)/harness_odd.log 2>&1 & odd=$$!; \
	wait $$even || { tail -5 $(ACQ_FIGURE_DIR)/harness_even.log; exit 1; }; \
	wait $$odd || { tail -5 $(ACQ_FIGURE_DIR)/harness_odd.log; exit 1; }; \
	grep -qx 'TEST PASSED' $(ACQ_FIGURE_DIR)/harness_even.log && grep -qx 'TEST PASSED' $(ACQ_FIGURE_DIR)/harness_odd.log \
	  || { echo "acq-figure: a harness run did not finish"; exit 1; }; \
	PYTHONPATH=dv/model python3 dv/model/gen_acq_figure.py check --out $(ACQ_FIGURE_DIR) \
	  --ratio $(ACQ_FIGURE_RATIO) --dwell $(ACQ_FIGURE_DWELL) --jobs 2 | tee $(ACQ_FIGURE_DIR)/figure.log \
	  && status=0 || status=$$?; \
	echo "acq-figure: $$(( $$(date +%s) - start )) s"; exit $$status

# recommended thresholds from the model alone, on seeds apart from the figure's
acq-thresholds:
	@mkdir -p $(BUILD)/acq-thresholds
	PYTHONPATH=dv/model python3 dv/model/gen_acq_figure.py derive --out $(BUILD)/acq-thresholds --jobs 2
