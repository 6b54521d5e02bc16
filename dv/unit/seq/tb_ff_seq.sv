module tb_ff_seq;

  import ff_pkg::*;

  localparam ff_cfg_t Cfg = FfCfgBuild;
  localparam bit HasTrack = cfg_track(Cfg);
  localparam bit HasFr2 = cfg_fr2(Cfg);
  localparam int TableLen = cfg_ssb_table_len(Cfg);

  // numbers from the specifications
  localparam int WindowLead = 18;
  localparam int WindowTail = 1077;
  localparam int OpenMargin = 32;
  localparam int SetupMargin = 64;
  localparam int RingSamples = 4096;
  localparam int MaxPeriods = 16;
  localparam int MemEntries = 16;

  // plans for one candidate
  localparam int PlanReport = 0;
  localparam int PlanFreqFail = 1;
  localparam int PlanIdentFail = 2;
  localparam int PlanDmrsFail = 3;
  localparam int PlanStale = 4;
  localparam int PlanDropWait = 5;
  localparam int PlanDropFlight = 6;
  localparam int PlanDropCollide = 7;
  localparam int PlanBusError = 8;
  localparam int PlanBadBlock = 9;
  localparam int PlanRefuse = 10;
  // DMRS failure that ends after later candidates have left the SSS detector
  localparam int PlanDmrsLate = 11;

  // candidate units modelled here
  localparam int UnitFine = 0;
  localparam int UnitDemod = 1;
  localparam int UnitSss = 2;
  localparam int UnitDmrs = 3;
  localparam int UnitDma = 4;
  localparam int NumUnits = 5;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  string first_error;

  // dut ports
  ff_csr_ctrl_t ctrl;
  logic [5:0] ssb_index;
  logic [19:0] ssb_offset;
  logic job_ci_advance;
  logic active;
  logic prefetched;
  logic fatal;
  logic idle;
  logic job_ring_empty;
  logic [15:0] active_job_id;
  logic ev_job_empty;
  logic ev_overrun;
  logic [3:0] overrun_count;
  logic ev_bus_error;
  logic ev_fatal;
  logic ev_job_rejected;
  ff_gate_mask_t gate_status;
  logic datapath_active;
  ff_time_t timebase;
  logic fetch_valid;
  logic fetch_ready;
  ff_ring_index_t fetch_index;
  logic desc_valid;
  logic desc_ready;
  ff_descriptor_t desc;
  logic desc_error;
  logic desc_word0_ok;
  logic cmpl_valid;
  logic cmpl_ready;
  ff_record_t cmpl_record;
  logic cmpl_done;
  logic cmpl_fatal;
  logic rec_bus_error;
  ff_slot_t rec_bus_error_slot;
  ff_job_par_t job;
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
  logic sync_snoop_valid;
  ff_sync_res_t sync_snoop;
  ff_end_t end_fine;
  ff_end_t end_sss;
  ff_end_t end_dmrs;
  ff_end_t end_dma;
  ff_slot_mask_t kill;
  logic ingress_run;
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
  logic sss_snoop_valid;
  ff_sss_res_t sss_snoop;
  ff_gate_mask_t unit_idle;
  ff_gate_mask_t wake;
  ff_gate_mask_t gate_en;
  ff_slot_mask_t dup_wait;

  ff_seq #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctrl_i            (ctrl),
      .ssb_index_o       (ssb_index),
      .ssb_offset_i      (ssb_offset),
      .job_ci_advance_o  (job_ci_advance),
      .active_o          (active),
      .prefetched_o      (prefetched),
      .fatal_o           (fatal),
      .idle_o            (idle),
      .job_ring_empty_o  (job_ring_empty),
      .active_job_id_o   (active_job_id),
      .ev_job_empty_o    (ev_job_empty),
      .ev_overrun_o      (ev_overrun),
      .overrun_count_o   (overrun_count),
      .ev_bus_error_o    (ev_bus_error),
      .ev_fatal_o        (ev_fatal),
      .ev_job_rejected_o (ev_job_rejected),
      .gate_status_o     (gate_status),
      .datapath_active_o (datapath_active),
      .timebase_i        (timebase),
      .fetch_valid_o     (fetch_valid),
      .fetch_ready_i     (fetch_ready),
      .fetch_index_o     (fetch_index),
      .desc_valid_i      (desc_valid),
      .desc_ready_o      (desc_ready),
      .desc_i            (desc),
      .desc_error_i      (desc_error),
      .desc_word0_ok_i   (desc_word0_ok),
      .cmpl_valid_o      (cmpl_valid),
      .cmpl_ready_i      (cmpl_ready),
      .cmpl_record_o     (cmpl_record),
      .cmpl_done_i       (cmpl_done),
      .cmpl_fatal_i      (cmpl_fatal),
      .rec_bus_error_i   (rec_bus_error),
      .rec_bus_error_slot_i(rec_bus_error_slot),
      .job_o             (job),
      .win_open_valid_o  (win_open_valid),
      .win_open_o        (win_open),
      .win_open_ok_i     (win_open_ok),
      .win_open_stale_i  (win_open_stale),
      .win_close_valid_o (win_close_valid),
      .win_close_slot_o  (win_close_slot),
      .win_complete_i    (win_complete),
      .win_drop_i        (win_drop),
      .ring_write_index_i(ring_write_index),
      .cand_valid_o      (cand_valid),
      .cand_ready_i      (cand_ready),
      .cand_o            (cand),
      .sync_snoop_valid_i(sync_snoop_valid),
      .sync_snoop_i      (sync_snoop),
      .end_fine_i        (end_fine),
      .end_sss_i         (end_sss),
      .end_dmrs_i        (end_dmrs),
      .end_dma_i         (end_dma),
      .kill_o            (kill),
      .dup_wait_o        (dup_wait),
      .ingress_run_o     (ingress_run),
      .pss_run_o         (pss_run),
      .cand_start_o      (cand_start),
      .cand_clear_o      (cand_clear),
      .cand_run_o        (cand_run),
      .cand_period_o     (cand_period),
      .cand_cells_wanted_o(cand_cells_wanted),
      .cand_done_i       (cand_done),
      .cand_settled_i    (cand_settled),
      .cand_retired_count_i(cand_retired_count),
      .dispatch_valid_i  (dispatch_valid),
      .dispatch_ready_o  (dispatch_ready),
      .dispatch_i        (dispatch),
      .outcome_valid_o   (outcome_valid),
      .outcome_o         (outcome),
      .sss_snoop_valid_i (sss_snoop_valid),
      .sss_snoop_i       (sss_snoop),
      .idle_i            (unit_idle),
      .wake_i            (wake),
      .fft_active_i      (1'b0),
      .gate_en_o         (gate_en)
  );

  // checks and random numbers
  task automatic fail(input string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  logic [31:0] rng;

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    y = y ^ (y << 5);
    return y;
  endfunction

  function automatic int draw(input int low, input int high);
    rng = xorshift(rng);
    return low + int'(rng % (high - low + 1));
  endfunction

  // clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  longint watchdog_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      fail("watchdog expired");
      $display("TEST FAILED %s", first_error);
      $finish;
    end
  end

  // register file stand-in
  logic [19:0] ssb_table[64];
  ff_gate_mask_t cg_override;

  assign ssb_offset = ssb_table[ssb_index];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl.job_ci <= '0;
    end else if (job_ci_advance) begin
      ctrl.job_ci <= (ctrl.job_ci + 1 == ctrl.job_size) ? '0 : ctrl.job_ci + 1;
    end
  end

  // timebase, two input samples every sample_gap cycles
  longint timebase_origin;
  int sample_gap;
  int gap_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      timebase  <= ff_time_t'(timebase_origin);
      gap_count <= 0;
    end else if (gap_count + 1 >= sample_gap) begin
      timebase  <= timebase + 2;
      gap_count <= 0;
    end else begin
      gap_count <= gap_count + 1;
    end
  end

  // descriptor memory and DMA stand-in
  logic [31:0] mem_words[MemEntries][DescriptorWords];
  logic [31:0] desc_words[DescriptorWords];
  logic [31:0] stage[DescriptorWords];
  logic mem_error[MemEntries];
  logic mem_word0_ok[MemEntries];
  int fetch_latency;
  int fetch_ready_pct;
  int cmpl_ready_pct;
  int cmpl_latency;
  logic cmpl_fail_next;
  int fetch_timer;
  int fetch_count;
  logic fetch_pending;
  ff_ring_index_t fetch_pending_index;
  int done_timer;
  logic done_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_ready   <= 1'b0;
      desc_valid    <= 1'b0;
      fetch_pending <= 1'b0;
      fetch_timer   <= 0;
      fetch_count   <= 0;
    end else begin
      fetch_ready <= draw(0, 99) < fetch_ready_pct;
      if (fetch_valid && fetch_ready) begin
        if (fetch_pending || desc_valid) begin
          fail("second descriptor fetch while one is outstanding");
        end
        fetch_pending <= 1'b1;
        fetch_pending_index <= fetch_index;
        fetch_timer <= fetch_latency;
        fetch_count <= fetch_count + 1;
      end
      if (fetch_pending && !desc_valid) begin
        if (fetch_timer == 0) begin
          desc_valid <= 1'b1;
          for (int w = 0; w < DescriptorWords; w++) begin
            desc_words[w] <= mem_words[fetch_pending_index][w];
          end
          desc_error    <= mem_error[fetch_pending_index];
          desc_word0_ok <= mem_word0_ok[fetch_pending_index];
        end else begin
          fetch_timer <= fetch_timer - 1;
        end
      end
      if (desc_valid && desc_ready) begin
        desc_valid    <= 1'b0;
        fetch_pending <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmpl_ready   <= 1'b0;
      cmpl_done    <= 1'b0;
      cmpl_fatal   <= 1'b0;
      done_pending <= 1'b0;
      done_timer   <= 0;
    end else begin
      cmpl_ready <= draw(0, 99) < cmpl_ready_pct;
      cmpl_done  <= 1'b0;
      cmpl_fatal <= 1'b0;
      if (cmpl_valid && cmpl_ready) begin
        done_pending <= 1'b1;
        done_timer   <= cmpl_latency;
      end
      if (done_pending) begin
        if (done_timer == 0) begin
          done_pending <= 1'b0;
          if (cmpl_fail_next) begin
            cmpl_fatal <= 1'b1;
          end else begin
            cmpl_done <= 1'b1;
          end
        end else begin
          done_timer <= done_timer - 1;
        end
      end
    end
  end

  for (genvar w = 0; w < DescriptorWords; w++) begin : g_desc_word
    assign desc[w] = desc_words[w];
  end

  // expected jobs, oldest first
  // cells of one job share the half-frame timing and differ in SSB index
  // kind 0 tracking, 1 initial, 2 neighbour, 3 an initial job without raster points
  typedef struct packed {
    logic [31:0] index;
    logic [31:0] job_id;
    logic [31:0] status;
    logic tracking;
    logic [31:0] kind;
    logic [31:0] dec;
    logic [31:0] scs;
    logic [31:0] period_code;
    logic [31:0] num_periods;
    logic [31:0] num_cells;
    logic [63:0] half_frame;
    logic [63:0] start;
    logic [31:0] nco_step;
    logic [31:0] symbol_phase;
    logic [31:0] raster_count;
    logic [31:0] raster_nco;
    logic [31:0] raster_phase;
    logic [31:0] window_offset;
    logic [31:0] window_length;
    logic [31:0] cells_wanted;
  } job_t;

  function automatic int cell_nid(input int c);
    return 1007 - 131 * c;
  endfunction

  function automatic int cell_index(input int c);
    return (9 * c) % TableLen;
  endfunction

  function automatic int cell_cfo(input int c);
    return (c % 2 == 0) ? 300 * c + 5 : -300 * c - 7;
  endfunction

  job_t expected[32];
  int expected_head;
  int expected_tail;

  // search stand-in state, used by the tasks of tb_ff_seq_search.svh
  localparam int MaxEntries = 48;
  localparam int DupSpan = 274;
  localparam int LeadBlocks = 512;
  localparam int TailBlocks = 768;
  localparam int PointMargin = 256;

  // entry states
  localparam int EntryIdle = 0;
  localparam int EntrySent = 1;
  localparam int EntryOpen = 2;
  localparam int EntryStale = 3;
  localparam int EntryEnded = 4;

  // what the candidate manager stand-in will dispatch, per point
  int e_count;
  int e_point[MaxEntries];
  longint e_due[MaxEntries];
  longint e_sample[MaxEntries];
  int e_nid[MaxEntries];
  int e_plan[MaxEntries];
  int e_fine[MaxEntries];
  int e_metric[MaxEntries];
  int e_second_metric[MaxEntries];
  logic e_second_valid[MaxEntries];
  int e_second_nid1[MaxEntries];
  logic e_refuse[MaxEntries];
  int e_align[MaxEntries];
  // 1: must be dispatched after the PSS search stopped, 2: with the ingress stopped
  int e_when[MaxEntries];

  // what became of each entry
  int e_state[MaxEntries];
  longint e_c[MaxEntries];
  int e_slot[MaxEntries];
  int e_code[MaxEntries];
  logic e_snooped[MaxEntries];
  logic e_outcome[MaxEntries];

  // the running search job
  logic search_valid;
  job_t search_job;
  int cur_dec;
  longint point_start;
  longint first_start;
  int point_index;
  int job_reported;
  int search_reports;
  logic ended_early;
  int job_retired;
  int outcomes_seen;
  int refusals_seen;
  int seen_duplicate;
  int seen_retired;
  logic stopping;
  int slot_entry[8];
  logic dup_expected[8];
  logic dup_at_once[8];
  int dup_since[8];
  // earlier slots whose end decides a deferred duplicate
  logic [7:0] dup_defer[8];
  longint snoop_cycle[8];
  int deferred_kills;
  int deferred_releases;
  // earlier slots a claim matched, each until it ends, and the wait flags seen rising
  logic [7:0] wait_match[8];
  ff_slot_mask_t wait_seen;
  int wait_rises;

  // claims and reported cells of the job, as the duplicate rule reads them
  logic claim_valid[8];
  int claim_nid[8];
  longint claim_timing[8];
  int report_count;
  int report_nid[64];
  longint report_timing[64];

  // candidate manager stand-in, clocked by its enable
  int cand_quiet;
  int cand_outstanding;
  int cand_run_low;
  logic cand_idle_q;
  logic cand_run_q;
  logic pss_run_seen;
  int pending_entry;
  // PSS search stand-in, busy for a few cycles after its run falls
  int pss_drain;
  // interval checks of the PSS search run
  longint pss_rise;
  int pss_intervals;
  logic pss_q;

  function automatic job_t head_job();
    return expected[expected_head%32];
  endfunction
  int completions;
  int rejected_events;
  int bus_error_events;
  int fatal_events;
  int empty_events;
  int overrun_events;
  int overrun_job;

  // counts of the running job as the stand-ins saw them
  int seen_created;
  int seen_reported;
  int seen_failed;
  int seen_dropped;
  int seen_aborted;
  int seen_skipped;
  longint last_end_time;
  int abort_status;
  int last_counts[6];
  int last_duplicate;
  int last_retired;

  task automatic check_completion(input ff_record_t record);
    job_t head;
    int status;
    longint end_time;
    if (expected_head == expected_tail) begin
      fail("completion record without an expected job");
      return;
    end
    head = expected[expected_head%32];
    expected_head++;
    completions++;
    status = int'(head.status);
    if ((head.tracking || (head.kind == 1) || (head.kind == 2)) && (abort_status >= 0)) begin
      status = abort_status;
    end
    end_time = {record[6][15:0], record[5]};
    if (record[0][3:0] != RecordCompletion) fail("completion TYPE");
    if (record[0][7:4] != status[3:0]) begin
      fail($sformatf("job %0d status %0d, expected %0d", head.index, record[0][7:4], status));
    end
    if (record[0][31:16] != head.job_id[15:0]) begin
      fail($sformatf("job id %0h, expected %0h", record[0][31:16], head.job_id));
    end
    if (record[7][11:0] != head.index[11:0]) begin
      fail($sformatf("job index %0d, expected %0d", record[7][11:0], head.index));
    end
    if ((record[0][15:8] != 0) || (record[6][31:16] != 0) || (record[7][31:12] != 0)) begin
      fail("reserved completion bits set");
    end
    if (record[RecordWords-1:8] != '0) fail("completion word past 7 is not zero");
    if (record[1][15:0] != record[1][31:16] + record[2][15:0] + record[2][31:16] +
        record[3][15:0] + record[3][31:16]) begin
      fail("CREATED differs from the sum of the ends");
    end
    if ((record[1][15:0] != seen_created) || (record[1][31:16] != seen_reported) ||
        (record[2][15:0] != seen_failed) || (record[2][31:16] != seen_duplicate) ||
        (record[3][15:0] != seen_dropped) || (record[3][31:16] != seen_aborted) ||
        (record[4][15:0] != seen_retired) || (record[4][31:16] != seen_skipped)) begin
      fail($sformatf(
           {
             "job %0d counts c%0d r%0d f%0d u%0d d%0d a%0d t%0d s%0d, ",
             "expected c%0d r%0d f%0d u%0d d%0d a%0d t%0d s%0d"
           },
           head.index,
           record[1][15:0],
           record[1][31:16],
           record[2][15:0],
           record[2][31:16],
           record[3][15:0],
           record[3][31:16],
           record[4][15:0],
           record[4][31:16],
           seen_created,
           seen_reported,
           seen_failed,
           seen_duplicate,
           seen_dropped,
           seen_aborted,
           seen_retired,
           seen_skipped
           ));
    end
    if (overrun_job != seen_dropped) begin
      fail($sformatf("%0d overrun counts for %0d dropped candidates", overrun_job, seen_dropped));
    end
    overrun_job = 0;
    if ((end_time > longint'(timebase)) || (end_time < last_end_time)) begin
      fail("END_TIME outside the job end");
    end
    if (head.tracking && (status == JobOk) && (abort_status < 0)) begin
      check_periods_done(head);
    end
    if (search_valid) begin
      search_finish();
    end
    last_counts = '{
        seen_created,
        seen_reported,
        seen_failed,
        seen_dropped,
        seen_aborted,
        seen_skipped
    };
    last_duplicate = seen_duplicate;
    last_retired = seen_retired;
    seen_created = 0;
    seen_reported = 0;
    seen_failed = 0;
    seen_dropped = 0;
    seen_aborted = 0;
    seen_skipped = 0;
    seen_duplicate = 0;
    seen_retired = 0;
    abort_status = -1;
  endtask

  // tracking reference model
  int plan_code[8][MaxPeriods];
  int plan_offset[8][MaxPeriods];
  int row_code[MaxPeriods];
  int row_offset[MaxPeriods];

  task automatic plan_set(input int c);
    for (int k = 0; k < MaxPeriods; k++) begin
      plan_code[c][k]   = row_code[k];
      plan_offset[c][k] = row_offset[k];
      row_code[k]       = PlanReport;
      row_offset[k]     = 0;
    end
  endtask
  int half_range;
  logic model_valid;
  job_t model_job;
  longint model_start;
  longint model_expect[8];
  int model_drift[8];
  logic model_prev[8];
  int model_period[8];
  logic model_first[8];
  int model_used[8];
  int drift_clamps;
  int model_first_period_k;

  function automatic longint group_delay(input int dec);
    return longint'(ff_ingress_pkg::group_delay(3'(dec)));
  endfunction

  function automatic longint warmup(input int dec);
    return longint'(ff_ingress_pkg::warmup_samples(3'(dec)));
  endfunction

  function automatic longint period_samples(input job_t j);
    return longint'(19200) << (j.period_code + j.scs + j.dec);
  endfunction

  function automatic longint coarse_of(input job_t j, input longint expect_time);
    return (expect_time + group_delay(j.dec)) >>> j.dec;
  endfunction

  function automatic longint first_of(input job_t j, input longint expect_time);
    return coarse_of(j, expect_time) - WindowLead - half_range;
  endfunction

  // input sample by which the ingress must run for the window's first block
  function automatic longint run_deadline(input job_t j, input longint expect_time);
    longint block_start;
    block_start = first_of(j, expect_time) & ~longint'(255);
    return (block_start << j.dec) - warmup(j.dec);
  endfunction

  function automatic longint setup_lead(input job_t j);
    return (longint'(WindowLead + 256 + half_range) << j.dec) + warmup(j.dec) - group_delay(j.dec) +
        OpenMargin + SetupMargin;
  endfunction

  task automatic model_begin(input job_t j);
    model_valid = 1'b1;
    model_job   = j;
    model_start = longint'(timebase);
    for (int c = 0; c < 8; c++) begin
      model_expect[c] = longint'(j.half_frame) + (longint'(ssb_table[cell_index(c)]) << j.dec);
      model_drift[c]  = 0;
      model_prev[c]   = 1'b0;
      model_period[c] = 0;
      model_first[c]  = 1'b1;
      model_used[c]   = 0;
    end
  endtask

  function automatic longint periods_until(input longint from, input longint target,
                                           input longint period);
    if (target <= from) begin
      return 0;
    end
    return (target - from + period - 1) / period;
  endfunction

  // The job start is seen at STATUS.ACTIVE, and each cell sets up its
  // schedule within a few hundred cycles of it.
  task automatic model_first_period(input int c, input logic [31:0] first);
    longint period;
    longint lead;
    longint k_low;
    longint k_high;
    longint k;
    period = period_samples(model_job);
    lead = setup_lead(model_job);
    k_low = periods_until(model_expect[c], model_start + lead, period);
    // cells set up one after another, each within 100 cycles
    k_high = periods_until(model_expect[c],
                           model_start + 2 * ((c + 1) * 100 + 10) / sample_gap + lead, period);
    k = -1;
    for (longint i = k_low; i <= k_high; i++) begin
      if (32'(first_of(model_job, model_expect[c] + period * i)) == first) begin
        k = i;
      end
    end
    if (k < 0) begin
      fail($sformatf(
           "cell %0d window at %0d is not its first period (%0d to %0d)", c, first, k_low, k_high));
      return;
    end
    model_expect[c] = model_expect[c] + period * k;
    model_first[c] = 1'b0;
    model_first_period_k = int'(k);
  endtask

  task automatic model_period_end(input int c, input logic reported, input longint fine);
    longint period;
    longint measured;
    longint error;
    int sum;
    period = period_samples(model_job);
    if (reported) begin
      measured = (fine << model_job.dec) - group_delay(model_job.dec);
      error = measured - model_expect[c];
      if (model_prev[c]) begin
        sum = model_drift[c] + int'(error >>> 2);
        model_drift[c] = (sum > 63) ? 63 : (sum < -63) ? -63 : sum;
        if ((sum > 63) || (sum < -63)) begin
          drift_clamps++;
        end
      end
      model_expect[c] = measured + period + model_drift[c];
    end else begin
      model_expect[c] = model_expect[c] + period + model_drift[c];
    end
    model_prev[c] = reported;
    model_period[c]++;
  endtask

  task automatic check_periods_done(input job_t j);
    for (int c = 0; c < int'(j.num_cells); c++) begin
      if (model_period[c] != int'(j.num_periods)) begin
        fail($sformatf("cell %0d ran %0d periods, expected %0d", c, model_period[c], j.num_periods
             ));
      end
    end
  endtask

  // capture ring stand-in
  logic ring_open[8];
  logic ring_complete_sent[8];
  longint ring_first[8];
  longint ring_last[8];
  longint ring_deadline[8];
  longint ring_input_last[8];
  longint prev_since;
  longint prev_until;
  int slot_plan[8];
  longint slot_fine[8];
  int slot_period[8];
  logic slot_live[8];
  longint write_index;
  longint run_since;
  logic run_q;
  logic collide_drop[8];
  int slot_generation[8];
  int order_slot[64];
  int order_generation[64];
  int order_head;
  int order_tail;
  int stale_answers;
  int collisions;
  logic terminate_expected;

  task automatic ring_step();
    win_open_ok    <= 1'b0;
    win_open_stale <= 1'b0;
    win_complete   <= '0;
    win_drop       <= '0;
    if (ingress_run && !run_q) begin
      run_since = longint'(timebase);
    end
    // a finished run that outlasted its warm-up keeps what it wrote
    if (!ingress_run && run_q && (longint'(timebase) - run_since > warmup(cur_dec))) begin
      prev_since = run_since;
      prev_until = longint'(timebase);
    end
    run_q = ingress_run;
    // The real ring trails the timebase by the ingress pipeline and writes
    // whole words of 8 samples only, so the samples of a stopped run's last
    // partial word never reach it.
    if (ingress_run && (model_valid || search_valid)) begin
      write_index = ((longint'(timebase) >>> cur_dec) - 4) & ~longint'(7);
    end
    if (win_close_valid) begin
      ring_open[win_close_slot] = 1'b0;
    end
    if (win_open_valid) begin
      ring_window_open(int'(win_open.slot), win_open.first, win_open.last);
    end
    for (int s = 0; s < 8; s++) begin
      if (ring_open[s] && slot_live[s] && !ring_complete_sent[s] && (write_index > ring_last[s]))
          begin
        ring_complete_sent[s] = 1'b1;
        if ((!run_q || (run_since > ring_deadline[s])) &&
            !(search_valid && (prev_since <= ring_deadline[s]) &&
              (prev_until > ring_input_last[s]))) begin
          fail($sformatf(
               "slot %0d window served without its warm-up (run %0d since %0d, needed %0d)",
               s,
               run_q,
               run_since,
               ring_deadline[s]
               ));
        end
        if (slot_plan[s] == PlanDropWait) begin
          win_drop[s] <= 1'b1;
          ring_open[s] = 1'b0;
        end else begin
          win_complete[s] <= 1'b1;
          order_slot[order_tail%64] = s;
          order_generation[order_tail%64] = slot_generation[s];
          order_tail++;
        end
      end
      if (collide_drop[s]) begin
        collide_drop[s] = 1'b0;
        win_drop[s] <= 1'b1;
        ring_open[s] = 1'b0;
      end
    end
  endtask

  assign ring_write_index = write_index[31:0];

  task automatic ring_window_open(input int s, input logic [31:0] first, input logic [31:0] last);
    int k;
    longint expect_time;
    if (search_valid) begin
      search_window_open(s, first, last);
      return;
    end
    if (!model_valid) begin
      fail("window opened outside a tracking job");
      win_open_stale <= 1'b1;
      return;
    end
    if (ring_open[s] || slot_live[s]) begin
      fail($sformatf("slot %0d opened while it still holds a window", s));
    end
    if (model_first[s]) begin
      model_first_period(s, first);
    end
    k = model_period[s];
    expect_time = model_expect[s];
    if ((first != 32'(first_of(
            model_job, expect_time
        ))) || (last != 32'(coarse_of(
            model_job, expect_time
        ) + WindowTail + half_range))) begin
      fail($sformatf(
           "cell %0d period %0d window %0d..%0d, expected %0d..%0d",
           s,
           k,
           first,
           last,
           32'(first_of(
               model_job, expect_time
           )),
           32'(coarse_of(
               model_job, expect_time
           ) + WindowTail + half_range)
           ));
    end
    if (longint'(timebase) < run_deadline(model_job, expect_time) - OpenMargin - 2) begin
      fail($sformatf("cell %0d window opened early", s));
    end
    slot_plan[s] = plan_code[s][k%MaxPeriods];
    slot_fine[s] = coarse_of(model_job, expect_time) + plan_offset[s][k%MaxPeriods];
    slot_period[s] = k;
    ring_first[s] = first_of(model_job, expect_time);
    ring_last[s] = coarse_of(model_job, expect_time) + WindowTail + half_range;
    ring_deadline[s] = run_deadline(model_job, expect_time);
    ring_complete_sent[s] = 1'b0;
    if (slot_plan[s] == PlanStale) begin
      win_open_stale <= 1'b1;
      stale_answers++;
      seen_skipped++;
      model_period_end(s, 1'b0, 0);
    end else begin
      win_open_ok <= 1'b1;
      ring_open[s] = 1'b1;
      slot_live[s] = 1'b1;
      slot_generation[s]++;
      seen_created++;
    end
  endtask

  // candidate units stand-in, each one candidate deep and clocked by its enable
  int latency_low[NumUnits];
  int latency_high[NumUnits];
  logic stage_valid[NumUnits];
  logic stage_done[NumUnits];
  ff_slot_t stage_slot[NumUnits];
  int stage_timer[NumUnits];
  logic demod_released;
  // DMRS decisions held back past the transfer of later candidates
  logic late_wait[8];
  int late_timer[8];
  int late_delay;
  longint snoop_order[8];
  longint snoop_count;
  logic late_any_q;
  logic dmrs_end_sent;

  function automatic logic late_any();
    logic any;
    any = 1'b0;
    for (int s = 0; s < 8; s++) begin
      any = any || late_wait[s];
    end
    return any;
  endfunction

  // results leave the DMA in the order the candidates left the SSS detector
  function automatic logic late_ahead(input int slot);
    logic ahead;
    ahead = 1'b0;
    for (int s = 0; s < 8; s++) begin
      ahead = ahead || (late_wait[s] && (snoop_order[s] < snoop_order[slot]));
    end
    return ahead;
  endfunction

  function automatic int stage_gate(input int u);
    case (u)
      UnitFine:  return GateFineSync;
      UnitDemod: return GateDemod;
      UnitSss:   return GateSss;
      default:   return GateDmrs;
    endcase
  endfunction

  function automatic ff_end_t make_end(input ff_slot_t slot, input ff_end_e code);
    ff_end_t e;
    e.valid = 1'b1;
    e.slot  = slot;
    e.code  = code;
    return e;
  endfunction

  // the result DMA is always on, the others are gated
  function automatic logic stage_clocked(input int u);
    return (u == UnitDma) || gate_en[stage_gate(u)];
  endfunction

  // The stand-ins change their state with blocking assignments at the clock
  // edge, so the sequencer sees copies taken after that edge, never a value
  // that changes within the edge.
  logic stage_valid_q[NumUnits];
  logic stage_done_q[NumUnits];
  ff_slot_t fine_slot_q;
  logic [31:0] fine_timing_q;
  logic ring_holds_q;
  logic cand_due_q;

  task automatic mirror_step();
    logic holds;
    holds = 1'b0;
    for (int s = 0; s < 8; s++) begin
      holds = holds || ring_open[s];
    end
    for (int u = 0; u < NumUnits; u++) begin
      stage_valid_q[u] <= stage_valid[u];
      stage_done_q[u]  <= stage_done[u];
    end
    fine_slot_q   <= stage_slot[UnitFine];
    fine_timing_q <= slot_fine[stage_slot[UnitFine]][31:0];
    ring_holds_q  <= holds;
    late_any_q    <= late_any();
    cand_due_q    <= search_valid && (due_entry() >= 0);
  endtask

  assign cand_ready = !stage_valid_q[UnitFine] && gate_en[GateFineSync];
  assign sync_snoop_valid = stage_valid_q[UnitFine] && stage_done_q[UnitFine] &&
      !stage_valid_q[UnitDemod] && gate_en[GateFineSync] && gate_en[GateDemod];

  always_comb begin
    sync_snoop = '0;
    sync_snoop.cand.slot = fine_slot_q;
    sync_snoop.fine_timing = fine_timing_q;
  end

  task automatic units_step();
    logic busy_at_start[NumUnits];
    end_fine      <= '0;
    end_sss       <= '0;
    end_dmrs      <= '0;
    end_dma       <= '0;
    rec_bus_error <= 1'b0;
    dmrs_end_sent = 1'b0;

    // a unit discards a killed candidate
    for (int u = 0; u < NumUnits; u++) begin
      if (stage_valid[u] && kill[stage_slot[u]]) begin
        stage_valid[u] = 1'b0;
      end
      busy_at_start[u] = stage_valid[u];
    end
    for (int s = 0; s < 8; s++) begin
      if (late_wait[s] && kill[s]) late_wait[s] = 1'b0;
    end

    // later stages first, a stage freed in this cycle takes nothing before the next
    for (int u = NumUnits - 1; u >= 0; u--) begin
      if (stage_valid[u] && stage_clocked(u)) begin
        if (!stage_done[u]) begin
          if (stage_timer[u] == 0) begin
            stage_done[u] = 1'b1;
          end else begin
            stage_timer[u] = stage_timer[u] - 1;
          end
        end else if ((u == NumUnits - 1) ? !late_ahead(int'(stage_slot[u])) :
                     !busy_at_start[u+1]) begin
          stage_finish(u);
        end
      end
    end

    // a held DMRS decision ends on a cycle the DMRS stand-in has no other end
    for (int s = 0; s < 8; s++) begin
      if (late_wait[s] && stage_clocked(UnitDmrs)) begin
        if (late_timer[s] > 0) begin
          late_timer[s]--;
        end else if (!dmrs_end_sent) begin
          end_dmrs <= make_end(ff_slot_t'(s), EndDmrsFail);
          dmrs_end_sent = 1'b1;
          late_wait[s]  = 1'b0;
        end
      end
    end

    if (cand_valid && cand_ready) begin
      stage_valid[UnitFine] = 1'b1;
      stage_done[UnitFine]  = 1'b0;
      stage_slot[UnitFine]  = cand.slot;
      stage_timer[UnitFine] = draw(latency_low[UnitFine], latency_high[UnitFine]);
      check_candidate(cand);
      if (slot_plan[cand.slot] == PlanDropFlight) begin
        collide_drop[cand.slot] = 1'b1;
      end
    end
  endtask

  task automatic stage_pass(input int u);
    if (!stage_valid[u+1] && stage_clocked(u + 1)) begin
      stage_valid[u+1] = 1'b1;
      stage_done[u+1]  = 1'b0;
      stage_slot[u+1]  = stage_slot[u];
      stage_timer[u+1] = draw(latency_low[u+1], latency_high[u+1]);
      stage_valid[u]   = 1'b0;
      if (u == UnitDemod) begin
        ring_open[stage_slot[u]] = 1'b0;
      end
      if ((u == UnitSss) && search_valid) begin
        snoop_order[stage_slot[u]] = snoop_count;
        snoop_count++;
        search_snoop(int'(stage_slot[u]));
      end
    end
  endtask

  task automatic stage_finish(input int u);
    ff_slot_t slot;
    int plan;
    slot = stage_slot[u];
    plan = slot_plan[slot];
    case (u)
      UnitFine: begin
        if (plan == PlanFreqFail) begin
          end_fine <= make_end(slot, EndFreqFail);
          stage_valid[u] = 1'b0;
        end else if (plan == PlanBadBlock) begin
          end_fine <= make_end(slot, EndDropped);
          stage_valid[u] = 1'b0;
        end else if (plan == PlanDropCollide) begin
          // the ring drops now and the unit ends in the cycle of the kill
          collide_drop[slot] = 1'b1;
          slot_plan[slot] = PlanFreqFail;
          stage_done[u] = 1'b0;
          stage_timer[u] = 0;
        end else begin
          stage_pass(u);
        end
      end
      UnitSss: begin
        if (plan == PlanIdentFail) begin
          end_sss <= make_end(slot, EndIdentityFail);
          stage_valid[u] = 1'b0;
        end else begin
          stage_pass(u);
        end
      end
      UnitDmrs: begin
        if (search_valid && dup_at_once[slot]) begin
          fail($sformatf("slot %0d reached the DMRS decision as a duplicate", slot));
        end
        if (plan == PlanDmrsFail) begin
          end_dmrs <= make_end(slot, EndDmrsFail);
          dmrs_end_sent = 1'b1;
          stage_valid[u] = 1'b0;
        end else if (plan == PlanDmrsLate) begin
          late_wait[slot] = 1'b1;
          late_timer[slot] = late_delay;
          stage_valid[u] = 1'b0;
        end else begin
          stage_pass(u);
        end
      end
      UnitDma: begin
        if (plan == PlanBusError) begin
          end_dma <= make_end(slot, EndAborted);
          rec_bus_error <= 1'b1;
          rec_bus_error_slot <= ff_slot_t'(slot);
        end else begin
          end_dma <= make_end(slot, EndReported);
        end
        stage_valid[u] = 1'b0;
      end
      default: stage_pass(u);
    endcase
  endtask

  task automatic check_candidate(input ff_cand_t c);
    int s;
    longint expect_time;
    s = int'(c.slot);
    if (search_valid) begin
      check_search_candidate(c);
    end
    // issue in window-completion order, skipping candidates that were killed
    while ((order_head != order_tail) &&
           (!slot_live[order_slot[order_head%64]] ||
            (slot_generation[order_slot[order_head%64]] != order_generation[order_head%64]))) begin
      order_head++;
    end
    if ((order_head == order_tail) || (order_slot[order_head%64] != s)) begin
      fail($sformatf("slot %0d issued out of window-completion order", s));
    end else begin
      order_head++;
    end
    if (search_valid) begin
      if (!ring_complete_sent[s]) fail($sformatf("slot %0d issued before its window completed", s));
      return;
    end
    expect_time = model_expect[s];
    if (!c.tracking || !c.nid_known || !c.ssb_index_known || c.exclude_valid) begin
      fail("candidate flags");
    end
    if ((c.nid != 10'(cell_nid(
            s
        ))) || (c.nid2 != 2'(cell_nid(
            s
        ) % 3)) || (c.ssb_index != 6'(cell_index(
            s
        )))) begin
      fail($sformatf("cell %0d candidate identity", s));
    end
    if ((c.coarse_timing != 32'(coarse_of(
            model_job, expect_time
        ))) || (c.window_first != 32'(ring_first[s])) || (c.window_last != 32'(ring_last[s]))) begin
      fail($sformatf("cell %0d candidate timing", s));
    end
    if (c.coarse_cfo != ff_cfo_t'(cell_cfo(s))) begin
      fail($sformatf("cell %0d candidate CFO", s));
    end
    if (!ring_complete_sent[s]) begin
      fail($sformatf("cell %0d issued before its window completed", s));
    end
  endtask

  // ends as the sequencer must count them, a kill wins over a unit end
  ff_slot_mask_t drop_q;

  task automatic ends_step();
    ff_end_t ends[4];
    logic [NumSlots-1:0] ended;
    ends[0] = end_fine;
    ends[1] = end_sss;
    ends[2] = end_dmrs;
    ends[3] = end_dma;
    ended   = '0;
    for (int s = 0; s < 8; s++) begin
      if (kill[s]) begin
        if (!slot_live[s]) begin
          fail($sformatf("kill of slot %0d without a candidate", s));
        end else begin
          ended[s] = 1'b1;
          if (drop_q[s]) begin
            seen_dropped++;
            candidate_end(s, EndDropped);
          end else if (search_valid && dup_expected[s]) begin
            seen_duplicate++;
            candidate_end(s, EndDuplicate);
          end else begin
            seen_aborted++;
            if (!terminate_expected) fail($sformatf("slot %0d aborted without a cause", s));
            candidate_end(s, EndAborted);
          end
        end
      end
    end
    for (int i = 0; i < 4; i++) begin
      ff_end_t e;
      int s;
      e = ends[i];
      s = int'(e.slot);
      if (e.valid && kill[s]) begin
        collisions++;
      end
      if (e.valid && !ended[s]) begin
        if (!slot_live[s]) begin
          fail($sformatf("stand-in ended slot %0d twice", s));
        end
        ended[s] = 1'b1;
        case (e.code)
          EndReported: begin
            seen_reported++;
            if (search_valid && dup_expected[s]) begin
              fail($sformatf("slot %0d reported as a duplicate", s));
            end
            if (search_valid && (dup_defer[s] != '0)) begin
              fail($sformatf("slot %0d reported before the earlier candidates it matched ended",
                             s));
            end
            // the search ends early with the record of the last wanted cell
            if (search_valid) begin
              search_reports++;
              if (search_reports >= int'(search_job.cells_wanted)) ended_early = 1'b1;
            end
          end
          EndDropped: seen_dropped++;
          EndAborted: seen_aborted++;
          default: seen_failed++;
        endcase
        candidate_end(s, int'(e.code));
      end
    end
    for (int s = 0; s < 8; s++) begin
      if (win_drop[s] && !slot_live[s] && !ended[s])
        fail("ring dropped a slot without a candidate");
    end
    drop_q = win_drop;
  endtask

  function automatic logic ring_busy();
    logic busy;
    busy = 1'b0;
    for (int s = 0; s < 8; s++) begin
      busy = busy || ring_open[s] || collide_drop[s];
    end
    return busy;
  endfunction

  function automatic logic units_busy();
    logic busy;
    busy = 1'b0;
    for (int u = 0; u < NumUnits; u++) begin
      busy = busy || stage_valid[u];
    end
    return busy || late_any();
  endfunction

  // one ordered process for the stand-ins and the scoreboard
  logic active_q;
  job_t starting;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_q = 1'b0;
      run_q = 1'b0;
      write_index = 0;
      prev_since = 0;
      prev_until = 0;
      drop_q = '0;
      wait_seen = '0;
      order_head = 0;
      order_tail = 0;
      for (int s = 0; s < 8; s++) begin
        ring_open[s]       = 1'b0;
        slot_live[s]       = 1'b0;
        collide_drop[s]    = 1'b0;
        slot_generation[s] = 0;
      end
      for (int u = 0; u < NumUnits; u++) begin
        stage_valid[u] = 1'b0;
        stage_done[u]  = 1'b0;
      end
      for (int s = 0; s < 8; s++) begin
        late_wait[s] = 1'b0;
        snoop_order[s] = 0;
      end
      snoop_count = 0;
      win_open_ok    <= 1'b0;
      win_open_stale <= 1'b0;
      win_complete   <= '0;
      win_drop       <= '0;
      dispatch_valid <= 1'b0;
      dispatch       <= '0;
      cand_done      <= 1'b0;
      cand_settled   <= 1'b1;
      cand_idle_q    <= 1'b1;
      cand_quiet     = 0;
      cand_outstanding = 0;
      cand_run_low   = 0;
      cand_retired_count <= '0;
      sss_snoop_valid <= 1'b0;
      sss_snoop      <= '0;
      cand_run_q = 1'b0;
      pss_q = 1'b0;
      end_fine       <= '0;
      end_sss        <= '0;
      end_dmrs       <= '0;
      end_dma        <= '0;
      rec_bus_error  <= 1'b0;
      rec_bus_error_slot <= '0;
    end else begin
      if (active && !active_q) begin
        starting = head_job();
        search_valid = 1'b0;
        // the ring expires on a change of D and completes nothing before the new samples
        if (int'(starting.dec) != cur_dec) begin
          write_index = 0;
        end
        if (expected_head == expected_tail) begin
          fail("job started without an expected job");
        end else if (starting.tracking) begin
          model_begin(starting);
          cur_dec = starting.dec;
        end else begin
          model_valid = 1'b0;
          if (((starting.kind == 1) || (starting.kind == 2)) && (starting.status == JobOk)) begin
            search_begin(starting);
          end
        end
      end
      active_q = active;
      sss_snoop_valid <= 1'b0;
      if (gate_en[GateCand]) begin
        cand_step();
      end
      pss_step();
      pss_q = pss_run;
      check_dup_wait();
      for (int s = 0; s < 8; s++) begin
        if (search_valid && dup_expected[s] && slot_live[s]) begin
          dup_since[s]++;
          if (dup_since[s] == 16) fail($sformatf("duplicate in slot %0d not killed", s));
          // a deferred kill follows the earlier record by one cycle
          if (!dup_at_once[s] && (dup_since[s] == 2)) begin
            fail($sformatf("deferred duplicate in slot %0d not killed in the cycle after the record", s));
          end
        end
      end
      if ((kill != '0) || end_fine.valid || end_sss.valid || end_dmrs.valid || end_dma.valid ||
          (win_drop != '0) || (drop_q != '0)) begin
        ends_step();
      end
      if (cmpl_valid && cmpl_ready) begin
        check_completion(cmpl_record);
      end
      if (ring_busy() || win_open_valid || win_close_valid || win_open_ok || win_open_stale ||
          (win_complete != '0) || (win_drop != '0) || ingress_run || run_q) begin
        ring_step();
      end
      if (units_busy() || cand_valid || end_fine.valid || end_sss.valid || end_dmrs.valid ||
          end_dma.valid || rec_bus_error) begin
        units_step();
      end
    end
    mirror_step();
  end

  task automatic candidate_end(input int s, input int code);
    slot_live[s]  = 1'b0;
    last_end_time = longint'(timebase);
    if (model_valid) begin
      model_period_end(s, code == EndReported, slot_fine[s]);
    end
    if (search_valid) begin
      search_end(s, code);
    end
  endtask

  // unit idle and wake as the top level forms them
  logic [7:0] ingress_drain;

  always @(posedge clk) begin
    if (!rst_n) begin
      ingress_drain <= '0;
    end else if (gate_en[GateIngress]) begin
      ingress_drain <= ingress_run ? 8'd12 : (ingress_drain == 0) ? 8'd0 : ingress_drain - 8'd1;
    end
  end

  always_comb begin
    unit_idle = '1;
    unit_idle[GateIngress] = !ingress_run && (ingress_drain == 0);
    unit_idle[GateRing] = !ring_holds_q;
    unit_idle[GateFineSync] = !stage_valid_q[UnitFine];
    unit_idle[GateDemod] = !stage_valid_q[UnitDemod];
    unit_idle[GateSss] = !stage_valid_q[UnitSss];
    unit_idle[GateDmrs] = !stage_valid_q[UnitDmrs] && !late_any_q;
    unit_idle[GateMeas] = 1'b1;
    unit_idle[GatePss] = !pss_run && (pss_drain == 0);
    // like the real manager, idle may rise before the counts have settled
    unit_idle[GateCand] = (!dispatch_valid || cand_done) && (cand_run || cand_idle_q);
    wake = '0;
    wake[GateCand] = cand_due_q;
    wake[GateRing] = ingress_run || (ingress_drain != 0);
    wake[GateDemod] = stage_valid_q[UnitFine] && stage_done_q[UnitFine];
    wake[GateSss] = stage_valid_q[UnitDemod] && stage_done_q[UnitDemod];
    wake[GateDmrs] = stage_valid_q[UnitSss] && stage_done_q[UnitSss];
  end

  // gate and status checks
  logic ingress_busy_prev;
  logic [2:0] dec_prev;
  logic [31:0] nco_prev;
  ff_bexp_t exp_floor_prev;
  int active_cycles;
  int total_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      total_cycles <= total_cycles + 1;
      if (datapath_active) begin
        active_cycles <= active_cycles + 1;
      end
      if (gate_status != gate_en) fail("CG_STATUS differs from the enables");
      if (datapath_active != (gate_en != '0)) fail("datapath_active differs from the enables");
      if ((gate_en & cg_override) != cg_override) fail("override not applied");
      if (cand_valid && !gate_en[GateFineSync]) fail("candidate presented to gated fine sync");
      if ((win_open_valid || win_close_valid || (kill != '0)) && !gate_en[GateRing]) begin
        fail("window request presented to the gated ring");
      end
      if (ingress_run && !gate_en[GateIngress]) fail("ingress gated while running");
      if (pss_run && !gate_en[GatePss]) fail("PSS search gated while it runs");
      if ((outcome_valid || cand_start || cand_clear || (cand_run != cand_run_q)) &&
          !gate_en[GateCand]) begin
        fail("candidate manager gated while it is given an input");
      end
      if (dispatch_valid && dispatch_ready && !gate_en[GateCand]) fail("dispatch taken while gated");
      // the samples of a run must reach the ring under the parameters they were taken with
      if (ingress_busy_prev && ((job.dec_stages != dec_prev) || (job.nco_step != nco_prev) ||
                                (job.exp_floor != exp_floor_prev))) begin
        fail("job parameters changed while the ingress ran or drained");
      end
      ingress_busy_prev <= ingress_run || !unit_idle[GateIngress];
      dec_prev <= job.dec_stages;
      nco_prev <= job.nco_step;
      exp_floor_prev <= job.exp_floor;
      if ((kill != '0) && !(gate_en[GateFineSync] && gate_en[GateDemod] && gate_en[GateSss] &&
                            gate_en[GateDmrs])) begin
        fail("kill presented to a gated candidate unit");
      end
      if (job_ring_empty != (ctrl.job_pi == ctrl.job_ci)) fail("job ring empty flag");
      if (ev_job_rejected) rejected_events++;
      if (ev_bus_error) bus_error_events++;
      if (ev_fatal) fatal_events++;
      if (ev_job_empty) empty_events++;
      if (ev_overrun) begin
        overrun_events = overrun_events + int'(overrun_count);
        overrun_job = overrun_job + int'(overrun_count);
      end
    end
  end

  // descriptors are built word by word in stage
  task automatic stage_desc(input job_t j);
    for (int w = 0; w < DescriptorWords; w++) begin
      stage[w] = '0;
    end
    stage[0][3:0]   = j.tracking ? 4'd3 : (j.kind == 2) ? 4'd2 : 4'd1;
    stage[0][31:16] = j.job_id[15:0];
    stage[1][2:0]   = j.scs[2:0];
    stage[1][6:4]   = j.dec[2:0];
    stage[1][9:8]   = 2'd1;
    stage[1][12:10] = j.period_code[2:0];
    stage[1][31:24] = j.num_periods[7:0];
    stage[3][31:24] = j.cells_wanted[7:0];
    if (j.tracking) begin
      stage[6][3:0] = j.num_cells[3:0];
      for (int c = 0; c < 8; c++) begin
        if (c < int'(j.num_cells)) begin
          stage[8+3*c]  = {10'd0, 6'(cell_index(c)), 6'd0, 10'(cell_nid(c))};
          stage[9+3*c]  = j.half_frame[31:0];
          stage[10+3*c] = {16'(cell_cfo(c)), j.half_frame[47:32]};
        end
      end
    end else if (j.kind == 3) begin
      stage[6][15:0] = 16'd0;
    end else begin
      stage[2]        = j.nco_step;
      stage[3][15:0]  = j.symbol_phase[15:0];
      stage[4]        = j.start[31:0];
      stage[5][15:0]  = j.start[47:32];
      if (j.kind == 2) begin
        stage[6][23:0] = j.window_offset[23:0];
        stage[7][23:0] = j.window_length[23:0];
      end else begin
        stage[6][15:0] = (j.raster_count == 0) ? 16'd1 : j.raster_count[15:0];
        stage[7]       = j.raster_nco;
        stage[8][15:0] = j.raster_phase[15:0];
      end
    end
  endtask

  task automatic store(input int index);
    for (int w = 0; w < DescriptorWords; w++) begin
      mem_words[index][w] = stage[w];
    end
  endtask

  function automatic job_t tracking_job(input int id, input int cells, input int periods,
                                        input int dec, input longint start);
    job_t j;
    j = '0;
    j.job_id = id;
    j.status = HasTrack ? JobOk : JobUnsupported;
    j.tracking = 1'b1;
    j.dec = dec;
    j.num_periods = periods;
    j.num_cells = cells;
    j.half_frame = start;
    return j;
  endfunction

  task automatic post(input job_t j, input logic error, input logic word0_ok);
    int index;
    @(negedge clk);
    index   = int'(ctrl.job_pi);
    j.index = index;
    store(index);
    mem_error[index] = error;
    mem_word0_ok[index] = word0_ok;
    expected[expected_tail%32] = j;
    expected_tail++;
    ctrl.job_pi = (ctrl.job_pi + 1 == ctrl.job_size) ? '0 : ctrl.job_pi + 1;
  endtask

  task automatic post_job(input job_t j);
    stage_desc(j);
    post(j, 1'b0, 1'b0);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_completions(input int n, input int limit);
    int waited;
    waited = 0;
    while ((completions < n) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    if (completions < n) begin
      fail($sformatf("%0d of %0d completions after %0d cycles", completions, n, limit));
    end
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (!(idle && !active && (expected_head == expected_tail)) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("sequencer did not return to idle");
    for (int s = 0; s < 8; s++) begin
      if (ring_open[s]) fail($sformatf("slot %0d window left open", s));
    end
  endtask

  task automatic hard_reset();
    rst_n = 1'b0;
    ctrl = '0;
    ctrl.job_size = 13'd8;
    ctrl.thresholds.fine_half_range = 6'(half_range);
    ctrl.cg_override = cg_override;
    expected_head = 0;
    expected_tail = 0;
    completions = 0;
    rejected_events = 0;
    bus_error_events = 0;
    fatal_events = 0;
    empty_events = 0;
    overrun_events = 0;
    overrun_job = 0;
    last_end_time = 0;
    collisions = 0;
    stale_answers = 0;
    drift_clamps = 0;
    abort_status = -1;
    model_valid = 1'b0;
    seen_created = 0;
    seen_reported = 0;
    seen_failed = 0;
    seen_dropped = 0;
    seen_aborted = 0;
    seen_skipped = 0;
    seen_duplicate = 0;
    seen_retired = 0;
    search_valid = 1'b0;
    entries_clear();
    cmpl_fail_next = 1'b0;
    for (int i = 0; i < MemEntries; i++) begin
      for (int w = 0; w < DescriptorWords; w++) begin
        mem_words[i][w] = '0;
      end
      mem_error[i] = 1'b0;
      mem_word0_ok[i] = 1'b0;
    end
    for (int k = 0; k < MaxPeriods; k++) begin
      row_code[k]   = PlanReport;
      row_offset[k] = 0;
    end
    for (int c = 0; c < 8; c++) begin
      plan_set(c);
    end
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // an initial job without raster points, rejected at once
  function automatic job_t quick_job(input int id);
    job_t j;
    j = tracking_job(id, 1, 1, 0, 0);
    j.tracking = 1'b0;
    j.kind = 3;
    j.status = JobMalformed;
    return j;
  endfunction

  `include "tb_ff_seq_search.svh"
  `include "tb_ff_seq_cases.svh"

endmodule
