FS_BUILD := $(BUILD)/fine_sync
FS_DIR := dv/unit/fine_sync
FS_RTL := $(RTL_DIR)/ff_cordic_pkg.sv \
  $(RTL_DIR)/ff_fine_sync_tables_pkg.sv \
  $(RTL_DIR)/ff_phasor_pkg.sv \
  $(RTL_DIR)/ff_cordic.sv \
  $(RTL_DIR)/ff_fine_sync_rotator.sv \
  $(RTL_DIR)/ff_fine_sync_corr.sv \
  $(RTL_DIR)/ff_fine_sync_cp.sv \
  $(RTL_DIR)/ff_ram_pkg.sv \
  $(RTL_DIR)/ff_ram_1r1w.sv \
  $(RTL_DIR)/ff_fine_sync_power.sv \
  $(RTL_DIR)/ff_fine_sync_divider.sv \
  $(RTL_DIR)/ff_exponent_probe.sv \
  $(RTL_DIR)/ff_exponent_align.sv \
  $(RTL_DIR)/ff_fine_sync_read.sv \
  $(RTL_DIR)/ff_fine_sync_freq.sv \
  $(RTL_DIR)/ff_fine_sync.sv
FS_SRCS := $(PKG_SRCS) $(FS_RTL) $(FS_DIR)/tb_ff_fine_sync.sv
FS_PY := $(FS_DIR)/fs_vectors.py $(FS_DIR)/ssb_cases.py $(wildcard dv/py/ffmodel/*.py)
FS_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-fine-sync test-fine-sync-rx1 test-fine-sync-icarus

.PHONY: test-fine-sync test-fine-sync-rx1 test-fine-sync-icarus

# the vector script also checks clean cases against the true timing and offset
$(FS_BUILD)/cases_rx2.txt: $(FS_PY)
	@mkdir -p $(FS_BUILD)
	$(PYTHON) $(FS_DIR)/fs_vectors.py $@ 2 full > $(FS_BUILD)/cases_rx2.log || $(call FS_FAIL,test-fine-sync)

$(FS_BUILD)/cases_rx1.txt: $(FS_PY)
	@mkdir -p $(FS_BUILD)
	$(PYTHON) $(FS_DIR)/fs_vectors.py $@ 1 full > $(FS_BUILD)/cases_rx1.log || $(call FS_FAIL,test-fine-sync-rx1)

$(FS_BUILD)/cases_short.txt: $(FS_PY)
	@mkdir -p $(FS_BUILD)
	$(PYTHON) $(FS_DIR)/fs_vectors.py $@ 2 short > $(FS_BUILD)/cases_short.log || $(call FS_FAIL,test-fine-sync-icarus)

$(FS_BUILD)/rx2/Vtb: $(FS_SRCS)
	@mkdir -p $(FS_BUILD)/rx2
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_fine_sync -Mdir $(FS_BUILD)/rx2 -o Vtb \
	  $(FS_SRCS) > $(FS_BUILD)/rx2.log 2>&1 || { tail -n 30 $(FS_BUILD)/rx2.log; $(call FS_FAIL,test-fine-sync); }

$(FS_BUILD)/rx1/Vtb: $(FS_SRCS)
	@mkdir -p $(FS_BUILD)/rx1
	$(VERILATOR) $(UNIT_SIM_FLAGS) -DFF_BUILD_MIN --top-module tb_ff_fine_sync -Mdir $(FS_BUILD)/rx1 -o Vtb \
	  $(FS_SRCS) > $(FS_BUILD)/rx1.log 2>&1 || { tail -n 30 $(FS_BUILD)/rx1.log; $(call FS_FAIL,test-fine-sync-rx1); }

$(FS_BUILD)/icarus/tb.vvp: $(FS_SRCS)
	@mkdir -p $(FS_BUILD)/icarus
	$(IVERILOG) -g2012 -gsupported-assertions -s tb_ff_fine_sync -o $@ $(FS_SRCS) \
	  > $(FS_BUILD)/icarus.log 2>&1 || { tail -n 30 $(FS_BUILD)/icarus.log; $(call FS_FAIL,test-fine-sync-icarus); }

test-fine-sync: $(FS_BUILD)/rx2/Vtb $(FS_BUILD)/cases_rx2.txt
	@$(RUN_TEST) test-fine-sync $(FS_BUILD)/test-fine-sync.log $(FS_BUILD)/rx2/Vtb \
	  $(VERILATOR_RUN_FLAGS) +cases=$(FS_BUILD)/cases_rx2.txt

test-fine-sync-rx1: $(FS_BUILD)/rx1/Vtb $(FS_BUILD)/cases_rx1.txt
	@$(RUN_TEST) test-fine-sync-rx1 $(FS_BUILD)/test-fine-sync-rx1.log $(FS_BUILD)/rx1/Vtb \
	  $(VERILATOR_RUN_FLAGS) +cases=$(FS_BUILD)/cases_rx1.txt

test-fine-sync-icarus: $(FS_BUILD)/icarus/tb.vvp $(FS_BUILD)/cases_short.txt
	@$(RUN_TEST) test-fine-sync-icarus $(FS_BUILD)/test-fine-sync-icarus.log vvp -n \
	  $(FS_BUILD)/icarus/tb.vvp +cases=$(FS_BUILD)/cases_short.txt
