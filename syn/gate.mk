GATE_TOP_NETLISTS = $(SYN_TOP_NETLIST) $(SYN_UNIT_NETLISTS)
GATE_NEED_NETLISTS = for netlist in $(GATE_TOP_NETLISTS); do \
  test -f $$netlist || { echo "$@: no netlist $$netlist, run make synth first"; exit 1; }; done
# Copies taken when the file is read: a recipe line that expands MAKE itself
# runs even under make -n.
GATE_ORFS := $(SYN_ORFS)
GATE_SUBMAKE := $(MAKE)
GATE_STD_LIBS = $$($(GATE_ORFS) print-WC_NLDM_LIB_FILES | sed -n 's/^WC_NLDM_LIB_FILES: //p')

.PHONY: gate-top top_track_240k_gate

# The whole block from X in Icarus. Elaborated as 1.8 million module
# instances with their timing checks, the platform models take about 23 kB of
# compiler memory per cell, so each instance is replaced by the function part
# of its model and the timing part is left out. A model built of gates alone
# becomes one table primitive per output, which holds its value at every input
# level and keeps the compiler near 3 kB per cell. Flops, latches and clock
# gates keep the primitives and tables of the platform files.
GATE_TOP := $(GATE_BUILD)/top

$(GATE_TOP)/inline.stamp: scripts/inline_cells.py $(wildcard $(GATE_TOP_NETLISTS))
	@$(SYN_NEED_FLOW)
	@$(GATE_NEED_NETLISTS)
	@rm -rf $(GATE_TOP)/netlist && mkdir -p $(GATE_TOP)
	@$(PYTHON) scripts/inline_cells.py --cut '// Timing' $(addprefix --model ,$(GATE_CELLS)) \
	  --tables $(GATE_TOP)/tables.v --tables-check $(GATE_TOP)/tb_gate_tables.v \
	  --out-dir $(GATE_TOP)/netlist $(GATE_TOP_NETLISTS) > $(GATE_TOP)/inline.log 2>&1 \
	  || { tail -n 20 $(GATE_TOP)/inline.log; exit 1; }
	@touch $@

# every table primitive against its platform model, at every level of its inputs
$(GATE_TOP)/tables.stamp: $(GATE_TOP)/inline.stamp
	@rm -f $(GATE_TOP)/tables.vvp
	@$(IVERILOG) -g2012 -s tb_gate_tables -o $(GATE_TOP)/tables.vvp \
	  $(GATE_CELLS) $(GATE_TOP)/tables.v $(GATE_TOP)/tb_gate_tables.v > $(GATE_TOP)/tables_build.log 2>&1 \
	  || { grep -v 'Timing checks are not supported' $(GATE_TOP)/tables_build.log | tail -n 20; \
	    echo "$@: the check of the table primitives did not build"; exit 1; }
	@vvp -n $(GATE_TOP)/tables.vvp > $(GATE_TOP)/tables.log 2>&1 && grep -q '^TEST PASSED' $(GATE_TOP)/tables.log \
	  || { tail -n 20 $(GATE_TOP)/tables.log; echo "$@: a table primitive differs from its model"; exit 1; }
	@touch $@

