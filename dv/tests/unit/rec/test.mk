# The recovery unit testbench is cocotb on Verilator with a runner of its own.
# It builds once and runs every unit seed, with the macro define and models
# as for the chip, although the unit holds no memory.
REC_RESULT := $(BUILD)/rec/unit.result
EXTRA_TEST_RESULTS += $(REC_RESULT)
COV_TESTS += rec:$(REC_RESULT)

$(REC_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(call cov_run,rec) $(PYTHON) dv/tests/unit/rec/run_rec.py --build-dir $(BUILD)/rec --seeds "$(UNIT_SEEDS)" \
		--result $@ > $(@D)/unit.log 2>&1 || true
	@[ -s $@ ] || echo "0 1" > $@
	@tail -n 1 $(@D)/unit.log
