SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
SBY ?= sby
PYTHON ?= $(if $(wildcard build/venv/bin/python),build/venv/bin/python,python3)

include tools/tools.mk

MACRO_BLACKBOXES := rtl/common/mt_macro_blackboxes.v
CLOCK_GATE_MODULE := mt_clk_gate
LINT_WAIVERS := lint/waivers.vlt

# shipped builds: the top once it exists, else every file list
RTL_LISTS := $(if $(wildcard rtl/mt_top.f),rtl/mt_top.f,$(wildcard rtl/*.f))

# tops of a file list that holds no design of its own name
TOPS_mt_common := mt_eb mt_ram_sp mt_ram_1r1w mt_rst_sync mt_clk_gate

# memories of the design (WIDTHxDEPTH), checked in their macro tiling
RAM_SP_SHAPES := 448x864 192x864 256x792 4352x15 64x576
RAM_1R1W_SHAPES := 2048x144 256x421 2304x72 256x64
RAM_1R1W_SHAPES += 256x264

# A build is named list__top__shape__config, with shape "default" for the
# parameters as written and config "flops" or "macros".
list_name = $(basename $(notdir $(1)))
list_tops = $(or $(TOPS_$(call list_name,$(1))),$(call list_name,$(1)))
BUILDS := $(foreach l,$(RTL_LISTS),$(foreach t,$(call list_tops,$(l)),\
	$(call list_name,$(l))__$(t)__default__flops $(call list_name,$(l))__$(t)__default__macros)) \
	$(foreach s,$(RAM_SP_SHAPES),mt_common__mt_ram_sp__$(s)__macros) \
	$(foreach s,$(RAM_1R1W_SHAPES),mt_common__mt_ram_1r1w__$(s)__macros)

# the clock gate on its own, in both views, also while the top holds it
CLOCK_GATE_BUILDS := mt_common__mt_clk_gate__default__flops mt_common__mt_clk_gate__default__macros
BUILDS += $(filter-out $(BUILDS),$(CLOCK_GATE_BUILDS))

# the outer erasure code's unit on its own, also once the top holds it
OEC_BUILDS := mt_oec__mt_oec__default__flops mt_oec__mt_oec__default__macros
BUILDS += $(filter-out $(BUILDS),$(OEC_BUILDS))

# the adaptation of the noise predictors on its own, also once the top holds it
LMS_BUILDS := mt_lms__mt_lms__default__flops mt_lms__mt_lms__default__macros
BUILDS += $(filter-out $(BUILDS),$(LMS_BUILDS))

build_word = $(word $(2),$(subst __, ,$(1)))
build_list = rtl/$(call build_word,$(1),1).f
build_top = $(call build_word,$(1),2)
build_shape = $(subst x, ,$(call build_word,$(1),3))
build_params = $(if $(filter default,$(call build_word,$(1),3)),,\
	WIDTH=$(word 1,$(call build_shape,$(1))) DEPTH=$(word 2,$(call build_shape,$(1))))
build_macros = $(filter macros,$(call build_word,$(1),4))
build_defines = $(if $(call build_macros,$(1)),+define+MT_USE_MACROS $(MACRO_BLACKBOXES))

# Testbenches: dv/tests/unit/<unit>/test.mk appends file lists (without .f) to
# UNIT_TESTS, and dv/tests/top/test.mk to TOP_TESTS. The top module is named
# after the list unless <name>_TOP says otherwise. A test with a runner of its
# own appends result files to EXTRA_TEST_RESULTS, each holding one line with
# its passed and failed counts.
UNIT_TESTS :=
TOP_TESTS :=
EXTRA_TEST_RESULTS :=
UNIT_SEEDS ?= 1 2
TOP_SEEDS ?= 1
SV_SIMULATORS ?= sim verilator
MODEL_TESTS := dv/model/tests

-include $(wildcard dv/tests/unit/*/test.mk)
-include $(wildcard dv/tests/top/test.mk)
-include dv/mutants/test.mk

$(foreach t,$(UNIT_TESTS) $(TOP_TESTS),$(eval LIST_$(notdir $(t)) := $(t).f))
test_top = $(or $($(1)_TOP),$(1))
sv_results = $(foreach s,$(SV_SIMULATORS),$(foreach t,$(1),$(foreach n,$(2),\
	$(BUILD)/test/$(s)/$(notdir $(t))/seed$(n).result)))

UNIT_RESULTS := $(call sv_results,$(UNIT_TESTS),$(UNIT_SEEDS))
TOP_RESULTS := $(call sv_results,$(TOP_TESTS),$(TOP_SEEDS))
MODEL_RESULT := $(BUILD)/test/model.result
# Longest first: make -j starts jobs in this order, so the top-level runs, the
# mutant rows and the other runners go ahead of the short single testbenches
# instead of waiting for a free slot.
FIRST_TEST_RESULTS := $(filter $(TOP_RESULT) $(MUTANT_RESULT),$(EXTRA_TEST_RESULTS))
TEST_RESULTS := $(FIRST_TEST_RESULTS) $(filter-out $(FIRST_TEST_RESULTS),$(EXTRA_TEST_RESULTS)) \
	$(MODEL_RESULT) $(UNIT_RESULTS) $(TOP_RESULTS)

# the Verilator runs of the testbenches give the line and branch coverage
COV_TESTS += $(foreach t,$(UNIT_TESTS) $(TOP_TESTS),$(foreach n,$(if $(filter $(t),$(TOP_TESTS)),$(TOP_SEEDS),$(UNIT_SEEDS)),\
	verilator/$(notdir $(t))/seed$(n):$(BUILD)/test/verilator/$(notdir $(t))/seed$(n).result))
-include dv/cov/cov.mk

VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal --timescale $(SIM_TIMESCALE) -j 2 $(COV_VERILATOR_FLAGS)
VERILATOR_ERROR_PATTERN := ^%(Error|Fatal)

# one summary line, failing on any failure or on nothing run
summarize = awk '{ passed += $$1; failed += $$2 } \
	END { printf "$(1): %d passed, %d failed\n", passed, failed; exit (failed > 0 || passed == 0) }' $(2)

.SECONDEXPANSION:
.PHONY: all lint test unit-test top-test model-test elab formal synth pnr pnr-report pnr-parents clean FORCE

all: lint test elab

# lint
lint: $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(BUILDS)))
	@echo "lint: $(words $(BUILDS)) builds clean"

