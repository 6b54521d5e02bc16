SSS_BUILD := $(BUILD)/sss
SSS_DIR := dv/unit/sss
SSS_SRCS := $(RTL_DIR)/ff_sss_recip_pkg.sv \
  $(RTL_DIR)/ff_sss_seq_pkg.sv \
  $(RTL_DIR)/ff_fifo.sv \
  $(RTL_DIR)/ff_dmrs_sss.sv \
  $(RTL_DIR)/ff_sss_seq.sv \
  $(RTL_DIR)/ff_sss_prod.sv \
  $(RTL_DIR)/ff_sss_ratio.sv \
  $(RTL_DIR)/ff_sss_corr.sv \
  $(RTL_DIR)/ff_sss_lanes.sv \
  $(RTL_DIR)/ff_sss_span.sv \
  $(RTL_DIR)/ff_sss_time.sv \
  $(RTL_DIR)/ff_sss.sv
SSS_ALL_SRCS := $(PKG_SRCS) $(SSS_SRCS) $(SSS_DIR)/tb_ff_sss.sv
SSS_PY := $(SSS_DIR)/sss_vectors.py $(SSS_DIR)/re_stim.py $(wildcard dv/py/ffmodel/*.py)
SSS_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-sss test-sss-min test-sss-icarus

.PHONY: test-sss test-sss-min test-sss-icarus

$(SSS_BUILD)/vectors_rx2.txt: $(SSS_PY)
	@mkdir -p $(SSS_BUILD)
	$(PYTHON) $(SSS_DIR)/sss_vectors.py $@ --antennas 2 > $(SSS_BUILD)/vectors_rx2.log \
	  || $(call SSS_FAIL,sss-vectors)

$(SSS_BUILD)/vectors_rx1.txt: $(SSS_PY)
	@mkdir -p $(SSS_BUILD)
	$(PYTHON) $(SSS_DIR)/sss_vectors.py $@ --antennas 1 > $(SSS_BUILD)/vectors_rx1.log \
	  || $(call SSS_FAIL,sss-vectors)

$(SSS_BUILD)/default/Vtb_ff_sss: $(SSS_ALL_SRCS)
	@mkdir -p $(SSS_BUILD)/default
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_sss -Mdir $(SSS_BUILD)/default \
	  -o Vtb_ff_sss $(SSS_ALL_SRCS) > $(SSS_BUILD)/default.log 2>&1 \
	  || { tail -n 30 $(SSS_BUILD)/default.log; $(call SSS_FAIL,test-sss); }

$(SSS_BUILD)/min/Vtb_ff_sss: $(SSS_ALL_SRCS)
	@mkdir -p $(SSS_BUILD)/min
	$(VERILATOR) $(UNIT_SIM_FLAGS) -DFF_BUILD_MIN --top-module tb_ff_sss -Mdir $(SSS_BUILD)/min \
	  -o Vtb_ff_sss $(SSS_ALL_SRCS) > $(SSS_BUILD)/min.log 2>&1 \
	  || { tail -n 30 $(SSS_BUILD)/min.log; $(call SSS_FAIL,test-sss-min); }

$(SSS_BUILD)/icarus/tb_ff_sss.vvp: $(SSS_ALL_SRCS)
	@mkdir -p $(SSS_BUILD)/icarus
	$(IVERILOG) -g2012 -gsupported-assertions -s tb_ff_sss -o $@ $(SSS_ALL_SRCS) \
	  > $(SSS_BUILD)/icarus.log 2>&1 || { tail -n 30 $(SSS_BUILD)/icarus.log; $(call SSS_FAIL,test-sss-icarus); }

test-sss: $(SSS_BUILD)/default/Vtb_ff_sss $(SSS_BUILD)/vectors_rx2.txt
	@$(RUN_TEST) test-sss $(SSS_BUILD)/test-sss.log $(SSS_BUILD)/default/Vtb_ff_sss \
	  $(VERILATOR_RUN_FLAGS) +vectors=$(SSS_BUILD)/vectors_rx2.txt

test-sss-min: $(SSS_BUILD)/min/Vtb_ff_sss $(SSS_BUILD)/vectors_rx1.txt
	@$(RUN_TEST) test-sss-min $(SSS_BUILD)/test-sss-min.log $(SSS_BUILD)/min/Vtb_ff_sss \
	  $(VERILATOR_RUN_FLAGS) +vectors=$(SSS_BUILD)/vectors_rx1.txt

test-sss-icarus: $(SSS_BUILD)/icarus/tb_ff_sss.vvp $(SSS_BUILD)/vectors_rx2.txt
	@$(RUN_TEST) test-sss-icarus $(SSS_BUILD)/test-sss-icarus.log vvp -n \
	  $(SSS_BUILD)/icarus/tb_ff_sss.vvp +vectors=$(SSS_BUILD)/vectors_rx2.txt
