# code bias at zero code Doppler over a sample, through the front end and with sharp chips, outside CI

CODE_BIAS_DIR = $(BUILD)/code-bias
CODE_BIAS_SEED ?= 30
CODE_BIAS_SIM = $(subst {plusargs},,$(subst {seed},$(CODE_BIAS_SEED),$(subst {top},tb_loop_closed,$(subst {filelist},dv/tb/loop/loop_closed.f,$(MW_SIM_RUN)))))

.PHONY: code-bias-figure

# eight offsets of each kind, two runs at a time; the band-limited runs check the bound themselves
code-bias-figure:
	@rm -rf $(CODE_BIAS_DIR) && mkdir -p $(CODE_BIAS_DIR)
	@run() { \
	  out=$(CODE_BIAS_DIR)/loop_bias_$$1; mkdir -p $$out; \
	  PYTHONPATH=dv/model python3 dv/model/gen_loop.py --out $$out --seed $(CODE_BIAS_SEED) > $$out/generate.log 2>&1 \
	    || { echo "code-bias-figure: generator failed for $$1"; return 1; }; \
	  $(subst {out},$$out,$(CODE_BIAS_SIM)) > $$out/run.log 2>&1 || true; \
	  grep -qx 'TEST PASSED' $$out/run.log || { echo "code-bias-figure: $$1 failed"; return 1; }; \
	}; \
	start=$$(date +%s); failed=0; \
	for kind in band sharp; do \
	  for k in 0 2 4 6; do \
	    run $${kind}_$$k & first=$$!; \
	    run $${kind}_$$((k + 1)) & second=$$!; \
	    wait $$first || failed=1; \
	    wait $$second || failed=1; \
	  done; \
	done; \
	for kind in band sharp; do \
	  cat $(CODE_BIAS_DIR)/loop_bias_$${kind}_*/run.log | awk -v kind=$$kind ' \
	    /^FIGURE code error/ { printf "%s  offset %s sample  mean %s ns\n", kind, $$7, $$15; \
	      value = $$15 + 0; sum += value * value; if (value < 0) value = -value; if (value > worst) worst = value; count++ } \
	    END { if (count != 8) { print "code-bias-figure: " count " of 8 " kind " results"; exit 1 } \
	          printf "FIGURE %s: rms %.3f ns, largest %.3f ns over 8 offsets\n", kind, sqrt(sum / count), worst }' \
	    || failed=1; \
	done; \
	echo "code-bias-figure: $$(( $$(date +%s) - start )) s"; exit $$failed
