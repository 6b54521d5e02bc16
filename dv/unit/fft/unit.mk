FFT_BUILD := $(BUILD)/fft
FFT_DIR := dv/unit/fft
FFT_VECTORS := $(FFT_BUILD)/vectors
FFT_COMMON_SRCS := $(RTL_DIR)/ff_clock_gate.sv $(RTL_DIR)/ff_ram_pkg.sv $(RTL_DIR)/ff_ram_1r1w.sv \
  $(RTL_DIR)/ff_ram_readout.sv \
  $(sort $(wildcard $(RTL_DIR)/macros/*.sv))
FFT_SRCS := $(RTL_DIR)/ff_fft_pkg.sv \
  $(RTL_DIR)/ff_fft_twiddle_pkg.sv \
  $(RTL_DIR)/ff_fft_butterfly.sv \
  $(RTL_DIR)/ff_fft_commutator.sv \
  $(RTL_DIR)/ff_fft_reorder.sv \
  $(RTL_DIR)/ff_fft_twiddle.sv \
  $(RTL_DIR)/ff_fft_stage.sv \
  $(RTL_DIR)/ff_fft_in.sv \
  $(RTL_DIR)/ff_fft_out.sv \
  $(RTL_DIR)/ff_fft.sv
FFT_TB_SRCS := $(FFT_DIR)/tb_ff_fft.sv
FFT_ALL_SRCS := $(PKG_SRCS) $(FFT_COMMON_SRCS) $(FFT_SRCS) $(FFT_TB_SRCS)
FFT_FAIL = { echo "FAIL $(1) (build)" >> $(RESULTS); exit 1; }

UNIT_TESTS += test-fft test-fft-icarus

.PHONY: test-fft test-fft-icarus fft-vectors

# expected frames come from ffmodel; the vector script stops on any frame where the designer's
# script reads otherwise, and fails outside the numpy.fft bound
$(FFT_VECTORS)/frames.txt: $(FFT_DIR)/fft_vectors.py dv/py/ffmodel/fft.py \
  dv/py/ffmodel/common.py
	@mkdir -p $(FFT_VECTORS)
	$(PYTHON) $(FFT_DIR)/fft_vectors.py $(FFT_VECTORS) || $(call FFT_FAIL,fft-vectors)

fft-vectors: $(FFT_VECTORS)/frames.txt

$(FFT_BUILD)/verilator/Vtb_ff_fft: $(FFT_ALL_SRCS)
	@mkdir -p $(FFT_BUILD)/verilator
	$(VERILATOR) $(UNIT_SIM_FLAGS) --top-module tb_ff_fft -Mdir $(FFT_BUILD)/verilator \
	  -o Vtb_ff_fft $(FFT_ALL_SRCS) > $(FFT_BUILD)/verilator.log 2>&1 \
	  || { tail -n 30 $(FFT_BUILD)/verilator.log; $(call FFT_FAIL,test-fft); }

$(FFT_BUILD)/icarus/tb_ff_fft.vvp: $(FFT_ALL_SRCS)
	@mkdir -p $(FFT_BUILD)/icarus
	$(IVERILOG) -g2012 -gsupported-assertions -s tb_ff_fft -o $@ $(FFT_ALL_SRCS) \
	  || $(call FFT_FAIL,test-fft-icarus)

test-fft: $(FFT_BUILD)/verilator/Vtb_ff_fft $(FFT_VECTORS)/frames.txt
	@$(RUN_TEST) test-fft $(FFT_BUILD)/test-fft.log $(FFT_BUILD)/verilator/Vtb_ff_fft \
	  $(VERILATOR_RUN_FLAGS) +vectors=$(FFT_VECTORS)

test-fft-icarus: $(FFT_BUILD)/icarus/tb_ff_fft.vvp $(FFT_VECTORS)/frames.txt
	@$(RUN_TEST) test-fft-icarus $(FFT_BUILD)/test-fft-icarus.log vvp -n \
	  $(FFT_BUILD)/icarus/tb_ff_fft.vvp +vectors=$(FFT_VECTORS)
