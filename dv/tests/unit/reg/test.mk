# The register block alone under cocotb, with the scheduler, the output unit
# and mt_oec played by the test, so records and context states of every kind
# can be driven.
REG_RESULT := $(BUILD)/reg/unit.result
EXTRA_TEST_RESULTS += $(REG_RESULT)
COV_TESTS += reg:$(REG_RESULT)

$(REG_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(call cov_run,reg) $(PYTHON) dv/tests/unit/reg/run_reg.py --build-dir $(BUILD)/reg --seeds "$(UNIT_SEEDS)" \
		--result $@ > $(@D)/unit.log 2>&1 || true
	@[ -s $@ ] || echo "0 1" > $@
	@tail -n 1 $(@D)/unit.log
