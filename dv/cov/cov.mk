# Line and branch coverage of the RTL over the unit testbenches and the
# top-level CI set, built and run by dv/cov/run_cov.py in $(BUILD)/cov.
# COV_JOBS testbenches run at once, and the top level runs as many tests.
# coverage-report reports again on the data of the last run, for instance
# after a change to dv/cov/exclusions.txt.
COV_JOBS ?= 4
COV_ARGS = --build $(BUILD)/cov --jobs $(COV_JOBS) --verilator $(VERILATOR) \
	--unit-seeds "$(UNIT_SEEDS)" --top-seed $(firstword $(TOP_SEEDS)) --top-set ci \
	--sv-flags "$(VERILATOR_SIM_FLAGS)" --sv-error '$(VERILATOR_ERROR_PATTERN)' \
	$(foreach t,$(UNIT_TESTS),--sv-test $(t).f:$(call test_top,$(notdir $(t))))

.PHONY: coverage coverage-report
coverage:
	@$(PYTHON) dv/cov/run_cov.py $(COV_ARGS)

coverage-report:
	@$(PYTHON) dv/cov/run_cov.py $(COV_ARGS) --report-only
