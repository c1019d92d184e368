# Top-level cocotb tests share one Verilator build and run under their own
# runner, one simulator process a test. TOP_SET=long selects the longer set.
# They build with the macro simulation models, which give undefined read data
# wherever the platform's memories do.
TOP_SET ?= ci
TOP_RESULT := $(BUILD)/top/$(TOP_SET).result
EXTRA_TEST_RESULTS += $(TOP_RESULT)
COV_TESTS += top-ci:$(BUILD)/top/ci.result

$(TOP_RESULT): FORCE
	@mkdir -p $(@D)
	@$(call cov_run,top-$(TOP_SET)) VERILATOR=$(COV_BIN)/verilator $(PYTHON) dv/tests/top/run.py --build-dir $(BUILD)/top --set $(TOP_SET) \
		--filelist dv/tests/top/mt_top_macros.f \
		--seed $(firstword $(TOP_SEEDS)) --result $@ > $(@:.result=.log) 2>&1 \
		|| { test -s $@ || echo "0 1" > $@; }
	@grep -E '^(pass|FAIL|top-test):' $(@:.result=.log) || true
	@test -s $@ || echo "0 1" > $@
