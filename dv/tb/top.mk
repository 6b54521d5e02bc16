TB_DIR := dv/tb
TB_OUT := $(BUILD)/tb
WAVE_OUT := $(BUILD)/wave
TB_CASES := dv/tests/cases
TB_PY := env PYTHONPATH=$(abspath dv/py) $(PYTHON)
TB_SRCS := $(TB_DIR)/ff_tb_pkg.sv $(TB_DIR)/ff_tb_axis_source.sv $(TB_DIR)/ff_tb_apb_manager.sv \
  $(TB_DIR)/ff_tb_axi_mem.sv $(TB_DIR)/ff_tb_top.sv
# bind files carry assertions that only the Verilator builds take
TB_BIND_SRCS := $(wildcard $(TB_DIR)/ff_tb_bind_*.sv)
TB_DEPS := $(TB_SRCS) $(TB_BIND_SRCS) $(wildcard $(TB_DIR)/*.svh) \
  $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.f $(RTL_DIR)/macros/*.sv)
# hierarchical name of the block's sample counter, below ff_tb_top, for the timebase wrap tests
TB_TIMEBASE_PATH ?= ff_tb_top.u_dut.u_stream_in.timebase_q
TB_VERILATOR_FLAGS := --timescale 1ps/1ps -Wno-lint -Wno-style -I$(TB_DIR) \
  $(if $(TB_TIMEBASE_PATH),+define+FF_TB_TIMEBASE=$(TB_TIMEBASE_PATH))

# A failed build leaves no binary, so every test of that build fails through RUN_TEST.
$(TB_OUT)/default/build.stamp $(TB_OUT)/min/build.stamp: $(TB_OUT)/%/build.stamp: $(TB_DEPS)
	@mkdir -p $(@D)
	@rm -f $(@D)/Vff_tb_top
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(TB_VERILATOR_FLAGS) \
	  -f $(RTL_DIR)/ff_cell_search$(if $(filter min,$*),_min,).f $(TB_SRCS) $(TB_BIND_SRCS) \
	  --top-module ff_tb_top -Mdir $(@D)/obj -o ../Vff_tb_top >$(@D)/build.log 2>&1 \
	  || echo "top-level testbench ($*) did not build, see $(@D)/build.log"
	@touch $@

$(TB_OUT)/iverilog/build.stamp: $(TB_DEPS)
	@mkdir -p $(@D)
	@rm -f $(@D)/ff_tb_top.vvp
	@$(IVERILOG) -g2012 -gsupported-assertions -I$(TB_DIR) -f $(RTL_DIR)/ff_cell_search.f $(TB_SRCS) -s ff_tb_top \
	  -o $(@D)/ff_tb_top.vvp >$(@D)/build.log 2>&1 \
	  || echo "top-level testbench (Icarus) did not build, see $(@D)/build.log"
	@touch $@

# test name, build, case file, +test value, reference model wanted, further plusargs, model options
define TB_RULE
.PHONY: $(1)
$(1): $(TB_OUT)/$(2)/build.stamp
	@rm -rf $(WAVE_OUT)/$(1)
	@$$(RUN_TEST) $(1) $(TB_OUT)/$(1).log sh -c '\
	  $(TB_PY) -m ffwave $(TB_CASES)/$(3).json --out $(WAVE_OUT)/$(1) && \
	  $(if $(5),$(TB_PY) -m ffmodel $(WAVE_OUT)/$(1)/program.json --out $(WAVE_OUT)/$(1)/expected $(7) &&) \
	  $(TB_OUT)/$(2)/Vff_tb_top +test=$(4) +case=$(WAVE_OUT)/$(1) $(VERILATOR_RUN_FLAGS) $(6)'
endef

define TB_TEST
TOP_TESTS += $(1)
$(call TB_RULE,$(1),$(2),$(3),$(4),$(5),$(6),$(7))
endef

# tests over whole burst periods, which run for millions of cycles
define TB_LONG_TEST
TOP_LONG_TESTS += $(1)
$(call TB_RULE,$(1),$(2),$(3),$(4),$(5),$(6),$(7))
endef

TOP_TESTS += top_ffwave_selfcheck
.PHONY: top_ffwave_selfcheck
top_ffwave_selfcheck:
	@$(RUN_TEST) $@ $(TB_OUT)/$@.log $(TB_PY) -m ffwave.selfcheck --out $(WAVE_OUT)/selfcheck

$(eval $(call TB_TEST,top_regs,default,regs,top_regs,))
$(eval $(call TB_TEST,top_track_15k,default,track_15k,top_program,model))
$(eval $(call TB_TEST,top_track_30k,default,track_30k,top_program,model))
$(eval $(call TB_TEST,top_track_120k,default,track_120k,top_program,model))
$(eval $(call TB_TEST,top_track_240k,default,track_240k,top_program,model))
$(eval $(call TB_TEST,top_track_240k_eight,default,track_240k_eight,top_program,model))
$(eval $(call TB_TEST,top_latency_15k,default,latency_15k,top_latency,model))
$(eval $(call TB_TEST,top_latency_30k,default,latency_30k,top_latency,model))
$(eval $(call TB_TEST,top_latency_120k,default,latency_120k,top_latency,model))
$(eval $(call TB_TEST,top_latency_240k,default,latency_240k,top_latency,model))
$(eval $(call TB_TEST,top_reset_mid_job,default,reset_mid_job,top_reset_mid_job,model))
$(eval $(call TB_TEST,top_abort_in_flight,default,abort,top_abort_in_flight,model))
$(eval $(call TB_TEST,top_enable_clear,default,enable_clear,top_enable_clear,model))
$(eval $(call TB_TEST,top_job_ring_wrap,default,job_ring_wrap,top_program,model))
$(eval $(call TB_TEST,top_job_ring_empty,default,job_ring_empty,top_job_ring_empty,model))
$(eval $(call TB_TEST,top_result_ring_full,default,result_ring_full,top_result_ring_full,model))
$(eval $(call TB_TEST,top_axi_stress,default,axi_stress,top_axi_stress,model))
$(eval $(call TB_TEST,top_err_descriptor,default,err_descriptor,top_err_descriptor,model))
$(eval $(call TB_TEST,top_err_record,default,err_result,top_err_record,model))
$(eval $(call TB_TEST,top_err_soft,default,err_result,top_err_soft,model))
$(eval $(call TB_TEST,top_err_completion,default,err_completion,top_err_completion,))
$(eval $(call TB_TEST,top_beat_drop,default,beat_drop,top_beat_drop,))
$(eval $(call TB_TEST,top_regs_min,min,regs_min,top_regs,))
$(eval $(call TB_TEST,top_unsupported_min,min,unsupported_min,top_program,model))
$(eval $(call TB_TEST,top_reset_min,min,reset_min,top_reset_resume,model))

# search jobs, timebase wrap and gating
$(eval $(call TB_TEST,top_search_neighbour,default,search_neighbour_240k,top_program,model,+max_cycles=400000))
$(eval $(call TB_TEST,top_search_dominance,default,search_dominance_240k,top_program,model))
$(eval $(call TB_TEST,top_search_duplicate,default,search_duplicate_240k,top_program,model,+max_cycles=200000))
# a weak cell 1,500 SSB-rate samples after a cell 30 dB stronger, four jobs with new cells each
$(eval $(call TB_TEST,top_search_weak_after_strong_240k,default,search_weak_after_strong_240k,top_program,model,+max_cycles=900000))
$(eval $(call TB_TEST,top_search_weak_after_strong_min_30k,min,search_weak_after_strong_min_30k,top_program,model,+max_cycles=2500000))
# the weak cell alone in four jobs and beside a cell 30 dB stronger in four, with the strong PSS 24, 38, 54 and 62
# input samples into an ingress block
$(eval $(call TB_TEST,top_search_weak_beside_strong_240k,default,search_weak_beside_strong_240k,top_program,model,+max_cycles=1200000))
# the pair of the test above 40 and 46 dB above the noise, with the strong PSS 22 to 66 input samples into its
# block, and the weak cell alone once at each level
$(eval $(call TB_TEST,top_search_clipped_strong_240k,default,search_clipped_strong_240k,top_program,model,+max_cycles=1300000))
# a strong clipped cell whose first surviving peak lies at a wrong frequency hypothesis 8 samples before its own
$(eval $(call TB_TEST,top_search_clipped_wrong_hyp_240k,default,search_clipped_wrong_hyp_240k,top_program,model,+max_cycles=80000))
# a cell and its echo 3 dB weaker under slow memory writes, then the cell alone, which must average two SSBs
$(eval $(call TB_TEST,top_search_duplicate_meas_240k,default,search_duplicate_meas_240k,top_program,model,+max_cycles=300000))
$(eval $(call TB_TEST,top_search_stale,default,search_stale_120k,top_stale_window,model))
$(eval $(call TB_TEST,top_malformed_window,default,malformed_window_240k,top_malformed_window,model))
# one reserved bit per descriptor, every reserved bit of the words that carry a field and one of each reserved word
$(eval $(call TB_TEST,top_malformed_reserved,default,malformed_reserved_240k,top_malformed_reserved,model))
$(eval $(call TB_TEST,top_search_abort,default,search_abort_240k,top_abort_in_flight,model,+max_cycles=1000000,--abort at))
$(eval $(call TB_TEST,top_search_enable_clear,default,search_enable_240k,top_enable_clear,model,+max_cycles=1000000,--enable-clear at))
$(eval $(call TB_TEST,top_wrap_track,default,wrap_track_240k,top_program,model))
$(eval $(call TB_TEST,top_wrap_search,default,wrap_search_30k,top_program,model))
$(eval $(call TB_TEST,top_gating_240k,default,gating_240k,top_power,model,+max_cycles=4000000))

# aborts in tracking jobs and bus errors, each against the model run with the same action
$(eval $(call TB_TEST,top_track_abort_early,default,track_abort_early_240k,top_track_abort,model,+abort_point=early,--abort at))
$(eval $(call TB_TEST,top_track_abort_in_flight,default,track_abort_240k,top_track_abort,model,+abort_point=in_flight,--abort at))
$(eval $(call TB_TEST,top_track_abort_sss,default,track_abort_sss_240k,top_track_abort,model,+abort_point=window,--abort at))
$(eval $(call TB_TEST,top_track_abort_dmrs,default,track_abort_dmrs_240k,top_track_abort,model,+abort_point=window,--abort at))
$(eval $(call TB_TEST,top_track_abort_window,default,track_abort_window_240k,top_track_abort,model,+abort_point=window,--abort at))
$(eval $(call TB_TEST,top_track_abort_decision,default,track_abort_decision_240k,top_track_abort_decision,model,+abort_offset=12))
$(eval $(call TB_TEST,top_track_err_record,default,err_result,top_bus_error,model,+bus_error=record +bus_index=1,--bus-error record:1))
$(eval $(call TB_TEST,top_search_err_record,default,search_err_240k,top_bus_error,model,+bus_error=record +bus_index=0,--bus-error record:0))
$(eval $(call TB_TEST,top_search_err_soft,default,search_err_240k,top_bus_error,model,+bus_error=soft +bus_index=0,--bus-error soft:0))
$(eval $(call TB_TEST,top_search_err_younger,default,search_err_younger_240k,top_bus_error,model,+bus_error=record +bus_index=1 +younger +write_latency=1000,--bus-error record:1))
$(eval $(call TB_TEST,top_search_err_descriptor,default,search_err_240k,top_bus_error,model,+bus_error=descriptor +bus_index=0,--bus-error descriptor:0))
# the model also runs without the error, for the two jobs that run again after the hard reset
TOP_TESTS += top_search_err_completion
.PHONY: top_search_err_completion
top_search_err_completion: $(TB_OUT)/default/build.stamp
	@rm -rf $(WAVE_OUT)/$@
	@$(RUN_TEST) $@ $(TB_OUT)/$@.log sh -c '\
	  $(TB_PY) -m ffwave $(TB_CASES)/search_err_240k.json --out $(WAVE_OUT)/$@ && \
	  $(TB_PY) -m ffmodel $(WAVE_OUT)/$@/program.json --out $(WAVE_OUT)/$@/expected --bus-error record:1 && \
	  $(TB_PY) -m ffmodel $(WAVE_OUT)/$@/program.json --out $(WAVE_OUT)/$@/plain && \
	  $(TB_OUT)/default/Vff_tb_top +test=top_fatal +case=$(WAVE_OUT)/$@ $(VERILATOR_RUN_FLAGS) \
	  +max_cycles=2000000 +bus_index=1 +expect_fatal +plain=$(WAVE_OUT)/$@/plain'

# the stopped engine, CELLS_WANTED and resets
TOP_TESTS += top_track_err_completion
.PHONY: top_track_err_completion
top_track_err_completion: $(TB_OUT)/default/build.stamp
	@rm -rf $(WAVE_OUT)/$@
	@$(RUN_TEST) $@ $(TB_OUT)/$@.log sh -c '\
	  $(TB_PY) -m ffwave $(TB_CASES)/track_err_completion_240k.json --out $(WAVE_OUT)/$@ && \
	  $(TB_PY) -m ffmodel $(WAVE_OUT)/$@/program.json --out $(WAVE_OUT)/$@/expected --bus-error record:2 && \
	  $(TB_PY) -m ffmodel $(WAVE_OUT)/$@/program.json --out $(WAVE_OUT)/$@/plain && \
	  $(TB_OUT)/default/Vff_tb_top +test=top_fatal +case=$(WAVE_OUT)/$@ $(VERILATOR_RUN_FLAGS) \
	  +bus_index=2 +expect_fatal +plain=$(WAVE_OUT)/$@/plain'
$(eval $(call TB_TEST,top_malformed_cells_wanted,default,malformed_cells_wanted_240k,top_malformed_window,model,+max_cycles=400000))
$(eval $(call TB_TEST,top_reset_alone,default,regs,top_reset_alone,))
$(eval $(call TB_TEST,top_reset_alone_min,min,regs_min,top_reset_alone,))

# capture ring and measurement table across timebase jumps made between jobs
$(eval $(call TB_TEST,top_ring_stop,default,ring_stop_240k,top_program,model))
$(eval $(call TB_TEST,top_meas_key_age,default,meas_key_age_240k,top_program,model))

# 40 back-to-back beats in the first job's window at the sustained input rate, one beat every 6 or 3 cycles,
# with a cycle limit on that job's completion after the burst
$(eval $(call TB_TEST,top_overload_track_d1,default,overload_track_240k_d1,top_overload,model,+max_cycles=300000 +complete_within=40000))
$(eval $(call TB_TEST,top_overload_track_d2,default,overload_track_240k_d2,top_overload,model,+max_cycles=300000 +complete_within=40000))
$(eval $(call TB_TEST,top_overload_neighbour_min_d4,min,overload_neighbour_min_30k_d4,top_overload,model,+max_cycles=1200000 +complete_within=200000))
$(eval $(call TB_TEST,top_overload_neighbour_min_d5,min,overload_neighbour_min_30k_d5,top_overload,model,+max_cycles=1200000 +complete_within=200000))

# ABORT while fine sync or the demodulator reads the window, one tracking job per abort point
TB_ABORT_SWEEP := $(foreach point,0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15,--abort abort_$(point))
$(eval $(call TB_TEST,top_track_abort_sweep,default,track_abort_sweep_240k,top_abort_sweep,model,+max_cycles=1500000,$(TB_ABORT_SWEEP)))

# search jobs whose dwell covers whole 5 ms periods
$(eval $(call TB_LONG_TEST,top_search_15k,default,search_15k,top_latency,model,+max_cycles=8000000))
$(eval $(call TB_LONG_TEST,top_search_30k,default,search_30k,top_latency,model,+max_cycles=8000000))
$(eval $(call TB_LONG_TEST,top_search_120k,default,search_120k,top_latency,model,+max_cycles=8000000))
$(eval $(call TB_LONG_TEST,top_search_240k,default,search_240k,top_latency,model,+max_cycles=8000000))
$(eval $(call TB_LONG_TEST,top_search_min_30k,min,search_min_30k,top_program,model,+max_cycles=8000000))
$(eval $(call TB_LONG_TEST,top_search_two_cells,default,search_two_cells_30k,top_search_timing,model,+max_cycles=4000000))
$(eval $(call TB_LONG_TEST,top_search_hold,default,search_hold_120k,top_result_hold,model,+max_cycles=6000000))
# the model also runs the stream with the job one period later, for the outcome of a first dispatch in period 1
TOP_LONG_TESTS += top_search_hold_restart
.PHONY: top_search_hold_restart
top_search_hold_restart: $(TB_OUT)/default/build.stamp
	@rm -rf $(WAVE_OUT)/$@
	@$(RUN_TEST) $@ $(TB_OUT)/$@.log sh -c '\
	  $(TB_PY) -m ffwave $(TB_CASES)/search_hold_restart_120k.json --out $(WAVE_OUT)/$@ && \
	  $(TB_PY) -m ffmodel $(WAVE_OUT)/$@/program.json --out $(WAVE_OUT)/$@/expected && \
	  $(TB_PY) -m ffwave $(TB_CASES)/search_hold_restart_late_120k.json --out $(WAVE_OUT)/$@/late && \
	  cmp $(WAVE_OUT)/$@/beats.hex $(WAVE_OUT)/$@/late/beats.hex && \
	  $(TB_PY) -m ffmodel $(WAVE_OUT)/$@/late/program.json --out $(WAVE_OUT)/$@/late/expected && \
	  $(TB_OUT)/default/Vff_tb_top +test=top_result_hold +case=$(WAVE_OUT)/$@ $(VERILATOR_RUN_FLAGS) \
	  +max_cycles=6000000 +late=$(WAVE_OUT)/$@/late/expected'
$(eval $(call TB_LONG_TEST,top_search_noise,default,search_noise_15k,top_program,model,+max_cycles=4000000))
# the geometry of top_search_weak_beside_strong_240k at 30 kHz with one antenna, on two segments of the stream
$(eval $(call TB_LONG_TEST,top_search_weak_beside_strong_min_30k,min,search_weak_beside_strong_min_30k,top_program,model,+max_cycles=3500000))
# top_search_clipped_strong_240k at 30 kHz with one antenna and four places of the strong PSS at each level
$(eval $(call TB_LONG_TEST,top_search_clipped_strong_min_30k,min,search_clipped_strong_min_30k,top_program,model,+max_cycles=4000000))

# review case 3 at the reset values: two cells of one N_ID2 3 dB apart on the three-path channel, their first
# paths 20 and 6 SSB-rate samples apart, each record held to the timing tolerance of its own first path
$(eval $(call TB_LONG_TEST,top_search_same_nid2_far,default,search_same_nid2_far_30k,top_search_timing,model,+max_cycles=4000000))
$(eval $(call TB_LONG_TEST,top_search_same_nid2_near,default,search_same_nid2_near_30k,top_search_timing,model,+max_cycles=4000000))
# two raster points 12 subcarriers apart, each with a cell, where the first cell's SSB fills list 2 at point 1.
# The model's timing bounds create different numbers of candidates here, so the records are checked by rule.
$(eval $(call TB_LONG_TEST,top_search_raster_behind_240k,default,search_raster_behind_240k,top_search_rule,,+max_cycles=6000000))

# the weaker cell's SSS wins the first candidate of the shared entry on this channel draw, one period
$(eval $(call TB_TEST,top_search_same_nid2_weak_first,default,search_same_nid2_weak_first_30k,top_search_timing,model,+max_cycles=1500000))
# the shared entry takes its coarse timing at the weaker cell's first path, 21 samples after the stronger one's
$(eval $(call TB_TEST,top_search_same_nid2_half_range,default,search_same_nid2_half_range_30k,top_search_timing,model,+max_cycles=1500000))
# the weaker cell 4 dB down and 16 samples ahead holds fine sync inside its range, and its second metric stays
# below THR_SSS
$(eval $(call TB_TEST,top_search_same_nid2_early_weak,default,search_same_nid2_early_weak_30k,top_search_timing,model,+max_cycles=1500000))

# search latency with four candidates queued
$(eval $(call TB_LONG_TEST,top_search_queue_15k,default,search_queue_15k,top_search_queue,model,+max_cycles=3000000))
$(eval $(call TB_LONG_TEST,top_search_queue_30k,default,search_queue_30k,top_search_queue,model,+max_cycles=3000000))
$(eval $(call TB_LONG_TEST,top_search_queue_120k,default,search_queue_120k,top_search_queue,model,+max_cycles=3000000))
$(eval $(call TB_LONG_TEST,top_search_queue_240k,default,search_queue_240k,top_search_queue,model,+max_cycles=3000000))

$(eval $(call TB_LONG_TEST,top_drift_240k,default,drift_240k,top_program,model,+max_cycles=8000000))
$(eval $(call TB_LONG_TEST,top_power,default,power_15k,top_power,model,+max_cycles=24000000))
$(eval $(call TB_LONG_TEST,top_power_240k,default,power_240k,top_power,model,+max_cycles=24000000))

TOP_TESTS += top_regs_iverilog
.PHONY: top_regs_iverilog
top_regs_iverilog: $(TB_OUT)/iverilog/build.stamp
	@rm -rf $(WAVE_OUT)/$@
	@$(RUN_TEST) $@ $(TB_OUT)/$@.log sh -c '\
	  $(TB_PY) -m ffwave $(TB_CASES)/regs.json --out $(WAVE_OUT)/$@ && \
	  vvp -n $(TB_OUT)/iverilog/ff_tb_top.vvp +test=top_regs +case=$(WAVE_OUT)/$@'

TOP_TESTS += top_search_iverilog
.PHONY: top_search_iverilog
top_search_iverilog: $(TB_OUT)/iverilog/build.stamp
	@rm -rf $(WAVE_OUT)/$@
	@$(RUN_TEST) $@ $(TB_OUT)/$@.log sh -c '\
	  $(TB_PY) -m ffwave $(TB_CASES)/search_short_240k.json --out $(WAVE_OUT)/$@ && \
	  $(TB_PY) -m ffmodel $(WAVE_OUT)/$@/program.json --out $(WAVE_OUT)/$@/expected && \
	  vvp -n $(TB_OUT)/iverilog/ff_tb_top.vvp +test=top_program +case=$(WAVE_OUT)/$@ +max_cycles=60000'

# latency against the target, with a summary of the four numerologies
LATENCY_TESTS := top_latency_15k top_latency_30k top_latency_120k top_latency_240k
.PHONY: latency
latency: results-reset $(LATENCY_TESTS)
	@for test in $(LATENCY_TESTS); do \
	  printf '%s: ' $$test; grep -h '^LATENCY max' $(TB_OUT)/$$test.log || echo 'not measured'; \
	done
	@! grep -q '^FAIL' $(RESULTS)

# the long tests, with the power figures and the latency of the search records
.PHONY: top-long
top-long: results-reset $(TOP_LONG_TESTS)
	@for test in top_search_15k top_search_30k top_search_120k top_search_240k \
	  top_search_queue_15k top_search_queue_30k top_search_queue_120k top_search_queue_240k; do \
	  printf '%s: ' $$test; grep -h '^LATENCY max' $(TB_OUT)/$$test.log || echo 'not measured'; \
	done
	@for test in top_power top_power_240k; do \
	  printf '%s: ' $$test; grep -h '^POWER' $(TB_OUT)/$$test.log || echo 'not measured'; \
	done
	@! grep -q '^FAIL' $(RESULTS)
