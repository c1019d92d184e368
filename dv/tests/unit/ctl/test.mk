# The control cluster runs under cocotb with a runner of its own, with the
# macro define and models as for the chip, although the cluster holds no memory.
CTL_TEST_RESULT := $(BUILD)/ctl/test.result
EXTRA_TEST_RESULTS += $(CTL_TEST_RESULT)
COV_TESTS += ctl:$(CTL_TEST_RESULT)

$(CTL_TEST_RESULT): FORCE
	@mkdir -p $(@D)
	@$(call cov_run,ctl) $(PYTHON) dv/tests/unit/ctl/run_ctl.py $(BUILD)/ctl/sim $@ $(UNIT_SEEDS) > $(@D)/run.log 2>&1 \
		|| { echo "0 1" > $@; }
	@grep -E '^ctl seed' $(@D)/run.log || true

# The output unit alone, with the outer code's channels driven by the test.
OUT_TEST_RESULT := $(BUILD)/ctl/out/test.result
EXTRA_TEST_RESULTS += $(OUT_TEST_RESULT)
COV_TESTS += ctl-out:$(OUT_TEST_RESULT)

$(OUT_TEST_RESULT): FORCE
	@mkdir -p $(@D)
	@$(call cov_run,ctl-out) $(PYTHON) dv/tests/unit/ctl/run_ctl.py --bench out $(BUILD)/ctl/out/sim $@ $(UNIT_SEEDS) \
		> $(@D)/run.log 2>&1 || { echo "0 1" > $@; }
	@grep -E '^out seed' $(@D)/run.log || true
