# long-run figures of the disciplining loop, each printed from its own test

DISC_FIGURE_DIR = $(BUILD)/figures

.PHONY: loop-figure holdover-figure

loop-figure:
	@mkdir -p $(DISC_FIGURE_DIR)
	@python3 dv/run_tests.py --sim sim --build-dir $(DISC_FIGURE_DIR) --only disc_loop || status=$$?; \
	grep '^FIGURE' $(DISC_FIGURE_DIR)/disc_loop/run.log || { echo "loop-figure: no figure in the log"; exit 1; }; \
	exit $${status:-0}

holdover-figure:
	@mkdir -p $(DISC_FIGURE_DIR)
	@python3 dv/run_tests.py --sim sim --build-dir $(DISC_FIGURE_DIR) --only disc_holdover || status=$$?; \
	grep '^FIGURE' $(DISC_FIGURE_DIR)/disc_holdover/run.log || { echo "holdover-figure: no figure in the log"; exit 1; }; \
	exit $${status:-0}
