CAND_BUILD := $(BUILD)/cand
CAND_DIR := dv/unit/cand
CAND_RTL := $(RTL_DIR)/ff_pss_pkg.sv \
  $(RTL_DIR)/ff_cand_pkg.sv \
  $(RTL_DIR)/ff_fifo.sv \
  $(RTL_DIR)/ff_cand_floor.sv \
  $(RTL_DIR)/ff_cand_lag.sv \
  $(RTL_DIR)/ff_cand_mask.sv \
  $(RTL_DIR)/ff_cand_list.sv \
  $(RTL_DIR)/ff_cand_mgr.sv
CAND_SRCS := $(PKG_SRCS) $(CAND_RTL) $(CAND_DIR)/tb_ff_cand_mgr.sv
CAND_PY := $(CAND_DIR)/cand_vectors.py $(wildcard dv/py/ffmodel/*.py)
CAND_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-cand test-cand-icarus

.PHONY: test-cand test-cand-icarus

# the vector log lists every case with its dispatch and block counts
$(CAND_BUILD)/cases_full.txt: $(CAND_PY)
	@mkdir -p $(CAND_BUILD)
	$(PYTHON) $(CAND_DIR)/cand_vectors.py $@ full > $(CAND_BUILD)/cases_full.log || $(call CAND_FAIL,test-cand)

$(CAND_BUILD)/cases_short.txt: $(CAND_PY)
	@mkdir -p $(CAND_BUILD)
	$(PYTHON) $(CAND_DIR)/cand_vectors.py $@ short > $(CAND_BUILD)/cases_short.log || $(call CAND_FAIL,test-cand-icarus)

$(CAND_BUILD)/verilator/Vtb: $(CAND_SRCS)
	@mkdir -p $(CAND_BUILD)/verilator
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_cand_mgr -Mdir $(CAND_BUILD)/verilator -o Vtb \
	  $(CAND_SRCS) > $(CAND_BUILD)/verilator.log 2>&1 || { tail -n 30 $(CAND_BUILD)/verilator.log; $(call CAND_FAIL,test-cand); }

$(CAND_BUILD)/icarus/tb.vvp: $(CAND_SRCS)
	@mkdir -p $(CAND_BUILD)/icarus
	$(IVERILOG) $(IVERILOG_FLAGS) -s tb_ff_cand_mgr -o $@ $(CAND_SRCS) \
	  > $(CAND_BUILD)/icarus.log 2>&1 || { tail -n 30 $(CAND_BUILD)/icarus.log; $(call CAND_FAIL,test-cand-icarus); }

test-cand: $(CAND_BUILD)/verilator/Vtb $(CAND_BUILD)/cases_full.txt
	@$(RUN_TEST) test-cand $(CAND_BUILD)/test-cand.log $(CAND_BUILD)/verilator/Vtb \
	  $(VERILATOR_RUN_FLAGS) +cases=$(CAND_BUILD)/cases_full.txt

test-cand-icarus: $(CAND_BUILD)/icarus/tb.vvp $(CAND_BUILD)/cases_short.txt
	@$(RUN_TEST) test-cand-icarus $(CAND_BUILD)/test-cand-icarus.log vvp -n \
	  $(CAND_BUILD)/icarus/tb.vvp +cases=$(CAND_BUILD)/cases_short.txt
