# Line and branch coverage of the RTL comes from the Verilator runs of make
# test: the unit testbenches with their seeds and the top-level CI set. Every
# Verilator build of those runs has coverage on, and each simulation writes its
# data into the folder of its test under $(COV_DATA). make coverage first runs
# the tests whose data is missing or was taken on other RTL, then merges and
# reports. coverage-report reports on the data as it stands.
COV_DATA := $(BUILD)/cov/data
COV_BIN := $(abspath dv/cov/bin)
COV_VERILATOR_FLAGS := --coverage-line --coverage-user
COV_RTL_SUMS := find rtl -type f | LC_ALL=C sort | xargs sha1sum
MT_VERILATOR := $(shell command -v $(VERILATOR))

# In front of a runner's command: a fresh data folder, the checksums of the RTL
# it runs on, and the wrappers that turn coverage on.
cov_run = rm -rf $(COV_DATA)/$(1) && mkdir -p $(COV_DATA)/$(1) \
	&& { $(COV_RTL_SUMS); } > $(COV_DATA)/$(1)/rtl.txt \
	&& PATH=$(COV_BIN):$$PATH MT_VERILATOR=$(MT_VERILATOR) SIM_CMD_PREFIX=$(COV_BIN)/cov-sim \
	MT_COV_DATA=$(abspath $(COV_DATA)/$(1))

# test runs in COV_TESTS as name:result, the data folder being named after the run
cov_name = $(word 1,$(subst :, ,$(1)))
cov_result = $(word 2,$(subst :, ,$(1)))

ifneq ($(filter coverage,$(MAKECMDGOALS)),)
COV_RTL_NOW := $(firstword $(shell $(COV_RTL_SUMS) | sha1sum))
cov_sums = $(firstword $(shell sha1sum < $(COV_DATA)/$(call cov_name,$(1))/rtl.txt 2> /dev/null))
cov_stale = $(if $(and $(wildcard $(call cov_result,$(1))),$(filter $(COV_RTL_NOW),$(call cov_sums,$(1)))),,$(1))
COV_STALE := $(foreach t,$(COV_TESTS),$(call cov_stale,$(t)))
endif

COV_ARGS = --build $(BUILD)/cov --cover-points $(BUILD)/top/coverage.yml \
	--inputs "the unit testbenches with seeds $(UNIT_SEEDS) and the top-level CI set with seed $(firstword $(TOP_SEEDS))" \
	$(foreach t,$(COV_TESTS),--job $(call cov_name,$(t)):$(call cov_result,$(t)):$(COV_DATA)/$(call cov_name,$(t)))

.PHONY: coverage coverage-report
coverage: $(foreach t,$(COV_STALE),$(call cov_result,$(t)))
	@$(PYTHON) dv/cov/run_cov.py $(COV_ARGS)

coverage-report:
	@$(PYTHON) dv/cov/run_cov.py $(COV_ARGS)
