DM_BUILD := $(BUILD)/demod
DM_DIR := dv/unit/demod
DM_RTL := $(RTL_DIR)/ff_fine_sync_tables_pkg.sv \
  $(RTL_DIR)/ff_phasor_pkg.sv \
  $(RTL_DIR)/ff_demod_tables_pkg.sv \
  $(RTL_DIR)/ff_fft_pkg.sv \
  $(RTL_DIR)/ff_fft_twiddle_pkg.sv \
  $(RTL_DIR)/ff_clock_gate.sv \
  $(RTL_DIR)/ff_ram_pkg.sv \
  $(RTL_DIR)/ff_ram_1r1w.sv \
  $(RTL_DIR)/ff_ram_1p.sv \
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
  $(RTL_DIR)/ff_fine_sync_rotator.sv \
  $(RTL_DIR)/ff_fine_sync_divider.sv \
  $(RTL_DIR)/ff_demod_extract.sv \
  $(RTL_DIR)/ff_demod_metric.sv \
  $(RTL_DIR)/ff_exponent_probe.sv \
  $(RTL_DIR)/ff_exponent_align.sv \
  $(RTL_DIR)/ff_demod_read.sv \
  $(RTL_DIR)/ff_demod_align.sv \
  $(RTL_DIR)/ff_demod_feed.sv \
  $(RTL_DIR)/ff_demod.sv \
  $(RTL_DIR)/ff_rebuf.sv
DM_SRCS := $(PKG_SRCS) $(DM_RTL) $(DM_DIR)/tb_ff_demod.sv
DM_PY := $(DM_DIR)/dm_vectors.py dv/unit/fine_sync/ssb_cases.py $(wildcard dv/py/ffmodel/*.py)
DM_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-demod test-demod-rx1 test-demod-icarus

.PHONY: test-demod test-demod-rx1 test-demod-icarus

# the vector script asserts the PSS metric invariant on the aligned noiseless case
$(DM_BUILD)/cases_rx2.txt: $(DM_PY)
	@mkdir -p $(DM_BUILD)
	$(PYTHON) $(DM_DIR)/dm_vectors.py $@ 2 full > $(DM_BUILD)/cases_rx2.log || $(call DM_FAIL,test-demod)

$(DM_BUILD)/cases_rx1.txt: $(DM_PY)
	@mkdir -p $(DM_BUILD)
	$(PYTHON) $(DM_DIR)/dm_vectors.py $@ 1 full > $(DM_BUILD)/cases_rx1.log || $(call DM_FAIL,test-demod-rx1)

$(DM_BUILD)/cases_short.txt: $(DM_PY)
	@mkdir -p $(DM_BUILD)
	$(PYTHON) $(DM_DIR)/dm_vectors.py $@ 2 short > $(DM_BUILD)/cases_short.log || $(call DM_FAIL,test-demod-icarus)

$(DM_BUILD)/rx2/Vtb: $(DM_SRCS)
	@mkdir -p $(DM_BUILD)/rx2
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_demod -Mdir $(DM_BUILD)/rx2 -o Vtb \
	  $(DM_SRCS) > $(DM_BUILD)/rx2.log 2>&1 || { tail -n 30 $(DM_BUILD)/rx2.log; $(call DM_FAIL,test-demod); }

$(DM_BUILD)/rx1/Vtb: $(DM_SRCS)
	@mkdir -p $(DM_BUILD)/rx1
	$(VERILATOR) $(UNIT_SIM_FLAGS) -DFF_BUILD_MIN --top-module tb_ff_demod -Mdir $(DM_BUILD)/rx1 -o Vtb \
	  $(DM_SRCS) > $(DM_BUILD)/rx1.log 2>&1 || { tail -n 30 $(DM_BUILD)/rx1.log; $(call DM_FAIL,test-demod-rx1); }

$(DM_BUILD)/icarus/tb.vvp: $(DM_SRCS)
	@mkdir -p $(DM_BUILD)/icarus
	$(IVERILOG) -g2012 -gsupported-assertions -s tb_ff_demod -o $@ $(DM_SRCS) \
	  > $(DM_BUILD)/icarus.log 2>&1 || { tail -n 30 $(DM_BUILD)/icarus.log; $(call DM_FAIL,test-demod-icarus); }

test-demod: $(DM_BUILD)/rx2/Vtb $(DM_BUILD)/cases_rx2.txt
	@$(RUN_TEST) test-demod $(DM_BUILD)/test-demod.log $(DM_BUILD)/rx2/Vtb \
	  $(VERILATOR_RUN_FLAGS) +cases=$(DM_BUILD)/cases_rx2.txt

test-demod-rx1: $(DM_BUILD)/rx1/Vtb $(DM_BUILD)/cases_rx1.txt
	@$(RUN_TEST) test-demod-rx1 $(DM_BUILD)/test-demod-rx1.log $(DM_BUILD)/rx1/Vtb \
	  $(VERILATOR_RUN_FLAGS) +cases=$(DM_BUILD)/cases_rx1.txt

test-demod-icarus: $(DM_BUILD)/icarus/tb.vvp $(DM_BUILD)/cases_short.txt
	@$(RUN_TEST) test-demod-icarus $(DM_BUILD)/test-demod-icarus.log vvp -n \
	  $(DM_BUILD)/icarus/tb.vvp +cases=$(DM_BUILD)/cases_short.txt
