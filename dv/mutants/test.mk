# The mutant rows of units whose own tests pass run with make test. Each row is
# a deliberate test bug applied to a copy of the tree, and it passes when the
# one test the row names fails on that copy. The copies build without coverage
# and at -O0, because the build of a copy takes longer than its one test.
MUTANT_PARALLEL ?= 4
MUTANT_TIMEOUT ?= 2400
MUTANT_OPT ?= -O0
MUTANT_RESULT := $(BUILD)/mutants/ci.result
EXTRA_TEST_RESULTS += $(MUTANT_RESULT)

$(MUTANT_RESULT): FORCE
	@mkdir -p $(@D)
	@MUTANT_OPT=$(MUTANT_OPT) $(PYTHON) scripts/mutants.py --work $(@D)/work run --ci --parallel $(MUTANT_PARALLEL) \
		--timeout $(MUTANT_TIMEOUT) > $(@D)/ci.log 2>&1 || true
	@grep -E '^(M[0-9]+|mutants:)' $(@D)/ci.log || true
	@tail -n 1 $(@D)/ci.log | awk '/^mutants: [0-9]+ passed, [0-9]+ failed$$/ { print $$2, $$4; ok = 1 } \
		END { if (!ok) print "0 1" }' > $@

.PHONY: mutants mutant-survey
mutants: $(MUTANT_RESULT)
	@$(call summarize,mutants,$^)

# Every test of a row's unit, each alone and with each seed, to find the tests
# that kill it: MUTANT_IDS=M05,M07 picks rows, and the fastest killing test is
# written into the row's test column.
MUTANT_IDS ?=
mutant-survey:
	@mkdir -p $(BUILD)/mutants
	@MUTANT_OPT=$(MUTANT_OPT) $(PYTHON) scripts/mutants.py --work $(BUILD)/mutants/survey survey --write \
		--parallel $(MUTANT_PARALLEL) --timeout $(MUTANT_TIMEOUT) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# Rows that no test can kill are proved equivalent instead. Each proof gets the
# row's mutated file from the table and reads the tree through a link, and it
# runs on request only.
EQY ?= eqy
MUTANT_PROOFS := $(patsubst formal/mutant_%.eqy,%,$(wildcard formal/mutant_*.eqy))

.PHONY: mutant-proofs
mutant-proofs: $(foreach p,$(MUTANT_PROOFS),$(BUILD)/mutant_proofs/$(p).ok)
	@echo "mutant-proofs: $(words $(MUTANT_PROOFS)) rows proved equivalent"

$(BUILD)/mutant_proofs/%.ok: formal/mutant_%.eqy formal/mutant_apply.py dv/mutants/table.tsv FORCE
	@rm -rf $(@D)/$* $@
	@mkdir -p $(@D)/$*
	@ln -s $(abspath rtl) $(@D)/$*/rtl
	@$(PYTHON) formal/mutant_apply.py $* $(@D)/$*/mutant
	@cd $(@D)/$* && $(EQY) -f -j 4 -d proof $(abspath $<) > eqy.log 2>&1 \
		&& grep -q 'DONE (PASS' eqy.log \
		|| { tail -n 20 eqy.log; echo "mutant-proofs: $* not proved"; exit 1; }
	@echo "mutant-proofs: $* proved equivalent"
	@touch $@
