SEQUENCER_BUILD := $(BUILD)/seq
SEQUENCER_DIR := dv/unit/seq
SEQUENCER_RTL := $(RTL_DIR)/ff_ingress_pkg.sv \
  $(RTL_DIR)/ff_seq_pkg.sv \
  $(RTL_DIR)/ff_seq_job.sv \
  $(RTL_DIR)/ff_seq_grid.sv \
  $(RTL_DIR)/ff_seq_reach.sv \
  $(RTL_DIR)/ff_seq_track.sv \
  $(RTL_DIR)/ff_seq_slots.sv \
  $(RTL_DIR)/ff_seq_gate.sv \
  $(RTL_DIR)/ff_seq_search.sv \
  $(RTL_DIR)/ff_seq_dispatch.sv \
  $(RTL_DIR)/ff_seq_dup.sv \
  $(RTL_DIR)/ff_seq.sv
SEQUENCER_SRCS := $(PKG_SRCS) $(SEQUENCER_RTL) $(SEQUENCER_DIR)/tb_ff_seq.sv
SEQUENCER_DEPS := $(SEQUENCER_SRCS) $(SEQUENCER_DIR)/tb_ff_seq_cases.svh \
  $(SEQUENCER_DIR)/tb_ff_seq_search.svh
SEQUENCER_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }
sequencer_def = $(if $(filter min,$(1)),-DFF_BUILD_MIN)

UNIT_TESTS += test-seq test-seq-power test-seq-icarus test-seq-icarus-min test-seq-formal

.PHONY: test-seq test-seq-power test-seq-icarus test-seq-icarus-min test-seq-formal

$(SEQUENCER_BUILD)/full/Vtb_ff_seq: $(SEQUENCER_DEPS)
	@mkdir -p $(SEQUENCER_BUILD)/full
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_seq -I$(SEQUENCER_DIR) \
	  -Mdir $(SEQUENCER_BUILD)/full -o Vtb_ff_seq $(SEQUENCER_SRCS) \
	  > $(SEQUENCER_BUILD)/full.verilator.log 2>&1 \
	  || { tail -n 30 $(SEQUENCER_BUILD)/full.verilator.log; $(call SEQUENCER_FAIL,test-seq); }

$(SEQUENCER_BUILD)/icarus-full.vvp $(SEQUENCER_BUILD)/icarus-min.vvp: \
  $(SEQUENCER_BUILD)/icarus-%.vvp: $(SEQUENCER_DEPS)
	@mkdir -p $(SEQUENCER_BUILD)
	$(IVERILOG) -g2012 -gsupported-assertions $(call sequencer_def,$*) -I$(SEQUENCER_DIR) \
	  -s tb_ff_seq -o $@ $(SEQUENCER_SRCS) 2> $(SEQUENCER_BUILD)/icarus-$*.log \
	  || { tail -n 30 $(SEQUENCER_BUILD)/icarus-$*.log; \
	  $(call SEQUENCER_FAIL,test-seq-icarus$(if $(filter min,$*),-min,)); }

test-seq: $(SEQUENCER_BUILD)/full/Vtb_ff_seq
	@$(RUN_TEST) test-seq $(SEQUENCER_BUILD)/test-seq.log $< $(VERILATOR_RUN_FLAGS)

# one 20 ms period of a tracked cell at 15 kHz, at the real sample rate
test-seq-power: $(SEQUENCER_BUILD)/full/Vtb_ff_seq
	@$(RUN_TEST) test-seq-power $(SEQUENCER_BUILD)/test-seq-power.log $< \
	  $(VERILATOR_RUN_FLAGS) +power

# Icarus runs the shorter cases only, at about 3,000 cycles per second
test-seq-icarus: $(SEQUENCER_BUILD)/icarus-full.vvp
	@$(RUN_TEST) test-seq-icarus $(SEQUENCER_BUILD)/test-seq-icarus.log vvp -n $< +quick

# the reduced build rejects tracking jobs, so only the short cases apply
test-seq-icarus-min: $(SEQUENCER_BUILD)/icarus-min.vvp
	@$(RUN_TEST) test-seq-icarus-min $(SEQUENCER_BUILD)/test-seq-icarus-min.log vvp -n $<

# the slot properties of the formal suite that need no induction, run with the unit tests
SEQUENCER_SBY := dv/formal/slots/ff_seq_slots.sby

test-seq-formal: $(SEQUENCER_SBY) dv/formal/slots/formal_ff_seq_slots.sv \
  $(PKG_SRCS) $(RTL_DIR)/ff_seq_pkg.sv $(RTL_DIR)/ff_seq_slots.sv
	@rm -rf $(SEQUENCER_BUILD)/formal
	@mkdir -p $(SEQUENCER_BUILD)/formal
	@$(RUN_TEST) test-seq-formal $(SEQUENCER_BUILD)/test-seq-formal.log sh -c \
	  'export FF_RTL=$(abspath $(RTL_DIR)); \
	  sby -f -d $(SEQUENCER_BUILD)/formal/order $(SEQUENCER_SBY) order && \
	  sby -f -d $(SEQUENCER_BUILD)/formal/kill $(SEQUENCER_SBY) kill && \
	  echo "TEST PASSED" || { echo "TEST FAILED proof"; exit 1; }'
