CSR_BUILD := $(BUILD)/csr
CSR_DIR := dv/unit/csr
CSR_SRCS := $(PKG_SRCS) $(RTL_DIR)/ff_regs_pkg.sv $(RTL_DIR)/ff_csr.sv $(CSR_DIR)/tb_ff_csr.sv
CSR_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-csr test-csr-icarus test-csr-icarus-min test-regs-header

.PHONY: test-csr test-csr-icarus test-csr-icarus-min test-regs-header

# the reduced build is simulated in Icarus only, which compiles in seconds
$(CSR_BUILD)/verilator/Vtb_ff_csr: $(CSR_SRCS)
	@mkdir -p $(CSR_BUILD)/verilator
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_csr -Mdir $(CSR_BUILD)/verilator \
	  -o Vtb_ff_csr $(CSR_SRCS) > $(CSR_BUILD)/verilator.log 2>&1 \
	  || { tail -n 30 $(CSR_BUILD)/verilator.log; $(call CSR_FAIL,test-csr); }

$(CSR_BUILD)/icarus-full.vvp $(CSR_BUILD)/icarus-min.vvp: $(CSR_BUILD)/icarus-%.vvp: $(CSR_SRCS)
	@mkdir -p $(CSR_BUILD)
	$(IVERILOG) -g2012 -gsupported-assertions $(if $(filter min,$*),-DFF_BUILD_MIN) \
	  -s tb_ff_csr -o $@ $(CSR_SRCS) || $(call CSR_FAIL,test-csr-icarus-$*)

test-csr: $(CSR_BUILD)/verilator/Vtb_ff_csr
	@$(RUN_TEST) test-csr $(CSR_BUILD)/test-csr.log $< $(VERILATOR_RUN_FLAGS)

test-csr-icarus: $(CSR_BUILD)/icarus-full.vvp
	@$(RUN_TEST) test-csr-icarus $(CSR_BUILD)/test-csr-icarus.log vvp -n $<

test-csr-icarus-min: $(CSR_BUILD)/icarus-min.vvp
	@$(RUN_TEST) test-csr-icarus-min $(CSR_BUILD)/test-csr-icarus-min.log vvp -n $<

HEADER_CC ?= gcc

test-regs-header: $(RTL_DIR)/ff_regs_pkg.sv include/ff_cell_search_regs.h $(CSR_DIR)/check_regs_header.py
	@mkdir -p $(CSR_BUILD)/header
	@$(RUN_TEST) test-regs-header $(CSR_BUILD)/test-regs-header.log $(PYTHON) \
	  $(CSR_DIR)/check_regs_header.py --pkg $(RTL_DIR)/ff_regs_pkg.sv --base-pkg $(RTL_DIR)/ff_pkg.sv \
	  --header include/ff_cell_search_regs.h --build $(CSR_BUILD)/header --iverilog $(IVERILOG) \
	  --cc $(HEADER_CC)
