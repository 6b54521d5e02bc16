DMRS_BUILD := $(BUILD)/dmrs
DMRS_DIR := dv/unit/dmrs
DMRS_SRCS := $(RTL_DIR)/ff_sss_recip_pkg.sv \
  $(RTL_DIR)/ff_sss_seq_pkg.sv \
  $(RTL_DIR)/ff_sss_seq.sv \
  $(RTL_DIR)/ff_sss_prod.sv \
  $(RTL_DIR)/ff_sss_ratio.sv \
  $(RTL_DIR)/ff_cordic_pkg.sv \
  $(RTL_DIR)/ff_cordic.sv \
  $(RTL_DIR)/ff_fifo.sv \
  $(RTL_DIR)/ff_clock_gate.sv \
  $(RTL_DIR)/ff_dmrs_gold_pkg.sv \
  $(RTL_DIR)/ff_dmrs_pkg.sv \
  $(RTL_DIR)/ff_dmrs_jump.sv \
  $(RTL_DIR)/ff_dmrs_gold.sv \
  $(RTL_DIR)/ff_dmrs_pack.sv \
  $(RTL_DIR)/ff_dmrs_read.sv \
  $(RTL_DIR)/ff_dmrs_pilot.sv \
  $(RTL_DIR)/ff_dmrs_sss.sv \
  $(RTL_DIR)/ff_dmrs_chan.sv \
  $(RTL_DIR)/ff_dmrs_own.sv \
  $(RTL_DIR)/ff_sss_cancel.sv \
  $(RTL_DIR)/ff_dmrs_smooth.sv \
  $(RTL_DIR)/ff_dmrs_eq.sv \
  $(RTL_DIR)/ff_dmrs_sequences.sv \
  $(RTL_DIR)/ff_dmrs_detect.sv \
  $(RTL_DIR)/ff_dmrs_drift.sv \
  $(RTL_DIR)/ff_dmrs_ctrl.sv \
  $(RTL_DIR)/ff_dmrs.sv
DMRS_ALL_SRCS := $(PKG_SRCS) $(DMRS_SRCS) $(DMRS_DIR)/tb_ff_dmrs.sv
DMRS_PY := $(DMRS_DIR)/dmrs_vectors.py dv/unit/sss/re_stim.py $(wildcard dv/py/ffmodel/*.py)
DMRS_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-dmrs test-dmrs-min test-dmrs-icarus

.PHONY: test-dmrs test-dmrs-min test-dmrs-icarus eval-dmrs

$(DMRS_BUILD)/vectors_rx2.txt: $(DMRS_PY)
	@mkdir -p $(DMRS_BUILD)
	$(PYTHON) $(DMRS_DIR)/dmrs_vectors.py $@ --antennas 2 > $(DMRS_BUILD)/vectors_rx2.log \
	  || $(call DMRS_FAIL,dmrs-vectors)

$(DMRS_BUILD)/vectors_rx1.txt: $(DMRS_PY)
	@mkdir -p $(DMRS_BUILD)
	$(PYTHON) $(DMRS_DIR)/dmrs_vectors.py $@ --antennas 1 > $(DMRS_BUILD)/vectors_rx1.log \
	  || $(call DMRS_FAIL,dmrs-vectors)

$(DMRS_BUILD)/default/Vtb_ff_dmrs: $(DMRS_ALL_SRCS)
	@mkdir -p $(DMRS_BUILD)/default
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_dmrs -Mdir $(DMRS_BUILD)/default \
	  -o Vtb_ff_dmrs $(DMRS_ALL_SRCS) > $(DMRS_BUILD)/default.log 2>&1 \
	  || { tail -n 30 $(DMRS_BUILD)/default.log; $(call DMRS_FAIL,test-dmrs); }

$(DMRS_BUILD)/min/Vtb_ff_dmrs: $(DMRS_ALL_SRCS)
	@mkdir -p $(DMRS_BUILD)/min
	$(VERILATOR) $(UNIT_SIM_FLAGS) -DFF_BUILD_MIN --top-module tb_ff_dmrs -Mdir $(DMRS_BUILD)/min \
	  -o Vtb_ff_dmrs $(DMRS_ALL_SRCS) > $(DMRS_BUILD)/min.log 2>&1 \
	  || { tail -n 30 $(DMRS_BUILD)/min.log; $(call DMRS_FAIL,test-dmrs-min); }

$(DMRS_BUILD)/icarus/tb_ff_dmrs.vvp: $(DMRS_ALL_SRCS)
	@mkdir -p $(DMRS_BUILD)/icarus
	$(IVERILOG) -g2012 -gsupported-assertions -s tb_ff_dmrs -o $@ $(DMRS_ALL_SRCS) \
	  > $(DMRS_BUILD)/icarus.log 2>&1 || { tail -n 30 $(DMRS_BUILD)/icarus.log; $(call DMRS_FAIL,test-dmrs-icarus); }

test-dmrs: $(DMRS_BUILD)/default/Vtb_ff_dmrs $(DMRS_BUILD)/vectors_rx2.txt
	@$(RUN_TEST) test-dmrs $(DMRS_BUILD)/test-dmrs.log $(DMRS_BUILD)/default/Vtb_ff_dmrs \
	  $(VERILATOR_RUN_FLAGS) +vectors=$(DMRS_BUILD)/vectors_rx2.txt

test-dmrs-min: $(DMRS_BUILD)/min/Vtb_ff_dmrs $(DMRS_BUILD)/vectors_rx1.txt
	@$(RUN_TEST) test-dmrs-min $(DMRS_BUILD)/test-dmrs-min.log $(DMRS_BUILD)/min/Vtb_ff_dmrs \
	  $(VERILATOR_RUN_FLAGS) +vectors=$(DMRS_BUILD)/vectors_rx1.txt

test-dmrs-icarus: $(DMRS_BUILD)/icarus/tb_ff_dmrs.vvp $(DMRS_BUILD)/vectors_rx2.txt
	@$(RUN_TEST) test-dmrs-icarus $(DMRS_BUILD)/test-dmrs-icarus.log vvp -n \
	  $(DMRS_BUILD)/icarus/tb_ff_dmrs.vvp +vectors=$(DMRS_BUILD)/vectors_rx2.txt

# residual CFO and soft-bit sign errors of the model's detector, not part of make test
eval-dmrs:
	@mkdir -p $(BUILD)/dmrs_eval
	$(PYTHON) $(DMRS_DIR)/eval_dmrs.py --trials 200 > $(BUILD)/dmrs_eval/eval.txt; \
	  status=$$?; cat $(BUILD)/dmrs_eval/eval.txt; exit $$status
