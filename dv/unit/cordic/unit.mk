CORDIC_BUILD := $(BUILD)/cordic
CORDIC_DIR := dv/unit/cordic
CORDIC_SRCS := $(PKG_SRCS) $(RTL_DIR)/ff_cordic_pkg.sv $(RTL_DIR)/ff_cordic.sv \
  $(CORDIC_DIR)/tb_cordic_check.sv $(CORDIC_DIR)/tb_cordic.sv
CORDIC_VECTORS := $(CORDIC_BUILD)/vectors_18.txt $(CORDIC_BUILD)/vectors_12.txt
CORDIC_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-cordic test-cordic-icarus

.PHONY: test-cordic test-cordic-icarus

# one vector file per input width of the testbench
$(CORDIC_BUILD)/vectors_18.txt $(CORDIC_BUILD)/vectors_12.txt: \
  $(CORDIC_BUILD)/vectors_%.txt: $(CORDIC_DIR)/gen_vectors.py
	@mkdir -p $(CORDIC_BUILD)
	$(PYTHON) $(CORDIC_DIR)/gen_vectors.py --in-width $* --seed $* --out $@ \
	  || $(call CORDIC_FAIL,cordic-vectors-$*)

$(CORDIC_BUILD)/obj/Vtb_cordic: $(CORDIC_SRCS)
	@mkdir -p $(CORDIC_BUILD)/obj
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_cordic -Mdir $(CORDIC_BUILD)/obj \
	  -o Vtb_cordic $(CORDIC_SRCS) > $(CORDIC_BUILD)/verilator.log 2>&1 \
	  || { tail -n 30 $(CORDIC_BUILD)/verilator.log; $(call CORDIC_FAIL,test-cordic); }

$(CORDIC_BUILD)/tb_cordic.vvp: $(CORDIC_SRCS)
	@mkdir -p $(CORDIC_BUILD)
	$(IVERILOG) -g2012 -gsupported-assertions -s tb_cordic -o $@ $(CORDIC_SRCS) \
	  > $(CORDIC_BUILD)/iverilog.log 2>&1 \
	  || { tail -n 30 $(CORDIC_BUILD)/iverilog.log; $(call CORDIC_FAIL,test-cordic-icarus); }

test-cordic: $(CORDIC_BUILD)/obj/Vtb_cordic $(CORDIC_VECTORS)
	@$(RUN_TEST) test-cordic $(CORDIC_BUILD)/test-cordic.log $< $(VERILATOR_RUN_FLAGS) \
	  +vectors=$(CORDIC_BUILD)

test-cordic-icarus: $(CORDIC_BUILD)/tb_cordic.vvp $(CORDIC_VECTORS)
	@$(RUN_TEST) test-cordic-icarus $(CORDIC_BUILD)/test-cordic-icarus.log vvp -n $< \
	  +vectors=$(CORDIC_BUILD)
