# longer multi-satellite chain runs, outside CI

MULTI_LONG_DIR = $(BUILD)/multi-long
MULTI_LONG_EPOCHS ?= 100

.PHONY: multi-long multi-steer-long

# scenario $(1) over MULTI_LONG_EPOCHS valid epochs
define MULTI_LONG_RUN
	@mkdir -p $(MULTI_LONG_DIR)/$(1)
	PYTHONPATH=dv/model python3 dv/model/gen_multi.py --out $(MULTI_LONG_DIR)/$(1) --seed 11
	$(subst {filelist},dv/tb/chain/multi.f,$(subst {top},tb_multi,$(subst {out},$(MULTI_LONG_DIR)/$(1),$(MW_SIM_BUILD)))) \
	  > $(MULTI_LONG_DIR)/$(1)/build.log 2>&1 || { tail -20 $(MULTI_LONG_DIR)/$(1)/build.log; exit 1; }
	@start=$$(date +%s); \
	$(subst {filelist},dv/tb/chain/multi.f,$(subst {top},tb_multi,$(subst {seed},11,$(subst {out},$(MULTI_LONG_DIR)/$(1),$(subst {plusargs},+scenario=$(1) +valid_epochs=$(MULTI_LONG_EPOCHS),$(MW_SIM_RUN)))))) \
	  > $(MULTI_LONG_DIR)/$(1)/run.log 2>&1; status=$$?; \
	grep '^scenario' $(MULTI_LONG_DIR)/$(1)/run.log; \
	echo "$@: $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 && grep -qx 'TEST PASSED' $(MULTI_LONG_DIR)/$(1)/run.log
endef

# twelve channels with a range error
multi-long:
	$(call MULTI_LONG_RUN,twelve)

# the large steer and its time-constant switch with twelve channels
multi-steer-long:
	$(call MULTI_LONG_RUN,steer)
