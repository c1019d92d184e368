# the cocotb cluster testbench has a runner of its own
EXTRA_TEST_RESULTS += $(BUILD)/dec/cocotb.result
COV_TESTS += dec:$(BUILD)/dec/cocotb.result

$(BUILD)/dec/cocotb.result: FORCE
	@mkdir -p $(@D)
	@$(call cov_run,dec) DEC_BUILD=$(abspath $(@D)) $(PYTHON) dv/tests/unit/dec/run.py > $(@D)/run.log 2>&1 \
		|| { tail -n 5 $(@D)/run.log; test -s $@ || echo "0 1" > $@; }
	@tail -n 1 $(@D)/run.log

# the same testbench on the macro tiling, with the project's macro models, whose
# read data is defined only in the cycle after a read
EXTRA_TEST_RESULTS += $(BUILD)/dec/macros/cocotb.result

$(BUILD)/dec/macros/cocotb.result: FORCE
	@mkdir -p $(@D)
	@DEC_BUILD=$(abspath $(@D)) DEC_MACROS=1 $(PYTHON) dv/tests/unit/dec/run.py > $(@D)/run.log 2>&1 \
		|| { tail -n 5 $(@D)/run.log; test -s $@ || echo "0 1" > $@; }
	@tail -n 1 $(@D)/run.log
