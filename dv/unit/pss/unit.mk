PSS_BUILD := $(BUILD)/pss
PSS_DIR := dv/unit/pss
PSS_RTL := $(RTL_DIR)/ff_pss_pkg.sv \
  $(RTL_DIR)/ff_pss_spectra_pkg.sv \
  $(RTL_DIR)/ff_fft_pkg.sv \
  $(RTL_DIR)/ff_fft_twiddle_pkg.sv \
  $(RTL_DIR)/ff_clock_gate.sv \
  $(RTL_DIR)/ff_ram_pkg.sv \
  $(RTL_DIR)/ff_ram_1r1w.sv \
  $(RTL_DIR)/ff_ram_readout.sv \
  $(wildcard $(RTL_DIR)/macros/*.sv) \
  $(RTL_DIR)/ff_fifo.sv \
  $(RTL_DIR)/ff_fft_butterfly.sv \
  $(RTL_DIR)/ff_fft_commutator.sv \
  $(RTL_DIR)/ff_fft_reorder.sv \
  $(RTL_DIR)/ff_fft_twiddle.sv \
  $(RTL_DIR)/ff_fft_stage.sv \
  $(RTL_DIR)/ff_fft_in.sv \
  $(RTL_DIR)/ff_fft_out.sv \
  $(RTL_DIR)/ff_fft.sv \
  $(RTL_DIR)/ff_pss_collect.sv \
  $(RTL_DIR)/ff_pss_issue.sv \
  $(RTL_DIR)/ff_pss_lag.sv \
  $(RTL_DIR)/ff_pss_window_loss.sv \
  $(RTL_DIR)/ff_pss_result.sv \
  $(RTL_DIR)/ff_pss_search.sv
PSS_SRCS := $(PKG_SRCS) $(PSS_RTL) $(PSS_DIR)/tb_ff_pss_search.sv
PSS_PY := $(PSS_DIR)/pss_vectors.py dv/unit/fine_sync/ssb_cases.py \
  $(wildcard dv/py/ffmodel/*.py) $(wildcard dv/py/ffwave/*.py)
PSS_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-pss test-pss-rx1 test-pss-icarus test-pss-spectra

.PHONY: test-pss test-pss-rx1 test-pss-icarus test-pss-spectra

# the vector log lists the model's peak against the known timing and offset of every case
$(PSS_BUILD)/cases_rx2.txt: $(PSS_PY)
	@mkdir -p $(PSS_BUILD)
	$(PYTHON) $(PSS_DIR)/pss_vectors.py $@ 2 full > $(PSS_BUILD)/cases_rx2.log || $(call PSS_FAIL,test-pss)

$(PSS_BUILD)/cases_rx1.txt: $(PSS_PY)
	@mkdir -p $(PSS_BUILD)
	$(PYTHON) $(PSS_DIR)/pss_vectors.py $@ 1 full > $(PSS_BUILD)/cases_rx1.log || $(call PSS_FAIL,test-pss-rx1)

$(PSS_BUILD)/cases_short.txt: $(PSS_PY)
	@mkdir -p $(PSS_BUILD)
	$(PYTHON) $(PSS_DIR)/pss_vectors.py $@ 2 short > $(PSS_BUILD)/cases_short.log || $(call PSS_FAIL,test-pss-icarus)

$(PSS_BUILD)/rx2/Vtb: $(PSS_SRCS)
	@mkdir -p $(PSS_BUILD)/rx2
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_pss_search -Mdir $(PSS_BUILD)/rx2 -o Vtb \
	  $(PSS_SRCS) > $(PSS_BUILD)/rx2.log 2>&1 || { tail -n 30 $(PSS_BUILD)/rx2.log; $(call PSS_FAIL,test-pss); }

$(PSS_BUILD)/rx1/Vtb: $(PSS_SRCS)
	@mkdir -p $(PSS_BUILD)/rx1
	$(VERILATOR) $(UNIT_SIM_FLAGS) -DFF_BUILD_MIN --top-module tb_ff_pss_search -Mdir $(PSS_BUILD)/rx1 -o Vtb \
	  $(PSS_SRCS) > $(PSS_BUILD)/rx1.log 2>&1 || { tail -n 30 $(PSS_BUILD)/rx1.log; $(call PSS_FAIL,test-pss-rx1); }

$(PSS_BUILD)/icarus/tb.vvp: $(PSS_SRCS)
	@mkdir -p $(PSS_BUILD)/icarus
	$(IVERILOG) $(IVERILOG_FLAGS) -s tb_ff_pss_search -o $@ $(PSS_SRCS) \
	  > $(PSS_BUILD)/icarus.log 2>&1 || { tail -n 30 $(PSS_BUILD)/icarus.log; $(call PSS_FAIL,test-pss-icarus); }

test-pss: $(PSS_BUILD)/rx2/Vtb $(PSS_BUILD)/cases_rx2.txt
	@$(RUN_TEST) test-pss $(PSS_BUILD)/test-pss.log $(PSS_BUILD)/rx2/Vtb \
	  $(VERILATOR_RUN_FLAGS) +cases=$(PSS_BUILD)/cases_rx2.txt

test-pss-rx1: $(PSS_BUILD)/rx1/Vtb $(PSS_BUILD)/cases_rx1.txt
	@$(RUN_TEST) test-pss-rx1 $(PSS_BUILD)/test-pss-rx1.log $(PSS_BUILD)/rx1/Vtb \
	  $(VERILATOR_RUN_FLAGS) +cases=$(PSS_BUILD)/cases_rx1.txt

test-pss-icarus: $(PSS_BUILD)/icarus/tb.vvp $(PSS_BUILD)/cases_short.txt
	@$(RUN_TEST) test-pss-icarus $(PSS_BUILD)/test-pss-icarus.log vvp -n \
	  $(PSS_BUILD)/icarus/tb.vvp +cases=$(PSS_BUILD)/cases_short.txt

# the stored spectra against an FFT of py3gpp's nrPSS, with the package read as data
test-pss-spectra:
	@mkdir -p $(PSS_BUILD)
	@$(RUN_TEST) test-pss-spectra $(PSS_BUILD)/test-pss-spectra.log \
	  $(PYTHON) $(PSS_DIR)/check_spectra.py $(RTL_DIR)/ff_pss_spectra_pkg.sv
