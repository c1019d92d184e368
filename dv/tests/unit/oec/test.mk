# The outer erasure code's unit testbench is cocotb on Verilator with a runner
# of its own, built once with the register-file models and run for every unit
# seed.
OEC_RESULT := $(BUILD)/oec/unit.result
EXTRA_TEST_RESULTS += $(OEC_RESULT)
COV_TESTS += oec:$(OEC_RESULT)

$(OEC_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(call cov_run,oec) $(PYTHON) dv/tests/unit/oec/run_oec.py --build-dir $(BUILD)/oec --seeds "$(UNIT_SEEDS)" \
		--result $@ > $(@D)/unit.log 2>&1 || true
	@[ -s $@ ] || echo "0 1" > $@
	@tail -n 1 $(@D)/unit.log
