MUTANT_TABLE := dv/mutants.tsv
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_SCRIPT := scripts/mutants.py
MUTANT_BASELINE ?= $(abspath $(MUTANT_BUILD))/baseline.txt
MUTANT_TIMEOUT ?= 900
MUTANT_JOBS ?= 1
# MUTANT_FLAGS=coverage builds the copies with the flags of the coverage builds, which CI
# uses for make test, so ccache holds the objects of the tree already. An instrumented copy
# writes its data beside its verdict.
MUTANT_SIM_FLAGS = $(if $(filter coverage,$(MUTANT_FLAGS)),$(COVERAGE_SIM_FLAGS),$(VERILATOR_SIM_FLAGS))
MUTANT_IDS := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ {print $$1}' $(MUTANT_TABLE) 2>/dev/null)
MUTANT_TESTS := $(sort $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ {print $$7}' $(MUTANT_TABLE) 2>/dev/null))
MUTANT_TEST = $(shell awk -F'\t' '$$1 == "$(1)" {print $$7}' $(MUTANT_TABLE))

# the rows whose tests build and run longest start first, so that none is left to end the run alone
MUTANT_FIRST_TESTS := test-seq test-cand
MUTANT_ROWS := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ {print $$1 ":" $$7}' $(MUTANT_TABLE) 2>/dev/null)
MUTANT_FIRST := $(foreach test,$(MUTANT_FIRST_TESTS),$(patsubst %:$(test),%,$(filter %:$(test),$(MUTANT_ROWS))))
MUTANT_ORDER := $(MUTANT_FIRST) $(filter-out $(MUTANT_FIRST),$(MUTANT_IDS))

.PHONY: mutants mutants-baseline mutants-record $(addprefix mutant-,$(MUTANT_IDS))

# A kill counts only for a test that passes on the unchanged RTL, so the named tests run
# first, with their results kept apart from make test. CI points MUTANT_BASELINE at the
# results of its own make test instead, which ran the same tests on the same tree.
mutants: $(if $(filter $(RESULTS),$(MUTANT_BASELINE)),,mutants-baseline)
	@$(MAKE) -k $(call JOBS_FLAG,$(MUTANT_JOBS)) --no-print-directory $(addprefix mutant-,$(MUTANT_ORDER)) || true
	@$(PYTHON) $(MUTANT_SCRIPT) summary --table $(MUTANT_TABLE) --build $(MUTANT_BUILD) \
	  --baseline $(MUTANT_BASELINE)

mutants-baseline:
	@mkdir -p $(MUTANT_BUILD)
	@rm -f $(MUTANT_BASELINE)
	@$(MAKE) -k --no-print-directory RESULTS=$(MUTANT_BASELINE) $(MUTANT_TESTS) \
	  > $(MUTANT_BUILD)/baseline.log 2>&1 || true

# writes the verdicts of the last run into the result column of the table
mutants-record:
	@$(PYTHON) $(MUTANT_SCRIPT) record --table $(MUTANT_TABLE) --build $(MUTANT_BUILD) \
	  --baseline $(MUTANT_BASELINE)

# The test runs on the copy through the judge, which stands in for the test
# runner and records how the test ended. A build error leaves no verdict, and
# the summary prints one line per row. The copy is built in a work folder that
# holds it as rtl/ beside links to the tree, so the generated sources name the
# same paths as those of the tree and ccache reuses every object the fault leaves
# unchanged.
MUTANT_LINKS := Makefile dv scripts syn doc include

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@rm -rf $(MUTANT_BUILD)/$* && mkdir -p $(MUTANT_BUILD)/$*/work
	@$(PYTHON) $(MUTANT_SCRIPT) apply $* $(MUTANT_BUILD)/$*/work/rtl --table $(MUTANT_TABLE) \
	  --rtl $(RTL_DIR) > $(MUTANT_BUILD)/$*/apply.log 2>&1 || cat $(MUTANT_BUILD)/$*/apply.log
	@for entry in $(MUTANT_LINKS); do ln -s $(abspath .)/$$entry $(MUTANT_BUILD)/$*/work/$$entry; done
	@test ! -d $(MUTANT_BUILD)/$*/work/rtl || $(MAKE) -C $(MUTANT_BUILD)/$*/work --no-print-directory \
	  PYTHON=$(PYTHON) BUILD=build VERILATOR_SIM_FLAGS='$(MUTANT_SIM_FLAGS)' \
	  VERILATOR_RUN_FLAGS='$(VERILATOR_RUN_FLAGS) +verilator+coverage+file+$(abspath $(MUTANT_BUILD))/$*/coverage.dat' \
	  RUN_TEST="$(PYTHON) $(abspath $(MUTANT_SCRIPT)) judge --out $(abspath $(MUTANT_BUILD))/$*/verdict --timeout $(MUTANT_TIMEOUT)" \
	  $(call MUTANT_TEST,$*) > $(MUTANT_BUILD)/$*/make.log 2>&1 || true

# Rows whose fault cannot change behaviour are closed by an equivalence proof instead.
# eqy runs in a folder that holds the tree as tree/ and the mutated copy as mutant/.
EQY ?= eqy
MUTANT_PROOFS := $(patsubst dv/mutants/%.eqy,%,$(wildcard dv/mutants/m*.eqy))

.PHONY: mutant-proofs $(addprefix mutant-proof-,$(MUTANT_PROOFS))

mutant-proofs: $(addprefix mutant-proof-,$(MUTANT_PROOFS))

$(addprefix mutant-proof-,$(MUTANT_PROOFS)): mutant-proof-%:
	@rm -rf $(MUTANT_BUILD)/proof-$* && mkdir -p $(MUTANT_BUILD)/proof-$*
	@$(PYTHON) $(MUTANT_SCRIPT) apply $* $(MUTANT_BUILD)/proof-$*/mutant --table $(MUTANT_TABLE) \
	  --rtl $(RTL_DIR) > $(MUTANT_BUILD)/proof-$*/apply.log 2>&1 || { cat $(MUTANT_BUILD)/proof-$*/apply.log; exit 1; }
	@ln -s $(abspath $(RTL_DIR)) $(MUTANT_BUILD)/proof-$*/tree
	@cd $(MUTANT_BUILD)/proof-$* && TMPDIR=/tmp $(EQY) -f -j 2 $(abspath dv/mutants/$*.eqy) \
	  > eqy.log 2>&1 || { tail -n 20 eqy.log; exit 1; }
	@test -f $(MUTANT_BUILD)/proof-$*/$*/PASS || { tail -n 20 $(MUTANT_BUILD)/proof-$*/eqy.log; \
	  echo "mutant-proof-$*: no equivalence proof"; exit 1; }
	@echo "mutant-proof-$*: equivalent"
