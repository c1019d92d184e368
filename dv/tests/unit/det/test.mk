# The detector testbench runs on cocotb with a runner of its own.
DET_TEST_RESULT := $(BUILD)/det/cocotb.result
EXTRA_TEST_RESULTS += $(DET_TEST_RESULT)
COV_TESTS += det:$(DET_TEST_RESULT)

$(DET_TEST_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(call cov_run,det) DET_BUILD=$(abspath $(@D)) $(PYTHON) dv/tests/unit/det/run.py > $(@D)/cocotb.log 2>&1 \
		|| { [ -s $@ ] || echo "0 1" > $@; }
	@echo "mt_det cocotb: $$(cat $@) (passed failed), see $(@D)/cocotb.log"
