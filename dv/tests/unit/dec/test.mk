# the cocotb cluster testbench has a runner of its own
EXTRA_TEST_RESULTS += $(BUILD)/dec/cocotb.result
COV_TESTS += dec:$(BUILD)/dec/cocotb.result

$(BUILD)/dec/cocotb.result: FORCE
	@mkdir -p $(@D)
	@$(call cov_run,dec) DEC_BUILD=$(abspath $(@D)) $(PYTHON) dv/tests/unit/dec/run.py > $(@D)/run.log 2>&1 \
		|| { tail -n 5 $(@D)/run.log; test -s $@ || echo "0 1" > $@; }
	@tail -n 1 $(@D)/run.log