$(BUILD)/lint/%.ok: FORCE
	@mkdir -p $(@D)
	@$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) $(call build_defines,$*) \
		$(addprefix -G,$(call build_params,$*)) -f $(call build_list,$*) \
		--top-module $(call build_top,$*) > $(@:.ok=.verilator.log) 2>&1 \
		|| { cat $(@:.ok=.verilator.log); echo "lint: $* failed in Verilator"; exit 1; }
	@$(SLANG) $(call build_defines,$*) $(addprefix -G ,$(call build_params,$*)) \
		-f $(call build_list,$*) --top $(call build_top,$*) > $(@:.ok=.slang.log) 2>&1 \
		&& ! grep -q 'warning:' $(@:.ok=.slang.log) \
		|| { cat $(@:.ok=.slang.log); echo "lint: $* failed in slang"; exit 1; }
	@touch $@

# synthesis lint
ELAB_WAIVERS := lint/elab_waivers.txt

# Warning lines of a synthesis-lint log that no waiver covers. A waiver gives
# the source file, a word of the warning and a reason; one without a reason
# fails, as does a missing waiver file.
elab_unwaived = awk -v pattern='$(ELAB_WARNING_PATTERN)' ' \
	FILENAME == ARGV[1] { if ($$0 ~ /^[[:space:]]*(\#|$$)/) next; \
		if (NF < 3) { print "waiver without a reason: " $$0; bad = 1 } \
		waivers++; file[waivers] = $$1; word[waivers] = $$2; next } \
	$$0 ~ pattern { for (i = 1; i <= waivers; i++) if (index($$0, file[i]) && index($$0, word[i])) next; \
		print; bad = 1 } \
	END { exit bad }' $(ELAB_WAIVERS) $(1)

elab: $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(BUILDS)))
	@echo "elab: $(words $(BUILDS)) builds clean"

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(if $(call build_macros,$*),\
		$(call ELAB_MACROS_RUN,$(call build_list,$*),$(call build_top,$*),$(@:.ok=.log),$(addprefix -G ,$(call build_params,$*))),\
		$(call ELAB_RUN,$(call build_list,$*),$(call build_top,$*),$(@:.ok=.log))) \
		|| { cat $(@:.ok=.log); echo "elab: $* failed"; exit 1; }
	@$(call elab_unwaived,$(@:.ok=.log)) \
		|| { echo "elab: $* has synthesis-lint warnings without a waiver in $(ELAB_WAIVERS)"; exit 1; }
	@touch $@

