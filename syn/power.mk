POWER_BUILD := $(BUILD)/power
POWER_TB := $(POWER_BUILD)/tb
POWER_SCOPE := ff_tb_top/u_dut
POWER_NETLISTS = $(SYN_TOP_NETLIST) $(SYN_UNIT_NETLISTS)

# one burst period of 20 ms at 368.64 MHz
POWER_PERIOD_CYCLES := 7372800
POWER_PERIOD_ARGS := +max_cycles=24000000 +saif_window=period +saif_cycles=$(POWER_PERIOD_CYCLES)
POWER_BURST_ARGS = +max_cycles=24000000 +saif_window=span \
  $$(awk '{print "+saif_start=" $$1 " +saif_stop=" $$2 + 1}' $(POWER_BUILD)/burst/span.txt)

# Power is taken at the typical corner. The macros have one corner only. The
# flow is asked through a copy of its make command (see GATE_ORFS).
POWER_CELL_LIBS = $$($(GATE_ORFS) print-TC_NLDM_LIB_FILES | sed -n 's/^TC_NLDM_LIB_FILES: //p')
POWER_MACRO_LIBS = $$($(GATE_ORFS) print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: //p')

.PHONY: power power-sims

# The RTL testbench with SAIF tracing. A window module bound into the testbench
# opens the dump at the start of a scenario and ends the run at its end.
POWER_TB_SRCS := $(TB_SRCS) $(TB_BIND_SRCS) dv/power/ff_tb_power_window.sv
POWER_TRACE_FLAGS := --trace-saif --trace-underscore --no-trace-params \
  --trace-max-width 65536 --trace-max-array 65536

$(POWER_TB)/build.stamp: $(TB_DEPS) dv/power/ff_tb_power_window.sv
	@mkdir -p $(@D)
	@rm -f $(@D)/Vff_tb_top
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(TB_VERILATOR_FLAGS) $(POWER_TRACE_FLAGS) \
	  -f $(RTL_DIR)/ff_cell_search.f $(POWER_TB_SRCS) \
	  --top-module ff_tb_top -Mdir $(@D)/obj -o ../Vff_tb_top >$(@D)/build.log 2>&1 \
	  || { tail -n 20 $(@D)/build.log; echo "$@: the SAIF testbench did not build"; exit 1; }
	@touch $@

# $(1) scenario, $(2) case file, $(3) wave folder, $(4) test, $(5) plusargs
define POWER_RUN
	@echo "power: simulating $(1)"
	@$(POWER_TB)/Vff_tb_top +test=$(4) +case=$(3) $(VERILATOR_RUN_FLAGS) $(5) \
	  +saif=$(POWER_BUILD)/$(1)/rtl.saif > $(POWER_BUILD)/$(1)/sim.tmp 2>&1 \
	  || { tail -n 20 $(POWER_BUILD)/$(1)/sim.tmp; echo "power: simulation of $(1) failed"; exit 1; }
	@! grep -E '^(ERROR|TEST FAILED)|%Error' $(POWER_BUILD)/$(1)/sim.tmp \
	  || { echo "power: the testbench reported an error in $(1)"; exit 1; }
	@grep -q '^SAIF window ' $(POWER_BUILD)/$(1)/sim.tmp \
	  || { tail -n 20 $(POWER_BUILD)/$(1)/sim.tmp; echo "power: no SAIF window in $(1)"; exit 1; }
	@mv $(POWER_BUILD)/$(1)/sim.tmp $(POWER_BUILD)/$(1)/sim.log
endef

# $(1) scenario, $(2) case file
define POWER_WAVE
	@rm -rf $(POWER_BUILD)/$(1) && mkdir -p $(POWER_BUILD)/$(1)
	@$(TB_PY) -m ffwave $(TB_CASES)/$(2).json --out $(POWER_BUILD)/$(1)/wave > $(POWER_BUILD)/$(1)/model.log 2>&1 \
	  && $(TB_PY) -m ffmodel $(POWER_BUILD)/$(1)/wave/program.json --out $(POWER_BUILD)/$(1)/wave/expected \
	  >> $(POWER_BUILD)/$(1)/model.log 2>&1 \
	  || { tail -n 20 $(POWER_BUILD)/$(1)/model.log; echo "power: the case $(2) did not build"; exit 1; }
endef

# An initial search at 30 kHz that reports two cells. The window opens with the
# first datapath enable and ends with the test, which must pass.
$(POWER_BUILD)/search/sim.log: $(POWER_TB)/build.stamp
	$(call POWER_WAVE,search,search_two_cells_30k)
	$(call POWER_RUN,search,search_two_cells_30k,$(POWER_BUILD)/search/wave,top_search_timing,\
	  +max_cycles=4000000 +saif_window=job)
	@grep -q '^TEST PASSED' $(POWER_BUILD)/search/sim.log || { echo "power: the search test did not pass"; exit 1; }

# Tracking at 15 kHz with one SSB. The window is the first period that the
# power test measures, from its clear of ACTIVE_CYCLES.
$(POWER_BUILD)/period/sim.log: $(POWER_TB)/build.stamp
	$(call POWER_WAVE,period,power_15k)
	$(call POWER_RUN,period,power_15k,$(POWER_BUILD)/period/wave,top_power,$(POWER_PERIOD_ARGS))

# The same run again, with the window from the first to the last datapath
# enable of that period.
$(POWER_BUILD)/burst/sim.log: $(POWER_BUILD)/period/sim.log
	@rm -rf $(POWER_BUILD)/burst && mkdir -p $(POWER_BUILD)/burst
	@sed -n 's/^SAIF datapath active [0-9]* cycles, first \([0-9]*\) last \([0-9]*\), .*/\1 \2/p' $< \
	  > $(POWER_BUILD)/burst/span.txt
	@read first last < $(POWER_BUILD)/burst/span.txt && [ "$$last" -gt "$$first" ] \
	  || { echo "power: no datapath enable in the tracking period"; exit 1; }
	$(call POWER_RUN,burst,power_15k,$(POWER_BUILD)/period/wave,top_power,$(POWER_BURST_ARGS))

power-sims: $(POWER_BUILD)/search/sim.log $(POWER_BUILD)/period/sim.log $(POWER_BUILD)/burst/sim.log

# register, clock gate, macro and port activity carried over to the netlist
$(POWER_BUILD)/%/netlist.saif: $(POWER_BUILD)/%/sim.log
	@$(SYN_NEED_FLOW)
	@for netlist in $(POWER_NETLISTS); do \
	  test -f $$netlist -a -f $$(dirname $$netlist)/1_1_yosys_canonicalize.rtlil \
	    || { echo "$@: no netlist $$netlist or no elaborated design beside it, run make synth first"; exit 1; }; \
	done
	@echo "power: mapping the activity of $*"
	@cells="$(POWER_CELL_LIBS)"; macros="$(POWER_MACRO_LIBS)"; \
	  [ -n "$$cells" ] && [ -n "$$macros" ] || { echo "$@: no Liberty files from the flow"; exit 1; }; \
	  $(PYTHON) scripts/power_saif.py --top ff_cell_search --rtl-scope $(POWER_SCOPE) \
	    $(foreach netlist,$(POWER_NETLISTS),--netlist $(netlist) --rtlil $(dir $(netlist))1_1_yosys_canonicalize.rtlil) \
	    $$(for lib in $$cells; do echo --liberty $$lib; done) \
	    $$(for lib in $$macros; do echo --macro-liberty $$lib; done) \
	    --rtl-saif $(POWER_BUILD)/$*/rtl.saif --log $< --out $@.tmp --summary $(POWER_BUILD)/$*/summary.txt
	@mv $@.tmp $@

POWER_SCENARIOS := search period burst

# One OpenSTA session reads the netlists once and reports every scenario.
$(POWER_BUILD)/records.stamp: $(foreach scenario,$(POWER_SCENARIOS),$(POWER_BUILD)/$(scenario)/netlist.saif)
	@echo "power: OpenSTA on the linked netlists"
	@cells="$(POWER_CELL_LIBS)"; macros="$(POWER_MACRO_LIBS)"; \
	  FF_TOP=ff_cell_search FF_SDC=syn/constraint.sdc FF_NETLIST="$(POWER_NETLISTS)" \
	  FF_LIBS="$$cells $$macros" FF_SAIF_SCOPE=$(POWER_SCOPE) \
	  FF_SAIF="$(foreach scenario,$(POWER_SCENARIOS),$(POWER_BUILD)/$(scenario)/netlist.saif)" \
	  FF_POWER_RECORDS="$(foreach scenario,$(POWER_SCENARIOS),$(POWER_BUILD)/$(scenario)/records.txt)" \
	  $(STA) -no_init -no_splash -exit syn/power.tcl > $(POWER_BUILD)/sta.log 2>&1 \
	  || { tail -n 20 $(POWER_BUILD)/sta.log; echo "power: OpenSTA failed"; exit 1; }
	@touch $@

power: $(POWER_BUILD)/records.stamp
	@$(PYTHON) scripts/power_report.py --out $(POWER_BUILD)/report.txt \
	  --corner "typical, $$(for lib in $(POWER_CELL_LIBS) $(POWER_MACRO_LIBS); do basename $$lib; done | tr '\n' ' ')" \
	  --scenario search "initial search at 30 kHz (search_two_cells_30k), from the first datapath enable to the end of the test" \
	    $(POWER_BUILD)/search/summary.txt $(POWER_BUILD)/search/records.txt $(POWER_BUILD)/search/sim.log \
	  --scenario period "tracking at 15 kHz, one SSB (power_15k), one whole 20 ms period" \
	    $(POWER_BUILD)/period/summary.txt $(POWER_BUILD)/period/records.txt $(POWER_BUILD)/period/sim.log \
	  --scenario burst "the same period from its first to its last datapath enable" \
	    $(POWER_BUILD)/burst/summary.txt $(POWER_BUILD)/burst/records.txt $(POWER_BUILD)/burst/sim.log

# A check of the mapping and of OpenSTA's propagation on one unit. The SSS
# detector runs from the same random inputs as RTL and as its netlist with the
# Liberty models of the gate-level build, both from zero state, and the
# activity carried over from the RTL is set against the simulated activity of
# every net. The random inputs break the unit's input assertions, so the RTL is
# built without assertions.
POWER_CHECK := $(POWER_BUILD)/check
POWER_CHECK_NETLIST = $(SYN_BUILD)/ff_sss/results/asap7/ff_sss/base/1_2_yosys.v
POWER_CHECK_ARGS := +verilator+rand+reset+0 +cycles=40000
POWER_CHECK_FLAGS := --binary --timing --no-assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 $(POWER_TRACE_FLAGS) --top-module tb_power_sss

.PHONY: power-check

$(POWER_CHECK)/rtl/build.stamp: $(TB_DEPS) dv/power/tb_power_sss.sv
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(VERILATOR) $(POWER_CHECK_FLAGS) -f $(RTL_DIR)/ff_cell_search.f dv/power/tb_power_sss.sv \
	  -Mdir $(@D)/obj -o ../Vtb > $(@D)/build.log 2>&1 \
	  || { tail -n 20 $(@D)/build.log; echo "$@: the RTL check did not build"; exit 1; }
	@touch $@

$(POWER_CHECK)/gate/build.stamp: $(GATE_TB)/cells.v scripts/inline_cells.py dv/power/tb_power_sss.sv \
  $(wildcard $(POWER_CHECK_NETLIST))
	@test -f $(POWER_CHECK_NETLIST) || { echo "$@: no netlist $(POWER_CHECK_NETLIST), run make synth-sss"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(PYTHON) scripts/inline_cells.py --model $(GATE_TB)/cells.v --out-dir $(@D)/netlist $(POWER_CHECK_NETLIST) \
	  > $(@D)/inline.log 2>&1 || { tail -n 20 $(@D)/inline.log; exit 1; }
	@$(VERILATOR) $(POWER_CHECK_FLAGS) $(GATE_PKGS) $(GATE_MACROS) $(@D)/netlist/*.v dv/power/tb_power_sss.sv \
	  -Mdir $(@D)/obj -o ../Vtb > $(@D)/build.log 2>&1 \
	  || { tail -n 20 $(@D)/build.log; echo "$@: the netlist check did not build"; exit 1; }
	@touch $@

$(POWER_CHECK)/%/sim.log: $(POWER_CHECK)/%/build.stamp
	@echo "power-check: simulating the $*"
	@cd $(@D) && ./Vtb $(POWER_CHECK_ARGS) > sim.tmp 2>&1 \
	  || { tail -n 20 sim.tmp; echo "power-check: the $* simulation failed"; exit 1; }
	@grep -q '^SAIF window ' $(@D)/sim.tmp || { echo "power-check: no SAIF window in the $* run"; exit 1; }
	@mv $(@D)/sim.tmp $@

power-check: $(POWER_CHECK)/rtl/sim.log $(POWER_CHECK)/gate/sim.log
	@cells="$(POWER_CELL_LIBS)"; [ -n "$$cells" ] || { echo "$@: no Liberty files from the flow"; exit 1; }; \
	  $(PYTHON) scripts/power_saif.py --top ff_sss --rtl-scope tb_power_sss/u_dut \
	    --netlist $(POWER_CHECK_NETLIST) --rtlil $(dir $(POWER_CHECK_NETLIST))1_1_yosys_canonicalize.rtlil \
	    $$(for lib in $$cells; do echo --liberty $$lib; done) --rtl-saif $(POWER_CHECK)/rtl/sim.saif \
	    --log $(POWER_CHECK)/rtl/sim.log --out $(POWER_CHECK)/mapped.saif --summary $(POWER_CHECK)/mapped.txt \
	  && $(PYTHON) scripts/power_gate_saif.py --top ff_sss --netlist $(POWER_CHECK_NETLIST) \
	    $$(for lib in $$cells; do echo --liberty $$lib; done) --scope tb_power_sss/u_dut \
	    --gate-saif $(POWER_CHECK)/gate/sim.saif --log $(POWER_CHECK)/gate/sim.log \
	    --mapped-saif $(POWER_CHECK)/mapped.saif --out $(POWER_CHECK)/gate.saif --summary $(POWER_CHECK)/compare.txt
	@cells="$(POWER_CELL_LIBS)"; macros="$(POWER_MACRO_LIBS)"; \
	  FF_TOP=ff_sss FF_SDC=syn/constraint.sdc FF_NETLIST="$(POWER_CHECK_NETLIST)" FF_LIBS="$$cells $$macros" \
	  FF_SAIF_SCOPE=tb_power_sss/u_dut FF_SAIF="$(POWER_CHECK)/mapped.saif $(POWER_CHECK)/gate.saif" \
	  FF_POWER_RECORDS="$(POWER_CHECK)/mapped_records.txt $(POWER_CHECK)/gate_records.txt" \
	  $(STA) -no_init -no_splash -exit syn/power.tcl > $(POWER_CHECK)/sta.log 2>&1 \
	  || { tail -n 20 $(POWER_CHECK)/sta.log; echo "$@: OpenSTA failed"; exit 1; }
	@$(PYTHON) scripts/power_report.py --out $(POWER_CHECK)/report.txt --check $(POWER_CHECK)/compare.txt \
	  $(POWER_CHECK)/mapped_records.txt $(POWER_CHECK)/gate_records.txt
