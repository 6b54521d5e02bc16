BUILD ?= build
RTL_DIR := rtl
PYTHON ?= python3
VERILATOR ?= verilator
IVERILOG ?= iverilog
IVERILOG_FLAGS := -g2012 -gsupported-assertions
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR := /tmp
export RESULTS := $(abspath $(BUILD))/results.txt

RUN_TEST := scripts/run_test.sh
TEST_JOBS ?= 2

# A recursive make joins the jobserver of the make that called it, and starts its own
# with the given number of jobs only when there is none.
JOBS_FLAG = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(1))

# The code Verilator marks as slow runs once at start, so only the fast code is optimized.
VERILATOR_SIM_FLAGS := --binary --timing --assert -j 2 -Wno-fatal \
  --x-initial unique --x-assign unique -O2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
VERILATOR_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

# A unit test runs for seconds, while gcc takes minutes to optimize its model, so the unit
# builds compile their C++ without optimization, in one file to parse the Verilator headers
# once. The top-level testbench keeps -O1.
UNIT_SIM_FLAGS = $(VERILATOR_SIM_FLAGS) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS VM_PARALLEL_BUILDS=0

# ccache in front of the C++ compiler of every Verilator build, when it is installed
OBJCACHE ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
export OBJCACHE

PKG_SRCS := $(RTL_DIR)/ff_pkg.sv

UNIT_TESTS :=
TOP_TESTS :=
LINT_TARGETS :=

.PHONY: all lint elab test unit-tests top-tests mutants clean results-reset \
  lint-default lint-min elab-default elab-min

FLIST_DEFAULT := $(RTL_DIR)/ff_cell_search.f
FLIST_MIN := $(RTL_DIR)/ff_cell_search_min.f
LINT_WAIVERS := syn/lint_waivers.vlt

all: lint elab test

include $(sort $(wildcard dv/unit/*/unit.mk))
include dv/tb/top.mk
include dv/model.mk
include dv/perf.mk
include dv/coverage.mk
include dv/formal.mk
include dv/mutants.mk
include dv/ci.mk
include syn/syn.mk
include syn/gate.mk
include syn/power.mk

results-reset:
	@mkdir -p $(BUILD)
	@rm -f $(RESULTS)

# the longest runs start first, so that none of them is left to end the run alone
TEST_FIRST := test-seq-power top_search_iverilog

# a recipe that fails before its test runs (a build error) fails the target too
test: results-reset
	@$(MAKE) -k $(call JOBS_FLAG,$(TEST_JOBS)) --no-print-directory $(TEST_FIRST) top-tests unit-tests; status=$$?; \
	  pass=$$(grep -c '^PASS' $(RESULTS) 2>/dev/null); \
	  fail=$$(grep -c '^FAIL' $(RESULTS) 2>/dev/null); \
	  xfail=$$(grep -c '^XFAIL' $(RESULTS) 2>/dev/null); \
	  echo "test: $${pass:-0} passed, $${fail:-0} failed, $${xfail:-0} known failures"; \
	  [ $$status -eq 0 ] && [ "$${fail:-0}" -eq 0 ] && [ "$${pass:-0}" -gt 0 ]

unit-tests: $(UNIT_TESTS)

top-tests: $(TOP_TESTS)

lint: lint-default lint-min

lint-default lint-min: lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_DIR)/ff_cell_search$(if $(filter min,$*),_min,).f \
	  --top-module ff_cell_search
	$(SLANG) -q --top ff_cell_search -f $(RTL_DIR)/ff_cell_search$(if $(filter min,$*),_min,).f

elab: elab-default elab-min

elab-default elab-min: elab-%:
	@mkdir -p $(BUILD)/elab
	FLIST=$(RTL_DIR)/ff_cell_search$(if $(filter min,$*),_min,).f REPORT=$(BUILD)/elab/$*.log \
	  $(YOSYS) -q -c syn/elab.tcl >$(BUILD)/elab/$*.yosys.log 2>&1 || { tail -20 $(BUILD)/elab/$*.yosys.log; exit 1; }
	$(PYTHON) scripts/check_elab.py $(BUILD)/elab/$*.log

clean:
	rm -rf $(BUILD)
