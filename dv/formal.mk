FORMAL_BUILD := $(BUILD)/formal
FORMAL_DIR := dv/formal
SBY ?= sby
export FORMAL_RESULTS := $(abspath $(FORMAL_BUILD))/results.txt

FORMAL_RUN := $(FORMAL_DIR)/run_proof.sh
FORMAL_SIM_RUN := $(FORMAL_DIR)/run_sim.sh
FORMAL_SIM_FLAGS := $(VERILATOR_SIM_FLAGS)
FORMAL_RING_SRC := $(abspath $(FORMAL_BUILD))/ring_src

# proof name, sby file, task
# the longest proofs come first, so that they do not start last in a parallel run
FORMAL_PROOF_TABLE := \
  ring:ring/ff_ring.sby: \
  slots-counts:slots/ff_seq_slots.sby:counts \
  results:results/ff_dma_results.sby: \
  axi:axi/ff_axi_mgr.sby: \
  slots-order:slots/ff_seq_slots.sby:order \
  slots-kill:slots/ff_seq_slots.sby:kill \
  fifo-depth2:fifo/ff_fifo.sby:depth2 \
  fifo-depth3:fifo/ff_fifo.sby:depth3 \
  fifo-depth4:fifo/ff_fifo.sby:depth4 \
  skid:skid/ff_skid.sby:

FORMAL_PROOFS := $(foreach p,$(FORMAL_PROOF_TABLE),formal-$(word 1,$(subst :, ,$(p))))
FORMAL_SIMS := fifo skid slots results axi ring
FORMAL_SIM_TARGETS := $(addprefix formal-sim-,$(FORMAL_SIMS))

.PHONY: formal formal-reset $(FORMAL_PROOFS) $(FORMAL_SIM_TARGETS)

# every proof and testbench runs, then any FAIL, a missing line or a failed recipe fails the target
formal: formal-reset
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory $(FORMAL_PROOFS) \
	  $(FORMAL_SIM_TARGETS); status=$$?; \
	  pass=$$(grep -c '^PASS' $(FORMAL_RESULTS) 2>/dev/null); \
	  fail=$$(grep -c '^FAIL' $(FORMAL_RESULTS) 2>/dev/null); \
	  expected=$(words $(FORMAL_PROOFS) $(FORMAL_SIM_TARGETS)); \
	  echo "formal: $${pass:-0} passed, $${fail:-0} failed of $$expected"; \
	  [ $$status -eq 0 ] && [ "$${fail:-0}" -eq 0 ] && [ "$${pass:-0}" -eq $$expected ]

formal-reset:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_RESULTS)

# $(1) proof name, $(2) sby file, $(3) task
# The ring's derived sources are made inside its recipe. As prerequisites they would take the job
# slots first, and the proofs after the ring in the table would start before it.
define FORMAL_PROOF_RULE
formal-$(1):
	$(if $(filter ring,$(1)),@$$(MAKE) -f $$(firstword $$(MAKEFILE_LIST)) --no-print-directory \
	  $(FORMAL_RING_SRC)/ff_pkg.sv $(FORMAL_RING_SRC)/ff_ring_read.sv)
	@FF_RTL=$(abspath $(RTL_DIR)) FF_FORMAL_SRC=$(FORMAL_RING_SRC) SBY=$(SBY) $(FORMAL_RUN) formal-$(1) \
	  $(FORMAL_BUILD)/$(1) $(FORMAL_DIR)/$(2) $(3)
endef

$(foreach p,$(FORMAL_PROOF_TABLE),$(eval $(call FORMAL_PROOF_RULE,$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p))),$(word 3,$(subst :, ,$(p))))))

# The ring is proved at 4 blocks of 16 samples, 2 windows and a 10-bit sample index. The package
# is derived from the shipped one, and each replaced line must be found exactly once.
FORMAL_RING_EDITS := \
  's/localparam int unsigned NumSlots = 8;/localparam int unsigned NumSlots = 2;/' \
  's/localparam int unsigned SlotW = 3;/localparam int unsigned SlotW = 1;/' \
  's/localparam int unsigned BlockLen = 256;/localparam int unsigned BlockLen = 16;/' \
  's/localparam int unsigned BlockLenW = 8;/localparam int unsigned BlockLenW = 4;/' \
  's/localparam int unsigned RingBlocks = 16;/localparam int unsigned RingBlocks = 4;/' \
  's/localparam int unsigned RingBlocksW = 4;/localparam int unsigned RingBlocksW = 2;/' \
  's/localparam int unsigned RingWordsW = 9;/localparam int unsigned RingWordsW = 3;/' \
  's/localparam int unsigned SampleIndexW = 32;/localparam int unsigned SampleIndexW = 10;/'

