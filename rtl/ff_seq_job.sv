module ff_seq_job #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild
) (
    input  logic                                               clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                               enable_i,
    input  logic                                               abort_i,
    input  ff_pkg::ff_ring_index_t                             job_pi_i,
    input  ff_pkg::ff_ring_index_t                             job_ci_i,
    input  logic                       [ff_pkg::RingSizeW-1:0] job_size_i,
    input  ff_pkg::ff_time_t                                   timebase_i,
    output logic                                               fetch_valid_o,
    input  logic                                               fetch_ready_i,
    output ff_pkg::ff_ring_index_t                             fetch_index_o,
    input  logic                                               desc_valid_i,
    output logic                                               desc_ready_o,
    input  ff_pkg::ff_descriptor_t                             desc_i,
    input  logic                                               desc_error_i,
    input  logic                                               desc_word0_ok_i,
    output logic                                               cmpl_valid_o,
    input  logic                                               cmpl_ready_i,
    output ff_pkg::ff_record_t                                 cmpl_record_o,
    input  logic                                               cmpl_done_i,
    input  logic                                               cmpl_fatal_i,
    input  logic                                               rec_bus_error_i,
    output ff_pkg::ff_job_par_t                                job_o,
    output logic                                               start_o,
    output logic                                               track_start_o,
    output logic                                               search_start_o,
    output ff_seq_pkg::ff_seq_desc_t                           start_desc_o,
    output logic                                               terminate_o,
    output logic                                               decide_o,
    input  logic                                               slots_idle_i,
    input  logic                                               track_done_i,
    input  logic                                               ingress_idle_i,
    input  logic                                               units_idle_i,
    input  ff_seq_pkg::ff_seq_counts_t                         counts_i,
    input  ff_seq_pkg::ff_count_t                              skipped_i,
    input  ff_seq_pkg::ff_count_t                              retired_i,
    output logic                                               job_ci_advance_o,
    output logic                                               active_o,
    output logic                                               prefetched_o,
    output logic                                               fatal_o,
    output logic                                               idle_o,
    output logic                                               job_ring_empty_o,
    output logic                       [                 15:0] active_job_id_o,
    output logic                                               ev_job_empty_o,
    output logic                                               ev_bus_error_o,
    output logic                                               ev_fatal_o,
    output logic                                               ev_job_rejected_o
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  localparam bit HasTrack = cfg_track(Cfg);
  localparam bit HasFr2 = cfg_fr2(Cfg);
  localparam int unsigned TableLen = cfg_ssb_table_len(Cfg);
  localparam int unsigned FirstCellWord = 8;
  localparam int unsigned WordsPerCell = 3;

  typedef enum logic [2:0] {
    JobIdle,
    JobRun,
    JobRecord,
    JobWait,
    JobRetire,
    JobFatal
  } job_state_e;

  job_state_e state_q;
  job_state_e state_next;

  logic enable;
  logic job_held;
  logic [RingSizeW-1:0] pending_entries;
  logic [RingSizeW-1:0] next_index_sum;
  ff_ring_index_t next_index;
  logic fetch_issue;
  logic fetch_valid_q;
  logic fetch_busy_q;
  logic fetch_discard_q;
  ff_ring_index_t fetch_index_q;
  logic desc_take;
  logic desc_keep;
  logic prefetch_valid_q;
  ff_seq_desc_t prefetch_q;
  ff_seq_desc_t decoded;
  logic start;
  logic decide;
  logic abort_take;
  logic abort_q;
  logic bus_error_q;
  ff_job_par_t active_par_q;
  ff_job_status_e active_status_q;
  ff_ring_index_t active_index_q;
  ff_job_status_e final_status;
  ff_job_status_e final_status_q;
  logic cmpl_valid_q;
  ff_record_t record_q;
  logic fatal;
  logic empty_wait;
  logic empty_wait_q;
  logic ev_job_empty_q;
  logic ev_bus_error_q;
  logic ev_fatal_q;
  logic ev_job_rejected_q;

  // descriptor fields
  logic [3:0] job_type;
  logic [2:0] scs;
  logic [2:0] dec_stages;
  logic [1:0] lmax;
  logic [2:0] period_code;
  logic [NumCellsW-1:0] num_cells;
  logic [WantedW-1:0] cells_wanted;
  logic is_initial;
  logic is_neighbour;
  logic is_tracking;
  logic [WindowW:0] window_end;
  logic [WindowW:0] period_span;
  logic window_bad;
  logic [MaxTrackCells-1:0] cell_bad;
  ff_seq_cell_t [MaxTrackCells-1:0] cells;
  logic common_reserved;
  logic tracking_reserved;
  logic initial_reserved;
  logic neighbour_reserved;
  logic field_bad;
  logic malformed;
  logic unsupported;

  assign enable = enable_i;
  assign fatal = state_q == JobFatal;
  assign job_held = (state_q == JobRun) || (state_q == JobRecord) || (state_q == JobWait) ||
      (state_q == JobRetire);

  // ring occupancy and the next index to fetch
  always_comb begin
    if (job_pi_i >= job_ci_i) begin
      pending_entries = RingSizeW'(job_pi_i) - RingSizeW'(job_ci_i);
    end else begin
      pending_entries = RingSizeW'(job_pi_i) + job_size_i - RingSizeW'(job_ci_i);
    end
    next_index_sum = RingSizeW'(job_ci_i) + RingSizeW'(job_held);
    if (next_index_sum >= job_size_i) begin
      next_index_sum = next_index_sum - job_size_i;
    end
    next_index = next_index_sum[RingIndexW-1:0];
  end

  // JOB_CI still points at a held job until the register file takes the
  // advance pulse, so the entry after it is fetched while a job is held.
  assign fetch_issue = enable && !fatal && !cmpl_fatal_i && !fetch_valid_q && !fetch_busy_q &&
      !prefetch_valid_q && (pending_entries > RingSizeW'(job_held));

  assign desc_take = desc_valid_i && fetch_busy_q;
  assign desc_keep = !fetch_discard_q && (enable || job_held) && !fatal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q   <= 1'b0;
      fetch_busy_q    <= 1'b0;
      fetch_discard_q <= 1'b0;
      fetch_index_q   <= '0;
    end else begin
      if (fetch_issue) begin
        fetch_valid_q   <= 1'b1;
        fetch_index_q   <= next_index;
        fetch_discard_q <= 1'b0;
      end else if (fetch_ready_i || fatal) begin
        fetch_valid_q <= 1'b0;
      end
      if (fetch_valid_q && fetch_ready_i) begin
        fetch_busy_q <= 1'b1;
      end else if (desc_take) begin
        fetch_busy_q <= 1'b0;
      end
      // firmware may rewrite JOB_CI once ENABLE is clear and no job is held
      if ((fetch_valid_q || fetch_busy_q) && !enable && !job_held) begin
        fetch_discard_q <= 1'b1;
      end
    end
  end

  // descriptor decode
  assign job_type = desc_i[0][3:0];
  assign scs = desc_i[1][2:0];
  assign dec_stages = desc_i[1][6:4];
  assign lmax = desc_i[1][9:8];
  assign period_code = desc_i[1][12:10];
  assign num_cells = desc_i[6][3:0];
  assign cells_wanted = desc_i[3][31:24];

  assign is_initial = job_type == JobInitial;
  assign is_neighbour = job_type == JobNeighbour;
  assign is_tracking = job_type == JobTracking;

  assign common_reserved = (desc_i[0][15:4] != '0) || desc_i[1][3] || desc_i[1][7] ||
      (desc_i[1][15:13] != '0) || (desc_i[1][23:20] != '0) || (desc_i[3][23:20] != '0) ||
      (desc_i[5][31:16] != '0);

  // The words of cells at and above NUM_CELLS are ignored, so firmware may
  // leave old entries in a reused descriptor slot.
  for (genvar c = 0; c < MaxTrackCells; c++) begin : g_cell
    localparam int unsigned Word = FirstCellWord + WordsPerCell * c;

    assign cells[c].nid = desc_i[Word][NidW-1:0];
    assign cells[c].ssb_index = desc_i[Word][16+:SsbIndexW];
    assign cells[c].half_frame = {desc_i[Word+2][15:0], desc_i[Word+1]};
    assign cells[c].cfo = desc_i[Word+2][31:16];
    assign cell_bad[c] = (NumCellsW'(c) < num_cells) &&
        ((desc_i[Word][15:10] != '0) || (desc_i[Word][31:22] != '0) ||
         (32'(desc_i[Word][16+:SsbIndexW]) >= TableLen));
  end

  assign tracking_reserved = (desc_i[6][31:4] != '0) || (desc_i[7] != '0) || (cell_bad != '0);

  assign initial_reserved = (desc_i[6][31:16] != '0) || (desc_i[8][31:16] != '0) ||
      (desc_i[DescriptorWords-1:9] != '0);
  assign neighbour_reserved = (desc_i[6][31:24] != '0) || (desc_i[7][31:24] != '0) ||
      (desc_i[DescriptorWords-1:8] != '0);

  // a neighbour window lies inside one burst period
  assign window_end = (WindowW + 1)'(desc_i[6][WindowW-1:0]) + (WindowW + 1)'(desc_i[7][WindowW-1:0]);
  assign period_span = (WindowW + 1)'(BasePeriod) << (4'(period_code) + 4'(scs));
  assign window_bad = (desc_i[7][WindowW-1:0] == '0) || (window_end > period_span);

  assign field_bad = (scs == 3'd2) || (scs >= 3'd5) || (dec_stages == 3'd7) || (lmax == 2'd3) ||
      (period_code >= 3'd6) || (desc_i[1][31:24] == '0) ||
      (is_tracking && ((num_cells == '0) || (num_cells > NumCellsW'(MaxTrackCells)))) ||
      (is_initial && (desc_i[6][15:0] == '0)) || (is_neighbour && window_bad) ||
      ((is_initial || is_neighbour) && ((cells_wanted < WantedW'(MinCellsWanted)) ||
                                        (cells_wanted > WantedW'(MaxCellsWanted))));

  assign malformed = !(is_initial || is_neighbour || is_tracking) || common_reserved ||
      field_bad || (is_tracking && tracking_reserved) || (is_initial && initial_reserved) ||
      (is_neighbour && neighbour_reserved);

  assign unsupported = (is_tracking && !HasTrack) ||
      (((scs == Scs120) || (scs == Scs240)) && !HasFr2);

  always_comb begin
    decoded.par.job_id = (!desc_error_i || desc_word0_ok_i) ? desc_i[0][31:16] : '0;
    decoded.par.job_type = ff_job_type_e'(job_type);
    decoded.par.scs = ff_scs_e'(scs);
    decoded.par.dec_stages = dec_stages;
    decoded.par.lmax = ff_lmax_e'(lmax);
    decoded.par.period_code = period_code;
    decoded.par.retry_budget = desc_i[1][19:16];
    decoded.par.nco_step = desc_i[2];
    decoded.par.symbol_phase_step = desc_i[3][15:0];
    decoded.par.exp_floor = desc_i[3][19:16];
    decoded.index = fetch_index_q;
    decoded.num_periods = desc_i[1][31:24];
    decoded.num_cells = num_cells;
    decoded.cells = cells;
    decoded.raster_count = desc_i[6][RasterW-1:0];
    decoded.raster_nco_step = desc_i[7];
    decoded.raster_phase_step = desc_i[8][15:0];
    decoded.window_offset = desc_i[6][WindowW-1:0];
    decoded.window_length = desc_i[7][WindowW-1:0];
    decoded.start = {desc_i[5][15:0], desc_i[4]};
    decoded.cells_wanted = cells_wanted;
    if (desc_error_i) begin
      decoded.status = JobBusError;
    end else if (malformed) begin
      decoded.status = JobMalformed;
    end else if (unsupported) begin
      decoded.status = JobUnsupported;
    end else begin
      decoded.status = JobOk;
    end
  end

  // prefetch buffer
  // A job starts only once the ingress is idle. Samples of the last run
  // would otherwise reach the ring under the next job's D and NCO step.
  assign start = (state_q == JobIdle) && enable && prefetch_valid_q && ingress_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_valid_q <= 1'b0;
    end else if (desc_take) begin
      prefetch_valid_q <= desc_keep;
    end else if (start || (!enable && !job_held) || fatal) begin
      prefetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_take) begin
      prefetch_q <= decoded;
    end
  end

  // job state
  assign decide = (state_q == JobRun) && slots_idle_i && (track_done_i || abort_q || bus_error_q);
  // an abort in the cycle of the decision is lost because the decision clears it
  assign abort_take = abort_i && (state_q == JobRun) && (active_status_q == JobOk);

  always_comb begin
    state_next = state_q;
    case (state_q)
      JobIdle: begin
        if (start) begin
          state_next = JobRun;
        end
      end
      JobRun: begin
        if (decide) begin
          state_next = JobRecord;
        end
      end
      JobRecord: begin
        if (cmpl_ready_i) begin
          state_next = JobWait;
        end
      end
      JobWait: begin
        if (cmpl_fatal_i) begin
          state_next = JobFatal;
        end else if (cmpl_done_i) begin
          state_next = JobRetire;
        end
      end
      JobRetire: state_next = JobIdle;
      JobFatal:  state_next = JobFatal;
      default:   state_next = JobIdle;
    endcase
  end

  always_comb begin
    if (active_status_q != JobOk) begin
      final_status = active_status_q;
    end else if (bus_error_q) begin
      final_status = JobBusError;
    end else if (abort_q) begin
      final_status = JobAborted;
    end else begin
      final_status = JobOk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= JobIdle;
      active_status_q <= JobOk;
      abort_q         <= 1'b0;
      bus_error_q     <= 1'b0;
      final_status_q  <= JobOk;
      cmpl_valid_q    <= 1'b0;
    end else begin
      state_q <= state_next;
      if (start) begin
        active_status_q <= prefetch_q.status;
      end
      if (start || decide) begin
        abort_q     <= 1'b0;
        bus_error_q <= 1'b0;
      end else begin
        if (abort_take) begin
          abort_q <= 1'b1;
        end
        if (rec_bus_error_i && (state_q == JobRun)) begin
          bus_error_q <= 1'b1;
        end
      end
      if (decide) begin
        final_status_q <= final_status;
        cmpl_valid_q   <= 1'b1;
      end else if (cmpl_ready_i) begin
        cmpl_valid_q <= 1'b0;
      end
    end
  end

  // job parameters stay in place until the next job starts
  always_ff @(posedge clk_i) begin
    if (start) begin
      active_par_q   <= prefetch_q.par;
      active_index_q <= prefetch_q.index;
    end
  end

  // completion record
  always_ff @(posedge clk_i) begin
    if (decide) begin
      record_q    <= '0;
      record_q[0] <= {active_par_q.job_id, 8'd0, final_status, RecordCompletion};
      record_q[1] <= {counts_i.reported, counts_i.created};
      record_q[2] <= {counts_i.duplicate, counts_i.failed};
      record_q[3] <= {counts_i.aborted, counts_i.dropped};
      record_q[4] <= {skipped_i, retired_i};
      record_q[5] <= timebase_i[31:0];
      record_q[6] <= {16'd0, timebase_i[TimebaseW-1:32]};
      record_q[7] <= {20'd0, active_index_q};
    end
  end

  // events
  assign empty_wait = enable && idle_o && job_ring_empty_o && !fatal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_wait_q      <= 1'b0;
      ev_job_empty_q    <= 1'b0;
      ev_bus_error_q    <= 1'b0;
      ev_fatal_q        <= 1'b0;
      ev_job_rejected_q <= 1'b0;
    end else begin
      empty_wait_q <= empty_wait;
      ev_job_empty_q <= empty_wait && !empty_wait_q;
      ev_bus_error_q <= (state_q == JobWait) && cmpl_done_i && !cmpl_fatal_i &&
          (final_status_q == JobBusError);
      ev_fatal_q <= (state_q == JobWait) && cmpl_fatal_i;
      ev_job_rejected_q <= (state_q == JobWait) && cmpl_done_i && !cmpl_fatal_i &&
          ((final_status_q == JobMalformed) || (final_status_q == JobUnsupported));
    end
  end

  // outputs
  assign fetch_valid_o = fetch_valid_q;
  assign fetch_index_o = fetch_index_q;
  assign desc_ready_o = fetch_busy_q;
  assign cmpl_valid_o = cmpl_valid_q;
  assign cmpl_record_o = record_q;
  assign job_o = active_par_q;
  assign start_o = start;
  assign track_start_o = start && (prefetch_q.status == JobOk) &&
      (prefetch_q.par.job_type == JobTracking);
  assign search_start_o = start && (prefetch_q.status == JobOk) &&
      (prefetch_q.par.job_type != JobTracking);
  assign start_desc_o = prefetch_q;
  assign terminate_o = abort_q || bus_error_q;
  assign decide_o = decide;
  assign job_ci_advance_o = state_q == JobRetire;
  assign active_o = job_held;
  // the buffer is emptied in the cycle after the stop, which STATUS must not show
  assign prefetched_o = prefetch_valid_q && !fatal;
  assign fatal_o = fatal;
  assign idle_o = ((state_q == JobIdle) || (fatal && units_idle_i)) && !prefetch_valid_q &&
      !fetch_valid_q && !fetch_busy_q;
  assign job_ring_empty_o = job_pi_i == job_ci_i;
  assign active_job_id_o = job_held ? active_par_q.job_id : '0;
  assign ev_job_empty_o = ev_job_empty_q;
  assign ev_bus_error_o = ev_bus_error_q;
  assign ev_fatal_o = ev_fatal_q;
  assign ev_job_rejected_o = ev_job_rejected_q;

  // assertions
  logic [CountW+2:0] ended_sum;
  logic counts_saturated;

  assign ended_sum = (CountW + 3)'(counts_i.reported) + (CountW + 3)'(counts_i.failed) +
      (CountW + 3)'(counts_i.duplicate) + (CountW + 3)'(counts_i.dropped) +
      (CountW + 3)'(counts_i.aborted);
  assign counts_saturated = (counts_i.created == '1) || (counts_i.reported == '1) ||
      (counts_i.failed == '1) || (counts_i.duplicate == '1) || (counts_i.dropped == '1) ||
      (counts_i.aborted == '1);

  a_counts_add_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !decide || counts_saturated || (ended_sum == (CountW + 3)'(counts_i.created)))
  else $error("completion counts do not add up");

  a_desc_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !desc_valid_i || fetch_busy_q)
  else $error("descriptor without an outstanding fetch");

  a_cmpl_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cmpl_done_i || cmpl_fatal_i) || (state_q == JobWait))
  else $error("completion result without a written record");

  a_bus_error_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rec_bus_error_i || (state_q == JobRun))
  else $error("record bus error outside a running job");

  a_one_job_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fetch_issue && job_held) || (next_index != active_index_q))
  else $error("prefetch index equals the active job index");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  logic fetch_stall;
  logic cmpl_stall;

  // the engine withdraws its fetch request once it has stopped
  assign fetch_stall = fetch_valid_o && !fetch_ready_i && !fatal;
  assign cmpl_stall  = cmpl_valid_o && !cmpl_ready_i;

  a_fetch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_stall |=> fetch_valid_o)
  else $error("descriptor fetch request dropped");

  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_stall |=> $stable(fetch_index_o))
  else $error("descriptor fetch request changed");

  a_cmpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_stall |=> cmpl_valid_o)
  else $error("completion record dropped");

  a_cmpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_stall |=> $stable(cmpl_record_o))
  else $error("completion record changed");
`endif

endmodule
