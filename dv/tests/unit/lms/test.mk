# The adaptation unit's testbench is cocotb on Verilator with a runner of its
# own, with expected updates from the model, run for every unit seed.
LMS_RESULT := $(BUILD)/lms/unit.result
EXTRA_TEST_RESULTS += $(LMS_RESULT)
COV_TESTS += lms:$(LMS_RESULT)

$(LMS_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(call cov_run,lms) $(PYTHON) dv/tests/unit/lms/run_lms.py --build-dir $(BUILD)/lms --seeds "$(UNIT_SEEDS)" \
		--result $@ > $(@D)/unit.log 2>&1 || true
	@[ -s $@ ] || echo "0 1" > $@
	@tail -n 1 $(@D)/unit.log
