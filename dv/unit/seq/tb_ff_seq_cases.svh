// scenarios of tb_ff_seq, included inside the module

longint rel_cycle;
longint abort_at;
longint valid_rise;
logic   cmpl_valid_q;

always @(posedge clk) begin
  if (!rst_n) begin
    rel_cycle    <= 0;
    cmpl_valid_q <= 1'b0;
    ctrl.abort   <= 1'b0;
  end else begin
    rel_cycle    <= rel_cycle + 1;
    cmpl_valid_q <= cmpl_valid;
    if (cmpl_valid && !cmpl_valid_q && (valid_rise < 0)) begin
      valid_rise <= rel_cycle;
    end
    ctrl.abort <= (rel_cycle + 1 == abort_at);
  end
end

task automatic set_defaults();
  sample_gap = 1;
  fetch_latency = 5;
  fetch_ready_pct = 70;
  cmpl_ready_pct = 60;
  cmpl_latency = 8;
  half_range = 16;
  late_delay = 0;
  cg_override = '0;
  terminate_expected = 1'b0;
  latency_low = '{10, 10, 10, 10, 5};
  latency_high = '{40, 30, 30, 20, 15};
  for (int i = 0; i < 64; i++) begin
    ssb_table[i] = 20'(1000 + 1500 * (i % 8) + 37 * (i / 8));
  end
endtask

task automatic start_phase(input string name, input logic [31:0] seed);
  $display("phase %s at cycle %0d", name, cycle);
  rng = seed;
  valid_rise = -1;
  abort_at = -1;
  hard_reset();
endtask

task automatic enable_block();
  @(negedge clk);
  ctrl.enable = 1'b1;
  @(posedge clk);
endtask

task automatic disable_block();
  @(negedge clk);
  ctrl.enable = 1'b0;
endtask

// a tracking job whose first window lies a little past the setup lead
function automatic job_t near_job(input int id, input int cells, input int periods, input int dec);
  job_t   j;
  longint base;
  j = tracking_job(id, cells, periods, dec, 0);
  base = longint'(timebase) + setup_lead(j) + 3000 - (longint'(ssb_table[0]) << dec);
  j.half_frame = base;
  return j;
endfunction