# an explicit rule, so that gate-UNIT does not take it for a unit named top
gate-top: $(GATE_TOP)/tables.stamp
	@rm -f $(GATE_TOP)/tb.vvp
	@$(IVERILOG) -g2012 -s tb_gate_top -o $(GATE_TOP)/tb.vvp \
	  $(GATE_PKGS) $(GATE_CELLS) $(GATE_MACROS) $(GATE_TOP)/tables.v $(sort $(wildcard $(GATE_TOP)/netlist/*.v)) \
	  dv/gate/tb_gate_top.sv > $(GATE_TOP)/iverilog.log 2>&1 \
	  || { grep -v 'Timing checks are not supported' $(GATE_TOP)/iverilog.log | tail -n 20; \
	    echo "FAIL $@ (build)"; exit 1; }
	@RESULTS=$(abspath $(GATE_BUILD))/results.txt $(RUN_TEST) $@ $(GATE_TOP)/$@.log vvp -n $(GATE_TOP)/tb.vvp

# The top-level testbench on the whole-block netlist in Verilator, which is two
# state. Each cell is modelled from the functions of its Liberty file and
# inlined. Verilator parses every file it is given before it elaborates, and a
# hierarchical build hands the whole file list to the run of each block, so
# each unit is verilated from its own netlist into a library (--lib-create).
# The testbench is then built over the top's netlist and the wrapper of each
# library. The bind files reach into RTL internals and stay out of this build.
GATE_TB := $(TB_OUT)/gate
GATE_JOBS ?= 2
GATE_OPT_FAST ?= -O0
GATE_TB_FLAGS := --timescale 1ps/1ps -Wno-lint -Wno-style -I$(TB_DIR) +define+FF_TB_NETLIST \
  -MAKEFLAGS OPT_FAST=$(GATE_OPT_FAST)
GATE_LIB_FLAGS := --cc --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1ps

# Units named in GATE_RTL_UNITS (for example fine_sync) are linked from their
# RTL in place of their netlist, to find the unit behind a failure. The build
# and the test name then carry the names of those units, so that such a run is
# never taken for one on the whole-block netlist.
GATE_RTL_UNITS ?=
GATE_SPACE := $() $()
GATE_TAG := $(if $(strip $(GATE_RTL_UNITS)),_rtl_$(subst $(GATE_SPACE),_,$(strip $(GATE_RTL_UNITS))))
GATE_TOP_TB := $(TB_OUT)/gate$(GATE_TAG)
GATE_LIB_DIR = $(GATE_TB)/$(if $(filter $(1),$(GATE_RTL_UNITS)),rtl,ff)_$(1)
GATE_LIBS := $(foreach unit,$(SYN_UNITS),$(call GATE_LIB_DIR,$(unit))/lib.stamp)
GATE_WRAPPERS := $(foreach unit,$(SYN_UNITS),$(call GATE_LIB_DIR,$(unit))/ff_$(unit).sv)
GATE_ARCHIVES := $(foreach unit,$(SYN_UNITS),$(abspath $(call GATE_LIB_DIR,$(unit)))/libff_$(unit).a)

$(GATE_TB)/cells.v: scripts/gen_cell_models.py
	@$(SYN_NEED_FLOW)
	@mkdir -p $(@D)
	@libs="$(GATE_STD_LIBS)"; [ -n "$$libs" ] || { echo "$@: no Liberty files from the flow"; exit 1; }; \
	  $(PYTHON) scripts/gen_cell_models.py --out $@.tmp $$libs
	@mv $@.tmp $@

$(GATE_TB)/inline.stamp: $(GATE_TB)/cells.v scripts/inline_cells.py $(wildcard $(GATE_TOP_NETLISTS))
	@$(GATE_NEED_NETLISTS)
	@rm -rf $(GATE_TB)/netlist
	@$(PYTHON) scripts/inline_cells.py --model $(GATE_TB)/cells.v --out-dir $(GATE_TB)/netlist \
	  $(GATE_TOP_NETLISTS) > $(GATE_TB)/inline.log 2>&1 || { tail -n 20 $(GATE_TB)/inline.log; exit 1; }
	@touch $@

# One unit into a library, from its inlined netlist (ff_UNIT) or from the RTL
# (rtl_UNIT). The lock keeps one Verilator process at a time under make -j,
# while the C++ of another unit compiles.
define GATE_LIB_RULE
$(GATE_TB)/$(1)_%/lib.stamp: $(2)
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@echo "$$@: verilating ff_$$*"
	@flock $(GATE_TB)/verilator.lock $(VERILATOR) $(GATE_LIB_FLAGS) --lib-create ff_$$* --top-module ff_$$* \
	  -Mdir $$(@D) $(3) > $$(@D)/verilate.log 2>&1 \
	  || { tail -n 20 $$(@D)/verilate.log; echo "$$@: ff_$$* did not verilate"; exit 1; }
	@$(GATE_SUBMAKE) -j$(GATE_JOBS) -C $$(@D) -f Vff_$$*.mk libff_$$*.a \
	  OPT_FAST=$(GATE_OPT_FAST) OPT_SLOW=-O0 > $$(@D)/build.log 2>&1 \
	  || { tail -n 20 $$(@D)/build.log; echo "$$@: the library of ff_$$* did not build"; exit 1; }
	@touch $$@
endef

$(eval $(call GATE_LIB_RULE,ff,$(GATE_TB)/inline.stamp $(GATE_MACROS),$(GATE_MACROS) $$(wildcard $(GATE_TB)/netlist/*_ff_$$*.v)))
$(eval $(call GATE_LIB_RULE,rtl,$(TB_DEPS),-f $(RTL_DIR)/ff_cell_search.f $(GATE_MACROS)))

$(GATE_TOP_TB)/build.stamp: $(GATE_TB)/inline.stamp $(GATE_LIBS) $(TB_SRCS) $(wildcard $(TB_DIR)/*.svh) $(GATE_PKGS)
	@mkdir -p $(@D)
	@rm -rf $(@D)/obj $(@D)/Vff_tb_top
	@echo "$@: building the testbench on the whole-block netlist$(if $(GATE_TAG), with $(GATE_RTL_UNITS) from RTL)"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(GATE_TB_FLAGS) $(GATE_PKGS) \
	  $(wildcard $(GATE_TB)/netlist/*_ff_cell_search.v) $(GATE_WRAPPERS) $(TB_SRCS) $(GATE_ARCHIVES) \
	  --top-module ff_tb_top -Mdir $(@D)/obj -o ../Vff_tb_top >$(@D)/build.log 2>&1 \
	  || echo "top-level testbench (netlist) did not build, see $(@D)/build.log"
	@touch $@

$(eval $(call TB_RULE,top_track_240k_gate$(GATE_TAG),gate$(GATE_TAG),track_240k,top_program,model))

# The same test on the whole-block netlist in Icarus, four-state and with the
# cell models of make gate-top. It needs about 7 GB to compile.
GATE_TB_ICARUS := $(TB_OUT)/gate_iverilog

$(GATE_TB_ICARUS)/build.stamp: $(GATE_TOP)/tables.stamp $(TB_SRCS) $(wildcard $(TB_DIR)/*.svh) $(GATE_PKGS) \
  $(GATE_MACROS)
	@mkdir -p $(@D)
	@rm -f $(@D)/ff_tb_top.vvp
	@$(IVERILOG) -g2012 -gsupported-assertions -I$(TB_DIR) -DFF_TB_NETLIST -s ff_tb_top -o $(@D)/ff_tb_top.vvp \
	  $(GATE_PKGS) $(GATE_CELLS) $(GATE_MACROS) $(GATE_TOP)/tables.v $(sort $(wildcard $(GATE_TOP)/netlist/*.v)) \
	  $(TB_SRCS) > $(@D)/build.log 2>&1 \
	  || echo "top-level testbench (netlist, Icarus) did not build, see $(@D)/build.log"
	@touch $@

.PHONY: top_track_240k_gate_iverilog
top_track_240k_gate_iverilog: $(GATE_TB_ICARUS)/build.stamp
	@rm -rf $(WAVE_OUT)/$@
	@$(RUN_TEST) $@ $(TB_OUT)/$@.log sh -c '\
	  $(TB_PY) -m ffwave $(TB_CASES)/track_240k.json --out $(WAVE_OUT)/$@ && \
	  $(TB_PY) -m ffmodel $(WAVE_OUT)/$@/program.json --out $(WAVE_OUT)/$@/expected && \
	  vvp -n $(GATE_TB_ICARUS)/ff_tb_top.vvp +test=top_program +case=$(WAVE_OUT)/$@'
