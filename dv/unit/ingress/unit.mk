INGRESS_BUILD := $(BUILD)/ingress
INGRESS_DIR := dv/unit/ingress
INGRESS_RTL := $(RTL_DIR)/ff_fifo.sv \
  $(RTL_DIR)/ff_ingress_pkg.sv \
  $(RTL_DIR)/ff_ingress_hb_pkg.sv \
  $(RTL_DIR)/ff_ingress_nco_pkg.sv \
  $(RTL_DIR)/ff_ingress_nco.sv \
  $(RTL_DIR)/ff_halfband.sv \
  $(RTL_DIR)/ff_ingress_bfp.sv \
  $(RTL_DIR)/ff_ingress_scale.sv \
  $(RTL_DIR)/ff_ingress.sv \
  $(RTL_DIR)/ff_stream_in.sv
INGRESS_SRCS := $(PKG_SRCS) $(INGRESS_RTL) $(INGRESS_DIR)/tb_ff_ingress.sv
INGRESS_SCRIPT := $(INGRESS_DIR)/ingress_test.py
INGRESS_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

# full build with RX2, min build with one antenna; Icarus runs the quick set of scenarios
ingress_ant = $(if $(findstring min,$(1)),1,2)
ingress_def = $(if $(findstring min,$(1)),-DFF_BUILD_MIN)
ingress_quick = $(if $(findstring quick,$(1)),--quick)

UNIT_TESTS += test-ingress test-ingress-min test-ingress-icarus test-ingress-icarus-min

.PHONY: test-ingress test-ingress-min test-ingress-icarus test-ingress-icarus-min

INGRESS_STIMULI := $(foreach s,full min full-quick min-quick,$(INGRESS_BUILD)/stim-$(s)/stimulus.txt)

$(INGRESS_STIMULI): $(INGRESS_BUILD)/stim-%/stimulus.txt: $(INGRESS_SCRIPT) \
  dv/py/ffmodel/ingress.py dv/py/ffmodel/common.py
	@mkdir -p $(INGRESS_BUILD)/stim-$*
	$(PYTHON) $(INGRESS_SCRIPT) gen $(INGRESS_BUILD)/stim-$* --antennas $(call ingress_ant,$*) \
	  $(call ingress_quick,$*) || $(call INGRESS_FAIL,ingress-stimulus-$*)

$(INGRESS_BUILD)/full/Vtb_ff_ingress $(INGRESS_BUILD)/min/Vtb_ff_ingress: \
  $(INGRESS_BUILD)/%/Vtb_ff_ingress: $(INGRESS_SRCS)
	@mkdir -p $(INGRESS_BUILD)/$*
	$(VERILATOR) $(UNIT_SIM_FLAGS) $(call ingress_def,$*) --top-module tb_ff_ingress \
	  -Mdir $(INGRESS_BUILD)/$* -o Vtb_ff_ingress $(INGRESS_SRCS) \
	  > $(INGRESS_BUILD)/$*.verilator.log 2>&1 \
	  || { tail -n 30 $(INGRESS_BUILD)/$*.verilator.log; $(call INGRESS_FAIL,test-ingress-$*); }

$(INGRESS_BUILD)/icarus-full.vvp $(INGRESS_BUILD)/icarus-min.vvp: \
  $(INGRESS_BUILD)/icarus-%.vvp: $(INGRESS_SRCS)
	@mkdir -p $(INGRESS_BUILD)
	$(IVERILOG) -g2012 -gsupported-assertions $(call ingress_def,$*) -s tb_ff_ingress -o $@ \
	  $(INGRESS_SRCS) 2> $(INGRESS_BUILD)/icarus-$*.log \
	  || { tail -n 30 $(INGRESS_BUILD)/icarus-$*.log; $(call INGRESS_FAIL,test-ingress-icarus-$*); }

# the testbench logs every beat and output, and the script checks them against ffmodel on
# the stream the FIFO took
test-ingress: $(INGRESS_BUILD)/full/Vtb_ff_ingress $(INGRESS_BUILD)/stim-full/stimulus.txt
	@$(RUN_TEST) test-ingress $(INGRESS_BUILD)/test-ingress.log sh -c \
	  "$< $(VERILATOR_RUN_FLAGS) +stim=$(INGRESS_BUILD)/stim-full/stimulus.txt \
	  +log=$(INGRESS_BUILD)/full/outputs.txt && $(PYTHON) $(INGRESS_SCRIPT) check \
	  $(INGRESS_BUILD)/stim-full --antennas 2 --log $(INGRESS_BUILD)/full/outputs.txt"

test-ingress-min: $(INGRESS_BUILD)/min/Vtb_ff_ingress $(INGRESS_BUILD)/stim-min/stimulus.txt
	@$(RUN_TEST) test-ingress-min $(INGRESS_BUILD)/test-ingress-min.log sh -c \
	  "$< $(VERILATOR_RUN_FLAGS) +stim=$(INGRESS_BUILD)/stim-min/stimulus.txt \
	  +log=$(INGRESS_BUILD)/min/outputs.txt && $(PYTHON) $(INGRESS_SCRIPT) check \
	  $(INGRESS_BUILD)/stim-min --antennas 1 --log $(INGRESS_BUILD)/min/outputs.txt"

test-ingress-icarus: $(INGRESS_BUILD)/icarus-full.vvp $(INGRESS_BUILD)/stim-full-quick/stimulus.txt
	@$(RUN_TEST) test-ingress-icarus $(INGRESS_BUILD)/test-ingress-icarus.log sh -c \
	  "vvp -n $< +stim=$(INGRESS_BUILD)/stim-full-quick/stimulus.txt \
	  +log=$(INGRESS_BUILD)/icarus-full-outputs.txt && $(PYTHON) $(INGRESS_SCRIPT) check \
	  $(INGRESS_BUILD)/stim-full-quick --antennas 2 --quick \
	  --log $(INGRESS_BUILD)/icarus-full-outputs.txt"

test-ingress-icarus-min: $(INGRESS_BUILD)/icarus-min.vvp $(INGRESS_BUILD)/stim-min-quick/stimulus.txt
	@$(RUN_TEST) test-ingress-icarus-min $(INGRESS_BUILD)/test-ingress-icarus-min.log sh -c \
	  "vvp -n $< +stim=$(INGRESS_BUILD)/stim-min-quick/stimulus.txt \
	  +log=$(INGRESS_BUILD)/icarus-min-outputs.txt && $(PYTHON) $(INGRESS_SCRIPT) check \
	  $(INGRESS_BUILD)/stim-min-quick --antennas 1 --quick \
	  --log $(INGRESS_BUILD)/icarus-min-outputs.txt"