# The proof and the testbench build can make these files at the same time, so each writes its own
# temporary copy and renames it.
$(FORMAL_RING_SRC)/ff_pkg.sv: $(RTL_DIR)/ff_pkg.sv $(FORMAL_DIR)/../formal.mk
	@mkdir -p $(@D)
	@tmp=$@.$$$$; cp $< $$tmp; \
	for edit in $(FORMAL_RING_EDITS); do \
	  before=$$(md5sum < $$tmp); sed -i "$$edit" $$tmp; \
	  [ "$$(md5sum < $$tmp)" != "$$before" ] || { rm -f $$tmp; echo "FAIL formal-ring (package line not found: $$edit)" | tee -a $(FORMAL_RESULTS); exit 1; }; \
	done; \
	mv $$tmp $@

# read_slang cannot lower $stable, so the copy states it with $past
$(FORMAL_RING_SRC)/ff_ring_read.sv: $(RTL_DIR)/ff_ring_read.sv
	@mkdir -p $(@D)
	@tmp=$@.$$$$; perl -0pe 's/\$$stable\(\s*([\w.]+)\s*\)/($$1 == \$$past($$1))/g' $< > $$tmp; \
	! grep -q '\$$stable' $$tmp || { rm -f $$tmp; echo "FAIL formal-ring (\$$stable left in ff_ring_read)" | tee -a $(FORMAL_RESULTS); exit 1; }; \
	mv $$tmp $@

# assertion testbenches, one binary each
FORMAL_SIM_SRCS_fifo := $(RTL_DIR)/ff_fifo.sv $(FORMAL_DIR)/fifo/formal_ff_fifo.sv \
  $(FORMAL_DIR)/fifo/tb_formal_ff_fifo.sv
FORMAL_SIM_SRCS_skid := $(RTL_DIR)/ff_skid.sv $(FORMAL_DIR)/skid/formal_ff_skid.sv \
  $(FORMAL_DIR)/skid/tb_formal_ff_skid.sv
FORMAL_SIM_SRCS_slots := $(PKG_SRCS) $(RTL_DIR)/ff_seq_pkg.sv $(RTL_DIR)/ff_seq_slots.sv \
  $(FORMAL_DIR)/slots/formal_ff_seq_slots.sv $(FORMAL_DIR)/slots/tb_formal_ff_seq_slots.sv
FORMAL_SIM_SRCS_results := $(PKG_SRCS) $(RTL_DIR)/ff_regs_pkg.sv $(RTL_DIR)/ff_dma_pkg.sv \
  $(RTL_DIR)/ff_dma_results.sv $(FORMAL_DIR)/results/formal_ff_dma_results.sv \
  $(FORMAL_DIR)/results/tb_formal_ff_dma_results.sv
FORMAL_SIM_SRCS_axi := $(PKG_SRCS) $(RTL_DIR)/ff_dma_pkg.sv $(RTL_DIR)/ff_fifo.sv \
  $(RTL_DIR)/ff_axi_mgr.sv $(FORMAL_DIR)/axi/formal_ff_axi_mgr.sv \
  $(FORMAL_DIR)/axi/tb_formal_ff_axi_mgr.sv
FORMAL_SIM_SRCS_ring := $(FORMAL_RING_SRC)/ff_pkg.sv $(RTL_DIR)/ff_ring_pkg.sv $(RTL_DIR)/ff_fifo.sv \
  $(RTL_DIR)/ff_ram_pkg.sv $(RTL_DIR)/ff_ram_1p.sv $(sort $(wildcard $(RTL_DIR)/macros/*.sv)) \
  $(RTL_DIR)/ff_ring_read.sv \
  $(RTL_DIR)/ff_ring_windows.sv \
  $(RTL_DIR)/ff_ring.sv $(FORMAL_DIR)/ring/formal_ff_ring.sv $(FORMAL_DIR)/ring/tb_formal_ff_ring.sv
FORMAL_SIM_TOP_slots := tb_formal_ff_seq_slots
FORMAL_SIM_TOP_results := tb_formal_ff_dma_results
FORMAL_SIM_TOP_axi := tb_formal_ff_axi_mgr

define FORMAL_SIM_RULE
$(FORMAL_BUILD)/sim/$(1)/Vtb: $(FORMAL_SIM_SRCS_$(1))
	@mkdir -p $(FORMAL_BUILD)/sim/$(1)
	@$(VERILATOR) $(FORMAL_SIM_FLAGS) --top-module $(or $(FORMAL_SIM_TOP_$(1)),tb_formal_ff_$(1)) \
	  -Mdir $(FORMAL_BUILD)/sim/$(1) -o Vtb $(FORMAL_SIM_SRCS_$(1)) \
	  > $(FORMAL_BUILD)/sim/$(1).verilator.log 2>&1 \
	  || { tail -n 20 $(FORMAL_BUILD)/sim/$(1).verilator.log; \
	  echo "FAIL formal-sim-$(1) (build, see $(FORMAL_BUILD)/sim/$(1).verilator.log)" | tee -a $(FORMAL_RESULTS); exit 1; }

formal-sim-$(1): $(FORMAL_BUILD)/sim/$(1)/Vtb
	@$(FORMAL_SIM_RUN) formal-sim-$(1) $(FORMAL_BUILD)/sim/$(1).log $$< $(VERILATOR_RUN_FLAGS)
endef

$(foreach s,$(FORMAL_SIMS),$(eval $(call FORMAL_SIM_RULE,$(s))))
