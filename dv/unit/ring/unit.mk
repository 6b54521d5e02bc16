RING_BUILD := $(BUILD)/ring
RING_DIR := dv/unit/ring
RING_RTL := $(RTL_DIR)/ff_fifo.sv \
  $(RTL_DIR)/ff_ram_pkg.sv \
  $(RTL_DIR)/ff_ram_1p.sv \
  $(RTL_DIR)/ff_ram_readout.sv \
  $(sort $(wildcard $(RTL_DIR)/macros/*.sv)) \
  $(RTL_DIR)/ff_ring_pkg.sv \
  $(RTL_DIR)/ff_ring_windows.sv \
  $(RTL_DIR)/ff_ring_read.sv \
  $(RTL_DIR)/ff_ring.sv
RING_SRCS := $(PKG_SRCS) $(RING_RTL) $(RING_DIR)/tb_ff_ring.sv
RING_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }
ring_def = $(if $(filter min,$(1)),-DFF_BUILD_MIN)
# The full build runs the gaps of 2^20 laps of the ring, about 4 million cycles, which at -O0
# takes several times its build time, so it keeps the optimization of VERILATOR_SIM_FLAGS. The
# other builds run 16 laps.
ring_flags = $(if $(filter full,$(1)),$(VERILATOR_SIM_FLAGS) -MAKEFLAGS VM_PARALLEL_BUILDS=0,$(UNIT_SIM_FLAGS))
RING_SHORT_LAPS := +gap_laps=16

UNIT_TESTS += test-ring test-ring-min test-ring-icarus test-ring-icarus-min

.PHONY: test-ring test-ring-min test-ring-icarus test-ring-icarus-min

$(RING_BUILD)/full/Vtb_ff_ring $(RING_BUILD)/min/Vtb_ff_ring: $(RING_BUILD)/%/Vtb_ff_ring: $(RING_SRCS)
	@mkdir -p $(RING_BUILD)/$*
	$(VERILATOR) $(call ring_flags,$*) $(call ring_def,$*) --top-module tb_ff_ring \
	  -Mdir $(RING_BUILD)/$* -o Vtb_ff_ring $(RING_SRCS) > $(RING_BUILD)/$*.verilator.log 2>&1 \
	  || { tail -n 30 $(RING_BUILD)/$*.verilator.log; $(call RING_FAIL,test-ring-$*); }

$(RING_BUILD)/icarus-full.vvp $(RING_BUILD)/icarus-min.vvp: $(RING_BUILD)/icarus-%.vvp: $(RING_SRCS)
	@mkdir -p $(RING_BUILD)
	$(IVERILOG) -g2012 -gsupported-assertions $(call ring_def,$*) -s tb_ff_ring -o $@ \
	  $(RING_SRCS) 2> $(RING_BUILD)/icarus-$*.log \
	  || { tail -n 30 $(RING_BUILD)/icarus-$*.log; $(call RING_FAIL,test-ring-icarus-$*); }

test-ring: $(RING_BUILD)/full/Vtb_ff_ring
	@$(RUN_TEST) test-ring $(RING_BUILD)/test-ring.log $< $(VERILATOR_RUN_FLAGS)

test-ring-min: $(RING_BUILD)/min/Vtb_ff_ring
	@$(RUN_TEST) test-ring-min $(RING_BUILD)/test-ring-min.log $< $(VERILATOR_RUN_FLAGS) $(RING_SHORT_LAPS)

test-ring-icarus: $(RING_BUILD)/icarus-full.vvp
	@$(RUN_TEST) test-ring-icarus $(RING_BUILD)/test-ring-icarus.log vvp -n $< $(RING_SHORT_LAPS)

test-ring-icarus-min: $(RING_BUILD)/icarus-min.vvp
	@$(RUN_TEST) test-ring-icarus-min $(RING_BUILD)/test-ring-icarus-min.log vvp -n $< $(RING_SHORT_LAPS)