// rejected descriptors through a ring of four entries
task automatic case_rejects();
  job_t j;
  int   posted;
  int   expect_rejected;
  start_phase("rejects", 32'h1234_5678);
  ctrl.job_size = 13'd4;
  enable_block();
  wait_cycles(20);
  if (empty_events != 1) fail("no JOB_EMPTY event when enabled with an empty ring");
  posted = 0;
  expect_rejected = 0;
  for (int n = 0; n < 22; n++) begin
    j = tracking_job(16'h100 + n, 1, 1, 0, 0);
    j.tracking = 1'b0;
    j.kind = 1;
    j.status = JobMalformed;
    j.cells_wanted = 32;
    stage_desc(j);
    case (n)
      0: begin
        // an initial job at 240 kHz needs FR2, and word 9 is reserved
        stage[1][2:0] = 3'd4;
        if (HasFr2) begin
          stage[9] = 32'h8000_0000;
        end else begin
          j.status = JobUnsupported;
        end
      end
      1: begin
        // a neighbour window past the end of its 5 ms period
        stage[0][3:0] = 4'd2;
        stage[6] = 32'd100;
        stage[7] = 32'd19101;
      end
      2:  stage[0][3:0] = 4'd5;
      3:  stage[0][4] = 1'b1;
      4:  stage[1][2:0] = 3'd2;
      5:  stage[1][6:4] = 3'd7;
      6:  stage[1][9:8] = 2'd3;
      7:  stage[1][12:10] = 3'd6;
      8:  stage[1][31:24] = 8'd0;
      9:  stage[6][15:0] = 16'd0;
      10: stage[30] = 32'h1;
      11: begin
        j.tracking = 1'b1;
        stage_desc(j);
        stage[6][3:0] = 4'd0;
      end
      12: begin
        j.tracking = 1'b1;
        stage_desc(j);
        stage[6][3:0] = 4'd9;
      end
      13: begin
        j.tracking = 1'b1;
        stage_desc(j);
        // a six-bit SSB_INDEX always fits a table of 64
        if (TableLen < 64) begin
          stage[8][21:16] = 6'(TableLen);
        end else begin
          stage[8][12] = 1'b1;
        end
      end
      14: begin
        j.tracking = 1'b1;
        stage_desc(j);
        stage[7][5] = 1'b1;
      end
      15: begin
        // the tracking option removed, or 120 kHz without FR2
        j.tracking = 1'b1;
        stage_desc(j);
        if (HasTrack) begin
          stage[1][2:0] = 3'd3;
          j.status = HasFr2 ? JobMalformed : JobUnsupported;
          if (HasFr2) stage[3][20] = 1'b1;
        end else begin
          j.status = JobUnsupported;
        end
      end
      16: begin
        // an empty neighbour window
        stage[0][3:0] = 4'd2;
        stage[6] = 32'd100;
        stage[7] = 32'd0;
      end
      17: begin
        // a neighbour window with bits set above its 24-bit length
        stage[0][3:0] = 4'd2;
        stage[6] = 32'd100;
        stage[7] = 32'h0100_0010;
      end
      18: begin
        // a search job must want 1 to 32 cells
        stage[3][31:24] = 8'd0;
      end
      19: begin
        stage[0][3:0] = 4'd2;
        stage[3][31:24] = 8'd33;
        stage[6] = 32'd100;
        stage[7] = 32'd800;
      end
      20: j.status = JobBusError;
      default: begin
        j.status = JobBusError;
        j.job_id = 0;
      end
    endcase
    j.tracking = 1'b0;
    if ((j.status == JobMalformed) || (j.status == JobUnsupported)) begin
      expect_rejected++;
    end
    post(j, n >= 20, n == 20);
    posted++;
    // firmware keeps one entry free
    if (posted % 3 == 0) begin
      wait_completions(posted, 3000);
      wait_cycles(40);
    end
  end
  wait_completions(posted, 3000);
  wait_idle(2000);
  wait_cycles(20);
  if (ctrl.job_ci != ctrl.job_pi) fail("JOB_CI did not reach JOB_PI");
  if (rejected_events != expect_rejected) begin
    fail($sformatf("%0d JOB_REJECTED events, expected %0d", rejected_events, expect_rejected));
  end
  if (bus_error_events != 2) fail("BUS_ERROR events for descriptor read errors");
  if (empty_events != 1 + (posted + 2) / 3) begin
    fail($sformatf("%0d JOB_EMPTY events, expected %0d", empty_events, 1 + (posted + 2) / 3));
  end
endtask

// one cell over several periods, drift from consecutive reports
task automatic case_track_one(input int dec, input int periods, input logic far_past);
  job_t j;
  start_phase($sformatf("track one cell, %0d stages", dec), 32'h0bad_cafe + dec);
  enable_block();
  j = near_job(16'h200 + dec, 1, periods, dec);
  // the first expectation plus G(D) leaves the largest remainder below 2^D
  j.half_frame = j.half_frame +
      (((longint'(1) << dec) - 1 - ((longint'(j.half_frame) + group_delay(dec)) %
                                    (longint'(1) << dec))) % (longint'(1) << dec));
  if (far_past) begin
    j.half_frame = j.half_frame - 64'd1_000_000_003 * 97;
  end
  // drift +3, then the lower limit, the floor of -1/4 at the limit, the
  // upper limit, and a stale window that breaks the run of reports
  row_code = '{
      PlanReport,
      PlanReport,
      PlanReport,
      PlanIdentFail,
      PlanReport,
      PlanReport,
      PlanReport,
      PlanReport,
      PlanStale,
      PlanReport,
      PlanReport,
      PlanReport,
      PlanReport,
      PlanReport,
      PlanReport,
      PlanReport
  };
  row_offset = '{8, 12, -300, 0, 5, -1, 300, 290, 0, -7, 9, 0, 0, 0, 0, 0};
  plan_set(0);
  // words of unused cells are ignored
  stage_desc(j);
  stage[11] = 32'hffff_ffff;
  stage[12] = 32'h1234_5678;
  post(j, 1'b0, 1'b0);
  wait_completions(1, 40000 + periods * (19200 << dec));
  wait_idle(2000);
  if ((periods >= 8) && (drift_clamps != 4))
    fail($sformatf("the drift limits were reached %0d times", drift_clamps));
  if ((periods >= 9) && (stale_answers != 1)) fail("the stale window was not requested");
endtask

// eight cells with every kind of end
task automatic case_track_eight();
  job_t j;
  start_phase("track eight cells", 32'h8888_0001);
  cg_override = ff_gate_mask_t'(1) << GatePss;
  ctrl.cg_override = cg_override;
  enable_block();
  j = near_job(16'h300, 8, 3, 0);
  // tracking jobs ignore CELLS_WANTED
  j.cells_wanted = 255;
  row_code = '{PlanReport, PlanReport, PlanReport, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  row_offset = '{3, -2, 40, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  plan_set(0);
  row_code = '{PlanFreqFail, PlanReport, PlanDmrsFail, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  plan_set(1);
  row_code   = '{PlanStale, PlanReport, PlanReport, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  row_offset = '{0, 17, 19, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  plan_set(2);
  row_code = '{PlanDropWait, PlanReport, PlanDropFlight, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  plan_set(3);
  row_code = '{PlanDropCollide, PlanIdentFail, PlanReport, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  plan_set(4);
  row_code   = '{PlanBadBlock, PlanReport, PlanReport, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  row_offset = '{0, -70, -90, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  plan_set(5);
  row_offset = '{1000, -1000, 600, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  plan_set(6);
  row_code   = '{PlanReport, PlanDropCollide, PlanReport, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  row_offset = '{-34, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  plan_set(7);
  post_job(j);
  wait_completions(1, 80000);
  wait_idle(2000);
  if (overrun_events != 5) begin
    fail($sformatf("%0d overrun counts, expected 5", overrun_events));
  end
  if (collisions != 2) fail($sformatf("%0d kills met a unit end, expected 2", collisions));
  if (last_counts[0] != 23) fail("eight cells over three periods less one stale window");
endtask

// abort with candidates in flight
task automatic case_abort_flight();
  job_t j;
  int   live;
  int   waited;
  start_phase("abort in flight", 32'habcd_0001);
  latency_low  = '{300, 200, 200, 100, 50};
  latency_high = '{600, 400, 400, 200, 100};
  enable_block();
  j = near_job(16'h400, 8, 4, 0);
  post_job(j);
  waited = 0;
  live   = 0;
  while ((live < 3) && (waited < 60000)) begin
    @(posedge clk);
    waited++;
    live = 0;
    for (int s = 0; s < 8; s++) begin
      live += int'(slot_live[s]);
    end
  end
  if (live < 3) fail("fewer than three candidates in flight");
  abort_status = JobAborted;
  terminate_expected = 1'b1;
  abort_at = rel_cycle + 2;
  wait_cycles(4);
  for (int n = 0; n < 200; n++) begin
    @(posedge clk);
    if (win_open_valid) fail("window opened after the abort");
  end
  wait_completions(1, 20000);
  wait_idle(2000);
  if (last_counts[4] < 3) fail("fewer than three candidates aborted");
endtask

// A job aborted while its window captures completes within a few cycles,
// while the ingress still drains. The prefetched job behind it has another
// D, NCO step and exponent floor, which must wait until the ingress is idle.
task automatic case_abort_job_change();
  job_t a;
  job_t b;
  int waited;
  start_phase("abort before a job of another decimation", 32'h0d1f_0001);
  cmpl_ready_pct = 100;
  cmpl_latency = 0;
  enable_block();
  a = near_job(16'h700, 1, 1, 0);
  post_job(a);
  b = near_job(16'h701, 1, 1, 2);
  stage_desc(b);
  stage[2] = 32'h0400_0123;
  stage[3][19:16] = 4'd3;
  post(b, 1'b0, 1'b0);
  waited = 0;
  while (!(ingress_run && prefetched) && (waited < 20000)) begin
    @(posedge clk);
    waited++;
  end
  if (!ingress_run) fail("the first window never started the ingress");
  wait_cycles(60);
  if (!ingress_run || !slot_live[0]) fail("the first window is not capturing at the abort");
  abort_status = JobAborted;
  terminate_expected = 1'b1;
  abort_at = rel_cycle + 2;
  wait_completions(1, 2000);
  terminate_expected = 1'b0;
  if (last_counts[4] != 1) fail("the capturing candidate was not aborted");
  wait_completions(2, 60000);
  wait_idle(2000);
  if (last_counts[1] != 1) fail("the job after the abort did not report its cell");
endtask

// abort around the completion decision of a one-period job
task automatic case_abort_decision();
  job_t j;
  longint decision;
  int offsets[4];
  offsets = '{-2, -1, 0, 1};
  start_phase("abort decision baseline", 32'hdec1_0000);
  enable_block();
  j = near_job(16'h500, 1, 1, 0);
  post_job(j);
  wait_completions(1, 30000);
  decision = valid_rise - 1;
  wait_idle(2000);
  for (int i = 0; i < 4; i++) begin
    start_phase($sformatf("abort at decision %0d", offsets[i]), 32'hdec1_0000);
    enable_block();
    j = near_job(16'h500, 1, 1, 0);
    post_job(j);
    abort_at = decision + offsets[i];
    abort_status = (offsets[i] < 0) ? JobAborted : JobOk;
    wait_completions(1, 30000);
    if (valid_rise - 1 != decision) begin
      fail($sformatf("replay decided at %0d, baseline %0d", valid_rise - 1, decision));
    end
    wait_idle(2000);
  end
endtask

// ENABLE cleared with a prefetched descriptor and with a read outstanding
task automatic case_enable();
  job_t a;
  job_t b;
  job_t c;
  ff_ring_index_t b_index;
  int fetches;
  int waited;
  start_phase("enable with prefetch", 32'h0e0e_0001);
  enable_block();
  a = near_job(16'h600, 1, 2, 0);
  b = near_job(16'h601, 1, 1, 0);
  b.half_frame = a.half_frame + 2 * 19200;
  post_job(a);
  b_index = ctrl.job_pi;
  post_job(b);
  waited = 0;
  while (!(active && prefetched) && (waited < 5000)) begin
    @(posedge clk);
    waited++;
  end
  if (!(active && prefetched)) fail("second job not prefetched");
  disable_block();
  wait_completions(1, 60000);
  fetches = fetch_count;
  wait_cycles(400);
  if (prefetched) fail("prefetched descriptor kept with ENABLE clear and no job");
  if (active) fail("job started with ENABLE clear");
  if (fetch_count != fetches) fail("descriptor fetched with ENABLE clear");
  if (ctrl.job_ci != b_index) fail("JOB_CI moved past the discarded descriptor");
  // the discarded job is fetched again once enabled, well past its old schedule
  b = head_job();
  b.half_frame = longint'(timebase) + setup_lead(b) + 3000 - longint'(ssb_table[0]);
  expected[expected_head%32] = b;
  stage_desc(b);
  store(int'(b_index));
  enable_block();
  wait_completions(2, 60000);
  wait_idle(2000);

  // read outstanding while ENABLE clears, no job active
  fetch_latency = 60;
  c = quick_job(16'h602);
  fetches = fetch_count;
  post_job(c);
  waited = 0;
  while ((fetch_count == fetches) && (waited < 2000)) begin
    @(posedge clk);
    waited++;
  end
  disable_block();
  wait_cycles(150);
  if (prefetched || active || (completions != 2)) fail("descriptor kept after ENABLE cleared");
  fetch_latency = 5;
  enable_block();
  wait_completions(3, 3000);
  wait_idle(2000);

  // ENABLE cleared and set again while a read is outstanding, after firmware
  // moved JOB_CI past the entry, so the late descriptor must not run
  fetch_latency = 60;
  c.job_id = 16'h603;
  fetches = fetch_count;
  post_job(c);
  waited = 0;
  while ((fetch_count == fetches) && (waited < 2000)) begin
    @(posedge clk);
    waited++;
  end
  disable_block();
  wait_cycles(5);
  @(negedge clk);
  ctrl.job_ci = ctrl.job_pi;
  expected_head++;
  c.job_id = 16'h604;
  fetch_latency = 5;
  post_job(c);
  enable_block();
  wait_completions(4, 3000);
  wait_idle(2000);
endtask

// the first period on both sides of the setup lead
task automatic case_first_period();
  job_t   j;
  longint predicted_start;
  start_phase("first period", 32'hf157_0001);
  fetch_ready_pct = 100;
  cmpl_ready_pct  = 100;
  for (int side = 0; side < 2; side++) begin
    j = tracking_job(16'ha00 + side, 1, 1, 0, 0);
    // Enable two samples after the post and start about ten cycles later.
    // Period 1 lies 10 samples short of the lead or 250 past it.
    predicted_start = longint'(timebase) + 4 + 24;
    j.half_frame = predicted_start + setup_lead(j) - longint'(ssb_table[0]) +
        ((side == 0) ? -10 : 250) - ((side == 0) ? 0 : period_samples(j));
    post_job(j);
    enable_block();
    wait_completions(side + 1, 40000);
    if (model_first_period_k != 1) begin
      fail($sformatf("first period %0d on side %0d of the setup lead", model_first_period_k, side));
    end
    disable_block();
    wait_idle(2000);
  end
endtask

// the first expectation exactly at the setup lead, so the first period is period 0
task automatic case_first_period_zero();
  job_t j;
  // Hold the timebase while the cell is set up, so the distance to the lead is exactly zero
  // whichever cycle the engine reads the timebase in.
  sample_gap = 1 << 20;
  start_phase("first period at the setup lead", 32'hf157_0002);
  fetch_ready_pct = 100;
  cmpl_ready_pct = 100;
  j = tracking_job(16'ha10, 1, 2, 0, 0);
  j.half_frame = longint'(timebase) + setup_lead(j) - (longint'(ssb_table[cell_index(0)]) << j.dec);
  post_job(j);
  enable_block();
  wait_cycles(400);
  if (!active) fail("the job at the setup lead did not start");

  // release the timebase
  @(negedge clk);
  sample_gap = 1;
  wait_completions(1, 40000 + 2 * period_samples(j));
  if (model_first_period_k != 0) begin
    fail($sformatf("first period %0d at the setup lead", model_first_period_k));
  end
  disable_block();
  wait_idle(2000);
endtask

// The smallest HALF_FRAME whose first period is period 0 puts the expectation exactly at the
// setup lead, with the timebase running at two samples per cycle. It is found by bisection
// from four points of a ring block, so one of them leaves the least time before the open.
task automatic case_first_period_running();
  job_t   j;
  longint posted_at;
  int     low;
  int     high;
  int     middle;
  int     id;
  start_phase("first period at the setup lead, timebase running", 32'hf157_0003);
  fetch_ready_pct = 100;
  cmpl_ready_pct  = 100;
  enable_block();
  id = 16'ha20;
  for (int block_point = 0; block_point < 256; block_point += 64) begin
    low  = -64;
    high = 192;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      j = tracking_job(id, 1, 1, 0, 0);
      id++;

      // post at the same point of a block every time
      while ((longint'(timebase) & 255) != block_point) @(posedge clk);
      posted_at = longint'(timebase);
      j.half_frame = posted_at + setup_lead(j) - (longint'(ssb_table[cell_index(0)]) << j.dec) +
          middle;
      post_job(j);
      wait_completions(completions + 1, 40000);
      wait_idle(2000);
      if (model_first_period_k == 0) begin
        high = middle;
      end else begin
        low = middle;
      end
    end
    if ((low == -64) || (high == 192)) begin
      fail($sformatf(
           "no period 0 boundary between offsets -64 and 192 at block point %0d", block_point));
    end
  end
  disable_block();
endtask

// the completion record write fails
task automatic case_fatal();
  job_t j;
  ff_ring_index_t ci;
  int fetches;
  int empty;
  start_phase("completion write failure", 32'hfa7a_0001);
  enable_block();
  j = quick_job(16'h700);
  cmpl_fail_next = 1'b1;
  post_job(j);
  j.job_id = 16'h701;
  post_job(j);
  post_job(j);
  wait_completions(1, 3000);
  wait_cycles(100);
  ci = ctrl.job_ci;
  fetches = fetch_count;
  if (!fatal || (fatal_events != 1)) fail("FATAL not reported");
  // the job behind the failed one was prefetched and is dropped
  if (active || prefetched || !idle || (active_job_id != '0)) begin
    fail($sformatf("STATUS after FATAL: active %0b prefetched %0b idle %0b job %0h", active,
                   prefetched, idle, active_job_id));
  end
  empty = empty_events;
  ctrl.job_pi = ctrl.job_ci;
  for (int n = 0; n < 1500; n++) begin
    @(posedge clk);
    if (cmpl_valid || fetch_valid || job_ci_advance) fail("engine ran after FATAL");
    if (!idle || (kill != '0)) fail("not idle after FATAL");
  end
  if ((ctrl.job_ci != ci) || (fetch_count != fetches) || !fatal) fail("FATAL state left");
  if (empty_events != empty) fail("JOB_EMPTY raised after FATAL");
endtask

// a cell record write fails while other candidates are in flight
task automatic case_record_error();
  job_t j;
  start_phase("record bus error", 32'hb0b0_0001);
  latency_low  = '{400, 200, 200, 100, 50};
  latency_high = '{700, 300, 300, 150, 60};
  enable_block();
  j = near_job(16'h800, 4, 2, 0);
  for (int c = 0; c < 4; c++) begin
    ssb_table[cell_index(c)] = 20'(1000 + 300 * c);
  end
  j = near_job(16'h800, 4, 2, 0);
  plan_code[0][0] = PlanBusError;
  // cell 0 fails its record while cells 1 to 3 are still in the pipeline
  abort_status = JobBusError;
  terminate_expected = 1'b1;
  post_job(j);
  wait_completions(1, 60000);
  wait_idle(2000);
  if (bus_error_events != 1) fail("BUS_ERROR event for a record write error");
  if (last_counts[4] < 2) fail("no other candidate in flight at the record bus error");
endtask

// datapath enables over whole periods at the real sample rate of 15 kHz
// with no halfband stage, 96 cycles per input sample
task automatic case_power();
  job_t j;
  longint start_cycles;
  longint start_active;
  longint span;
  real share;
  start_phase("tracking power", 32'h5a5a_0001);
  sample_gap   = 192;
  latency_low  = '{1200, 800, 1300, 1300, 200};
  latency_high = '{1500, 1000, 1500, 1500, 400};
  enable_block();
  j = near_job(16'h900, 1, 1, 0);
  j.period_code = 2;
  start_cycles = total_cycles;
  start_active = active_cycles;
  span = period_samples(j) * 96;
  post_job(j);
  wait_completions(1, int'(span));
  while (total_cycles - start_cycles < span) begin
    @(posedge clk);
  end
  share = 100.0 * real'(active_cycles - start_active) / real'(total_cycles - start_cycles);
  $display("tracking power: enables active in %0.3f%% of %0d cycles", share,
           total_cycles - start_cycles);
  if (share > 3.0) fail($sformatf("tracking enables active in %0.3f%% of cycles", share));
  wait_idle(2000);
endtask

// search jobs at 15 kHz with no halfband stage, 5 ms periods of 19,200 samples
function automatic job_t search_base(input int id, input int kind, input int periods);
  job_t j;
  j = '0;
  j.job_id = id;
  j.status = JobOk;
  j.kind = kind;
  j.num_periods = periods;
  j.nco_step = 32'h1000_0000;
  j.symbol_phase = 32'h1234;
  j.raster_nco = 32'hfedc_ba98;
  j.raster_phase = 32'h0f0f;
  j.cells_wanted = 32;
  return j;
endfunction

task automatic search_defaults();
  latency_low  = '{10, 10, 10, 40, 5};
  latency_high = '{40, 30, 30, 60, 15};
  ctrl.search_dominance = 8'd10;
endtask

function automatic int live_count();
  int live;
  live = 0;
  for (int s = 0; s < 8; s++) begin
    live += int'(slot_live[s]);
  end
  return live;
endfunction

// three raster points of two periods with every end, duplicates within a
// period, across periods and across points, and retries pending at each end
task automatic case_search_initial();
  job_t j;
  start_phase("initial search", 32'h5eac_0001);
  search_defaults();
  enable_block();
  j = search_base(16'hb00, 1, 2);
  j.raster_count = 3;
  j.start = longint'(timebase) + 4000;
  entry_add(0, 2400, 2000, 100, PlanReport);
  entry_add(0, 2450, 2100, 100, PlanReport);
  entry_add(0, 2800, 2400, 100, PlanReport);
  entry_add(0, 2900, 2010, 101, PlanReport);
  entry_add(0, 5400, 5000, 200, PlanIdentFail);
  entry_add(0, 6400, 6000, 201, PlanDmrsFail);
  entry_add(0, 7400, 7000, 202, PlanFreqFail);
  entry_add(0, 8400, 8000, 203, PlanStale);
  entry_add(0, 9400, 9000, 204, PlanDropWait);
  entry_add(0, 21700, 21250, 100, PlanReport);
  entry_add(0, 31500, 31200, 300, PlanReport);
  // dispatched after the PSS search of the point has stopped
  entry_add(0, 2 * 19200 + TailBlocks + 20, 37900, 301, PlanReport);
  e_when[11] = 1;
  // the phase of the first cell again, five samples later
  entry_add(1, 0, 5, 100, PlanReport);
  e_align[12] = 0;
  entry_add(1, 4400, 4000, 400, PlanReport);
  entry_add(1, 4500, 4100, 401, PlanIdentFail);
  entry_add(1, 27600, 27200, 402, PlanReport);
  entry_add(2, 3400, 3000, 500, PlanReport);
  entry_add(2, 22610, 22210, 500, PlanReport);
  entry_add(2, 15400, 15000, 501, PlanDmrsFail);
  // one cell either side of a period start, a duplicate across the wrap
  entry_add(0, 19550, 19150, 700, PlanReport);
  entry_add(0, 19700, 19280, 700, PlanReport);
  post_job(j);
  wait_completions(1, 200000);
  wait_idle(2000);
  if (point_index != 2) fail($sformatf("%0d raster points ran, expected 3", point_index + 1));
  if (last_duplicate != 5) fail($sformatf("%0d duplicates, expected 5", last_duplicate));
  if (last_retired != 4) fail($sformatf("%0d retired entries, expected 4", last_retired));
  if ((last_counts[3] != 1) || (stale_answers != 1)) fail("one drop and one stale window expected");
  if (last_counts[0] != 20) fail($sformatf("%0d candidates created, expected 20", last_counts[0]));
  if (last_counts[1] != 9) fail($sformatf("%0d candidates reported, expected 9", last_counts[1]));
endtask

// early termination once two cells are reported, the second in point 1
task automatic case_search_early();
  job_t j;
  longint done_at;
  start_phase("early termination", 32'h5eac_0002);
  search_defaults();
  enable_block();
  j = search_base(16'hb10, 1, 2);
  j.raster_count = 3;
  j.cells_wanted = 2;
  j.start = longint'(timebase) + 4000;
  entry_add(0, 2400, 2000, 10, PlanReport);
  entry_add(0, 6400, 6000, 11, PlanFreqFail);
  entry_add(1, 2400, 2000, 20, PlanReport);
  entry_add(1, 2700, 2200, 21, PlanReport);
  entry_add(1, 9400, 9000, 22, PlanReport);
  entry_add(2, 2400, 2000, 30, PlanReport);
  post_job(j);
  while (!cand_done && (completions == 0)) begin
    @(posedge clk);
  end
  stopping = 1'b1;
  done_at = longint'(timebase);
  wait_cycles(40);
  if (pss_run || cand_run) fail("search still running after the manager was done");
  wait_completions(1, 100000);
  wait_idle(2000);
  if (point_index != 1) fail($sformatf("search reached point %0d after its early end", point_index));
  if (last_counts[1] != 3) fail($sformatf("%0d reported, expected 3", last_counts[1]));
  if ((e_state[4] != EntryIdle) || (e_state[5] != EntryIdle)) fail("dispatched after the end");
  if (last_end_time < done_at) fail("job ended before the candidate in flight");
endtask

// abort with candidates in flight and a dispatch under evaluation
task automatic case_search_abort();
  job_t j;
  int waited;
  start_phase("search abort", 32'h5eac_0003);
  search_defaults();
  latency_low  = '{300, 200, 200, 100, 50};
  latency_high = '{600, 400, 400, 200, 100};
  enable_block();
  j = search_base(16'hb20, 1, 2);
  j.raster_count = 2;
  j.start = longint'(timebase) + 4000;
  for (int e = 0; e < 5; e++) begin
    entry_add(0, 2500 + 10 * e, 2000 + 100 * e, 40 + e, PlanReport);
  end
  entry_add(0, 3700, 3300, 45, PlanReport);
  entry_add(1, 2400, 2000, 50, PlanReport);
  post_job(j);
  waited = 0;
  while ((e_state[5] != EntrySent) && (waited < 100000)) begin
    @(posedge clk);
    waited++;
  end
  if (live_count() < 3) fail("fewer than three candidates in flight at the abort");
  abort_status = JobAborted;
  terminate_expected = 1'b1;
  stopping = 1'b1;
  abort_at = rel_cycle + 1;
  wait_cycles(3);
  for (int n = 0; n < 200; n++) begin
    @(posedge clk);
    if (win_open_valid) fail("window opened after the abort");
  end
  wait_completions(1, 20000);
  wait_idle(2000);
  if (last_counts[4] < 3) fail("fewer than three candidates aborted");
  if (point_index != 0) fail("second point started after the abort");
  if (e_state[6] != EntryIdle) fail("dispatched after the abort");
endtask

// one raster point searched only inside a window of each period
task automatic case_search_neighbour();
  job_t j;
  longint start_cycles;
  longint pss_cycles;
  real share;
  start_phase("neighbour search", 32'h5eac_0004);
  search_defaults();
  enable_block();
  j = search_base(16'hb30, 2, 3);
  j.window_offset = 6000;
  j.window_length = 3000;
  // a START eleven periods old, so the first period is found by the division
  j.start = longint'(timebase) + 5000 - 11 * 19200;
  entry_add(0, 7400, 7000, 600, PlanReport);
  // outside the window
  entry_add(0, 2400, 2000, 610, PlanRefuse);
  entry_add(0, 8900, 8500, 601, PlanIdentFail);
  // dispatched ahead of its occurrence while the ingress is stopped
  entry_add(0, 19200 + 6500 - 1500, 19200 + 6500, 602, PlanReport);
  e_when[3] = 2;
  // written by the previous run of the ingress, dispatched after it stopped
  entry_add(0, 11500, 8900, 604, PlanReport);
  e_when[4] = 2;
  // a window of period 0 that the ingress no longer holds in period 1
  entry_add(0, 19200 + 11000, 8800, 605, PlanRefuse);
  e_when[5] = 2;
  // the first cell again, ten samples later, in period 2
  entry_add(0, 2 * 19200 + 7400, 2 * 19200 + 7010, 600, PlanReport);
  // dispatched after the PSS search of the last window stopped
  entry_add(0, 2 * 19200 + 9000 + TailBlocks + 30, 2 * 19200 + 8900, 603, PlanReport);
  e_when[7] = 1;
  // outside the window of period 1
  entry_add(0, 19200 + 12400, 19200 + 12000, 611, PlanRefuse);
  start_cycles = total_cycles;
  pss_cycles = 0;
  post_job(j);
  while (completions == 0) begin
    @(posedge clk);
    if (pss_run) pss_cycles++;
    if (total_cycles - start_cycles > 200000) begin
      fail("neighbour job did not complete");
      break;
    end
  end
  share = 100.0 * real'(pss_cycles) / real'(total_cycles - start_cycles);
  $display("neighbour search: PSS search run in %0.1f%% of the job", share);
  if (share > 35.0) fail($sformatf("PSS search ran in %0.1f%% of the neighbour job", share));
  if (pss_intervals != 3) fail($sformatf("%0d search intervals, expected 3", pss_intervals));
  wait_idle(2000);
  if (last_duplicate != 1) fail($sformatf("%0d duplicates, expected 1", last_duplicate));
  if (last_retired != 1) fail($sformatf("%0d retired entries, expected 1", last_retired));
  if (refusals_seen != 3) fail($sformatf("%0d refusals, expected 3", refusals_seen));
endtask

// Later candidates that leave the SSS detector with the cell of an earlier one
// still in flight: after its DMRS failure the later one is reported, after its
// record the later one ends as a duplicate, and a chain of three does both.
// The DMA is slow, so an early kill falls well before the earlier record.
task automatic case_search_deferred();
  job_t j;
  start_phase("deferred duplicates", 32'h5eac_0005);
  search_defaults();
  latency_low  = '{10, 10, 10, 40, 100};
  latency_high = '{40, 30, 30, 60, 150};
  late_delay   = 300;
  enable_block();
  j = search_base(16'hb40, 1, 1);
  j.start = longint'(timebase) + 4000;
  entry_add(0, 2400, 2000, 620, PlanDmrsLate);
  entry_add(0, 2410, 2004, 620, PlanReport);
  entry_add(0, 6400, 6000, 630, PlanReport);
  entry_add(0, 6410, 6003, 630, PlanReport);
  entry_add(0, 10400, 10000, 640, PlanDmrsLate);
  entry_add(0, 10410, 10002, 640, PlanReport);
  entry_add(0, 10420, 10006, 640, PlanReport);
  // the later candidate leaves the SSS detector in the cycle after the earlier one's DMRS failure
  entry_add(0, 14400, 14000, 650, PlanDmrsFail);
  entry_add(0, 14410, 14005, 650, PlanReport);
  post_job(j);
  wait_completions(1, 200000);
  wait_idle(2000);
  if ((e_code[0] != EndDmrsFail) || (e_code[1] != EndReported)) begin
    fail($sformatf("N_ID 620 ends %0d %0d, expected a DMRS failure and a record", e_code[0],
                   e_code[1]));
  end
  if ((e_code[2] != EndReported) || (e_code[3] != EndDuplicate)) begin
    fail($sformatf("N_ID 630 ends %0d %0d, expected a record and a duplicate", e_code[2],
                   e_code[3]));
  end
  if ((e_code[4] != EndDmrsFail) || (e_code[5] != EndReported) ||
      (e_code[6] != EndDuplicate)) begin
    fail($sformatf("N_ID 640 ends %0d %0d %0d, expected a DMRS failure, a record and a duplicate",
                   e_code[4], e_code[5], e_code[6]));
  end
  if ((e_code[7] != EndDmrsFail) || (e_code[8] != EndReported)) begin
    fail($sformatf("N_ID 650 ends %0d %0d, expected a DMRS failure and a record", e_code[7],
                   e_code[8]));
  end
  if ((deferred_kills != 2) || (deferred_releases != 2)) begin
    fail($sformatf("%0d deferred kills and %0d releases, expected 2 and 2", deferred_kills,
                   deferred_releases));
  end
  // the second candidates of 620, 630 and 640 and the third of 640 wait
  if (wait_rises != 4) fail($sformatf("%0d duplicate waits, expected 4", wait_rises));
  if ((last_counts[0] != 9) || (last_counts[1] != 4) || (last_counts[2] != 3) ||
      (last_duplicate != 2)) begin
    fail($sformatf("counts c%0d r%0d f%0d u%0d, expected c9 r4 f3 u2", last_counts[0],
                   last_counts[1], last_counts[2], last_duplicate));
  end
endtask

initial begin
  errors = 0;
  cycle = 0;
  rst_n = 1'b0;
  timebase_origin = 64'd1 << 40;
  watchdog_limit = $test$plusargs("power") ? 64'd40_000_000 : 64'd3_000_000;
  set_defaults();
  ctrl = '0;
  rejected_events = 0;
  bus_error_events = 0;
  fatal_events = 0;
  empty_events = 0;
  overrun_events = 0;
  active_cycles = 0;
  total_cycles = 0;
  stale_answers = 0;
  last_end_time = 0;
  if ($test$plusargs("power")) begin
    case_power();
  end else begin
    case_rejects();
    if (HasTrack) begin
      set_defaults();
      case_track_one(0, $test$plusargs("quick") ? 4 : 11, 1'b0);
      set_defaults();
      case_abort_decision();
      set_defaults();
      case_enable();
      set_defaults();
      case_first_period();
      if (!$test$plusargs("quick")) begin
        set_defaults();
        case_first_period_zero();
        set_defaults();
        case_first_period_running();
        set_defaults();
        case_track_one(1, 3, 1'b1);
        set_defaults();
        case_track_one(6, 2, 1'b0);
        set_defaults();
        case_track_eight();
        set_defaults();
        case_abort_flight();
        set_defaults();
        case_abort_job_change();
        set_defaults();
        case_record_error();
      end
    end
    // Icarus runs one search case, in both builds
    if ($test$plusargs("quick") || !HasTrack) begin
      set_defaults();
      case_search_early();
    end else begin
      set_defaults();
      case_search_initial();
      set_defaults();
      case_search_early();
      set_defaults();
      case_search_abort();
      set_defaults();
      case_search_neighbour();
      set_defaults();
      case_search_deferred();
    end
    set_defaults();
    case_fatal();
  end
  wait_cycles(10);
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED %0d errors, first: %s", errors, first_error);
  end
  $finish;
end
