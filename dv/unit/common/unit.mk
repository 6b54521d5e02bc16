COMMON_BUILD := $(BUILD)/common
COMMON_DIR := dv/unit/common
COMMON_MACROS := $(sort $(wildcard $(RTL_DIR)/macros/*.sv))
COMMON_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

COMMON_RAM_SRCS := $(PKG_SRCS) $(RTL_DIR)/ff_ram_pkg.sv $(RTL_DIR)/ff_ram_1p.sv $(RTL_DIR)/ff_ram_1r1w.sv \
  $(RTL_DIR)/ff_ram_readout.sv \
  $(COMMON_MACROS) \
  $(COMMON_DIR)/tb_ram_1p_check.sv $(COMMON_DIR)/tb_ram_1r1w_check.sv $(COMMON_DIR)/tb_ram.sv
COMMON_FIFO_SRCS := $(PKG_SRCS) $(RTL_DIR)/ff_fifo.sv $(RTL_DIR)/ff_skid.sv \
  $(COMMON_DIR)/tb_fifo_check.sv $(COMMON_DIR)/tb_skid_check.sv $(COMMON_DIR)/tb_fifo.sv
COMMON_GATE_SRCS := $(PKG_SRCS) $(RTL_DIR)/ff_clock_gate.sv $(COMMON_DIR)/tb_gated_register.sv \
  $(COMMON_DIR)/tb_clock_gate.sv
COMMON_RESET_SRCS := $(PKG_SRCS) $(RTL_DIR)/ff_reset_sync.sv $(COMMON_DIR)/tb_reset_sync.sv

COMMON_NAMES := ram fifo gate reset
COMMON_TESTS := $(addprefix test-common-,$(COMMON_NAMES))
COMMON_ICARUS_TESTS := $(addsuffix -icarus,$(COMMON_TESTS))

UNIT_TESTS += $(COMMON_TESTS) $(COMMON_ICARUS_TESTS)

.PHONY: test-common test-common-icarus $(COMMON_TESTS) $(COMMON_ICARUS_TESTS)

test-common: $(COMMON_TESTS)

test-common-icarus: $(COMMON_ICARUS_TESTS)

# $(1) short name, $(2) testbench top, $(3) sources
define COMMON_TEST_RULES
$(COMMON_BUILD)/$(1)/V$(2): $(3)
	@mkdir -p $(COMMON_BUILD)/$(1)
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module $(2) -Mdir $(COMMON_BUILD)/$(1) -o V$(2) \
	  $(3) > $(COMMON_BUILD)/$(1).verilator.log 2>&1 \
	  || { tail -n 30 $(COMMON_BUILD)/$(1).verilator.log; $$(call COMMON_FAIL,test-common-$(1)); }

$(COMMON_BUILD)/$(1).vvp: $(3)
	@mkdir -p $(COMMON_BUILD)
	$(IVERILOG) -g2012 -gsupported-assertions -s $(2) -o $$@ $(3) \
	  > $(COMMON_BUILD)/$(1).iverilog.log 2>&1 \
	  || { tail -n 30 $(COMMON_BUILD)/$(1).iverilog.log; $$(call COMMON_FAIL,test-common-$(1)-icarus); }

test-common-$(1): $(COMMON_BUILD)/$(1)/V$(2)
	@$(RUN_TEST) test-common-$(1) $(COMMON_BUILD)/test-common-$(1).log $$< $(VERILATOR_RUN_FLAGS)

test-common-$(1)-icarus: $(COMMON_BUILD)/$(1).vvp
	@$(RUN_TEST) test-common-$(1)-icarus $(COMMON_BUILD)/test-common-$(1)-icarus.log vvp -n $$<
endef

$(eval $(call COMMON_TEST_RULES,ram,tb_ram,$(COMMON_RAM_SRCS)))
$(eval $(call COMMON_TEST_RULES,fifo,tb_fifo,$(COMMON_FIFO_SRCS)))
$(eval $(call COMMON_TEST_RULES,gate,tb_clock_gate,$(COMMON_GATE_SRCS)))
$(eval $(call COMMON_TEST_RULES,reset,tb_reset_sync,$(COMMON_RESET_SRCS)))