# tests
test: $(TEST_RESULTS)
	@$(call summarize,test,$^)

unit-test: $(UNIT_RESULTS)
	@$(call summarize,unit-test,$^)

top-test: $(TOP_RESULTS) $(EXTRA_TEST_RESULTS)
	@$(call summarize,top-test,$^)

# one unit's tests, for mutant runs: its testbenches under dv/tests/unit/<unit>/
# and the result files of its own runners, whose paths hold /<unit>/
unit_results = $(call sv_results,$(filter dv/tests/unit/$(1)/%,$(UNIT_TESTS)),$(UNIT_SEEDS)) \
	$(foreach r,$(EXTRA_TEST_RESULTS),$(if $(findstring /$(1)/,$(r)),$(r)))

test-%: $$(call unit_results,$$*)
	@$(call summarize,test-$*,$^)

model-test: $(MODEL_RESULT)
	@$(call summarize,model-test,$^)

# pytest exits 5 when it collects nothing, which counts as no test
$(MODEL_RESULT): FORCE
	@mkdir -p $(@D)
	@if [ -d $(MODEL_TESTS) ]; then \
		status=0; PYTHONPATH=dv/model $(PYTHON) -m pytest -q -p no:cacheprovider $(MODEL_TESTS) \
			> $(@:.result=.log) 2>&1 || status=$$?; \
		tail -n 1 $(@:.result=.log); \
		read -r passed failed < <(tail -n 1 $(@:.result=.log) | awk '{ for (i = 1; i < NF; i++) { \
			if ($$(i + 1) ~ /^passed/) p += $$i; if ($$(i + 1) ~ /^(failed|error)/) f += $$i } } \
			END { print p + 0, f + 0 }'); \
		if [ $$status -ne 0 ] && [ $$status -ne 5 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
		echo "$$passed $$failed" > $@; \
	else \
		echo "model-test: no $(MODEL_TESTS)"; echo "0 0" > $@; \
	fi

test_name = $(patsubst %/,%,$(dir $*))
test_seed = $(patsubst seed%,%,$(notdir $*))

$(BUILD)/test/sim/%.result: FORCE
	@mkdir -p $(@D)
	@if $(call SIM_RUN,$(LIST_$(test_name)),$(call test_top,$(test_name)),$(test_seed),$(@:.result=.log)) \
		&& ! grep -Eq '$(SIM_ERROR_PATTERN)' $(@:.result=.log); \
		then echo "1 0" > $@; echo "pass: simulator $(test_name) seed $(test_seed)"; \
		else echo "0 1" > $@; echo "FAIL: simulator $(test_name) seed $(test_seed), see $(@:.result=.log)"; fi

# Verilator builds once a testbench; a failed build leaves no binary, so every seed fails
$(BUILD)/test/verilator/%/sim: FORCE
	@mkdir -p $(@D)
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f $(LIST_$*) --top-module $(call test_top,$*) \
		-Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || rm -f $@

$(BUILD)/test/verilator/%.result: $$(@D)/sim
	@if [ -x $(@D)/sim ] && $(call cov_run,verilator/$*) \
		$(COV_BIN)/cov-sim $(@D)/sim +verilator+seed+$(test_seed) > $(@:.result=.log) 2>&1 \
		&& ! grep -Eq '$(VERILATOR_ERROR_PATTERN)' $(@:.result=.log); \
		then echo "1 0" > $@; echo "pass: verilator $(test_name) seed $(test_seed)"; \
		else echo "0 1" > $@; echo "FAIL: verilator $(test_name) seed $(test_seed), see $(@D)"; fi

# formal proofs, every task of every script
FORMAL_SCRIPTS := $(wildcard formal/*.sby)

formal: $(patsubst formal/%.sby,$(BUILD)/formal/%.ok,$(FORMAL_SCRIPTS))
	@echo "formal: $(words $(FORMAL_SCRIPTS)) scripts proved"

$(BUILD)/formal/%.ok: formal/%.sby FORCE
	@mkdir -p $(@D)
	@cd formal && $(SBY) -f --prefix $(abspath $(BUILD))/formal/$* $*.sby \
		> $(abspath $(@:.ok=.log)) 2>&1 || { cat $(abspath $(@:.ok=.log)); echo "formal: $* failed"; exit 1; }
	@grep -E 'DONE' $(@:.ok=.log)
	@touch $@

# synthesis and timing at the slow corner, every unit and then the full design
include syn/macros.mk
include syn/blocks.mk

SYNTH_SDC := syn/constraints.sdc
SYNTH_UNITS ?= mt_enc mt_sbuf mt_lseq mt_shf mt_cnu mt_synd mt_dec_queue mt_dec mt_det_engine mt_det mt_reg \
	mt_sched mt_out mt_oec mt_lms mt_rec mt_top
SYNTH_LIBS := $(SLOW_CELL_LIBS) $(MACRO_LIBS)
SYNTH_DONT_USE := $(CELL_DONT_USE)
SYNTH_PLACED_CELLS := $(CLOCK_GATE_CELL)
SYNTH_SUMMARIES := $(foreach u,$(SYNTH_UNITS),$(BUILD)/syn/$(u)/summary.tsv)

# Every unit must leave a tenth of the 2,083 ps period to spare in a build for
# speed, so that layout and later changes have room.
SYNTH_HEADROOM_PS := 208

# Where synthesis gives no headroom figure, the unit is synthesized a second
# time at the period less the headroom, with the constraints otherwise as they
# are, and that tight run must meet its clock by the layout estimate.
SYNTH_TIGHT_COLUMNS := headroom_by tight_wns_ps tight_wns_ideal_ps tight_tns_ideal_ps tight_port_to_port

# one synthesis at a time
.NOTPARALLEL: synth pnr pnr-parents

# $(call synth_block,file list,top,folder,parameters,black boxes,box libraries,constraints),
# run from the folder of the sources, with SYNTH_SDC unless other constraints are given
synth_block = rm -rf $(3) && mkdir -p $(3) && \
	{ test -f $(1) || { echo "synth: no file list $(1)"; exit 1; }; } && \
	{ git log -1 --format='commit %H %cI'; git status --short -uall -- rtl | awk '{ print $$2 }' \
		| xargs -r stat -c 'uncommitted %y %n'; } > $(3)/sources.txt && \
	start=$$(date +%s) && \
	{ $(call SYNTH_TIMED_RUN,$(1),$(2),$(or $(7),$(abspath $(SYNTH_SDC))),$(3),$(3)/synth.log,$(4),$(5),$(6)) \
		|| { tail -n 20 $(3)/synth.log; echo "synth: $(2) failed, see $(3)/synth.log"; exit 1; }; } && \
	echo $$(( $$(date +%s) - start )) > $(3)/seconds

# The slack by the layout estimate decides, at the period and in a tight run
# alike. The ideal-clock figures leave wide nets unbuffered, so they are kept in
# the summary for reference and a miss on them is only noted, with its paths by
# group in ideal_paths.txt. The headroom of a unit is the spare time that
# synthesis gives, or else the estimate of the tight run.
synth: $(SYNTH_SUMMARIES)
	@{ echo "$(SYNTH_SUMMARY_COLUMNS) $(SYNTH_TIGHT_COLUMNS) minutes"; \
		for u in $(SYNTH_UNITS); do \
			printf '%s\t%s\t%s\n' "$$(cat $(BUILD)/syn/$$u/summary.tsv)" "$$(cat $(BUILD)/syn/$$u/headroom.tsv)" \
				"$$({ cat $(BUILD)/syn/$$u/seconds; [ ! -d $(BUILD)/syn/$$u/tight ] || cat $(BUILD)/syn/$$u/tight/seconds; } \
					| awk '{ total += $$1 } END { printf "%.1f", total / 60 }')"; \
		done; } | column -t > $(BUILD)/syn/summary.txt
	@{ echo "$(SYNTH_PATH_COLUMNS)"; cat $(foreach u,$(SYNTH_UNITS),$(BUILD)/syn/$(u)/worst_paths.tsv); } \
		| column -t > $(BUILD)/syn/worst_paths.txt
	@{ echo "$(SYNTH_PATH_COLUMNS)"; cat $(wildcard $(foreach u,$(SYNTH_UNITS),$(BUILD)/syn/$(u)/tight/worst_paths.tsv)) \
		/dev/null; } | column -t > $(BUILD)/syn/tight_paths.txt
	@for u in $(SYNTH_UNITS); do \
		for f in $(BUILD)/syn/$$u/ideal_paths.tsv $$([ ! -d $(BUILD)/syn/$$u/tight ] || echo $(BUILD)/syn/$$u/tight/ideal_paths.tsv); do \
			[ -f $$f ] || { echo "synth: no ideal-clock path list $$f"; exit 1; }; \
		done; \
	done
	@{ echo "run $(SYNTH_IDEAL_COLUMNS)"; \
		for u in $(SYNTH_UNITS); do \
			sed 's/^/period\t/' $(BUILD)/syn/$$u/ideal_paths.tsv; \
			[ ! -d $(BUILD)/syn/$$u/tight ] || sed 's/^/tight\t/' $(BUILD)/syn/$$u/tight/ideal_paths.tsv; \
		done; } | column -t > $(BUILD)/syn/ideal_paths.txt
	@cat $(BUILD)/syn/summary.txt
	@awk 'function number(text) { return text ~ /^-?[0-9]+(\.[0-9]+)?$$/ } \
		NR > 1 && NF != 16 { print "synth: " $$1 " has a summary of " NF " columns"; failed = 1; next } \
		NR > 1 && !(number($$6) && number($$7) && number($$8) && $$9 ~ /^[0-9]+$$/) { \
			print "synth: " $$1 " has an unparsed summary"; failed = 1; next } \
		NR > 1 && $$6 < 0 { miss = -$$6; print "synth: " $$1 " misses the clock by " miss " ps"; failed = 1 } \
		NR > 1 && $$9 > 0 { print "synth: " $$1 " has " $$9 " paths from an input to an output"; failed = 1 } \
		NR > 1 && $$11 == "spare" && $$10 !~ /^[0-9]+$$/ { print "synth: " $$1 " has no headroom figure"; failed = 1; next } \
		NR > 1 && $$11 == "spare" && $$10 < $(SYNTH_HEADROOM_PS) { \
			print "synth: " $$1 " has " $$10 " ps of headroom, under $(SYNTH_HEADROOM_PS) ps"; failed = 1 } \
		NR > 1 && $$11 == "tight" && !(number($$12) && number($$13) && number($$14) && $$15 ~ /^[0-9]+$$/) { \
			print "synth: " $$1 " has an unparsed tight run"; failed = 1; next } \
		NR > 1 && $$11 == "tight" && $$12 < 0 { \
			print "synth: " $$1 " misses the period less $(SYNTH_HEADROOM_PS) ps by the estimate, with a slack of " $$12 " ps"; \
			failed = 1 } \
		NR > 1 && $$7 < 0 { \
			print "synth: note, " $$1 " shows " $$7 " ps (" $$8 " ps in all) on the ideal clock at the period, not judged" } \
		NR > 1 && $$11 == "tight" && $$13 < 0 { \
			print "synth: note, " $$1 " shows " $$13 " ps (" $$14 " ps in all) on the ideal clock in the tight run, not judged" } \
		NR > 1 && $$11 == "tight" && $$15 > 0 { \
			print "synth: " $$1 " has " $$15 " paths from an input to an output in the tight run"; failed = 1 } \
		NR > 1 && $$11 != "spare" && $$11 != "tight" { \
			print "synth: " $$1 " has neither a headroom figure nor a tight run"; failed = 1 } \
		END { exit failed }' $(BUILD)/syn/summary.txt
	@echo "synth: $(words $(SYNTH_UNITS)) designs meet the clock with $(SYNTH_HEADROOM_PS) ps of headroom, see $(BUILD)/syn/worst_paths.txt"
	@echo "synth: ideal-clock misses by group in $(BUILD)/syn/ideal_paths.txt"

# A unit without a file list of its own is synthesized from its parent's.
SYNTH_LIST_mt_lseq := rtl/mt_dec.f
SYNTH_LIST_mt_shf := rtl/mt_dec.f
SYNTH_LIST_mt_cnu := rtl/mt_dec.f
SYNTH_LIST_mt_synd := rtl/mt_dec.f
SYNTH_LIST_mt_dec_queue := rtl/mt_dec.f
SYNTH_LIST_mt_det_engine := rtl/mt_det.f
synth_list = $(or $(SYNTH_LIST_$(1)),rtl/$(1).f)

# $(call synth_tight_sdc,file): SYNTH_SDC with the period of its clock less the
# headroom, which shortens the period and nothing else
synth_tight_sdc = sed 's/^\(create_clock .*-period \)\$$clock_period /\1[expr {$$clock_period - $(SYNTH_HEADROOM_PS)}] /' \
	$(SYNTH_SDC) > $(1) && \
	{ [ "$$(grep -c '^create_clock ' $(1))" = 1 ] && \
		[ "$$(grep -c -F -- '-period [expr {$$clock_period - $(SYNTH_HEADROOM_PS)}] ' $(1))" = 1 ] \
		|| { echo "synth: no single clock period to shorten in $(SYNTH_SDC)"; exit 1; }; }

# The headroom file holds the way the headroom was measured and the slacks of
# the tight run, or dashes where the spare time was given.
$(BUILD)/syn/%/summary.tsv: FORCE
	@echo "synth: $*"
	@$(call synth_block,$(call synth_list,$*),$*,$(@D))
	@rm -f $(@D)/headroom.tsv
	@if [ "$$(cut -f 10 $@)" = "-" ]; then \
		echo "synth: $* gives no headroom figure, synthesis again at the period less $(SYNTH_HEADROOM_PS) ps"; \
		$(call synth_tight_sdc,$(@D)/tight.sdc) && \
		$(call synth_block,$(call synth_list,$*),$*,$(@D)/tight,,,,$(abspath $(@D))/tight.sdc) && \
		cut -f 6-9 $(@D)/tight/summary.tsv | sed 's/^/tight\t/' > $(@D)/headroom.tsv; \
	else \
		printf 'spare\t-\t-\t-\t-\n' > $(@D)/headroom.tsv; \
	fi

# Layout of one block at a time, each from a netlist synthesized with the
# block's parameters and the same constraints. The stock flow runs with the
# router named in the tool include, then the sign-off checks of
# syn/signoff.tcl and the equivalence of the routed netlist with the RTL of the
# same parameters. A block that fails a step still leaves its folder, and
# scripts/pnr_report.py judges every block from the reports. With PNR_REV set,
# the sources are taken from that commit instead of the work tree.
PNR_BLOCKS ?= $(PNR_ALL_BLOCKS)
PNR_CONFIG := syn/config.mk
PNR_THREADS ?= 4
PNR_PLATFORM := asap7
PNR_REV ?=

pnr_list = $(or $(PNR_LIST_$(1)),rtl/$(1).f)
pnr_box_libs = $(foreach unit,$(PNR_MACROS_$(1)),\
	$(abspath $(BUILD)/pnr/$(unit)/flow/results/$(PNR_PLATFORM)/$(unit)/base/$(unit)_WC.lib))
pnr_root = $(if $(PNR_REV),$(abspath $(BUILD)/pnr/$(1)/src),$(CURDIR))
pnr_report = $(PYTHON) scripts/pnr_report.py --build $(BUILD)/pnr --platform $(PNR_PLATFORM) \
	--table $(BUILD)/pnr/summary.txt $(if $(PNR_MACRO_UNITS),--abstract $(PNR_MACRO_UNITS)) \
	$(if $(PNR_GATED_UNITS),--gated $(PNR_GATED_UNITS)) -- $(1)

pnr: $(foreach b,$(PNR_BLOCKS),$(BUILD)/pnr/$(b)/layout.done)
	@$(call pnr_report,$(PNR_BLOCKS))

pnr-report:
	@$(call pnr_report,$(PNR_BLOCKS))

# The parents, laid out after their units in the same build folder, outside
# the release list.
pnr-parents: $(foreach b,$(PNR_PARENTS),$(BUILD)/pnr/$(b)/layout.done)
	@$(call pnr_report,$(PNR_PARENTS))

pnr_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) PNR_UNIT=$(1) PNR_NETLIST=$(2)/1_2_yosys.v \
	WORK_HOME=$(3) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_THREADS) PNR_HOME=$(abspath $(BUILD)/pnr)

$(BUILD)/pnr/%/layout.done: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@if [ -n "$(PNR_REV)" ]; then mkdir -p $(@D)/src && git archive $(PNR_REV) rtl | tar -x -C $(@D)/src; fi
	@{ echo "block $*"; echo "list $(call pnr_list,$*)"; echo "parameters $(or $(PNR_PARAMS_$*),default)"; \
		echo "source $(if $(PNR_REV),$$(git rev-parse $(PNR_REV)),work tree)"; } > $(@D)/config.txt
	@for view in $(call pnr_box_libs,$*); do test -f $$view \
		|| { echo "pnr: $* has no unit view $$view, lay out its units first"; exit 1; }; done
	@echo "pnr: $* synthesis $(PNR_PARAMS_$*)"
	@cd $(call pnr_root,$*) && $(call synth_block,$(call pnr_list,$*),$*,$(abspath $(@D))/syn,$(PNR_PARAMS_$*),$(PNR_MACROS_$*),$(call pnr_box_libs,$*))
	@mkdir -p $(@D)/flow/results/$(PNR_PLATFORM)/$*/base
	@cp $(@D)/syn/$*.v $(@D)/flow/results/$(PNR_PLATFORM)/$*/base/1_2_yosys.v
	@cp $(SYNTH_SDC) $(@D)/flow/results/$(PNR_PLATFORM)/$*/base/1_2_yosys.sdc
	@echo "pnr: $* layout"
	@start=$$(date +%s); work=$(abspath $(@D))/flow; results=$$work/results/$(PNR_PLATFORM)/$*/base; \
		if $(call pnr_flow,$*,$$results,$$work) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc \
			finish > $(@D)/flow.log 2>&1 \
		&& $(call pnr_flow,$*,$$results,$$work) RUN_SCRIPT=$(abspath syn/signoff.tcl) \
			RUN_LOG_NAME_STEM=signoff run > $(@D)/signoff.log 2>&1 \
		&& { test -z "$(filter $*,$(PNR_MACRO_UNITS))" || $(call pnr_flow,$*,$$results,$$work) \
			-o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc generate_abstract > $(@D)/abstract.log 2>&1; }; \
		then echo $$(( $$(date +%s) - start )) > $(@D)/layout_seconds; \
		else tail -n 20 $(@D)/flow.log $(@D)/signoff.log 2>/dev/null || true; echo "pnr: $* layout failed"; fi
	@if [ -f $(@D)/layout_seconds ]; then \
		echo "pnr: $* equivalence of the routed netlist"; start=$$(date +%s); \
		if cd $(call pnr_root,$*) && $(call EQUIV_NETLIST_RUN,$(call pnr_list,$*),$*,$(abspath $(@D))/flow/results/$(PNR_PLATFORM)/$*/base/6_final.v,$(abspath $(@D))/syn/stages,$(abspath $(@D))/eq,$(SYNTH_LIBS),$(PNR_PARAMS_$*),$(PNR_MACROS_$*)); \
		then echo "equivalent 1" > $(abspath $(@D))/equivalence.txt; \
		else echo "equivalent 0" > $(abspath $(@D))/equivalence.txt; tail -n 5 $(abspath $(@D))/eq/check.log || true; fi; \
		echo $$(( $$(date +%s) - start )) > $(abspath $(@D))/equivalence_seconds; \
	fi
	@touch $@

# Gate-level simulation of the synthesized full design, outside CI like synth
# and pnr. All read the netlist that make synth writes, the kit's cell models
# and the macro models of the testbenches. gls-reset starts the netlist from
# unknown values in the four-state simulator and fails if a control output is
# unknown after reset. gls-test runs five sectors and the register checks of
# dv/tests/gls/tb_gls_test.sv on it, also in four states: two of code A, one
# of code B, one trained by the noise-predictor adaptation and one in joint
# mode. The stimulus, the expected packets and the register values are
# written by the model (vectors.py).
GLS_NETLIST ?= $(BUILD)/syn/mt_top/mt_top.v
GLS_DIR ?= $(BUILD)/gls
GLS_SEED ?= 1
GLS_KIT_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_MACRO_MODELS := dv/tests/unit/common/macro_models.f

# With zero-delay cells a register output and a gated clock change in the same
# time step after a clock edge, in an order that the simulator chooses. The
# netlist therefore reads a copy of the kit's sequential cells, made in the
# build folder, whose flip-flops and latches drive their outputs after this
# delay (in ns, the unit of the kit's models) and whose clock gates have none.
GLS_CLOCK_TO_OUTPUT := 0.05
GLS_KIT_SEQ_MODEL = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*SEQ_RVT*.v)
GLS_SEQ_MODEL = $(GLS_DIR)/cells/$(notdir $(GLS_KIT_SEQ_MODEL))
GLS_CELL_MODELS = $(filter-out $(GLS_KIT_SEQ_MODEL),$(GLS_KIT_MODELS)) $(GLS_SEQ_MODEL)

# The netlist takes the kit's model of the gate cell, so the project's own,
# written for simulators that read no kit primitives, is left out of the list.
GLS_GATE_MODEL := dv/tests/unit/common/$(CLOCK_GATE_CELL).sv

# $(call gls_files,file list,testbench)
gls_files = test -n "$(filter %RVT_TT_201020.v,$(GLS_KIT_MODELS))" \
		|| { echo "gls: no cell models in $(ASAP7_DIR)/verilog/stdcell"; exit 1; }; \
	test "$(words $(GLS_KIT_SEQ_MODEL))" = 1 \
		|| { echo "gls: not one sequential cell model in $(ASAP7_DIR)/verilog/stdcell"; exit 1; }; \
	mkdir -p $(dir $(GLS_SEQ_MODEL)); \
	$(PYTHON) dv/tests/gls/cell_models.py --delay $(GLS_CLOCK_TO_OUTPUT) $(GLS_KIT_SEQ_MODEL) $(GLS_SEQ_MODEL); \
	for model in $(GLS_CELL_MODELS); do test -f $$model || { echo "gls: no cell model $$model"; exit 1; }; done; \
	grep -qxF '$(GLS_GATE_MODEL)' $(GLS_MACRO_MODELS) \
		|| { echo "gls: $(GLS_MACRO_MODELS) has no line $(GLS_GATE_MODEL)"; exit 1; }; \
	{ echo "+incdir+rtl/include"; echo "$(2)"; echo "$(GLS_NETLIST)"; \
		for model in $(GLS_CELL_MODELS); do echo "$$model"; done; grep -vxF '$(GLS_GATE_MODEL)' $(GLS_MACRO_MODELS); } > $(1)

.PHONY: gls-reset gls-test

gls-reset: $(GLS_DIR)/reset.ok

gls-test: $(GLS_DIR)/sectors.result
	@$(call summarize,gls-test,$<)

$(GLS_NETLIST):
	@echo "gls: no netlist $@, make synth SYNTH_UNITS=mt_top writes it"
	@exit 1

$(GLS_DIR)/reset.ok: $(GLS_NETLIST) FORCE
	@rm -f $@
	@mkdir -p $(@D)
	@$(call gls_files,$(@D)/reset.f,dv/tests/gls/tb_gls_reset.sv)
	@echo "gls-reset: $(GLS_NETLIST)"
	@$(call GLS_SIM_RUN,$(@D)/reset.f,tb_gls_reset,$(GLS_SEED),$(@D)/reset.log) \
		|| { grep '^gls-reset:' $(@D)/reset.log; grep -E '$(SIM_ERROR_PATTERN)' $(@D)/reset.log | head -n 5; \
			echo "gls-reset: failed, see $(@D)/reset.log"; exit 1; }
	@grep '^gls-reset:' $(@D)/reset.log
	@! grep -Eq '$(SIM_ERROR_PATTERN)' $(@D)/reset.log || { echo "gls-reset: errors in $(@D)/reset.log"; exit 1; }
	@grep -q '^gls-reset: every control output known' $(@D)/reset.log \
		|| { echo "gls-reset: no verdict in $(@D)/reset.log"; exit 1; }
	@touch $@

# The testbench fails on any unknown bit of a compared output.
GLS_VECTORS = $(GLS_DIR)/vectors

$(GLS_DIR)/sectors.result: $(GLS_NETLIST) FORCE
	@rm -f $@
	@mkdir -p $(@D)
	@$(PYTHON) dv/tests/gls/vectors.py --out $(GLS_VECTORS) --seed $(GLS_SEED) > $(@D)/vectors.log 2>&1 \
		|| { cat $(@D)/vectors.log; echo "gls-test: the model wrote no vectors"; echo "0 1" > $@; exit 1; }
	@cat $(@D)/vectors.log
	@$(call gls_files,$(@D)/sectors.f,dv/tests/gls/tb_gls_test.sv)
	@echo "+incdir+$(GLS_VECTORS)" >> $(@D)/sectors.f
	@echo "gls-test: $(GLS_NETLIST)"
	@start=$$(date +%s); \
		if $(call GLS_SIM_RUN,$(@D)/sectors.f,tb_gls_test,$(GLS_SEED),$(@D)/sectors.log) \
			&& ! grep -Eq '$(SIM_ERROR_PATTERN)' $(@D)/sectors.log \
			&& grep -q '^gls-test: seed $(GLS_SEED) passed' $(@D)/sectors.log; \
		then echo "1 0" > $@; else echo "0 1" > $@; fi; \
		echo "gls-test: four-state run of $$(( $$(date +%s) - start )) s"
	@grep -E '^gls-test: (seed|packet|idle)' $(@D)/sectors.log || true
	@grep -E '$(SIM_ERROR_PATTERN)' $(@D)/sectors.log | head -n 5 || true

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/formal $(BUILD)/cov $(BUILD)/mutants

FORCE:
