COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_REPORT := $(COVERAGE_DIR)/report
COVERAGE_RESULTS ?= $(COVERAGE_DIR)/results.txt
COVERAGE_POINTS := dv/coverage_points.sv
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_JOBS ?= 2
VERILATOR_COVERAGE ?= verilator_coverage

# every top-level test that runs in Verilator, on the same case files and plusargs as make test
COVERAGE_TOP_TESTS = $(filter-out top_ffwave_selfcheck %_iverilog,$(TOP_TESTS))

# unit tests that reach lines or branch arms no top-level test reaches
COVERAGE_UNIT_TESTS := test-seq test-dmrs test-demod test-common-fifo test-common-ram \
  test-fine-sync test-sss-min test-fft test-meas test-ring test-dma-error test-dma-kill test-csr \
  test-common-reset test-pss test-cand

COVERAGE_TESTS = $(COVERAGE_TOP_TESTS) $(COVERAGE_UNIT_TESTS)

# Each test writes its data to a file named after its make target. The top-level rules are
# expanded once by call while $@ is still empty, so for them the name keeps a dollar sign.
COVERAGE_FILE = +verilator+coverage+file+$(abspath $(COVERAGE_DATA))/$$(if $$@,$$@,$$$$@).dat

COVERAGE_SIM_FLAGS = $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS)

.PHONY: coverage coverage-report test-coverage

# the tests run through their own rules, with the build directory moved under $(COVERAGE_DIR)
coverage:
	@rm -rf $(COVERAGE_DATA) $(COVERAGE_REPORT) $(COVERAGE_RESULTS)
	@mkdir -p $(COVERAGE_DATA) $(COVERAGE_REPORT)
	@$(MAKE) -k $(call JOBS_FLAG,$(COVERAGE_JOBS)) --no-print-directory BUILD=$(COVERAGE_DIR) \
	  VERILATOR_SIM_FLAGS='$(COVERAGE_SIM_FLAGS)' TB_BIND_SRCS='$(TB_BIND_SRCS) $(COVERAGE_POINTS)' \
	  VERILATOR_RUN_FLAGS='$(VERILATOR_RUN_FLAGS) $(COVERAGE_FILE)' \
	  $(COVERAGE_TESTS) || true
	@$(MAKE) --no-print-directory coverage-report

# make test in the coverage builds, so one run gives both the verdicts of make test and the
# data of make coverage. Every Verilator build is instrumented, and only the data of the
# coverage tests is merged.
test-coverage:
	@rm -rf $(COVERAGE_DATA) $(COVERAGE_REPORT)
	@mkdir -p $(COVERAGE_DATA) $(COVERAGE_REPORT)
	@$(MAKE) --no-print-directory VERILATOR_SIM_FLAGS='$(COVERAGE_SIM_FLAGS)' \
	  TB_BIND_SRCS='$(TB_BIND_SRCS) $(COVERAGE_POINTS)' \
	  VERILATOR_RUN_FLAGS='$(VERILATOR_RUN_FLAGS) $(COVERAGE_FILE)' test

# merges the data of the passing coverage tests named in COVERAGE_RESULTS and checks the targets
coverage-report:
	@rm -rf $(COVERAGE_REPORT)
	@mkdir -p $(COVERAGE_REPORT)
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_REPORT)/merged.dat --write-info $(COVERAGE_REPORT)/coverage.info \
	  --annotate $(COVERAGE_REPORT)/annotated \
	  $$(awk -v tests="$(COVERAGE_TESTS)" 'BEGIN { count = split(tests, names, " "); \
	  for (i = 1; i <= count; i++) wanted[names[i]] = 1 } \
	  ($$1 == "PASS" || $$1 == "XPASS") && ($$2 in wanted) {print "$(COVERAGE_DATA)/" $$2 ".dat"}' \
	  $(COVERAGE_RESULTS) 2>/dev/null | \
	  while read f; do [ -s "$$f" ] && echo "$$f"; done) > $(COVERAGE_REPORT)/merge.log 2>&1 \
	  || echo "coverage data not merged, see $(COVERAGE_REPORT)/merge.log"
	@$(PYTHON) scripts/coverage_report.py --data $(COVERAGE_REPORT)/merged.dat \
	  --filelist $(FLIST_DEFAULT) --exclusions $(COVERAGE_EXCLUSIONS) --points $(COVERAGE_POINTS) \
	  --plan doc/verification.rst --results $(COVERAGE_RESULTS) --test-data $(COVERAGE_DATA) \
	  --tests "$(COVERAGE_TESTS)" --uncovered $(COVERAGE_REPORT)/uncovered.txt \
	  > $(COVERAGE_REPORT)/summary.txt; status=$$?; cat $(COVERAGE_REPORT)/summary.txt; exit $$status
