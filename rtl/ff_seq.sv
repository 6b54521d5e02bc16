module ff_seq #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild
) (
    input  logic                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  ff_pkg::ff_csr_ctrl_t          ctrl_i,
    output logic                   [ 5:0] ssb_index_o,
    input  logic                   [19:0] ssb_offset_i,
    output logic                          job_ci_advance_o,
    output logic                          active_o,
    output logic                          prefetched_o,
    output logic                          fatal_o,
    output logic                          idle_o,
    output logic                          job_ring_empty_o,
    output logic                   [15:0] active_job_id_o,
    output logic                          ev_job_empty_o,
    output logic                          ev_overrun_o,
    output logic                   [ 3:0] overrun_count_o,
    output logic                          ev_bus_error_o,
    output logic                          ev_fatal_o,
    output logic                          ev_job_rejected_o,
    output ff_pkg::ff_gate_mask_t         gate_status_o,
    output logic                          datapath_active_o,
    input  ff_pkg::ff_time_t              timebase_i,
    output logic                          fetch_valid_o,
    input  logic                          fetch_ready_i,
    output ff_pkg::ff_ring_index_t        fetch_index_o,
    input  logic                          desc_valid_i,
    output logic                          desc_ready_o,
    input  ff_pkg::ff_descriptor_t        desc_i,
    input  logic                          desc_error_i,
    input  logic                          desc_word0_ok_i,
    output logic                          cmpl_valid_o,
    input  logic                          cmpl_ready_i,
    output ff_pkg::ff_record_t            cmpl_record_o,
    input  logic                          cmpl_done_i,
    input  logic                          cmpl_fatal_i,
    input  logic                          rec_bus_error_i,
    output ff_pkg::ff_job_par_t           job_o,
    output logic                          win_open_valid_o,
    output ff_pkg::ff_win_open_t          win_open_o,
    input  logic                          win_open_ok_i,
    input  logic                          win_open_stale_i,
    output logic                          win_close_valid_o,
    output ff_pkg::ff_slot_t              win_close_slot_o,
    input  ff_pkg::ff_slot_mask_t         win_complete_i,
    input  ff_pkg::ff_slot_mask_t         win_drop_i,
    input  ff_pkg::ff_sidx_t              ring_write_index_i,
    output logic                          cand_valid_o,
    input  logic                          cand_ready_i,
    output ff_pkg::ff_cand_t              cand_o,
    input  logic                          sync_snoop_valid_i,
    input  ff_pkg::ff_sync_res_t          sync_snoop_i,
    input  ff_pkg::ff_end_t               end_fine_i,
    input  ff_pkg::ff_end_t               end_sss_i,
    input  ff_pkg::ff_end_t               end_dmrs_i,
    input  ff_pkg::ff_end_t               end_dma_i,
    output ff_pkg::ff_slot_mask_t         kill_o,
    output logic                          ingress_run_o,
    input  ff_pkg::ff_gate_mask_t         idle_i,
    input  ff_pkg::ff_gate_mask_t         wake_i,
    input  logic                          fft_active_i,
    output ff_pkg::ff_gate_mask_t         gate_en_o
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  logic start;
  logic track_start;
  ff_seq_desc_t start_desc;
  logic terminate;
  logic decide;
  logic slots_idle;
  logic track_done;
  ff_seq_counts_t counts;
  ff_count_t skipped;
  logic create_valid;
  logic create_ready;
  ff_cand_t create_cand;
  ff_slot_mask_t created;
  ff_slot_mask_t stale;
  ff_slot_mask_t ended;
  ff_slot_mask_t reported;
  ff_slot_mask_t capturing;

  ff_seq_job #(
      .Cfg(Cfg)
  ) u_job (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (ctrl_i.enable),
      .abort_i          (ctrl_i.abort),
      .job_pi_i         (ctrl_i.job_pi),
      .job_ci_i         (ctrl_i.job_ci),
      .job_size_i       (ctrl_i.job_size),
      .timebase_i       (timebase_i),
      .fetch_valid_o    (fetch_valid_o),
      .fetch_ready_i    (fetch_ready_i),
      .fetch_index_o    (fetch_index_o),
      .desc_valid_i     (desc_valid_i),
      .desc_ready_o     (desc_ready_o),
      .desc_i           (desc_i),
      .desc_error_i     (desc_error_i),
      .desc_word0_ok_i  (desc_word0_ok_i),
      .cmpl_valid_o     (cmpl_valid_o),
      .cmpl_ready_i     (cmpl_ready_i),
      .cmpl_record_o    (cmpl_record_o),
      .cmpl_done_i      (cmpl_done_i),
      .cmpl_fatal_i     (cmpl_fatal_i),
      .rec_bus_error_i  (rec_bus_error_i),
      .job_o            (job_o),
      .start_o          (start),
      .track_start_o    (track_start),
      .start_desc_o     (start_desc),
      .terminate_o      (terminate),
      .decide_o         (decide),
      .slots_idle_i     (slots_idle),
      .track_done_i     (track_done),
      .counts_i         (counts),
      .skipped_i        (skipped),
      .job_ci_advance_o (job_ci_advance_o),
      .active_o         (active_o),
      .prefetched_o     (prefetched_o),
      .fatal_o          (fatal_o),
      .idle_o           (idle_o),
      .job_ring_empty_o (job_ring_empty_o),
      .active_job_id_o  (active_job_id_o),
      .ev_job_empty_o   (ev_job_empty_o),
      .ev_bus_error_o   (ev_bus_error_o),
      .ev_fatal_o       (ev_fatal_o),
      .ev_job_rejected_o(ev_job_rejected_o)
  );

  if (cfg_track(Cfg)) begin : g_track
    ff_seq_track u_track (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .start_i           (start),
        .track_start_i     (track_start),
        .desc_i            (start_desc),
        .half_range_i      (ctrl_i.thresholds.fine_half_range),
        .terminate_i       (terminate),
        .timebase_i        (timebase_i),
        .ssb_index_o       (ssb_index_o),
        .ssb_offset_i      (ssb_offset_i),
        .create_valid_o    (create_valid),
        .create_ready_i    (create_ready),
        .create_cand_o     (create_cand),
        .created_i         (created),
        .stale_i           (stale),
        .ended_i           (ended),
        .reported_i        (reported),
        .sync_snoop_valid_i(sync_snoop_valid_i),
        .sync_snoop_i      (sync_snoop_i),
        .done_o            (track_done),
        .skipped_o         (skipped)
    );
  end else begin : g_no_track
    // tracking jobs are rejected at decode, so nothing opens a window
    assign ssb_index_o  = '0;
    assign create_valid = 1'b0;
    assign create_cand  = '0;
    assign track_done   = 1'b1;
    assign skipped      = '0;

    logic unused_track;
    assign unused_track = ^{ssb_offset_i, sync_snoop_valid_i, sync_snoop_i, track_start,
                            start_desc, create_ready, created, stale, ended, reported};
  end

  ff_seq_slots u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start),
      .terminate_i       (terminate),
      .decide_i          (decide),
      .create_valid_i    (create_valid),
      .create_ready_o    (create_ready),
      .create_cand_i     (create_cand),
      .created_o         (created),
      .stale_o           (stale),
      .win_open_valid_o  (win_open_valid_o),
      .win_open_o        (win_open_o),
      .win_open_ok_i     (win_open_ok_i),
      .win_open_stale_i  (win_open_stale_i),
      .win_close_valid_o (win_close_valid_o),
      .win_close_slot_o  (win_close_slot_o),
      .win_complete_i    (win_complete_i),
      .win_drop_i        (win_drop_i),
      .ring_write_index_i(ring_write_index_i),
      .cand_valid_o      (cand_valid_o),
      .cand_ready_i      (cand_ready_i),
      .cand_o            (cand_o),
      .end_fine_i        (end_fine_i),
      .end_sss_i         (end_sss_i),
      .end_dmrs_i        (end_dmrs_i),
      .end_dma_i         (end_dma_i),
      .kill_o            (kill_o),
      .ended_o           (ended),
      .reported_o        (reported),
      .capturing_o       (capturing),
      .idle_o            (slots_idle),
      .counts_o          (counts),
      .ev_overrun_o      (ev_overrun_o),
      .overrun_count_o   (overrun_count_o)
  );

  ff_seq_gate u_gate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cg_override_i    (ctrl_i.cg_override),
      .idle_i           (idle_i),
      .wake_i           (wake_i),
      .fft_active_i     (fft_active_i),
      .capturing_i      (capturing),
      .win_open_valid_i (win_open_valid_o),
      .win_close_valid_i(win_close_valid_o),
      .cand_valid_i     (cand_valid_o),
      .kill_i           (kill_o),
      .ingress_run_o    (ingress_run_o),
      .gate_en_o        (gate_en_o),
      .datapath_active_o(datapath_active_o)
  );

  assign gate_status_o = gate_en_o;

  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.job_base, ctrl_i.res_base, ctrl_i.res_size, ctrl_i.res_pi,
                         ctrl_i.res_ci, ctrl_i.soft_base, ctrl_i.thresholds.pss_quality_min,
                         ctrl_i.thresholds.sss_metric_min, ctrl_i.thresholds.dmrs_metric_min,
                         ctrl_i.thresholds.fine_peak_fraction, ctrl_i.thresholds.fft_advance,
                         ctrl_i.thresholds.exp_headroom, ctrl_i.search_cfar,
                         ctrl_i.search_dispatch, ctrl_i.search_dominance, ctrl_i.search_merge};

  // assertions
  a_kill_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kill_o == '0) || active_o)
  else $error("kill outside an active job");

  a_candidate_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cand_valid_o || active_o)
  else $error("candidate issued outside an active job");

  a_window_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !win_open_valid_o || active_o)
  else $error("window opened outside an active job");

endmodule
