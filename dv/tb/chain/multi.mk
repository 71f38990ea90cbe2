# longer multi-satellite chain runs, outside CI

MULTI_LONG_DIR = $(BUILD)/multi-long
MULTI_LONG_EPOCHS ?= 100
MULTI_LONG_OUT = $(MULTI_LONG_DIR)/$(MULTI_LONG_SCENARIO)

.PHONY: multi-long

# the twelve-channel scenario over MULTI_LONG_EPOCHS valid epochs
multi-long: MULTI_LONG_SCENARIO = twelve
multi-long:
	@mkdir -p $(MULTI_LONG_OUT)
	PYTHONPATH=dv/model python3 dv/model/gen_multi.py --out $(MULTI_LONG_OUT) --seed 11
	$(subst {filelist},dv/tb/chain/multi.f,$(subst {top},tb_multi,$(subst {out},$(MULTI_LONG_OUT),$(MW_SIM_BUILD)))) \
	  > $(MULTI_LONG_OUT)/build.log 2>&1 || { tail -20 $(MULTI_LONG_OUT)/build.log; exit 1; }
	@start=$$(date +%s); \
	$(subst {filelist},dv/tb/chain/multi.f,$(subst {top},tb_multi,$(subst {seed},11,$(subst {out},$(MULTI_LONG_OUT),$(subst {plusargs},+scenario=$(MULTI_LONG_SCENARIO) +valid_epochs=$(MULTI_LONG_EPOCHS),$(MW_SIM_RUN)))))) \
	  > $(MULTI_LONG_OUT)/run.log 2>&1; status=$$?; \
	grep '^scenario' $(MULTI_LONG_OUT)/run.log; \
	echo "multi-long: $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 && grep -qx 'TEST PASSED' $(MULTI_LONG_OUT)/run.log
