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
    input  ff_pkg::ff_slot_t              rec_bus_error_slot_i,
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
    output ff_pkg::ff_slot_mask_t         dup_wait_o,
    output logic                          ingress_run_o,
    output logic                          pss_run_o,
    output logic                          cand_start_o,
    output logic                          cand_clear_o,
    output logic                          cand_run_o,
    output ff_pkg::ff_sidx_t              cand_period_o,
    output logic                   [ 7:0] cand_cells_wanted_o,
    input  logic                          cand_done_i,
    input  logic                          cand_settled_i,
    input  logic                   [15:0] cand_retired_count_i,
    input  logic                          dispatch_valid_i,
    output logic                          dispatch_ready_o,
    input  ff_pkg::ff_dispatch_t          dispatch_i,
    output logic                          outcome_valid_o,
    output ff_pkg::ff_outcome_t           outcome_o,
    output ff_seq_pkg::ff_points_t        slot_points_o,
    input  logic                          sss_snoop_valid_i,
    input  ff_pkg::ff_sss_res_t           sss_snoop_i,
    input  ff_pkg::ff_gate_mask_t         idle_i,
    input  ff_pkg::ff_gate_mask_t         wake_i,
    input  logic                          fft_active_i,
    output ff_pkg::ff_gate_mask_t         gate_en_o
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  logic start;
  logic track_start;
  logic search_start;
  logic search_job_q;
  ff_job_par_t job_par;
  ff_seq_desc_t start_desc;
  logic terminate;
  logic decide;
  logic slots_idle;
  logic track_done;
  logic search_done;
  logic sched_done;
  logic job_slots_idle;
  ff_count_t retired;
  ff_count_t search_retired;
  ff_seq_counts_t counts;
  ff_count_t skipped;
  logic create_valid;
  logic create_ready;
  ff_cand_t create_cand;
  logic track_create_valid;
  ff_cand_t track_create_cand;
  logic search_create_valid;
  ff_cand_t search_create_cand;
  ff_slot_mask_t created;
  ff_slot_mask_t stale;
  ff_slot_mask_t ended;
  ff_slot_mask_t reported;
  ff_slot_mask_t capturing;
  ff_end_e [NumSlots-1:0] end_code;
  ff_slot_mask_t free_slots;
  ff_slot_mask_t owned_slots;
  ff_slot_mask_t dup_kill;

  // search path
  logic search_run;
  logic wanted_reached;
  logic early_end;
  logic taking;
  logic accepting;
  logic window_check;
  logic [24:0] window_first;
  logic [24:0] window_end;
  ff_sidx_t grid;
  logic signed [31:0] point_nco;
  ff_phase_t point_phase;
  ff_point_t point_index;
  ff_points_t search_points;
  logic take_allow;
  logic hold_ingress;
  logic dispatch_idle;
  logic info_valid;
  ff_slot_t info_slot;
  logic [8:0] info_nid1;
  logic info_second_valid;
  logic [8:0] info_second_nid1;
  logic info_second_dominant;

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
      .job_o            (job_par),
      .start_o          (start),
      .track_start_o    (track_start),
      .search_start_o   (search_start),
      .start_desc_o     (start_desc),
      .terminate_o      (terminate),
      .decide_o         (decide),
      .slots_idle_i     (job_slots_idle),
      .track_done_i     (sched_done),
      .ingress_idle_i   (idle_i[GateIngress]),
      .units_idle_i     (&idle_i),
      .counts_i         (counts),
      .skipped_i        (skipped),
      .retired_i        (retired),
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
        .create_valid_o    (track_create_valid),
        .create_ready_i    (create_ready),
        .create_cand_o     (track_create_cand),
        .created_i         (search_job_q ? '0 : created),
        .stale_i           (search_job_q ? '0 : stale),
        .ended_i           (search_job_q ? '0 : ended),
        .reported_i        (search_job_q ? '0 : reported),
        .sync_snoop_valid_i(sync_snoop_valid_i),
        .sync_snoop_i      (sync_snoop_i),
        .done_o            (track_done),
        .skipped_o         (skipped)
    );
  end else begin : g_no_track
    // tracking jobs are rejected at decode, so nothing opens a window
    assign ssb_index_o        = '0;
    assign track_create_valid = 1'b0;
    assign track_create_cand  = '0;
    assign track_done         = 1'b1;
    assign skipped            = '0;

    logic unused_track;
    assign unused_track = ^{ssb_offset_i, sync_snoop_valid_i, sync_snoop_i, track_start};
  end

  // the active job is a search job that passed its decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_job_q <= 1'b0;
    end else if (start) begin
      search_job_q <= search_start;
    end
  end

  assign sched_done = search_job_q ? search_done : track_done;
  assign job_slots_idle = slots_idle && (!search_job_q || search_done);
  assign create_valid = search_job_q ? search_create_valid : track_create_valid;
  assign create_cand = search_job_q ? search_create_cand : track_create_cand;

  ff_seq_search u_search (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start),
      .search_start_i     (search_start),
      .desc_i             (start_desc),
      .terminate_i        (terminate),
      .timebase_i         (timebase_i),
      .pss_idle_i         (idle_i[GatePss]),
      .cand_idle_i        (idle_i[GateCand]),
      .ingress_idle_i     (idle_i[GateIngress]),
      .path_idle_i        (dispatch_idle && slots_idle),
      .cand_done_i        (early_end),
      .cand_settled_i     (cand_settled_i),
      .cand_retired_i     (cand_retired_count_i),
      .search_run_o       (search_run),
      .pss_run_o          (pss_run_o),
      .cand_start_o       (cand_start_o),
      .cand_clear_o       (cand_clear_o),
      .cand_run_o         (cand_run_o),
      .cand_period_o      (cand_period_o),
      .cand_cells_wanted_o(cand_cells_wanted_o),
      .taking_o           (taking),
      .accepting_o        (accepting),
      .window_check_o     (window_check),
      .window_first_o     (window_first),
      .window_end_o       (window_end),
      .grid_o             (grid),
      .point_nco_o        (point_nco),
      .point_phase_o      (point_phase),
      .point_index_o      (point_index),
      .done_o             (search_done),
      .retired_o          (search_retired)
  );

  assign retired = search_job_q ? search_retired : '0;

  // The manager counts a cell only some cycles after its outcome. The search
  // ends early from the report itself, so no slot is taken in between and a
  // job never reports more cells than the duplicate table holds.
  assign wanted_reached = search_job_q && (counts.reported >= CountW'(cand_cells_wanted_o));
  assign early_end = cand_done_i || wanted_reached;

  // the dispatch keeps the points of the last search job, so other jobs read zeros
  assign slot_points_o = search_job_q ? search_points : '0;

  ff_seq_dispatch u_dispatch (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .start_i               (search_start),
      .point_i               (cand_start_o || cand_clear_o),
      .point_index_i         (point_index),
      .dec_stages_i          (start_desc.par.dec_stages),
      .half_range_i          (ctrl_i.thresholds.fine_half_range),
      .accepting_i           (accepting),
      .timebase_i            (timebase_i),
      .ingress_run_i         (ingress_run_o),
      .ring_write_index_i    (ring_write_index_i),
      .window_check_i        (window_check),
      .window_first_i        (window_first),
      .window_end_i          (window_end),
      .grid_i                (grid),
      .period_i              (cand_period_o),
      .take_allow_i          (take_allow),
      .dispatch_valid_i      (dispatch_valid_i),
      .dispatch_ready_o      (dispatch_ready_o),
      .dispatch_i            (dispatch_i),
      .free_i                (free_slots),
      .create_valid_o        (search_create_valid),
      .create_ready_i        (create_ready),
      .create_cand_o         (search_create_cand),
      .created_i             (created),
      .stale_i               (stale),
      .ended_i               (ended),
      .end_code_i            (end_code),
      .info_valid_i          (info_valid),
      .info_slot_i           (info_slot),
      .info_nid1_i           (info_nid1),
      .info_second_valid_i   (info_second_valid),
      .info_second_nid1_i    (info_second_nid1),
      .info_second_dominant_i(info_second_dominant),
      .outcome_valid_o       (outcome_valid_o),
      .outcome_o             (outcome_o),
      .slot_points_o         (search_points),
      .hold_ingress_o        (hold_ingress),
      .idle_o                (dispatch_idle)
  );

  // The manager holds its dispatch until it sees the transfer on its own
  // clock. It must not be taken while the manager is done, nor in the cycle
  // of a start or a clear, which withdraw it. A dispatch left offered after
  // an early end waits for the next start, so none is taken outside a point.
  assign take_allow = gate_en_o[GateCand] && taking && !early_end && !cand_start_o && !cand_clear_o;

  assign owned_slots = ~free_slots;

  ff_seq_dup u_dup (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .start_i               (search_start),
      .search_i              (search_job_q),
      .dominance_i           (ctrl_i.search_dominance),
      .grid_i                (grid),
      .period_i              (cand_period_o),
      .snoop_valid_i         (sss_snoop_valid_i),
      .snoop_i               (sss_snoop_i),
      .ended_i               (ended),
      .reported_i            (reported),
      .owned_i               (owned_slots),
      .dup_kill_o            (dup_kill),
      .dup_wait_o            (dup_wait_o),
      .info_valid_o          (info_valid),
      .info_slot_o           (info_slot),
      .info_nid1_o           (info_nid1),
      .info_second_valid_o   (info_second_valid),
      .info_second_nid1_o    (info_second_nid1),
      .info_second_dominant_o(info_second_dominant)
  );

  // raster point parameters replace those of the descriptor
  always_comb begin
    job_o                   = job_par;
    job_o.nco_step          = point_nco;
    job_o.symbol_phase_step = point_phase;
  end

  ff_seq_slots u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start),
      .terminate_i       (terminate || fatal_o),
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
      .dup_kill_i        (dup_kill),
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
      .end_code_o        (end_code),
      .free_o            (free_slots),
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
      .search_run_i     (search_run || hold_ingress),
      .pss_run_i        (pss_run_o),
      .cand_run_i       (cand_run_o),
      .cand_clear_i     (cand_start_o || cand_clear_o),
      .cand_settled_i   (cand_settled_i),
      .outcome_valid_i  (outcome_valid_o),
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
                         ctrl_i.search_dispatch, ctrl_i.search_merge};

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

  a_bus_error_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rec_bus_error_i || !free_slots[rec_bus_error_slot_i])
  else $error("record bus error for a slot that holds no candidate");

  a_reported_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !search_job_q || (counts.reported < CountW'(cand_cells_wanted_o) + CountW'(NumSlots)))
  else $error("search job reported more cells than its early end allows");

  a_outcome_in_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !outcome_valid_o || search_job_q)
  else $error("candidate outcome outside a search job");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  logic ingress_busy;

  assign ingress_busy = ingress_run_o || !idle_i[GateIngress];

  // verilog_format: off
  a_ingress_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ingress_busy |=> $stable(job_o.dec_stages) && $stable(job_o.nco_step) &&
      $stable(job_o.exp_floor))
  else $error("job parameters changed while the ingress ran or drained");
  // verilog_format: on
`endif

endmodule
