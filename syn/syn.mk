SYN_BUILD := $(BUILD)/syn
PNR_BUILD := $(BUILD)/pnr
GATE_BUILD := $(BUILD)/gate
STA ?= sta

# Units of the top level, and the CORDIC, which is shared
PNR_UNITS := stream_in csr seq ingress ring fine_sync cordic fft pss_search cand_mgr demod rebuf \
  sss dmrs meas dma
PNR_MAX_CELLS := 40000

# Layout entries. The whole block is far past 40,000 cells, so it is laid out
# unit by unit. A unit below that size is laid out whole with its default
# parameters. No larger unit comes below it through its own parameters, so a
# larger unit is laid out by the submodule that holds its worst path after
# synthesis, where that submodule is below the limit. Entry ENTRY lays out
# module ff_ENTRY with the parameter overrides in PNR_PARAMS.ENTRY, given as
# name and value pairs.
PNR_ENTRIES := stream_in dma csr cordic rebuf ring seq_track ingress_nco cand_lag sss_prod

SYN_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

# The flow runs serially, because its synthesis rule names two targets and a
# parallel make would run that recipe twice at once.
SYN_ORFS = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk)
SYN_NEED_FLOW = test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" \
  || { echo "$@: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
SYN_LIBS = $$($(SYN_ORFS) print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p')
PNR_ORFS = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath $(PNR_BUILD)/$*/tree/syn/config.mk) WORK_HOME=$(abspath $(PNR_BUILD)/$*) \
  FF_TOP=ff_$* FF_PARAMS="$(PNR_PARAMS.$*)"
PNR_BASE = $(PNR_BUILD)/$*/$(1)/asap7/ff_$*/base

