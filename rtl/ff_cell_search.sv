module ff_cell_search #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type axis_req_t = ff_pkg::ff_axis_req_t,
    parameter type axis_rsp_t = ff_pkg::ff_axis_rsp_t,
    parameter type apb_req_t = ff_pkg::ff_apb_req_t,
    parameter type apb_rsp_t = ff_pkg::ff_apb_rsp_t,
    parameter type axi_req_t = ff_pkg::ff_axi_req_t,
    parameter type axi_rsp_t = ff_pkg::ff_axi_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      test_mode_i,
    input  axis_req_t s_axis_req_i,
    output axis_rsp_t s_axis_rsp_o,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output axi_req_t  m_axi_req_o,
    input  axi_rsp_t  m_axi_rsp_i,
    output logic      irq_o
);

  import ff_pkg::*;

  localparam int unsigned TdataW = cfg_tdata_width(Cfg);
  localparam int unsigned NumFftClients = 2;
  localparam int unsigned FftSearchPort = 0;
  localparam int unsigned FftDemodPort = 1;
  localparam int unsigned RingFinePort = 0;
  localparam int unsigned RingDemodPort = 1;

  // reset
  logic rst_n;

  ff_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_n)
  );

  // clock gates
  ff_gate_mask_t gate_en;
  ff_gate_mask_t unit_clocked_q;
  ff_gate_mask_t unit_idle;
  ff_gate_mask_t unit_wake;
  logic [NumGates-1:0] unit_clk;
  logic rebuf_clk;
  logic rebuf_en;

  // Every gate stays open while the block is in reset, so each unit sees reset
  // edges and no flop or assertion history of a unit starts undefined at its
  // first enable.
  logic in_reset;

  assign in_reset = !rst_n;

  for (genvar gate = 0; gate < NumGates; gate++) begin : g_gate
    ff_clock_gate u_clock_gate (
        .clk_i      (clk_i),
        .en_i       (gate_en[gate] || in_reset),
        .test_mode_i(test_mode_i),
        .clk_o      (unit_clk[gate])
    );
  end

  assign rebuf_en = gate_en[GateDemod] || gate_en[GateSss] || gate_en[GateDmrs] || in_reset;

  ff_clock_gate u_rebuf_clock_gate (
      .clk_i      (clk_i),
      .en_i       (rebuf_en),
      .test_mode_i(test_mode_i),
      .clk_o      (rebuf_clk)
  );

  // A flop on a gated clock holds its value while the gate is closed, so a
  // one-cycle pulse from a gated unit is taken only in a cycle that follows
  // one of that unit's clock edges.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      unit_clocked_q <= '0;
    end else begin
      unit_clocked_q <= gate_en | {NumGates{test_mode_i}};
    end
  end

  // stream interface and timebase
  logic beat_valid;
  logic [TdataW-1:0] beat_data;
  ff_time_t beat_index;
  ff_time_t timebase;

  // Icarus refuses a named association of a type parameter whose name is also a
  // type in scope, so the bus types are passed by position
  ff_stream_in #(Cfg, axis_req_t, axis_rsp_t) u_stream_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .s_axis_req_i(s_axis_req_i),
      .s_axis_rsp_o(s_axis_rsp_o),
      .beat_valid_o(beat_valid),
      .beat_data_o (beat_data),
      .beat_index_o(beat_index),
      .timebase_o  (timebase)
  );

  // registers
  ff_csr_ctrl_t ctrl;
  ff_csr_stat_t stat;
  logic [5:0] ssb_index;
  logic [SsbOffsetW-1:0] ssb_offset;

  ff_csr #(Cfg, apb_req_t, apb_rsp_t) u_csr (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .ctrl_o      (ctrl),
      .stat_i      (stat),
      .ssb_index_i (ssb_index),
      .ssb_offset_o(ssb_offset),
      .irq_o       (irq_o)
  );

  // sequencer
  ff_job_par_t job;
  logic fetch_valid;
  logic fetch_ready;
  ff_ring_index_t fetch_index;
  logic desc_valid;
  logic desc_ready;
  ff_descriptor_t descriptor;
  logic desc_error;
  logic desc_word0_ok;
  logic cmpl_valid;
  logic cmpl_ready;
  ff_record_t cmpl_record;
  logic cmpl_done;
  logic cmpl_fatal;
  logic rec_bus_error;
  ff_slot_t rec_bus_error_slot;
  logic win_open_valid;
  ff_win_open_t win_open;
  logic win_open_ok;
  logic win_open_stale;
  logic win_close_valid;
  ff_slot_t win_close_slot;
  ff_slot_mask_t win_complete;
  ff_slot_mask_t win_drop;
  ff_sidx_t ring_write_index;
  logic cand_valid;
  logic cand_ready;
  ff_cand_t cand;
  logic sync_valid;
  logic sync_ready;
  ff_sync_res_t sync_res;
  ff_end_t end_fine;
  ff_end_t end_sss;
  ff_end_t end_dmrs;
  ff_end_t end_dma;
  ff_end_t end_fine_taken;
  ff_end_t end_sss_taken;
  ff_end_t end_dmrs_taken;
  logic sss_valid;
  logic sss_ready;
  ff_sss_res_t sss_res;
  ff_slot_mask_t kill;
  ff_slot_mask_t dup_wait;
  logic ingress_run;
  logic fft_active;
  logic seq_job_ci_advance;
  logic seq_active;
  logic seq_prefetched;
  logic seq_fatal;
  logic seq_idle;
  logic seq_job_ring_empty;
  logic [15:0] seq_active_job_id;
  logic seq_ev_job_empty;
  logic seq_ev_overrun;
  logic [3:0] seq_overrun_count;
  logic seq_ev_bus_error;
  logic seq_ev_fatal;
  logic seq_ev_job_rejected;
  ff_gate_mask_t seq_gate_status;
  logic seq_datapath_active;

  // search path
  logic pss_run;
  logic cand_start;
  logic cand_clear;
  logic cand_run;
  ff_sidx_t cand_period;
  logic [7:0] cand_cells_wanted;
  logic cand_done;
  logic cand_settled;
  logic [15:0] cand_retired_count;
  logic dispatch_valid;
  logic dispatch_ready;
  ff_dispatch_t dispatch;
  logic outcome_valid;
  ff_outcome_t outcome;
  ff_seq_pkg::ff_points_t slot_points;

  always_comb begin
    end_fine_taken       = end_fine;
    end_fine_taken.valid = end_fine.valid && unit_clocked_q[GateFineSync];
    end_sss_taken        = end_sss;
    end_sss_taken.valid  = end_sss.valid && unit_clocked_q[GateSss];
    end_dmrs_taken       = end_dmrs;
    end_dmrs_taken.valid = end_dmrs.valid && unit_clocked_q[GateDmrs];
  end

  ff_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .ssb_index_o         (ssb_index),
      .ssb_offset_i        (ssb_offset),
      .job_ci_advance_o    (seq_job_ci_advance),
      .active_o            (seq_active),
      .prefetched_o        (seq_prefetched),
      .fatal_o             (seq_fatal),
      .idle_o              (seq_idle),
      .job_ring_empty_o    (seq_job_ring_empty),
      .active_job_id_o     (seq_active_job_id),
      .ev_job_empty_o      (seq_ev_job_empty),
      .ev_overrun_o        (seq_ev_overrun),
      .overrun_count_o     (seq_overrun_count),
      .ev_bus_error_o      (seq_ev_bus_error),
      .ev_fatal_o          (seq_ev_fatal),
      .ev_job_rejected_o   (seq_ev_job_rejected),
      .gate_status_o       (seq_gate_status),
      .datapath_active_o   (seq_datapath_active),
      .timebase_i          (timebase),
      .fetch_valid_o       (fetch_valid),
      .fetch_ready_i       (fetch_ready),
      .fetch_index_o       (fetch_index),
      .desc_valid_i        (desc_valid),
      .desc_ready_o        (desc_ready),
      .desc_i              (descriptor),
      .desc_error_i        (desc_error),
      .desc_word0_ok_i     (desc_word0_ok),
      .cmpl_valid_o        (cmpl_valid),
      .cmpl_ready_i        (cmpl_ready),
      .cmpl_record_o       (cmpl_record),
      .cmpl_done_i         (cmpl_done),
      .cmpl_fatal_i        (cmpl_fatal),
      .rec_bus_error_i     (rec_bus_error),
      .rec_bus_error_slot_i(rec_bus_error_slot),
      .job_o               (job),
      .win_open_valid_o    (win_open_valid),
      .win_open_o          (win_open),
      .win_open_ok_i       (win_open_ok),
      .win_open_stale_i    (win_open_stale),
      .win_close_valid_o   (win_close_valid),
      .win_close_slot_o    (win_close_slot),
      .win_complete_i      (win_complete),
      .win_drop_i          (win_drop),
      .ring_write_index_i  (ring_write_index),
      .cand_valid_o        (cand_valid),
      .cand_ready_i        (cand_ready),
      .cand_o              (cand),
      .sync_snoop_valid_i  (sync_valid && sync_ready),
      .sync_snoop_i        (sync_res),
      .end_fine_i          (end_fine_taken),
      .end_sss_i           (end_sss_taken),
      .end_dmrs_i          (end_dmrs_taken),
      .end_dma_i           (end_dma),
      .kill_o              (kill),
      .dup_wait_o          (dup_wait),
      .ingress_run_o       (ingress_run),
      .pss_run_o           (pss_run),
      .cand_start_o        (cand_start),
      .cand_clear_o        (cand_clear),
      .cand_run_o          (cand_run),
      .cand_period_o       (cand_period),
      .cand_cells_wanted_o (cand_cells_wanted),
      .cand_done_i         (cand_done),
      .cand_settled_i      (cand_settled),
      .cand_retired_count_i(cand_retired_count),
      .dispatch_valid_i    (dispatch_valid),
      .dispatch_ready_o    (dispatch_ready),
      .dispatch_i          (dispatch),
      .outcome_valid_o     (outcome_valid),
      .outcome_o           (outcome),
      .slot_points_o       (slot_points),
      .sss_snoop_valid_i   (sss_valid && sss_ready),
      .sss_snoop_i         (sss_res),
      .idle_i              (unit_idle),
      .wake_i              (unit_wake),
      .fft_active_i        (fft_active),
      .gate_en_o           (gate_en)
  );

  // ingress
  logic ssb_valid;
  ff_ssb_sample_t ssb_sample;
  logic search_valid;
  ff_search_sample_t search_sample;
  logic ingress_drop;
  logic [2:0] ingress_saturation;
  logic ingress_idle;

  ff_ingress #(
      .Cfg(Cfg)
  ) u_ingress (
      .clk_i             (unit_clk[GateIngress]),
      .rst_ni            (rst_n),
      .job_i             (job),
      .headroom_i        (ctrl.thresholds.exp_headroom),
      .run_i             (ingress_run),
      .beat_valid_i      (beat_valid),
      .beat_data_i       (beat_data),
      .beat_index_i      (beat_index),
      .sample_valid_o    (ssb_valid),
      .sample_o          (ssb_sample),
      .search_valid_o    (search_valid),
      .search_o          (search_sample),
      .drop_o            (ingress_drop),
      .saturation_count_o(ingress_saturation),
      .idle_o            (ingress_idle)
  );

  // capture ring
  logic [1:0] ring_req_valid;
  logic [1:0] ring_req_ready;
  ff_ring_rd_req_t [1:0] ring_req;
  logic [1:0] ring_rd_valid;
  logic [1:0] ring_rd_ready;
  ff_ring_rd_beat_t ring_rd_beat;
  logic ring_open_ok;
  logic ring_open_stale;
  ff_slot_mask_t ring_complete;
  ff_slot_mask_t ring_drop;
  logic ring_idle;
  logic release_valid;
  ff_slot_t release_slot;

  ff_ring #(
      .Cfg(Cfg)
  ) u_ring (
      .clk_i            (unit_clk[GateRing]),
      .rst_ni           (rst_n),
      .sample_valid_i   (ssb_valid && unit_clocked_q[GateIngress]),
      .sample_i         (ssb_sample),
      .timebase_i       (timebase),
      .dec_stages_i     (job.dec_stages),
      .win_open_valid_i (win_open_valid),
      .win_open_i       (win_open),
      .win_open_ok_o    (ring_open_ok),
      .win_open_stale_o (ring_open_stale),
      .win_close_valid_i(win_close_valid),
      .win_close_slot_i (win_close_slot),
      .release_valid_i  (release_valid && unit_clocked_q[GateDemod]),
      .release_slot_i   (release_slot),
      .win_complete_o   (ring_complete),
      .win_drop_o       (ring_drop),
      .write_index_o    (ring_write_index),
      .kill_i           (kill),
      .rd_req_valid_i   (ring_req_valid),
      .rd_req_ready_o   (ring_req_ready),
      .rd_req_i         (ring_req),
      .rd_valid_o       (ring_rd_valid),
      .rd_ready_i       (ring_rd_ready),
      .rd_beat_o        (ring_rd_beat),
      .idle_o           (ring_idle)
  );

  assign win_open_ok    = ring_open_ok && unit_clocked_q[GateRing];
  assign win_open_stale = ring_open_stale && unit_clocked_q[GateRing];
  assign win_complete   = ring_complete & {NumSlots{unit_clocked_q[GateRing]}};
  assign win_drop       = ring_drop & {NumSlots{unit_clocked_q[GateRing]}};

  // fine sync
  logic fine_idle;

  ff_fine_sync #(
      .Cfg(Cfg)
  ) u_fine_sync (
      .clk_i         (unit_clk[GateFineSync]),
      .rst_ni        (rst_n),
      .job_i         (job),
      .thr_i         (ctrl.thresholds),
      .cand_valid_i  (cand_valid),
      .cand_ready_o  (cand_ready),
      .cand_i        (cand),
      .res_valid_o   (sync_valid),
      .res_ready_i   (sync_ready),
      .res_o         (sync_res),
      .end_o         (end_fine),
      .kill_i        (kill),
      .rd_req_valid_o(ring_req_valid[RingFinePort]),
      .rd_req_ready_i(ring_req_ready[RingFinePort]),
      .rd_req_o      (ring_req[RingFinePort]),
      .rd_valid_i    (ring_rd_valid[RingFinePort]),
      .rd_ready_o    (ring_rd_ready[RingFinePort]),
      .rd_beat_i     (ring_rd_beat),
      .idle_o        (fine_idle)
  );

  // FFT engine, shared by the PSS search (first) and the demodulator
  logic [NumFftClients-1:0] fft_in_valid;
  logic [NumFftClients-1:0] fft_in_ready;
  ff_fft_beat_t [NumFftClients-1:0] fft_in_beat;
  logic [NumFftClients-1:0] fft_out_valid;
  logic [NumFftClients-1:0] fft_out_ready;
  ff_fft_beat_t fft_out_beat;
  logic fft_idle;

  ff_fft #(
      .NumClients(NumFftClients)
  ) u_fft (
      .clk_i      (unit_clk[GateFft]),
      .rst_ni     (rst_n),
      .test_mode_i(test_mode_i),
      .in_valid_i (fft_in_valid),
      .in_ready_o (fft_in_ready),
      .in_beat_i  (fft_in_beat),
      .out_valid_o(fft_out_valid),
      .out_ready_i(fft_out_ready),
      .out_beat_o (fft_out_beat),
      .idle_o     (fft_idle),
      .active_o   (fft_active)
  );

  // PSS search
  logic pss_out_valid;
  logic pss_out_ready;
  ff_pss_pkg::ff_pss_out_t pss_out;
  logic pss_overflow;
  logic pss_idle;

  ff_pss_search #(
      .Cfg(Cfg)
  ) u_pss_search (
      .clk_i          (unit_clk[GatePss]),
      .rst_ni         (rst_n),
      .job_i          (job),
      .run_i          (pss_run),
      .sample_valid_i (search_valid && unit_clocked_q[GateIngress]),
      .sample_i       (search_sample),
      .fft_in_valid_o (fft_in_valid[FftSearchPort]),
      .fft_in_ready_i (fft_in_ready[FftSearchPort]),
      .fft_in_beat_o  (fft_in_beat[FftSearchPort]),
      .fft_out_valid_i(fft_out_valid[FftSearchPort]),
      .fft_out_ready_o(fft_out_ready[FftSearchPort]),
      .fft_out_beat_i (fft_out_beat),
      .out_valid_o    (pss_out_valid),
      .out_ready_i    (pss_out_ready),
      .out_o          (pss_out),
      .overflow_o     (pss_overflow),
      .idle_o         (pss_idle)
  );

  // candidate manager
  logic cand_idle;

  ff_cand_mgr u_cand_mgr (
      .clk_i           (unit_clk[GateCand]),
      .rst_ni          (rst_n),
      .job_i           (job),
      .ctrl_i          (ctrl),
      .cells_wanted_i  (cand_cells_wanted),
      .period_i        (cand_period),
      .start_i         (cand_start),
      .clear_i         (cand_clear),
      .run_i           (cand_run),
      .pss_valid_i     (pss_out_valid),
      .pss_ready_o     (pss_out_ready),
      .pss_i           (pss_out),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_ready_i(dispatch_ready),
      .dispatch_o      (dispatch),
      .outcome_valid_i (outcome_valid),
      .outcome_i       (outcome),
      .done_o          (cand_done),
      .retired_count_o (cand_retired_count),
      .settled_o       (cand_settled),
      .idle_o          (cand_idle)
  );

  // demodulator and RE buffer
  logic rebuf_wr_valid;
  ff_rebuf_req_t rebuf_wr;
  logic sss_rebuf_valid;
  ff_rebuf_req_t sss_rebuf_req;
  ff_iq16_t [7:0] sss_rebuf_rdata;
  logic dmrs_rebuf_valid;
  ff_rebuf_req_t dmrs_rebuf_req;
  ff_iq16_t [7:0] dmrs_rebuf_rdata;
  logic [NumReBufs-1:0] sss_rebuf_free;
  logic [NumReBufs-1:0] dmrs_rebuf_free;
  logic [NumReBufs-1:0] rebuf_free;
  logic demod_valid;
  logic demod_ready;
  ff_demod_res_t demod_res;
  logic demod_idle;

  assign rebuf_free = (sss_rebuf_free & {NumReBufs{unit_clocked_q[GateSss]}}) |
                      (dmrs_rebuf_free & {NumReBufs{unit_clocked_q[GateDmrs]}});

  ff_demod #(
      .Cfg(Cfg)
  ) u_demod (
      .clk_i           (unit_clk[GateDemod]),
      .rst_ni          (rst_n),
      .job_i           (job),
      .thr_i           (ctrl.thresholds),
      .sync_valid_i    (sync_valid),
      .sync_ready_o    (sync_ready),
      .sync_i          (sync_res),
      .rd_req_valid_o  (ring_req_valid[RingDemodPort]),
      .rd_req_ready_i  (ring_req_ready[RingDemodPort]),
      .rd_req_o        (ring_req[RingDemodPort]),
      .rd_valid_i      (ring_rd_valid[RingDemodPort]),
      .rd_ready_o      (ring_rd_ready[RingDemodPort]),
      .rd_beat_i       (ring_rd_beat),
      .fft_in_valid_o  (fft_in_valid[FftDemodPort]),
      .fft_in_ready_i  (fft_in_ready[FftDemodPort]),
      .fft_in_beat_o   (fft_in_beat[FftDemodPort]),
      .fft_out_valid_i (fft_out_valid[FftDemodPort]),
      .fft_out_ready_o (fft_out_ready[FftDemodPort]),
      .fft_out_beat_i  (fft_out_beat),
      .release_valid_o (release_valid),
      .release_slot_o  (release_slot),
      .rebuf_wr_valid_o(rebuf_wr_valid),
      .rebuf_wr_o      (rebuf_wr),
      .res_valid_o     (demod_valid),
      .res_ready_i     (demod_ready),
      .res_o           (demod_res),
      .rebuf_free_i    (rebuf_free),
      .kill_i          (kill),
      .idle_o          (demod_idle)
  );

  ff_rebuf #(
      .Cfg(Cfg)
  ) u_rebuf (
      .clk_i       (rebuf_clk),
      .rst_ni      (rst_n),
      .wr_valid_i  (rebuf_wr_valid),
      .wr_i        (rebuf_wr),
      .sss_valid_i (sss_rebuf_valid),
      .sss_req_i   (sss_rebuf_req),
      .sss_rdata_o (sss_rebuf_rdata),
      .dmrs_valid_i(dmrs_rebuf_valid),
      .dmrs_req_i  (dmrs_rebuf_req),
      .dmrs_rdata_o(dmrs_rebuf_rdata)
  );

  // SSS detector
  logic sss_idle;

  ff_sss #(
      .Cfg(Cfg)
  ) u_sss (
      .clk_i        (unit_clk[GateSss]),
      .rst_ni       (rst_n),
      .job_i        (job),
      .thr_i        (ctrl.thresholds),
      .in_valid_i   (demod_valid),
      .in_ready_o   (demod_ready),
      .in_i         (demod_res),
      .rebuf_valid_o(sss_rebuf_valid),
      .rebuf_req_o  (sss_rebuf_req),
      .rebuf_rdata_i(sss_rebuf_rdata),
      .res_valid_o  (sss_valid),
      .res_ready_i  (sss_ready),
      .res_o        (sss_res),
      .end_o        (end_sss),
      .rebuf_free_o (sss_rebuf_free),
      .kill_i       (kill),
      .idle_o       (sss_idle)
  );

  // DMRS detector
  logic dmrs_valid;
  logic dmrs_ready;
  ff_dmrs_res_t dmrs_res;
  logic soft_valid;
  logic soft_ready;
  ff_soft_beat_t soft_beat;
  logic dmrs_idle;

  ff_dmrs #(
      .Cfg(Cfg)
  ) u_dmrs (
      .clk_i        (unit_clk[GateDmrs]),
      .rst_ni       (rst_n),
      .job_i        (job),
      .thr_i        (ctrl.thresholds),
      .in_valid_i   (sss_valid),
      .in_ready_o   (sss_ready),
      .in_i         (sss_res),
      .rebuf_valid_o(dmrs_rebuf_valid),
      .rebuf_req_o  (dmrs_rebuf_req),
      .rebuf_rdata_i(dmrs_rebuf_rdata),
      .res_valid_o  (dmrs_valid),
      .res_ready_i  (dmrs_ready),
      .res_o        (dmrs_res),
      .soft_valid_o (soft_valid),
      .soft_ready_i (soft_ready),
      .soft_o       (soft_beat),
      .end_o        (end_dmrs),
      .rebuf_free_o (dmrs_rebuf_free),
      .kill_i       (kill),
      .idle_o       (dmrs_idle)
  );

  // measurement engine
  logic meas_valid;
  logic meas_ready;
  ff_meas_res_t meas_res;
  logic meas_idle;

  ff_meas #(
      .Cfg(Cfg)
  ) u_meas (
      .clk_i      (unit_clk[GateMeas]),
      .rst_ni     (rst_n),
      .job_i      (job),
      .timebase_i (timebase),
      .in_valid_i (dmrs_valid),
      .in_ready_o (dmrs_ready),
      .in_i       (dmrs_res),
      .out_valid_o(meas_valid),
      .out_ready_i(meas_ready),
      .out_o      (meas_res),
      .kill_i     (kill),
      .hold_i     (dup_wait),
      .idle_o     (meas_idle)
  );

  // result DMA and AXI4 manager
  logic dma_res_pi_advance;
  logic dma_result_wait;
  logic dma_ev_cell;
  logic dma_ev_job_done;
  logic dma_ev_result_full;
  logic dma_inc_bus_error;
  logic dma_idle;

  ff_dma #(axi_req_t, axi_rsp_t) u_dma (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .job_i               (job),
      .timebase_i          (timebase),
      .fetch_valid_i       (fetch_valid),
      .fetch_ready_o       (fetch_ready),
      .fetch_index_i       (fetch_index),
      .desc_valid_o        (desc_valid),
      .desc_ready_i        (desc_ready),
      .desc_o              (descriptor),
      .desc_error_o        (desc_error),
      .desc_word0_ok_o     (desc_word0_ok),
      .cmpl_valid_i        (cmpl_valid),
      .cmpl_ready_o        (cmpl_ready),
      .cmpl_record_i       (cmpl_record),
      .cmpl_done_o         (cmpl_done),
      .cmpl_fatal_o        (cmpl_fatal),
      .meas_valid_i        (meas_valid),
      .meas_ready_o        (meas_ready),
      .meas_i              (meas_res),
      .soft_valid_i        (soft_valid),
      .soft_ready_o        (soft_ready),
      .soft_i              (soft_beat),
      .kill_i              (kill),
      .slot_points_i       (slot_points),
      .end_o               (end_dma),
      .rec_bus_error_o     (rec_bus_error),
      .rec_bus_error_slot_o(rec_bus_error_slot),
      .res_pi_advance_o    (dma_res_pi_advance),
      .result_wait_o       (dma_result_wait),
      .ev_cell_o           (dma_ev_cell),
      .ev_job_done_o       (dma_ev_job_done),
      .ev_result_full_o    (dma_ev_result_full),
      .inc_bus_error_o     (dma_inc_bus_error),
      .idle_o              (dma_idle),
      .m_axi_req_o         (m_axi_req_o),
      .m_axi_rsp_i         (m_axi_rsp_i)
  );

  // unit idle flags and wake-ups for the gate enables
  always_comb begin
    unit_idle = '1;
    unit_idle[GateIngress] = ingress_idle;
    unit_idle[GateRing] = ring_idle;
    unit_idle[GateFft] = fft_idle;
    unit_idle[GateFineSync] = fine_idle;
    unit_idle[GateDemod] = demod_idle;
    unit_idle[GateSss] = sss_idle;
    unit_idle[GateDmrs] = dmrs_idle;
    unit_idle[GateMeas] = meas_idle;
    unit_idle[GatePss] = pss_idle;
    unit_idle[GateCand] = cand_idle;

    unit_wake = '0;
    unit_wake[GateRing] = ssb_valid || release_valid || (|ring_req_valid);
    unit_wake[GateFft] = |fft_in_valid;
    unit_wake[GateFineSync] = ring_rd_valid[RingFinePort];
    unit_wake[GateDemod]    = sync_valid || ring_rd_valid[RingDemodPort] ||
                              fft_out_valid[FftDemodPort] || (|rebuf_free);
    unit_wake[GateSss] = demod_valid;
    unit_wake[GateDmrs] = sss_valid;
    unit_wake[GateMeas] = dmrs_valid;
    unit_wake[GatePss] = search_valid || fft_out_valid[FftSearchPort];
    unit_wake[GateCand] = pss_out_valid;
  end

  // status into the register file
  always_comb begin
    stat                  = '0;
    stat.job_ci_advance   = seq_job_ci_advance;
    stat.res_pi_advance   = dma_res_pi_advance;
    stat.active           = seq_active;
    stat.prefetched       = seq_prefetched;
    stat.fatal            = seq_fatal;
    stat.result_wait      = dma_result_wait;
    stat.idle             = seq_idle && dma_idle;
    stat.job_ring_empty   = seq_job_ring_empty;
    stat.active_job_id    = seq_active_job_id;
    stat.ev_job_done      = dma_ev_job_done;
    stat.ev_cell          = dma_ev_cell;
    stat.ev_result_full   = dma_ev_result_full;
    stat.ev_job_empty     = seq_ev_job_empty;
    stat.ev_beat_drop     = ingress_drop && unit_clocked_q[GateIngress];
    stat.ev_overrun       = seq_ev_overrun;
    stat.overrun_count    = seq_overrun_count;
    stat.saturation_count = unit_clocked_q[GateIngress] ? ingress_saturation : '0;
    stat.ev_saturation    = (|ingress_saturation) && unit_clocked_q[GateIngress];
    stat.ev_bus_error     = seq_ev_bus_error;
    stat.ev_fatal         = seq_ev_fatal;
    stat.ev_job_rejected  = seq_ev_job_rejected;
    stat.inc_bus_error    = dma_inc_bus_error;
    stat.gate_status      = seq_gate_status;
    stat.datapath_active  = seq_datapath_active;
    stat.timebase         = timebase;
  end

  // assertions

  // The FFT engine serves the search port first, so a block is never lost in
  // the PSS search's sample ring.
  a_pss_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(pss_overflow && unit_clocked_q[GatePss]))
  else $error("PSS search dropped a block");

  a_search_gated_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(pss_out_valid && pss_out_ready) || (gate_en[GatePss] && gate_en[GateCand]))
  else $error("PSS result transfer while a search unit is gated");

  a_dispatch_clocked :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(dispatch_valid && dispatch_ready) || gate_en[GateCand])
  else $error("dispatch taken while the candidate manager is gated");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  // A read request held at the ring still reads its window, so the sequencer
  // must not open a new window on that slot. The ring's proof assumes this.
  // The wait flags are formed at module scope, because Verilator samples a net
  // of a generate block too late in the antecedent of an implication.
  logic [1:0] ring_read_waiting;

  assign ring_read_waiting = ring_req_valid & ~ring_req_ready;

  for (genvar port = 0; port < 2; port++) begin : g_read_wait
    a_no_open_on_waiting_read :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        ring_read_waiting[port] |=> !(win_open_valid && (win_open.slot == ring_req[port].slot)))
    else $error("window opened on the slot of a waiting ring read");

    // The same rule for every request, which every window open puts to the test
    a_no_open_on_read :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        win_open_valid |-> !(ring_req_valid[port] && (win_open.slot == ring_req[port].slot)))
    else $error("window opened on the slot of a ring read");

    c_read_waits :
    cover property (@(posedge clk_i) disable iff (!rst_n) ring_read_waiting[port]);

    c_open_while_read_waits :
    cover property (@(posedge clk_i) disable iff (!rst_n) ring_read_waiting[port] ##1 win_open_valid);
  end
`endif

endmodule
