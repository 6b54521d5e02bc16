CI_DIR := $(BUILD)/ci
CI_RESULTS := $(abspath $(RESULTS))

# make goals and variables of each step
CI_ARGS_lint := lint
CI_ARGS_elab := elab
CI_ARGS_test := test-coverage
CI_ARGS_coverage := coverage-report COVERAGE_RESULTS=$(CI_RESULTS)
CI_ARGS_formal := formal
CI_ARGS_mutants := -k mutants mutant-proofs MUTANT_FLAGS=coverage MUTANT_BASELINE=$(CI_RESULTS)

# The steps share one jobserver, so a core that one step leaves idle goes to the next. The
# test step comes first, because coverage and mutants read its results and its objects.
CI_STEPS := test formal elab lint coverage mutants

.PHONY: ci $(addprefix ci-,$(CI_STEPS))

ci: $(addprefix ci-,$(CI_STEPS))

ci-coverage ci-mutants: | ci-test

# A step records its exit status and wall time and never fails the make, so that coverage
# and mutants still run after a failed test step, as they would one step at a time.
$(addprefix ci-,$(CI_STEPS)): ci-%:
	+@mkdir -p $(CI_DIR)
	+@start=$$(date +%s); \
	  $(MAKE) --no-print-directory $(CI_ARGS_$*) > $(CI_DIR)/$*.log 2>&1; status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  echo "$$status $$seconds" > $(CI_DIR)/$*.status; \
	  echo "ci: $* ended after $$((seconds / 60)) min $$((seconds % 60)) s"