# gate-level models: platform cells plus the macro models that stand behind the RAM wrappers
GATE_CELLS = $(filter-out %/dff.v,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*.v))
GATE_MACROS := $(sort $(wildcard $(RTL_DIR)/macros/*.sv))
GATE_PKGS := $(filter %_pkg.sv,$(shell cat $(RTL_DIR)/ff_cell_search.f))
GATE_NETLIST ?= $(SYN_BUILD)/ff_$*/results/asap7/ff_$*/base/1_2_yosys.v

.PHONY: synth synth-units synth-top sta pnr

SYN_REPORT = $(PYTHON) scripts/syn_report.py

# $(1) top module, $(2) output folder, $(3) parameter overrides of the top
define SYN_RUN
	@$(SYN_NEED_FLOW)
	@rm -rf $(2) && mkdir -p $(2)/sta
	@echo "$@: synthesizing $(1)$(if $(3), with $(3))"
	@$(SYN_ORFS) WORK_HOME=$(abspath $(2)) FF_TOP=$(1) FF_PARAMS="$(3)" synth > $(2)/orfs.log 2>&1 \
	  || { tail -n 30 $(2)/orfs.log; echo "$@: synthesis of $(1) failed"; exit 1; }
	@icg_rtl=$$(grep -c '^  cell \\ff_clock_gate[$$ ]' $(2)/results/asap7/$(1)/base/1_1_yosys_canonicalize.rtlil); \
	  icg_gates=$$(grep -c '^ *ICGx1_ASAP7_75t_R ' $(2)/results/asap7/$(1)/base/1_2_yosys.v); \
	  echo "clock gates: $$icg_rtl in RTL, $$icg_gates ICGx1_ASAP7_75t_R in the netlist" \
	    > $(2)/sta/clock_gates.txt
	$(call SYN_TIME,$(1),$(2))
endef

# timing and report of a netlist already synthesized
define SYN_TIME
	@$(SYN_NEED_FLOW)
	@test -f $(2)/results/asap7/$(1)/base/1_2_yosys.v || { echo "$@: no netlist of $(1) in $(2)"; exit 1; }
	@rm -f $(2)/sta/paths.txt $(2)/report.txt
	@FF_TOP=$(1) FF_SDC=syn/constraint.sdc FF_REPORT_DIR=$(2)/sta \
	  FF_NETLIST=$(2)/results/asap7/$(1)/base/1_2_yosys.v FF_LIBS="$(call SYN_LIBS,WC)" \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(2)/sta/sta.log 2>&1 \
	  || { tail -n 20 $(2)/sta/sta.log; echo "$@: timing of $(1) failed"; exit 1; }
	@$(SYN_REPORT) --top $(1) --out $(2)/report.txt $(2)
endef

# The units of the top level one by one. ABC maps the kept units of a run in
# turn, so the whole block in one run spends hours in mapping, while separate
# unit runs can share the machine (make -j2 -k synth-units). The longest runs
# are listed first, so that two jobs end at about the same time.
SYN_LONG_UNITS := dmrs fft demod pss_search fine_sync ingress cand_mgr sss
SYN_UNITS := $(SYN_LONG_UNITS) $(filter-out cordic $(SYN_LONG_UNITS),$(PNR_UNITS))

# whole block from the unit runs
SYN_TOP_BUILD := $(SYN_BUILD)/ff_cell_search
SYN_TOP_NETLIST := $(SYN_TOP_BUILD)/results/asap7/ff_cell_search/base/1_2_yosys.v
SYN_UNIT_NETLISTS := $(foreach unit,$(SYN_UNITS),$(SYN_BUILD)/ff_$(unit)/results/asap7/ff_$(unit)/base/1_2_yosys.v)

synth: synth-top $(addprefix synth-,$(SYN_UNITS))
	$(SYN_STITCH)

synth-units: $(addprefix synth-,$(SYN_UNITS))

# The top level with every unit as a black box. The flow's own step after
# synthesis would load the netlist into OpenROAD, which refuses the black
# boxes, so only the netlist is made.
synth-top:
	@$(SYN_NEED_FLOW)
	@rm -rf $(SYN_TOP_BUILD) && mkdir -p $(SYN_TOP_BUILD)/sta
	@echo "$@: synthesizing ff_cell_search with its units as black boxes"
	@$(SYN_ORFS) WORK_HOME=$(abspath $(SYN_TOP_BUILD)) FF_TOP=ff_cell_search \
	  FF_BLACKBOX_UNITS="$(addprefix ff_,$(SYN_UNITS))" $(abspath $(SYN_TOP_NETLIST)) \
	  > $(SYN_TOP_BUILD)/orfs.log 2>&1 \
	  || { tail -n 30 $(SYN_TOP_BUILD)/orfs.log; echo "$@: synthesis of ff_cell_search failed"; exit 1; }
	@icg_rtl=$$(grep -c '^  cell \\ff_clock_gate[$$ ]' \
	    $(SYN_TOP_BUILD)/results/asap7/ff_cell_search/base/1_1_yosys_canonicalize.rtlil); \
	  icg_gates=$$(grep -c '^ *ICGx1_ASAP7_75t_R ' $(SYN_TOP_NETLIST)); \
	  echo "clock gates: $$icg_rtl in RTL, $$icg_gates ICGx1_ASAP7_75t_R in the netlist" \
	    > $(SYN_TOP_BUILD)/sta/clock_gates.txt

synth-%:
	$(call SYN_RUN,ff_$*,$(SYN_BUILD)/ff_$*)

# The top's netlist and those of the units are linked as one design. A module
# defined twice would silently replace the other in OpenSTA, so that is
# refused before the link.
define SYN_STITCH
	@$(SYN_NEED_FLOW)
	@for netlist in $(SYN_TOP_NETLIST) $(SYN_UNIT_NETLISTS); do \
	  test -f $$netlist || { echo "$@: no netlist $$netlist"; exit 1; }; \
	done
	@twice=$$(grep -h '^module ' $(SYN_TOP_NETLIST) $(SYN_UNIT_NETLISTS) \
	    | sed 's/^module \\\{0,1\}\([^ (]*\).*/\1/' | sort | uniq -d); \
	  [ -z "$$twice" ] || { echo "$@: modules defined in more than one netlist: $$twice"; exit 1; }
	@rm -f $(SYN_TOP_BUILD)/sta/paths.txt $(SYN_TOP_BUILD)/report.txt
	@echo "$@: timing ff_cell_search from the netlists of the top and $(words $(SYN_UNITS)) units"
	@FF_TOP=ff_cell_search FF_SDC=syn/constraint.sdc FF_REPORT_DIR=$(SYN_TOP_BUILD)/sta \
	  FF_NETLIST="$(SYN_TOP_NETLIST) $(SYN_UNIT_NETLISTS)" FF_LIBS="$(call SYN_LIBS,WC)" \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_TOP_BUILD)/sta/sta.log 2>&1 \
	  || { tail -n 20 $(SYN_TOP_BUILD)/sta/sta.log; echo "$@: timing of ff_cell_search failed"; exit 1; }
	@$(SYN_REPORT) --top ff_cell_search --out $(SYN_TOP_BUILD)/report.txt \
	  $(foreach unit,$(SYN_UNITS),--unit $(SYN_BUILD)/ff_$(unit)) $(SYN_TOP_BUILD)
endef

sta:
	$(SYN_STITCH)

sta-%:
	$(call SYN_TIME,ff_$*,$(SYN_BUILD)/ff_$*)

# A layout entry synthesized as its layout run would be, for its cell count
# and timing before layout
synth-pnr-%:
	$(call SYN_RUN,ff_$*,$(SYN_BUILD)/pnr-$*,$(PNR_PARAMS.$*))

# Layouts run one entry at a time on a copy of rtl/ and syn/, so that edits in
# the tree cannot reach a run that takes an hour.
pnr:
	@failed=; for entry in $(PNR_ENTRIES); do \
	  $(SYN_MAKE) pnr-$$entry || failed="$$failed $$entry"; \
	done; \
	[ -z "$$failed" ] || { echo "pnr: failed for$$failed"; exit 1; }

pnr-%:
	@$(SYN_NEED_FLOW)
	@rm -rf $(PNR_BUILD)/$* && mkdir -p $(PNR_BUILD)/$*/tree/syn $(PNR_BUILD)/$*/tree/rtl
	@cp syn/config.mk syn/constraint.sdc syn/*.tcl $(PNR_BUILD)/$*/tree/syn/
	@cp $(RTL_DIR)/*.sv $(RTL_DIR)/*.f $(PNR_BUILD)/$*/tree/rtl/
	@echo "$@: layout of ff_$*$(if $(PNR_PARAMS.$*), with $(PNR_PARAMS.$*)) in $(PNR_BUILD)/$*"
	@$(PNR_ORFS) synth > $(PNR_BUILD)/$*/orfs.log 2>&1 \
	  || { tail -n 30 $(PNR_BUILD)/$*/orfs.log; echo "$@: synthesis failed"; exit 1; }
	@cells=$$(awk '$$NF == "cells" {cells = $$1} END {print cells}' \
	    $(call PNR_BASE,reports)/synth_stat.txt); \
	  [ -n "$$cells" ] || { echo "$@: no cell count after synthesis"; exit 1; }; \
	  [ "$$cells" -le $(PNR_MAX_CELLS) ] \
	    || { echo "$@: ff_$* has $$cells cells, past the $(PNR_MAX_CELLS) a layout can take"; \
	      exit 1; }
	@$(PNR_ORFS) finish >> $(PNR_BUILD)/$*/orfs.log 2>&1 \
	  || { tail -n 30 $(PNR_BUILD)/$*/orfs.log; echo "$@: flow failed"; exit 1; }
	@$(PNR_ORFS) RUN_SCRIPT=$(abspath $(PNR_BUILD)/$*/tree/syn/pnr_check.tcl) \
	  RUN_LOG_NAME_STEM=signoff run > $(PNR_BUILD)/$*/signoff.log 2>&1; \
	  cat $(call PNR_BASE,reports)/signoff.txt 2>/dev/null \
	    || { tail -n 20 $(PNR_BUILD)/$*/signoff.log; echo "$@: sign-off report missing"; exit 1; }; \
	  grep -qx 'signoff: PASS' $(call PNR_BASE,reports)/signoff.txt
	@$(SYN_MAKE) GATE_NETLIST=$(call PNR_BASE,results)/1_2_yosys.v gate-$*

# The netlist starts from X in Icarus, and every control output must be known
# once reset has been released. An entry's testbench instantiates the entry's
# top module with the entry's parameters. A layout is tested on the netlist it
# synthesized, because the cell models have no delays, and the clock tree of
# the final netlist would let flops at different tree depths race.
gate-%:
	@$(SYN_NEED_FLOW)
	@test -f "$(GATE_NETLIST)" || { echo "$@: no netlist, set GATE_NETLIST or run synth-$* first"; exit 1; }
	@test -f dv/gate/tb_gate_$*.sv || { echo "$@: dv/gate/tb_gate_$*.sv is missing"; exit 1; }
	@mkdir -p $(GATE_BUILD)/$*
	@$(IVERILOG) -g2012 -gspecify -s tb_gate_$* -o $(GATE_BUILD)/$*/tb.vvp \
	  $(GATE_PKGS) $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST) dv/gate/tb_gate_$*.sv \
	  > $(GATE_BUILD)/$*/iverilog.log 2>&1 \
	  || { grep -v 'Timing checks are not supported' $(GATE_BUILD)/$*/iverilog.log | tail -n 20; \
	    echo "FAIL $@ (build)"; exit 1; }
	@RESULTS=$(abspath $(GATE_BUILD))/results.txt $(RUN_TEST) $@ $(GATE_BUILD)/$*/$@.log \
	  vvp -n $(GATE_BUILD)/$*/tb.vvp
