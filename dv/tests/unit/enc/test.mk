# The encoder testbench is cocotb on Verilator with a runner of its own. It
# builds once and runs every unit seed. ENC_TEST_ARGS=--long runs 200 payloads
# back to back in the first test. The memories are built as the platform's
# macros with the project's models, whose read data is undefined except in the
# cycle after a read (ENC_TEST_ARGS=--flops builds them from flops).
ENC_TEST_ARGS ?=
ENC_RESULT := $(BUILD)/enc/unit.result
EXTRA_TEST_RESULTS += $(ENC_RESULT)
COV_TESTS += enc:$(ENC_RESULT)

$(ENC_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(call cov_run,enc) $(PYTHON) dv/tests/unit/enc/run_enc.py --build-dir $(BUILD)/enc --seeds "$(UNIT_SEEDS)" \
		--result $@ $(ENC_TEST_ARGS) > $(@D)/unit.log 2>&1 || true
	@[ -s $@ ] || echo "0 1" > $@
	@tail -n 1 $(@D)/unit.log
