GATE_TOP_NETLISTS = $(SYN_TOP_NETLIST) $(SYN_UNIT_NETLISTS)
GATE_NEED_NETLISTS = for netlist in $(GATE_TOP_NETLISTS); do \
  test -f $$netlist || { echo "$@: no netlist $$netlist, run make synth first"; exit 1; }; done

.PHONY: gate-top top_track_240k_gate

# The whole block from X in Icarus, with the platform cell models. An explicit
# rule, so that gate-UNIT does not take it for a unit named top.
gate-top:
	@$(SYN_NEED_FLOW)
	@$(GATE_NEED_NETLISTS)
	@mkdir -p $(GATE_BUILD)/top
	@$(IVERILOG) -g2012 -gspecify -s tb_gate_top -o $(GATE_BUILD)/top/tb.vvp \
	  $(PKG_SRCS) $(GATE_CELLS) $(GATE_MACROS) $(GATE_TOP_NETLISTS) dv/gate/tb_gate_top.sv \
	  > $(GATE_BUILD)/top/iverilog.log 2>&1 \
	  || { grep -v 'Timing checks are not supported' $(GATE_BUILD)/top/iverilog.log | tail -n 20; \
	    echo "FAIL $@ (build)"; exit 1; }
	@RESULTS=$(abspath $(GATE_BUILD))/results.txt $(RUN_TEST) $@ $(GATE_BUILD)/top/$@.log \
	  vvp -n $(GATE_BUILD)/top/tb.vvp

# The top-level testbench on the whole-block netlist in Verilator. Verilator
# cannot hold 1.8 million instances of the platform models, whose primitives
# and timing checks it expands per instance, so each cell is modelled from the
# functions of its Liberty file. The bind files reach into RTL internals and
# stay out of this build.
GATE_TB := $(TB_OUT)/gate
GATE_STD_LIBS = $$($(SYN_ORFS) print-WC_NLDM_LIB_FILES | sed -n 's/^WC_NLDM_LIB_FILES: //p')
GATE_TB_FLAGS := --timescale 1ps/1ps -Wno-lint -Wno-style -I$(TB_DIR) +define+FF_TB_NETLIST \
  -MAKEFLAGS OPT_FAST=-O0

$(GATE_TB)/cells.v: scripts/gen_cell_models.py
	@$(SYN_NEED_FLOW)
	@mkdir -p $(@D)
	@libs="$(GATE_STD_LIBS)"; [ -n "$$libs" ] || { echo "$@: no Liberty files from the flow"; exit 1; }; \
	  $(PYTHON) scripts/gen_cell_models.py --out $@.tmp $$libs
	@mv $@.tmp $@

$(GATE_TB)/build.stamp: $(GATE_TB)/cells.v $(TB_SRCS) $(wildcard $(TB_DIR)/*.svh) $(PKG_SRCS) $(GATE_MACROS) \
  $(wildcard $(GATE_TOP_NETLISTS))
	@$(SYN_NEED_FLOW)
	@$(GATE_NEED_NETLISTS)
	@rm -f $(@D)/Vff_tb_top
	@echo "$@: building the testbench on the whole-block netlist"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(GATE_TB_FLAGS) \
	  $(PKG_SRCS) $(GATE_TB)/cells.v $(GATE_MACROS) $(GATE_TOP_NETLISTS) $(TB_SRCS) \
	  --top-module ff_tb_top -Mdir $(@D)/obj -o ../Vff_tb_top >$(@D)/build.log 2>&1 \
	  || echo "top-level testbench (netlist) did not build, see $(@D)/build.log"
	@touch $@

$(eval $(call TB_RULE,top_track_240k_gate,gate,track_240k,top_program,model))
