# acceptance measurements of the signal path and the RTL chain testbench

PERF_BUILD := $(BUILD)/perf
CHAIN_BUILD := $(BUILD)/chain
PERF_DIR := dv/perf
CHAIN_DIR := dv/chain
PERF_MODEL := $(PERF_DIR)/trials.py $(wildcard dv/py/ffmodel/*.py) $(wildcard dv/py/ffwave/*.py)
PERF_THRESHOLDS := $(PERF_BUILD)/thresholds.json
CHAIN_BIN := $(CHAIN_BUILD)/Vtb_ff_chain
CHAIN_DEPS := $(CHAIN_DIR)/tb_ff_chain.sv $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.f $(RTL_DIR)/macros/*.sv)
CHAIN_EXACT_TRIALS := 100
CHAIN_SHORT_TRIALS := 5
STREAM_BUILD := $(PERF_BUILD)/stream
STREAM_DEPS := $(PERF_THRESHOLDS) $(PERF_DIR)/stream_exact.py $(PERF_MODEL) $(wildcard dv/py/ffwave/*.py)

# one BLAS thread in every worker process, PERF_JOBS workers (default: every core given)
PERF_PYTHON = env OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 $(if $(PERF_JOBS),PERF_JOBS=$(PERF_JOBS)) $(PYTHON)

# runs a command into a log, prints the log and keeps the exit status
PERF_RUN = $(1) > $(2) 2>&1; status=$$?; cat $(2); exit $$status

TOP_TESTS += test-chain

.PHONY: perf perf-quant perf-detect perf-earliest perf-rtl-exact test-chain test-chain-icarus

perf: perf-earliest perf-quant perf-detect perf-rtl-exact

# noise-only windows set the thresholds of every measurement
$(PERF_THRESHOLDS): $(PERF_DIR)/calibrate.py $(PERF_MODEL)
	@mkdir -p $(PERF_BUILD)
	@rm -f $@
	@$(call PERF_RUN,$(PERF_PYTHON) $(PERF_DIR)/calibrate.py --out $@,$(PERF_BUILD)/calibrate.log)

perf-quant: $(PERF_THRESHOLDS)
	@$(call PERF_RUN,$(PERF_PYTHON) $(PERF_DIR)/quant.py --thresholds $< --out $(PERF_BUILD)/quant.json,$(PERF_BUILD)/perf-quant.log)

perf-detect: $(PERF_THRESHOLDS)
	@$(call PERF_RUN,$(PERF_PYTHON) $(PERF_DIR)/detect.py --thresholds $< --out $(PERF_BUILD)/detect.json,$(PERF_BUILD)/perf-detect.log)

# FFT window placement of fine sync on the three-path channel, both model modes
perf-earliest:
	@mkdir -p $(PERF_BUILD)
	@$(call PERF_RUN,$(PERF_PYTHON) $(PERF_DIR)/earliest.py --out $(PERF_BUILD)/earliest.json,$(PERF_BUILD)/perf-earliest.log)

# A failed build leaves no binary, so the run that needs it fails. The C++ is
# compiled at -O0 because its compile time, not the run, dominates test-chain.
$(CHAIN_BIN): $(CHAIN_DEPS)
	@mkdir -p $(CHAIN_BUILD)
	@rm -f $@
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) -CFLAGS -O0 --timescale 1ps/1ps -Wno-lint -Wno-style \
	  -f $(FLIST_DEFAULT) $(CHAIN_DIR)/tb_ff_chain.sv --top-module tb_ff_chain \
	  -Mdir $(CHAIN_BUILD)/obj -o ../Vtb_ff_chain >$(CHAIN_BUILD)/build.log 2>&1 \
	  || echo "chain testbench did not build, see $(CHAIN_BUILD)/build.log"

# the same trials in Icarus, outside make test because it takes minutes
$(CHAIN_BUILD)/icarus/tb_ff_chain.vvp: $(CHAIN_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@$(IVERILOG) $(IVERILOG_FLAGS) -f $(FLIST_DEFAULT) $(CHAIN_DIR)/tb_ff_chain.sv -s tb_ff_chain -o $@ \
	  >$(@D)/build.log 2>&1 || echo "chain testbench (Icarus) did not build, see $(@D)/build.log"

$(CHAIN_BUILD)/short.txt: $(PERF_DIR)/chain_vectors.py $(PERF_MODEL)
	@mkdir -p $(CHAIN_BUILD)
	@rm -f $@
	@$(PERF_PYTHON) $(PERF_DIR)/chain_vectors.py --trials $(CHAIN_SHORT_TRIALS) --out $@ \
	  >$(CHAIN_BUILD)/short.log 2>&1 || { cat $(CHAIN_BUILD)/short.log; rm -f $@; }

$(CHAIN_BUILD)/exact.txt: $(PERF_THRESHOLDS) $(PERF_DIR)/chain_vectors.py $(PERF_MODEL)
	@mkdir -p $(CHAIN_BUILD)
	@rm -f $@
	@$(PERF_PYTHON) $(PERF_DIR)/chain_vectors.py --trials $(CHAIN_EXACT_TRIALS) --thresholds $< --out $@ \
	  >$(CHAIN_BUILD)/exact.log 2>&1 || { cat $(CHAIN_BUILD)/exact.log; rm -f $@; }

test-chain: $(CHAIN_BIN) $(CHAIN_BUILD)/short.txt
	@$(RUN_TEST) test-chain $(CHAIN_BUILD)/test-chain.log $(CHAIN_BIN) $(VERILATOR_RUN_FLAGS) \
	  +vectors=$(CHAIN_BUILD)/short.txt

test-chain-icarus: $(CHAIN_BUILD)/icarus/tb_ff_chain.vvp $(CHAIN_BUILD)/short.txt
	@$(RUN_TEST) test-chain-icarus $(CHAIN_BUILD)/test-chain-icarus.log vvp -n $< \
	  +vectors=$(CHAIN_BUILD)/short.txt

# one top-level case per trial, with the model's records and soft bits
$(STREAM_BUILD)/cases.stamp: $(STREAM_DEPS)
	@mkdir -p $(STREAM_BUILD)
	@rm -rf $@ $(STREAM_BUILD)/cases
	@$(PERF_PYTHON) $(PERF_DIR)/stream_exact.py cases --out $(STREAM_BUILD)/cases --trials $(CHAIN_EXACT_TRIALS) \
	  --thresholds $< >$(STREAM_BUILD)/cases.log 2>&1 && touch $@ || { cat $(STREAM_BUILD)/cases.log; exit 1; }

# the candidate path from the chain vectors, then the whole block from the stream
perf-rtl-exact: $(CHAIN_BIN) $(CHAIN_BUILD)/exact.txt $(TB_OUT)/default/build.stamp $(STREAM_BUILD)/cases.stamp
	@cat $(CHAIN_BUILD)/exact.log
	@$(CHAIN_BIN) $(VERILATOR_RUN_FLAGS) +vectors=$(CHAIN_BUILD)/exact.txt \
	  >$(CHAIN_BUILD)/perf-rtl-exact.log 2>&1; status=$$?; cat $(CHAIN_BUILD)/perf-rtl-exact.log; \
	  chain=1; [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(CHAIN_BUILD)/perf-rtl-exact.log \
	  && ! grep -q '^TEST FAILED' $(CHAIN_BUILD)/perf-rtl-exact.log && chain=0; \
	  cat $(STREAM_BUILD)/cases.log; \
	  $(PERF_PYTHON) $(PERF_DIR)/stream_exact.py run --cases $(STREAM_BUILD)/cases --trials $(CHAIN_EXACT_TRIALS) \
	  --binary $(TB_OUT)/default/Vff_tb_top $(VERILATOR_RUN_FLAGS) >$(STREAM_BUILD)/run.log 2>&1; status=$$?; \
	  cat $(STREAM_BUILD)/run.log; [ $$chain -eq 0 ] && [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(STREAM_BUILD)/run.log
