# acquisition figure on the RTL of the acquisition unit at full size, outside CI

ACQ_FIGURE_DIR = $(BUILD)/acq-figure
ACQ_FIGURE_RATIO ?= 0x0110
ACQ_FIGURE_DWELL ?= 0x02f0
ACQ_FIGURE_RUN = $(ACQ_FIGURE_DIR)/obj/Vtb_acq_figure +verilator+seed+1 +verilator+rand+reset+2 \
  +out=$(ACQ_FIGURE_DIR) +ratio=$(ACQ_FIGURE_RATIO) +dwell=$(ACQ_FIGURE_DWELL)

.PHONY: acq-figure acq-thresholds

acq-figure:
	@rm -rf $(ACQ_FIGURE_DIR) && mkdir -p $(ACQ_FIGURE_DIR)
	@start=$$(date +%s); \
	PYTHONPATH=dv/model python3 dv/model/gen_acq_figure.py stimulus --out $(ACQ_FIGURE_DIR); \
	verilator --binary $(subst {top},tb_acq_figure,$(subst {filelist},dv/tb/acq/acq_figure.f,$(subst {out},$(ACQ_FIGURE_DIR),$(VERILATOR_FLAGS)))) \
	  > $(ACQ_FIGURE_DIR)/build.log 2>&1 || { tail -20 $(ACQ_FIGURE_DIR)/build.log; exit 1; }; \
	$(ACQ_FIGURE_RUN) +first=0 +count=10 > $(ACQ_FIGURE_DIR)/run_signal.log 2>&1 & signal=$$!; \
	$(ACQ_FIGURE_RUN) +first=10 +count=10 > $(ACQ_FIGURE_DIR)/run_noise.log 2>&1 & noise=$$!; \
	wait $$signal || { tail -5 $(ACQ_FIGURE_DIR)/run_signal.log; exit 1; }; \
	wait $$noise || { tail -5 $(ACQ_FIGURE_DIR)/run_noise.log; exit 1; }; \
	grep -qx 'TEST PASSED' $(ACQ_FIGURE_DIR)/run_signal.log && grep -qx 'TEST PASSED' $(ACQ_FIGURE_DIR)/run_noise.log \
	  || { echo "acq-figure: a harness run did not finish"; exit 1; }; \
	PYTHONPATH=dv/model python3 dv/model/gen_acq_figure.py check --out $(ACQ_FIGURE_DIR) \
	  --ratio $(ACQ_FIGURE_RATIO) --dwell $(ACQ_FIGURE_DWELL) | tee $(ACQ_FIGURE_DIR)/figure.log; \
	status=$${PIPESTATUS[0]}; \
	echo "acq-figure: $$(( $$(date +%s) - start )) s"; exit $$status

# recommended thresholds from the model alone, on seeds apart from the figure's
acq-thresholds:
	@mkdir -p $(BUILD)/acq-thresholds
	PYTHONPATH=dv/model python3 dv/model/gen_acq_figure.py derive --out $(BUILD)/acq-thresholds --jobs 2
