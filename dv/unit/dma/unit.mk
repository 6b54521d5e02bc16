DMA_BUILD := $(BUILD)/dma
DMA_DIR := dv/unit/dma
DMA_RTL := $(RTL_DIR)/ff_regs_pkg.sv $(RTL_DIR)/ff_ingress_pkg.sv $(RTL_DIR)/ff_dma_pkg.sv \
  $(RTL_DIR)/ff_fifo.sv $(RTL_DIR)/ff_axi_mgr.sv $(RTL_DIR)/ff_dma_fetch.sv \
  $(RTL_DIR)/ff_dma_build.sv $(RTL_DIR)/ff_dma_soft.sv $(RTL_DIR)/ff_dma_results.sv \
  $(RTL_DIR)/ff_dma.sv
DMA_SRCS := $(PKG_SRCS) $(DMA_RTL) $(DMA_DIR)/tb_axi_mem.sv $(DMA_DIR)/tb_ff_dma.sv
DMA_SIM := $(DMA_BUILD)/verilator/Vtb_ff_dma
DMA_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }
DMA_TESTS := test-dma test-dma-fetch test-dma-full test-dma-error test-dma-kill test-dma-reset \
  test-dma-latency

UNIT_TESTS += $(DMA_TESTS)

.PHONY: $(DMA_TESTS)

$(DMA_SIM): $(DMA_SRCS)
	@mkdir -p $(DMA_BUILD)/verilator
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_dma -Mdir $(DMA_BUILD)/verilator \
	  -o Vtb_ff_dma $(DMA_SRCS) > $(DMA_BUILD)/verilator.log 2>&1 \
	  || { tail -n 30 $(DMA_BUILD)/verilator.log; $(call DMA_FAIL,test-dma); }

test-dma: $(DMA_SIM)
	@$(RUN_TEST) test-dma $(DMA_BUILD)/test-dma.log $< $(VERILATOR_RUN_FLAGS) +test=basic +seed=11

test-dma-fetch test-dma-full test-dma-error test-dma-kill test-dma-reset test-dma-latency: \
  test-dma-%: $(DMA_SIM)
	@$(RUN_TEST) test-dma-$* $(DMA_BUILD)/test-dma-$*.log $< $(VERILATOR_RUN_FLAGS) +test=$* +seed=3
