# The sample buffer testbench is cocotb on Verilator with a runner of its own.
# It builds once and runs every unit seed. The memories are built as the
# platform's macros with the project's models, whose read data is undefined
# except in the cycle after a read (--flops of the runner builds them from flops).
SBUF_RESULT := $(BUILD)/sbuf/cocotb.result
EXTRA_TEST_RESULTS += $(SBUF_RESULT)
COV_TESTS += sbuf:$(SBUF_RESULT)

$(SBUF_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(call cov_run,sbuf) $(PYTHON) dv/tests/unit/sbuf/run.py --build $(@D) --seeds $(UNIT_SEEDS) --result $@ \
		> $(@D)/run.log 2>&1 || tail -n 5 $(@D)/run.log
	@[ -s $@ ] || echo "0 1" > $@
	@grep -E '^mt_sbuf' $(@D)/run.log || true
