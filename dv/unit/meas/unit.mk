MEAS_BUILD := $(BUILD)/meas
MEAS_DIR := dv/unit/meas
MEAS_SRCS := $(RTL_DIR)/ff_meas_log_pkg.sv $(RTL_DIR)/ff_meas_log.sv $(RTL_DIR)/ff_meas.sv
MEAS_ALL_SRCS := $(PKG_SRCS) $(MEAS_SRCS) $(MEAS_DIR)/tb_ff_meas.sv
MEAS_PY := $(MEAS_DIR)/meas_vectors.py dv/py/ffmodel/meas.py
MEAS_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-meas test-meas-min test-meas-icarus

.PHONY: test-meas test-meas-min test-meas-icarus

$(MEAS_BUILD)/vectors_rx2.txt: $(MEAS_PY)
	@mkdir -p $(MEAS_BUILD)
	$(PYTHON) $(MEAS_DIR)/meas_vectors.py $@ --antennas 2 > $(MEAS_BUILD)/vectors_rx2.log \
	  || $(call MEAS_FAIL,meas-vectors)

$(MEAS_BUILD)/vectors_rx1.txt: $(MEAS_PY)
	@mkdir -p $(MEAS_BUILD)
	$(PYTHON) $(MEAS_DIR)/meas_vectors.py $@ --antennas 1 > $(MEAS_BUILD)/vectors_rx1.log \
	  || $(call MEAS_FAIL,meas-vectors)

$(MEAS_BUILD)/default/Vtb_ff_meas: $(MEAS_ALL_SRCS)
	@mkdir -p $(MEAS_BUILD)/default
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_meas -Mdir $(MEAS_BUILD)/default \
	  -o Vtb_ff_meas $(MEAS_ALL_SRCS) > $(MEAS_BUILD)/default.log 2>&1 \
	  || { tail -n 30 $(MEAS_BUILD)/default.log; $(call MEAS_FAIL,test-meas); }

$(MEAS_BUILD)/min/Vtb_ff_meas: $(MEAS_ALL_SRCS)
	@mkdir -p $(MEAS_BUILD)/min
	$(VERILATOR) $(UNIT_SIM_FLAGS) -DFF_BUILD_MIN --top-module tb_ff_meas \
	  -Mdir $(MEAS_BUILD)/min -o Vtb_ff_meas $(MEAS_ALL_SRCS) > $(MEAS_BUILD)/min.log 2>&1 \
	  || { tail -n 30 $(MEAS_BUILD)/min.log; $(call MEAS_FAIL,test-meas-min); }

$(MEAS_BUILD)/icarus/tb_ff_meas.vvp: $(MEAS_ALL_SRCS)
	@mkdir -p $(MEAS_BUILD)/icarus
	$(IVERILOG) -g2012 -gsupported-assertions -s tb_ff_meas -o $@ $(MEAS_ALL_SRCS) \
	  > $(MEAS_BUILD)/icarus.log 2>&1 || { tail -n 30 $(MEAS_BUILD)/icarus.log; $(call MEAS_FAIL,test-meas-icarus); }

test-meas: $(MEAS_BUILD)/default/Vtb_ff_meas $(MEAS_BUILD)/vectors_rx2.txt
	@$(RUN_TEST) test-meas $(MEAS_BUILD)/test-meas.log $(MEAS_BUILD)/default/Vtb_ff_meas \
	  $(VERILATOR_RUN_FLAGS) +vectors=$(MEAS_BUILD)/vectors_rx2.txt

test-meas-min: $(MEAS_BUILD)/min/Vtb_ff_meas $(MEAS_BUILD)/vectors_rx1.txt
	@$(RUN_TEST) test-meas-min $(MEAS_BUILD)/test-meas-min.log $(MEAS_BUILD)/min/Vtb_ff_meas \
	  $(VERILATOR_RUN_FLAGS) +vectors=$(MEAS_BUILD)/vectors_rx1.txt

test-meas-icarus: $(MEAS_BUILD)/icarus/tb_ff_meas.vvp $(MEAS_BUILD)/vectors_rx2.txt
	@$(RUN_TEST) test-meas-icarus $(MEAS_BUILD)/test-meas-icarus.log vvp -n \
	  $(MEAS_BUILD)/icarus/tb_ff_meas.vvp +vectors=$(MEAS_BUILD)/vectors_rx2.txt
