SEQ_BUILD := $(BUILD)/sequences
SEQ_DIR := dv/unit/sequences
SEQ_SRCS := $(PKG_SRCS) $(RTL_DIR)/ff_sss_seq_pkg.sv $(RTL_DIR)/ff_sss_seq.sv $(RTL_DIR)/ff_dmrs_gold_pkg.sv \
  $(RTL_DIR)/ff_dmrs_jump.sv $(RTL_DIR)/ff_dmrs_gold.sv $(SEQ_DIR)/tb_ff_sequences.sv
SEQ_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-sequences

.PHONY: test-sequences

$(SEQ_BUILD)/verilator/Vtb_ff_sequences: $(SEQ_SRCS)
	@mkdir -p $(SEQ_BUILD)/verilator
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_sequences -Mdir $(SEQ_BUILD)/verilator \
	  -o Vtb_ff_sequences $(SEQ_SRCS) > $(SEQ_BUILD)/verilator.log 2>&1 \
	  || { tail -n 30 $(SEQ_BUILD)/verilator.log; $(call SEQ_FAIL,test-sequences); }

# the dump is compared with py3gpp, which prints the final verdict
test-sequences: $(SEQ_BUILD)/verilator/Vtb_ff_sequences $(SEQ_DIR)/check_sequences.py
	@$(RUN_TEST) test-sequences $(SEQ_BUILD)/test-sequences.log sh -c \
	  "$(SEQ_BUILD)/verilator/Vtb_ff_sequences $(VERILATOR_RUN_FLAGS) +out=$(SEQ_BUILD)/dump.txt \
	  && $(PYTHON) $(SEQ_DIR)/check_sequences.py $(SEQ_BUILD)/dump.txt"
