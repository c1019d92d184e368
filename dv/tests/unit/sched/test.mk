# The scheduler alone under cocotb, with a runner of its own, its ports driven
# by models of the units around it.
SCHED_RESULT := $(BUILD)/sched/cocotb.result
EXTRA_TEST_RESULTS += $(SCHED_RESULT)
COV_TESTS += sched:$(SCHED_RESULT)

$(SCHED_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(call cov_run,sched) $(PYTHON) dv/tests/unit/sched/run.py --build $(@D) --seeds $(UNIT_SEEDS) --result $@ \
		> $(@D)/run.log 2>&1 || tail -n 5 $(@D)/run.log
	@[ -s $@ ] || echo "0 1" > $@
	@grep -E '^mt_sched' $(@D)/run.log || true
