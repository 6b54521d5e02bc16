BUILD ?= build
RTL_DIR := rtl
PYTHON ?= python3
VERILATOR ?= verilator
IVERILOG ?= iverilog
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR := /tmp
export RESULTS := $(abspath $(BUILD))/results.txt

RUN_TEST := scripts/run_test.sh

VERILATOR_SIM_FLAGS := --binary --timing --assert -j 2 -Wno-fatal \
  --x-initial unique --x-assign unique -O2 -CFLAGS -O1
VERILATOR_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

PKG_SRCS := $(RTL_DIR)/ff_pkg.sv

UNIT_TESTS :=
TOP_TESTS :=
LINT_TARGETS :=

.PHONY: all lint elab test unit-tests top-tests mutants clean results-reset

all: lint elab test

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk

results-reset:
	@mkdir -p $(BUILD)
	@rm -f $(RESULTS)

test: results-reset
	@$(MAKE) -k --no-print-directory unit-tests top-tests; \
	  pass=$$(grep -c '^PASS' $(RESULTS) 2>/dev/null); \
	  fail=$$(grep -c '^FAIL' $(RESULTS) 2>/dev/null); \
	  echo "test: $${pass:-0} passed, $${fail:-0} failed"; \
	  [ "$${fail:-0}" -eq 0 ] && [ "$${pass:-0}" -gt 0 ]

unit-tests: $(UNIT_TESTS)

top-tests: $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
