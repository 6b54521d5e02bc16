+define+FF_BUILD_MIN
rtl/ff_pkg.sv
rtl/ff_cordic_pkg.sv
rtl/ff_demod_tables_pkg.sv
rtl/ff_dma_pkg.sv
rtl/ff_dmrs_gold_pkg.sv
rtl/ff_dmrs_pkg.sv
rtl/ff_fft_pkg.sv
rtl/ff_fft_twiddle_pkg.sv
rtl/ff_fine_sync_tables_pkg.sv
rtl/ff_phasor_pkg.sv
rtl/ff_ingress_hb_pkg.sv
rtl/ff_ingress_nco_pkg.sv
rtl/ff_ingress_pkg.sv
rtl/ff_meas_log_pkg.sv
rtl/ff_cand_pkg.sv
rtl/ff_pss_pkg.sv
rtl/ff_pss_spectra_pkg.sv
rtl/ff_ram_pkg.sv
rtl/ff_regs_pkg.sv
rtl/ff_ring_pkg.sv
rtl/ff_seq_pkg.sv
rtl/ff_sss_recip_pkg.sv
rtl/ff_sss_seq_pkg.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/ff_fakeram_model.sv
rtl/macros/ff_fakeregfile_model.sv
rtl/ff_cand_floor.sv
rtl/ff_cand_lag.sv
rtl/ff_cand_list.sv
rtl/ff_cand_mask.sv
rtl/ff_cand_mgr.sv
rtl/ff_axi_mgr.sv
rtl/ff_clock_gate.sv
rtl/ff_cordic.sv
rtl/ff_csr.sv
rtl/ff_demod.sv
rtl/ff_demod_extract.sv
rtl/ff_demod_metric.sv
rtl/ff_demod_read.sv
rtl/ff_demod_align.sv
rtl/ff_demod_feed.sv
rtl/ff_dma.sv
rtl/ff_dma_build.sv
rtl/ff_dma_fetch.sv
rtl/ff_dma_results.sv
rtl/ff_dma_soft.sv
rtl/ff_dmrs.sv
rtl/ff_dmrs_chan.sv
rtl/ff_dmrs_own.sv
rtl/ff_dmrs_eq.sv
rtl/ff_dmrs_gold.sv
rtl/ff_dmrs_jump.sv
rtl/ff_dmrs_pack.sv
rtl/ff_dmrs_pilot.sv
rtl/ff_dmrs_read.sv
rtl/ff_dmrs_smooth.sv
rtl/ff_dmrs_sss.sv
rtl/ff_dmrs_sequences.sv
rtl/ff_dmrs_detect.sv
rtl/ff_dmrs_drift.sv
rtl/ff_dmrs_ctrl.sv
rtl/ff_exponent_align.sv
rtl/ff_exponent_probe.sv
rtl/ff_fft.sv
rtl/ff_fft_butterfly.sv
rtl/ff_fft_commutator.sv
rtl/ff_fft_in.sv
rtl/ff_fft_out.sv
rtl/ff_fft_reorder.sv
rtl/ff_fft_stage.sv
rtl/ff_fft_twiddle.sv
rtl/ff_fifo.sv
rtl/ff_fine_sync.sv
rtl/ff_fine_sync_corr.sv
rtl/ff_fine_sync_cp.sv
rtl/ff_fine_sync_divider.sv
rtl/ff_fine_sync_power.sv
rtl/ff_fine_sync_rotator.sv
rtl/ff_fine_sync_read.sv
rtl/ff_fine_sync_freq.sv
rtl/ff_halfband.sv
rtl/ff_ingress.sv
rtl/ff_ingress_bfp.sv
rtl/ff_ingress_nco.sv
rtl/ff_ingress_scale.sv
rtl/ff_meas.sv
rtl/ff_meas_log.sv
rtl/ff_pss_collect.sv
rtl/ff_pss_issue.sv
rtl/ff_pss_lag.sv
rtl/ff_pss_result.sv
rtl/ff_pss_search.sv
rtl/ff_pss_window_loss.sv
rtl/ff_ram_1p.sv
rtl/ff_ram_1r1w.sv
rtl/ff_ram_readout.sv
rtl/ff_rebuf.sv
rtl/ff_reset_sync.sv
rtl/ff_ring.sv
rtl/ff_ring_read.sv
rtl/ff_ring_windows.sv
rtl/ff_seq.sv
rtl/ff_seq_dispatch.sv
rtl/ff_seq_dup.sv
rtl/ff_seq_gate.sv
rtl/ff_seq_grid.sv
rtl/ff_seq_job.sv
rtl/ff_seq_reach.sv
rtl/ff_seq_search.sv
rtl/ff_seq_slots.sv
rtl/ff_seq_track.sv
rtl/ff_skid.sv
rtl/ff_sss.sv
rtl/ff_sss_corr.sv
rtl/ff_sss_cancel.sv
rtl/ff_sss_resid.sv
rtl/ff_sss_prod.sv
rtl/ff_sss_ratio.sv
rtl/ff_sss_seq.sv
rtl/ff_sss_lanes.sv
rtl/ff_sss_span.sv
rtl/ff_sss_time.sv
rtl/ff_stream_in.sv
rtl/ff_cell_search.sv
