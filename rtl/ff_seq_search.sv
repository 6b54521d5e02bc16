module ff_seq_search (
    input  logic                            clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            start_i,
    input  logic                            search_start_i,
    input  ff_seq_pkg::ff_seq_desc_t        desc_i,
    input  logic                            terminate_i,
    input  ff_pkg::ff_time_t                timebase_i,
    input  logic                            pss_idle_i,
    input  logic                            cand_idle_i,
    input  logic                            ingress_idle_i,
    input  logic                            path_idle_i,
    input  logic                            cand_done_i,
    input  logic                            cand_settled_i,
    input  logic                     [15:0] cand_retired_i,
    output logic                            search_run_o,
    output logic                            pss_run_o,
    output logic                            cand_start_o,
    output logic                            cand_clear_o,
    output logic                            cand_run_o,
    output ff_pkg::ff_sidx_t                cand_period_o,
    output logic                     [ 7:0] cand_cells_wanted_o,
    output logic                            taking_o,
    output logic                            accepting_o,
    output logic                            window_check_o,
    output logic                     [24:0] window_first_o,
    output logic                     [24:0] window_end_o,
    output ff_pkg::ff_sidx_t                grid_o,
    output logic signed              [31:0] point_nco_o,
    output ff_pkg::ff_phase_t               point_phase_o,
    output ff_seq_pkg::ff_point_t           point_index_o,
    output logic                            done_o,
    output ff_seq_pkg::ff_count_t           retired_o
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  localparam int unsigned WideW = TimebaseW;
  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = WideW - LowW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned HoldW = 2;
  localparam int unsigned WaitW = 2;

  // Lead and tail of a search interval in SSB-rate samples, to be scaled
  // by 2^D: two blocks before it and three after it for the PSS search. The
  // ingress runs four blocks longer, so that a window of an occurrence near
  // the interval end can still be captured when it is dispatched late.
  localparam int unsigned LeadBlocks = 512;
  localparam int unsigned TailBlocks = 768;
  localparam int unsigned IngressTail = 1024;
  localparam int unsigned PointMargin = 256;

  typedef enum logic [3:0] {
    PtIdle,
    PtSettle,
    PtAlign,
    PtGrid,
    PtOnTime,
    PtOffTime,
    PtWaitOn,
    PtOn,
    PtAdvOn,
    PtAdvOff,
    PtCheck,
    PtTail,
    PtDrain,
    PtNext,
    PtDone
  } point_state_e;

  typedef logic [WideW-1:0] wide_t;

  // job constants
  logic neighbour_q;
  logic [ShiftW-1:0] grid_shift_q;
  logic [WindowW-1:0] offset_q;
  logic [WindowW-1:0] length_q;
  logic [LowW-1:0] period_ssb_q;
  logic [LowW-1:0] lead_q;
  logic [LowW-1:0] tail_q;
  logic [LowW-1:0] offset_in_q;
  logic [LowW-1:0] length_in_q;
  logic [LowW-1:0] setup_q;
  logic [LowW-1:0] on_offset_q;
  logic [LowW-1:0] off_offset_q;
  wide_t start_q;
  logic [NumPeriodsW-1:0] num_periods_q;
  logic [WantedW-1:0] wanted_q;
  logic signed [31:0] raster_step_q;
  ff_phase_t raster_phase_q;

  // point state
  point_state_e state_q;
  point_state_e state_next;
  logic [RasterW-1:0] points_left_q;
  ff_point_t point_index_q;
  logic [NumPeriodsW-1:0] periods_left_q;
  logic halt_q;
  logic cand_start_q;
  logic clear_q;
  logic cand_run_q;
  logic [WaitW-1:0] run_wait_q;
  logic [WaitW-1:0] low_wait_q;
  logic [WaitW-1:0] wait_q;
  logic signed [31:0] nco_q;
  ff_phase_t phase_q;
  ff_count_t retired_q;
  logic halt_now;

  // grid engine
  ff_seq_grid_req_t grid_req;
  ff_seq_grid_rsp_t grid;
  wide_t base_q;

  // interval times and their compare with the timebase
  wide_t run_on_q;
  wide_t run_off_q;
  logic [HoldW-1:0] hold_q;
  logic on_reached_q;
  logic off_reached_q;
  logic on_late;
  logic off_late;
  logic on_reached;
  logic off_reached;

  // period grid in SSB-rate samples
  logic grid_on_q;
  logic grid_load_q;
  logic grid_step_q;
  ff_sidx_t grid_q;
  ff_sidx_t grid_next_q;
  ff_sidx_t now_ssb_q;
  ff_sidx_t grid_ahead;

  // ingress tail after each interval
  logic ingress_tail_q;
  ff_sidx_t tail_end_q;
  ff_sidx_t tail_left;

  // job constants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      neighbour_q    <= 1'b0;
      grid_shift_q   <= '0;
      offset_q       <= '0;
      length_q       <= '0;
      num_periods_q  <= '0;
      wanted_q       <= '0;
      start_q        <= '0;
      raster_step_q  <= '0;
      raster_phase_q <= '0;
    end else if (search_start_i) begin
      neighbour_q <= desc_i.par.job_type == JobNeighbour;
      grid_shift_q <= ShiftW'(desc_i.par.period_code) + ShiftW'(desc_i.par.scs);
      offset_q <= desc_i.window_offset;
      length_q <= desc_i.window_length;
      num_periods_q <= desc_i.num_periods;
      wanted_q <= desc_i.cells_wanted;
      start_q <= desc_i.start;
      raster_step_q <= desc_i.raster_nco_step;
      raster_phase_q <= desc_i.raster_phase_step;
    end
  end

  // the derived constants settle with those of the grid engine
  always_ff @(posedge clk_i) begin
    if (grid.settling) begin
      offset_in_q  <= neighbour_q ? LowW'(offset_q) << grid.dec : '0;
      length_in_q  <= neighbour_q ? LowW'(length_q) << grid.dec : grid.period;
      lead_q       <= (LowW'(LeadBlocks) << grid.dec) + grid.warmup + LowW'(OpenMargin);
      tail_q       <= (LowW'(TailBlocks) << grid.dec) + grid.delay;
      setup_q      <= lead_q + LowW'(PointMargin);
      on_offset_q  <= offset_in_q - lead_q;
      off_offset_q <= offset_in_q + length_in_q + tail_q;
    end
  end

  // The manager checks its period in every cycle, so it leaves reset with
  // the shortest legal one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_ssb_q <= LowW'(BasePeriod);
    end else if (grid.settling) begin
      period_ssb_q <= LowW'(BasePeriod) << grid_shift_q;
    end
  end

  // sums of the schedule, and the alignment of each point to the START grid
  always_comb begin
    grid_req       = '0;
    grid_req.add   = 1'b1;
    grid_req.align = state_q == PtAlign;
    grid_req.stay  = state_next == state_q;
    grid_req.a     = base_q;
    grid_req.base  = start_q;
    grid_req.setup = setup_q;
    case (state_q)
      PtGrid: begin
        grid_req.b = WideW'(grid.delay);
      end
      PtOnTime: begin
        grid_req.b = {{HighW{on_offset_q[LowW-1]}}, on_offset_q};
      end
      PtOffTime: begin
        grid_req.b = WideW'(off_offset_q);
      end
      PtAdvOn: begin
        grid_req.a = run_on_q;
        grid_req.b = WideW'(grid.period);
      end
      PtAdvOff: begin
        grid_req.a = run_off_q;
        grid_req.b = WideW'(grid.period);
      end
      default: begin
        grid_req.add = 1'b0;
      end
    endcase
  end

  ff_seq_grid u_grid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (search_start_i),
      .par_i     (desc_i.par),
      .timebase_i(timebase_i),
      .req_i     (grid_req),
      .rsp_o     (grid)
  );

  // a START ahead of the setup bound is the point's first period start
  always_ff @(posedge clk_i) begin
    if (grid.aligned) begin
      base_q <= grid.moved ? grid.total : start_q;
    end
  end

  // point schedule

  // The manager's done flag of the previous job may still be up until the
  // start of this job reaches it, so it counts only once the point runs.
  assign halt_now = terminate_i || (cand_done_i && (state_q >= PtWaitOn) && (state_q <= PtDrain));

  always_comb begin
    state_next = state_q;
    case (state_q)
      PtIdle: begin
        if (search_start_i) begin
          state_next = PtSettle;
        end
      end
      PtSettle: begin
        if (!grid.settling) begin
          state_next = PtAlign;
        end
      end
      PtAlign: begin
        if (grid.aligned) begin
          state_next = PtGrid;
        end
      end
      PtGrid: begin
        if (grid.done) begin
          state_next = PtOnTime;
        end
      end
      PtOnTime: begin
        if (grid.done) begin
          state_next = PtOffTime;
        end
      end
      PtOffTime: begin
        if (grid.done) begin
          state_next = PtWaitOn;
        end
      end
      PtWaitOn: begin
        if (on_reached) begin
          state_next = PtOn;
        end
      end
      PtOn: begin
        if (off_reached && (periods_left_q == NumPeriodsW'(1))) begin
          state_next = PtTail;
        end else if (off_reached) begin
          state_next = PtAdvOn;
        end
      end
      PtAdvOn: begin
        if (grid.done) begin
          state_next = PtAdvOff;
        end
      end
      PtAdvOff: begin
        if (grid.done) begin
          state_next = PtCheck;
        end
      end
      PtCheck: begin
        if (hold_q == '0) begin
          if (on_reached_q) begin
            state_next = PtOn;
          end else begin
            state_next = PtWaitOn;
          end
        end
      end
      PtTail: begin
        if ((wait_q == '0) && pss_idle_i) begin
          state_next = PtDrain;
        end
      end
      PtDrain: begin
        if ((wait_q == '0) && !ingress_tail_q && !cand_run_q && cand_idle_i && cand_settled_i &&
            path_idle_i && ingress_idle_i) begin
          if (halt_q || halt_now || (points_left_q == RasterW'(1))) begin
            state_next = PtDone;
          end else begin
            state_next = PtNext;
          end
        end
      end
      PtNext:  state_next = PtAlign;
      PtDone: begin
        if (search_start_i) begin
          state_next = PtSettle;
        end
      end
      default: state_next = PtIdle;
    endcase

    // an abort or an early end stops the search at once
    if ((halt_now || halt_q) && (state_q >= PtSettle) && (state_q < PtTail)) begin
      state_next = PtTail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PtIdle;
      points_left_q  <= '0;
      point_index_q  <= '0;
      periods_left_q <= '0;
      halt_q         <= 1'b0;
      cand_start_q   <= 1'b0;
      clear_q        <= 1'b0;
      wait_q         <= '0;
      nco_q          <= '0;
      phase_q        <= '0;
      retired_q      <= '0;
    end else begin
      state_q <= state_next;
      cand_start_q <= search_start_i;
      clear_q <= state_q == PtNext;
      if (start_i) begin
        nco_q   <= desc_i.par.nco_step;
        phase_q <= desc_i.par.symbol_phase_step;
      end else if (state_q == PtNext) begin
        nco_q   <= nco_q + raster_step_q;
        phase_q <= phase_q + raster_phase_q;
      end
      if (search_start_i) begin
        points_left_q <= (desc_i.par.job_type == JobNeighbour) ? RasterW'(1) : desc_i.raster_count;
        point_index_q <= '0;
        halt_q        <= 1'b0;
        retired_q     <= '0;
      end else begin
        if (halt_now && (state_q >= PtSettle) && (state_q < PtDone)) begin
          halt_q <= 1'b1;
        end
        if (state_q == PtNext) begin
          points_left_q <= points_left_q - RasterW'(1);
          point_index_q <= point_index_q + RasterW'(1);
        end
        // the manager's count is final once it has settled after the last outcome
        if ((state_q == PtDrain) && (state_next == PtDone)) begin
          retired_q <= cand_retired_i;
        end
      end
      if ((state_q == PtSettle) || (state_q == PtNext)) begin
        periods_left_q <= num_periods_q;
      end else if ((state_q == PtOn) && off_reached) begin
        periods_left_q <= periods_left_q - NumPeriodsW'(1);
      end
      if (state_next != state_q) begin
        wait_q <= '1;
      end else if (wait_q != '0) begin
        wait_q <= wait_q - WaitW'(1);
      end
    end
  end

  // interval times, recompared for two cycles after each change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_on_q  <= '0;
      run_off_q <= '0;
      hold_q    <= '0;
    end else begin
      if (grid.done && ((state_q == PtOnTime) || (state_q == PtAdvOn))) begin
        run_on_q <= grid.total;
      end
      if (grid.done && ((state_q == PtOffTime) || (state_q == PtAdvOff))) begin
        run_off_q <= grid.total;
      end
      if (grid.done && ((state_q == PtOnTime) || (state_q == PtAdvOn) ||
                        (state_q == PtOffTime) || (state_q == PtAdvOff))) begin
        hold_q <= '1;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - HoldW'(1);
      end
    end
  end

  // The new times are compared two cycles after they are formed, so the hold
  // keeps the result of the old ones from being used.
  ff_seq_reach u_on_time (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sample_i  (1'b1),
      .timebase_i(timebase_i),
      .time_i    (run_on_q),
      .reached_o (on_reached_q),
      .late_o    (on_late)
  );

  ff_seq_reach u_off_time (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sample_i  (1'b1),
      .timebase_i(timebase_i),
      .time_i    (run_off_q),
      .reached_o (off_reached_q),
      .late_o    (off_late)
  );

  assign on_reached  = on_reached_q && (hold_q == '0);
  assign off_reached = off_reached_q && (hold_q == '0);

  // period grid in SSB-rate samples, reloaded on the same grid at every point
  always_ff @(posedge clk_i) begin
    now_ssb_q <= LowW'(timebase_i >> grid.dec);
  end

  assign grid_ahead = now_ssb_q - grid_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grid_on_q   <= 1'b0;
      grid_load_q <= 1'b0;
      grid_step_q <= 1'b0;
      grid_q      <= '0;
      grid_next_q <= '0;
    end else begin
      grid_load_q <= (state_q == PtGrid) && grid.done;
      grid_step_q <= grid_on_q && !grid_step_q && !grid_load_q && !grid_ahead[LowW-1];
      if (search_start_i) begin
        grid_on_q <= 1'b0;
      end else if (grid_load_q) begin
        grid_on_q <= 1'b1;
      end
      if ((state_q == PtGrid) && grid.done) begin
        grid_q <= LowW'(grid.total >> grid.dec);
      end else if (grid_step_q) begin
        grid_q <= grid_next_q;
      end
      if (grid_load_q) begin
        grid_next_q <= grid_q + period_ssb_q;
      end else if (grid_step_q) begin
        grid_next_q <= grid_next_q + period_ssb_q;
      end
    end
  end

  // The manager runs with each search interval until the PSS search has
  // delivered its last block, and so flushes that block at once. Once
  // lowered, its run waits for the manager to go idle before it rises.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_run_q <= 1'b0;
      run_wait_q <= '0;
      low_wait_q <= '0;
    end else begin
      if (pss_run_o) begin
        run_wait_q <= '1;
      end else if (run_wait_q != '0) begin
        run_wait_q <= run_wait_q - WaitW'(1);
      end
      if (cand_run_q) begin
        low_wait_q <= '1;
      end else if (low_wait_q != '0) begin
        low_wait_q <= low_wait_q - WaitW'(1);
      end
      if (pss_run_o && !cand_run_q && (low_wait_q == '0) && cand_idle_i && !cand_start_q &&
          !clear_q) begin
        cand_run_q <= 1'b1;
      end else if (!pss_run_o && (run_wait_q == '0) && pss_idle_i) begin
        cand_run_q <= 1'b0;
      end
    end
  end

  // the ingress tail, counted in SSB-rate samples from the end of the PSS run
  assign tail_left = tail_end_q - now_ssb_q;

  // The tail is armed throughout the run, so the ingress sees no gap when
  // the PSS search stops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_tail_q <= 1'b0;
      tail_end_q     <= '0;
    end else begin
      if (pss_run_o) begin
        tail_end_q <= now_ssb_q + LowW'(IngressTail);
      end
      if (halt_q || search_start_i) begin
        ingress_tail_q <= 1'b0;
      end else if (pss_run_o) begin
        ingress_tail_q <= 1'b1;
      end else if (tail_left[LowW-1]) begin
        ingress_tail_q <= 1'b0;
      end
    end
  end

  // outputs
  assign pss_run_o = (state_q == PtOn) || (state_q == PtAdvOn) || (state_q == PtAdvOff) ||
      (state_q == PtCheck);
  assign search_run_o = pss_run_o || ingress_tail_q;
  assign cand_start_o = cand_start_q;
  assign cand_clear_o = clear_q;
  assign cand_run_o = cand_run_q;
  assign cand_period_o = period_ssb_q;
  assign cand_cells_wanted_o = wanted_q;
  assign taking_o = (state_q >= PtWaitOn) && (state_q <= PtDrain);
  assign accepting_o = (state_q >= PtWaitOn) && (state_q <= PtDrain) && !halt_q && !halt_now;
  assign window_check_o = neighbour_q;
  assign window_first_o = 25'(offset_q);
  assign window_end_o = 25'(offset_q) + 25'(length_q);
  assign grid_o = grid_q;
  assign point_nco_o = nco_q;
  assign point_phase_o = phase_q;
  assign point_index_o = point_index_q;
  assign done_o = state_q == PtDone;
  assign retired_o = retired_q;

  logic unused;
  assign unused = ^{desc_i.status, desc_i.index, desc_i.num_cells, desc_i.cells, on_late, off_late};

  // assertions
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !search_start_i || (state_q == PtIdle) || (state_q == PtDone))
  else $error("search job started while a search ran");

  a_run_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !search_run_o || grid_on_q)
  else $error("search ran before its grid.period grid was set");

  a_point_neighbour :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !neighbour_q || (point_index_q == '0))
  else $error("neighbour job left its only raster point");

  a_clear_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cand_start_o || cand_clear_o) || (!cand_run_o && cand_settled_i))
  else $error("candidate lists cleared while the manager runs or settles");

endmodule
