// reset with the port checks of the interface specification, and a read of ID in the first cycle after it
task automatic hard_reset(input int unsigned hold_cycles, input bit first_access = 1);
  @(negedge clk);
  #400;
  rst_n = 1'b0;
  repeat (hold_cycles) begin
    @(posedge clk);
    if (axis_rsp.tready !== 1'b0) tb_error("tready not low in reset");
    if (apb_rsp.pready !== 1'b0) tb_error("pready not low in reset");
    if (irq !== 1'b0) tb_error("irq_o not low in reset");
  end
  @(negedge clk);
  #700;
  rst_n = 1'b1;
  reset_released();
  if (first_access) read_after_reset();
endtask

// a reset pulse between two clock edges, which the flops must take without a clock
task automatic short_reset();
  @(negedge clk);
  #400;
  rst_n = 1'b0;
  #100;
  if (axis_rsp.tready !== 1'b0) tb_error("tready not low in a reset without a clock edge");
  if (apb_rsp.pready !== 1'b0) tb_error("pready not low in a reset without a clock edge");
  if (irq !== 1'b0) tb_error("irq_o not low in a reset without a clock edge");
  #200;
  rst_n = 1'b1;
  reset_released();
  read_after_reset();
endtask

task automatic reset_released();
  for (int e = 1; e <= 2; e++) begin
    @(posedge clk);
    if (axis_rsp.tready !== 1'b0) tb_error($sformatf("tready not low %0d edges after reset release", e));
    if (apb_rsp.pready !== 1'b0) tb_error($sformatf("pready not low %0d edges after reset release", e));
  end
endtask

// PSEL is high in the first cycle after the reset ends, and tready is high in it
task automatic read_after_reset();
  logic [31:0] value;
  bit slverr;
  fork
    begin
      @(posedge clk);
      if (axis_rsp.tready !== 1'b1) tb_error("tready not high in the first cycle after reset");
    end
  join_none
  u_apb.transfer(0, RegId, 32'h0, 4'h0, value, slverr, 1);
  if (slverr || value !== IdValue)
    tb_error($sformatf("read of ID in the first cycle after reset: 0x%08h, PSLVERR %0d", value, slverr));
endtask

// case inputs, read once before the test starts
task automatic prepare_case(input bit need_expected);
  load_program({case_dir, "/program.txt"});
  u_stream.load({case_dir, "/beats.hex"});
  load_ssbs({case_dir, "/ssbs.txt"});
  if (need_expected) load_expected(expect_dir);
  u_stream.configure(stream_interval, stream_depth, stream_idle, seed);
endtask

function automatic bit uses_model(input string name);
  return !(name == "top_regs" || name == "top_beat_drop" || name == "top_err_completion" || name == "top_result_hold" ||
           name == "top_reset_alone" || name == "top_search_rule");
endfunction

// the block's timebase moved to the case's offset before any job runs
task automatic force_timebase();
  if (timebase_offset == 0) return;
`ifdef FF_TB_TIMEBASE
  @(negedge clk);
  force `FF_TB_TIMEBASE = timebase_offset[47:0];
  @(negedge clk);
  release `FF_TB_TIMEBASE;
  u_apb.check(RegTimebaseLo, timebase_offset[31:0], 32'hffff_ffff, "timebase after the force");
  u_apb.check(RegTimebaseHi, 32'(timebase_offset[47:32]), 32'hffff_ffff, "upper timebase after the force");
`else
  tb_error("the case moves the timebase, but FF_TB_TIMEBASE does not name the block's sample counter");
`endif
endtask

// the block's timebase moved forward by some input samples while the stream and the ingress are still, as if
// the stream had run on that long with the block idle
task automatic jump_timebase(input longint unsigned by);
`ifdef FF_TB_TIMEBASE
  logic [47:0] value;
  u_stream.stop();
  repeat (8) @(posedge clk);
  @(negedge clk);
  value = `FF_TB_TIMEBASE;
  force `FF_TB_TIMEBASE = value + by[47:0];
  @(negedge clk);
  release `FF_TB_TIMEBASE;
  u_apb.check(RegTimebaseLo, 32'(value + by[47:0]), 32'hffff_ffff, "timebase after the jump");
  u_apb.check(RegTimebaseHi, 32'((value + by[47:0]) >> 32), 32'hffff_ffff, "upper timebase after the jump");
  jumps_made += by;
  tb_info($sformatf("timebase moved from %0d by %0d at sample %0d", value, by, u_stream.samples_sent()));
  u_stream.start();
`else
  tb_error("the case moves the timebase, but FF_TB_TIMEBASE does not name the block's sample counter");
`endif
endtask

// jobs after a jump are posted once the jobs before it have completed, the block is idle and the jump is made
task automatic make_jumps();
  logic [31:0] status;
  logic [31:0] gates;
  for (int k = 0; k < num_jumps && errors == 0; k++) begin
    wait_completions(jump_before[k]);
    do begin
      repeat (100) @(posedge clk);
      u_apb.read(RegStatus, status);
      u_apb.read(RegCgStatus, gates);
    end while (!(status[StatusIdle] && gates[9:0] == 10'h0) && errors == 0);
    jump_timebase(jump_by[k]);
    fw_post_limit = (k + 1 < num_jumps) ? jump_before[k+1] : MaxJobs;
    fw_sync();
  end
endtask

task automatic start_session();
  force_timebase();
  if (num_jumps != 0) fw_post_limit = jump_before[0];
  fw_setup(1);
  u_stream.start();
  fw_start();
  make_jumps();
endtask

task automatic finish_session(input bit counters_zero);
  wait_completions(num_jobs);
  fw_final_checks(counters_zero);
  if (expected_loaded && all_exact() && sb_records != expected_value.size() && errors == 0)
    tb_error($sformatf("%0d records read, the model wrote %0d", sb_records, expected_value.size()));
endtask

function automatic bit all_exact();
  for (int j = 0; j < num_jobs; j++) if (job_mode[j] != ModeExact) return 0;
  return 1;
endfunction

// the program as given, every record against the model
task automatic test_program();
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  hard_reset(8);
  start_session();
  finish_session(1);
  check_model_registers();
endtask

// RES_PI is polled back to back from the start, or in search cases from the event before the cells
task automatic test_latency();
  logic [31:0] value;
  bit tracking_only;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  tracking_only = 1;
  for (int j = 0; j < num_jobs; j++) if (desc_type(job_words[j]) != JobTracking) tracking_only = 0;
  hard_reset(8);
  latency_seen = res_first;
  start_session();
  if (event_at != 0) begin
    u_stream.wait_samples(event_at);
    if (sb_cells != 0) tb_error("cell records before the latency measurement started");
    u_apb.read(RegResPi, value);
    latency_seen = value[11:0];
  end
  latency_poll = 1;
  wait_completions(num_jobs);
  latency_poll = 0;
  fw_final_checks(1);
  if (latency_count == 0 || latency_count != sb_cells)
    tb_error($sformatf("latency measured for %0d of %0d cell records", latency_count, sb_cells));
  if (tracking_only && latency_quarters != 3'b111)
    tb_error($sformatf("SSB ends in the first, middle and last quarter of a ring block: seen %b", latency_quarters));
  $display("LATENCY max %0d cycles over %0d records, target %0d", latency_max, latency_count, LatencyTarget);
endtask

// search latency with candidates queued: every SSB window of the stream is complete before the first record
// is visible, so the records' latencies include the wait behind the other candidates
longint unsigned queue_seen[MaxEntries];
bit queue_watching = 0;

task automatic test_search_queue();
  localparam int unsigned QueueWanted = 4;
  // a window counts as complete 16 samples after its last ring index, one ring word and some slack
  localparam longint unsigned CompleteSlack = 16;
  longint unsigned half_range;
  longint unsigned first_visible;
  longint unsigned done_cycle;
  longint unsigned window_done[MaxJobCells];
  longint unsigned visible[MaxJobCells];
  int unsigned reported;
  int unsigned complete;
  int unsigned depth;
  int unsigned deepest;
  int found;

  // firmware clears an entry's visible cycle when it frees the entry, so keep a copy
  for (int e = 0; e < res_size && e < MaxEntries; e++) queue_seen[e] = 0;
  queue_watching = 1;
  fork
    while (queue_watching) begin
      @(posedge clk);
      for (int e = 0; e < res_size && e < MaxEntries; e++) begin
        if (queue_seen[e] == 0 && entry_visible[e] != 0) queue_seen[e] = entry_visible[e];
      end
    end
  join_none
  test_latency();
  queue_watching = 0;
  if (errors != 0) return;
  if (num_jobs != 1) begin
    tb_error("the case must post exactly one search job");
    return;
  end
  half_range = 16;
  for (int r = 0; r < num_regs; r++) if (reg_addr[r] == RegFineSync) half_range = reg_value[r][13:8];

  // windows complete before the first record became visible
  reported = rec_reported(completion_record[0]);
  if (reported == 0 || reported >= res_size || reported > MaxJobCells) begin
    tb_error($sformatf("%0d cell records in a result ring of %0d entries", reported, res_size));
    return;
  end
  first_visible = queue_seen[res_first];
  complete = 0;
  for (int s = 0; s < num_ssbs; s++) begin
    done_cycle = u_stream.sample_cycle((ssb_ring_last[s] + half_range + CompleteSlack) * oversample);
    if (done_cycle != 0 && done_cycle < first_visible) complete++;
  end
  if (rec_created(completion_record[0]) < QueueWanted || complete < QueueWanted)
    tb_error($sformatf("created %0d candidates, %0d SSB windows complete before the first record, %0d wanted",
                       rec_created(completion_record[0]), complete, QueueWanted));

  // reported candidates in flight together with complete windows
  for (int r = 0; r < reported; r++) begin
    visible[r] = queue_seen[(res_first+r)%res_size];
    found = find_ssb(job_cell_nid[r], job_cell_timing[r]);
    done_cycle = 0;
    if (found >= 0)
      done_cycle = u_stream.sample_cycle((ssb_ring_last[found] + half_range + CompleteSlack) * oversample);
    window_done[r] = (done_cycle == 0) ? visible[r] : done_cycle;
  end
  deepest = 0;
  for (int r = 0; r < reported; r++) begin
    depth = 0;
    for (int q = 0; q < reported; q++) if (window_done[q] < visible[r] && visible[q] >= visible[r]) depth++;
    if (depth > deepest) deepest = depth;
  end
  if (deepest < reported && deepest < QueueWanted)
    tb_error($sformatf("at most %0d of the %0d reported candidates were in flight together", deepest, reported));
  $display("QUEUE created %0d, %0d SSB windows complete before the first record, %0d of %0d reported together",
           rec_created(completion_record[0]), complete, deepest, reported);
endtask

task automatic test_axi_stress();
  u_mem.set_ready(50, 40, 50, 50, 40);
  u_mem.set_latency(1, 40, seed + 23);
  u_mem.set_ar_wait(48);
  test_program();
  if (u_mem.read_log_size() < 3 || u_mem.ar_stall_cycles < 48 * u_mem.read_log_size())
    tb_error($sformatf("%0d descriptor reads met AR backpressure for %0d cycles in all", u_mem.read_log_size(),
                       u_mem.ar_stall_cycles));
endtask

// datapath activity over one whole burst period that holds one tracked SSB
task automatic test_power();
  logic [31:0] active;
  logic [31:0] total;
  longint unsigned period_cycles;
  longint unsigned since;
  int unsigned cells_before;
  int unsigned hundredths;
  int unsigned periods;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  periods = desc_num_periods(job_words[0]) - 1;
  period_cycles = desc_period_samples(job_words[0]) * stream_interval / 2;
  if (periods < 1) tb_error("the power case runs fewer than two periods");
  hard_reset(8);
  start_session();
  while (sb_cells == 0 && errors == 0) @(posedge clk);
  repeat (40000) @(posedge clk);
  cells_before = sb_cells;
  u_apb.write(RegActiveCycles, 32'h0);
  since = cycle;
  while (cycle - since < periods * period_cycles && errors == 0) @(posedge clk);
  u_apb.read(RegActiveCycles, active);
  u_apb.read(RegTotalCycles, total);
  if (sb_cells != cells_before + periods)
    tb_error($sformatf("%0d cell records in the %0d measured periods, expected %0d", sb_cells - cells_before, periods,
                       periods));
  if (total < periods * period_cycles || total > periods * period_cycles + 16)
    tb_error($sformatf("TOTAL_CYCLES %0d over %0d periods of %0d cycles", total, periods, period_cycles));
  hundredths = 10000 * longint'(active) / (total == 0 ? 1 : total);
  $display("POWER active %0d of %0d cycles over %0d periods, %0d.%02d%%, target %0d%%", active, total, periods,
           hundredths / 100, hundredths % 100, PowerTarget);
  if (100 * longint'(active) > PowerTarget * longint'(total))
    tb_error($sformatf("datapath enables active in %0d of %0d cycles, above %0d%%", active, total, PowerTarget));
  finish_session(1);
  check_model_registers();
endtask

// hard reset in mid-traffic, then the jobs without a completion run again
task automatic test_reset(input bit on_first_cell);
  logic [31:0] value;
  int unsigned beats_at_release;
  bit slverr;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  hard_reset(8);
  start_session();
  if (on_first_cell) begin
    while (sb_cells == 0 && errors == 0) @(posedge clk);
    if (sb_completions != 0) tb_error("reset point missed: a job had already completed");
    u_apb.read(RegStatus, value);
    if (!value[StatusActive]) tb_error("reset point missed: no job active");
  end else begin
    while (sb_completions < 2 && errors == 0) @(posedge clk);
  end
  fw_stop();
  tb_info($sformatf("hard reset after %0d completions and %0d cell records", sb_completions, sb_cells));

  // the stream keeps running through the reset
  hard_reset(5, 0);
  beats_at_release = u_stream.next_beat;
  u_apb.transfer(1, RegJobBaseLo, 32'h0000_1080, 4'hf, value, slverr, 1);
  if (slverr) tb_error("PSLVERR on the write in the first cycle after reset");
  u_stream.stop();
  u_apb.check(RegJobBaseLo, 32'h0000_1080, 32'hffff_ffff, "write in the first cycle after reset");
  u_apb.check(RegId, IdValue, 32'hffff_ffff, "ID after reset");
  u_apb.check(RegCtrl, 32'h0, 32'hffff_ffff, "CTRL after reset");
  u_apb.check(RegStatus, 32'h0, 32'hffff_000f, "STATUS after reset");
  u_apb.check(RegJobCi, 32'h0, 32'hffff_ffff, "JOB_CI after reset");
  u_apb.check(RegResPi, 32'h0, 32'hffff_ffff, "RES_PI after reset");
  u_apb.check(RegIrqStatus, 32'h0, 32'hffff_ffff, "IRQ_STATUS after reset");
  repeat (20) @(posedge clk);
  u_apb.check(RegTimebaseLo, 32'(2 * (u_stream.next_beat - beats_at_release)), 32'hffff_ffff,
              "timebase restarted at reset");
  if (u_mem.outstanding() != 0) tb_error("AXI transactions left open by the reset");

  // resume from the beginning of the stream, so the rerun jobs see the same samples
  hard_reset(4);
  u_stream.rewind();
  fw_resume();
  u_stream.start();
  fw_start();
  finish_session(1);
endtask

// abort while candidates are in flight, then a job that follows
task automatic test_abort();
  int unsigned aborted_job;
  int unsigned records_before;
  logic [31:0] value;
  aborted_job = 0;
  job_status[0] = StatusAborted;

  // the model times a search abort from the case event, but has no cycle timing for a tracking abort
  job_mode[0] = (event_at != 0) ? ModeExact : ModePrefix;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  hard_reset(8);
  start_session();
  if (event_at != 0) begin
    u_stream.wait_samples(event_at);
  end else begin
    u_stream.wait_samples(ssb_last[0] + 1);
    repeat (1500) @(posedge clk);
  end
  if (sb_completions != 0) tb_error("abort point missed: the job had already completed");
  u_apb.read(RegCgStatus, value);
  u_apb.write(RegCtrl, 32'h3);
  tb_info($sformatf("abort in cycle %0d at sample %0d, clock-gate enables 0x%03h", cycle, u_stream.samples_sent(),
                    value[9:0]));
  if (event_at != 0 && (value[9:0] == 10'h0 || value[9:0] == 10'h3ff))
    tb_error($sformatf("abort point missed: clock-gate enables 0x%03h, expected some units running and some gated",
                       value[9:0]));
  wait_completions(num_jobs);
  if (rec_aborted(completion_record[aborted_job]) == 0) tb_error("aborted job counts no aborted candidate");
  if (expected_loaded && all_exact() && sb_records != expected_value.size() && errors == 0)
    tb_error($sformatf("%0d records read, the model wrote %0d", sb_records, expected_value.size()));

  // an abort with no job active is discarded
  records_before = sb_records;
  u_apb.write(RegCtrl, 32'h3);
  repeat (3000) @(posedge clk);
  fw_sync();
  if (sb_records != records_before) tb_error("an abort with no job active wrote a record");
  u_apb.read(RegCtrl, value);
  if (value[CtrlAbort]) tb_error("CTRL.ABORT reads back as one");
  fw_final_checks(1);
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

// ENABLE cleared in a job: it finishes, the prefetched job waits for ENABLE again
task automatic test_enable_clear();
  int unsigned reads_at_end;
  logic [31:0] value;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  hard_reset(8);
  start_session();
  u_stream.wait_samples(event_at != 0 ? event_at : ssb_pss[0]);
  u_apb.read(RegStatus, value);
  if (!value[StatusActive]) tb_error("no job active when ENABLE is cleared");
  u_apb.read(RegCgStatus, value);
  u_apb.write(RegCtrl, 32'h0);
  tb_info($sformatf("ENABLE cleared in cycle %0d at sample %0d, clock-gate enables 0x%03h", cycle,
                    u_stream.samples_sent(), value[9:0]));
  if (event_at != 0 && (value[9:0] == 10'h0 || value[9:0] == 10'h3ff))
    tb_error($sformatf("ENABLE cleared with clock-gate enables 0x%03h, expected some units running and some gated",
                       value[9:0]));
  wait_completions(1);
  repeat (100) @(posedge clk);
  reads_at_end = u_mem.read_log_size();
  repeat (3000) @(posedge clk);
  u_apb.read(RegStatus, value);
  if (value[StatusActive]) tb_error("a job started with ENABLE clear");
  if (u_mem.read_log_size() != reads_at_end) tb_error("descriptor fetched with ENABLE clear");
  if (sb_completions != 1) tb_error("a second job completed with ENABLE clear");
  u_apb.check(RegJobCi, 32'((job_first + 1) % job_size), 32'hffff_ffff, "JOB_CI after the first job");
  u_apb.write(RegCtrl, 32'h1);
  finish_session(1);
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

// firmware leaves the result ring full until the hold event, so every slot stays busy and a stronger peak
// meets a full list; the records are checked against the model's run of the same case without the hold
task automatic test_result_hold();
  localparam int unsigned ListEntries = 16;
  localparam int unsigned NumNid2 = 3;
  // a candidate created on a peak holds its slot until its window is overwritten, more than this span later
  localparam longint unsigned InFlightSpan = 2048;
  logic [31:0] value;
  record_t model_completion;
  record_t model_cell;
  record_t other_cell;
  string late_dir;
  logic late_given;
  logic late_found;
  int unsigned late_cells;
  int unsigned late_nid[MaxJobCells];
  longint unsigned late_phase[MaxJobCells];
  int unsigned retired_missing;
  longint unsigned start;
  longint unsigned period;
  longint unsigned distance;
  longint unsigned last_timing;
  int unsigned cells;
  int unsigned reported;
  int unsigned later;
  int unsigned overflow;
  int unsigned list_cells[NumNid2];
  int unsigned list_missing[NumNid2];
  int unsigned seen[MaxJobCells];
  int found;

  // a queued candidate whose window is overwritten during the hold ends as dropped, which is allowed
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqBusError) | (1 << IrqFatal);
  job_mode[0] = ModeRule;
  if (event_hold == 0) tb_error("the case gives no hold event");
  if (num_jobs != 1 || desc_type(job_words[0]) == JobTracking) tb_error("the case must post exactly one search job");
  start = {job_words[0][5][15:0], job_words[0][4]};
  period = desc_period_samples(job_words[0]);

  // the model's run of the same stream with the job one period later, whose lists are empty in period 1
  late_given = $value$plusargs("late=%s", late_dir);
  late_cells = 0;
  if (late_given) begin
    load_expected(late_dir);
    if (errors != 0) return;
    late_cells = expected_cell_count[0];
    if (late_cells > MaxJobCells) tb_error($sformatf("the later run of the model reports %0d cells", late_cells));
    for (int c = 0; c < late_cells && c < MaxJobCells; c++) begin
      late_nid[c] = rec_nid(expected_value[expected_cell_first[0]+c]);
      late_phase[c] = rec_timing(expected_value[expected_cell_first[0]+c]) % period;
    end
  end
  load_expected(expect_dir);
  if (errors != 0) return;

  // without the hold the model reports every cell in period 0, each with one candidate
  cells = expected_cell_count[0];
  model_completion = expected_value[expected_completion[0]];
  if (cells == 0 || cells > MaxJobCells) tb_error($sformatf("the model reports %0d cells", cells));
  if (rec_created(model_completion) != cells || rec_reported(model_completion) != cells)
    tb_error($sformatf("without the hold the model creates %0d candidates and reports %0d of %0d cells",
                       rec_created(model_completion), rec_reported(model_completion), cells));
  for (int n = 0; n < NumNid2; n++) begin
    list_cells[n] = 0;
    list_missing[n] = 0;
  end
  for (int c = 0; c < cells && c < MaxJobCells; c++) begin
    model_cell = expected_value[expected_cell_first[0]+c];
    if (rec_timing(model_cell) < start || (rec_timing(model_cell) - start) / period != 0)
      tb_error($sformatf("the model reports N_ID %0d at timing %0d, outside period 0", rec_nid(model_cell),
                         rec_timing(model_cell)));
    list_cells[rec_nid(model_cell)%NumNid2]++;
    seen[c] = 0;
    if (event_hold < rec_timing(model_cell) + InFlightSpan * oversample)
      tb_error($sformatf("the hold ends too soon after N_ID %0d at timing %0d", rec_nid(model_cell),
                         rec_timing(model_cell)));
  end
  overflow = 0;
  for (int n = 0; n < NumNid2; n++) if (list_cells[n] > ListEntries) overflow += list_cells[n] - ListEntries;
  if (overflow == 0) tb_error("no N_ID2 has more cells than its list has entries");
  if (errors != 0) return;

  // hold
  fw_hold = 1;
  hard_reset(8);
  start_session();
  u_stream.wait_samples(event_hold);
  fw_sync();
  u_apb.read(RegStatus, value);
  if (!irq_seen[IrqResultFull] || !value[StatusResultWait])
    tb_error("the result ring was not full with a record waiting at the end of the hold");
  tb_info($sformatf("result ring released at sample %0d", u_stream.samples_sent()));
  fw_hold = 0;
  finish_session(0);

  // each record against the model's cells, by N_ID and timing phase
  reported = rec_reported(completion_record[0]);
  later = 0;
  for (int r = 0; r < reported && r < MaxJobCells; r++) begin
    found = -1;
    for (int c = 0; c < cells && c < MaxJobCells && found < 0; c++) begin
      model_cell = expected_value[expected_cell_first[0]+c];
      if (rec_nid(model_cell) != job_cell_nid[r]) continue;
      distance = (job_cell_timing[r] % period > rec_timing(model_cell) % period) ?
          job_cell_timing[r] % period - rec_timing(model_cell) % period :
          rec_timing(model_cell) % period - job_cell_timing[r] % period;
      if (period - distance < distance) distance = period - distance;
      if (distance <= 64 * oversample) found = c;
    end
    if (found < 0) begin
      tb_error($sformatf("N_ID %0d at timing %0d matches no cell of the model", job_cell_nid[r], job_cell_timing[r]));
      continue;
    end
    seen[found]++;
    tb_info($sformatf("N_ID %0d reported at timing %0d in period %0d", job_cell_nid[r], job_cell_timing[r],
                      (job_cell_timing[r] - start) / period));
    if (seen[found] > 1) tb_error($sformatf("N_ID %0d reported twice at the phase of timing %0d", job_cell_nid[r],
                                            job_cell_timing[r]));
    if (job_cell_timing[r] >= start + period) later++;
  end

  // a peak that meets a full list may take the entry of a cell that is then never searched again
  retired_missing = 0;
  for (int c = 0; c < cells && c < MaxJobCells; c++) begin
    model_cell = expected_value[expected_cell_first[0]+c];
    if (seen[c] != 0) continue;
    list_missing[rec_nid(model_cell)%NumNid2]++;
    if (list_cells[rec_nid(model_cell)%NumNid2] > ListEntries) continue;

    // a cell whose period-0 candidate is lost is dispatched again in period 1, and may go unreported only where
    // the model fails it there too, which retires its entry at RETRY 0
    late_found = 0;
    for (int d = 0; d < late_cells && d < MaxJobCells; d++) begin
      if (late_nid[d] != rec_nid(model_cell)) continue;
      distance = (late_phase[d] > rec_timing(model_cell) % period) ?
          late_phase[d] - rec_timing(model_cell) % period : rec_timing(model_cell) % period - late_phase[d];
      if (period - distance < distance) distance = period - distance;
      if (distance <= 64 * oversample) late_found = 1;
    end
    if (!late_given || late_found) begin
      tb_error($sformatf("N_ID %0d at timing %0d never reported, in a list that is not full", rec_nid(model_cell),
                         rec_timing(model_cell)));
    end else begin
      retired_missing++;
      tb_info($sformatf("N_ID %0d at timing %0d not reported, nor by the model when first dispatched in period 1",
                        rec_nid(model_cell), rec_timing(model_cell)));
    end
  end
  for (int n = 0; n < NumNid2; n++) begin
    if (list_cells[n] > ListEntries && list_missing[n] > list_cells[n] - ListEntries)
      tb_error($sformatf("%0d of the %0d cells of N_ID2 %0d never reported", list_missing[n], list_cells[n], n));
  end
  if (retired_missing > completion_record[0][4][15:0])
    tb_error($sformatf("%0d cells of lists that are not full never reported, but RETIRED is %0d", retired_missing,
                       completion_record[0][4][15:0]));

  // entries still in flight when the last peak of a full list arrives must keep their cells
  for (int c = 0; c < cells && c < MaxJobCells; c++) begin
    model_cell = expected_value[expected_cell_first[0]+c];
    if (seen[c] != 0 || list_cells[rec_nid(model_cell)%NumNid2] <= ListEntries) continue;
    last_timing = 0;
    for (int d = 0; d < cells && d < MaxJobCells; d++) begin
      other_cell = expected_value[expected_cell_first[0]+d];
      if (rec_nid(other_cell) % NumNid2 == rec_nid(model_cell) % NumNid2 && rec_timing(other_cell) > last_timing)
        last_timing = rec_timing(other_cell);
    end
    if (rec_timing(model_cell) < last_timing && rec_timing(model_cell) + InFlightSpan * oversample > last_timing)
      tb_error($sformatf("N_ID %0d at timing %0d, in flight when the list was full, never reported",
                         rec_nid(model_cell), rec_timing(model_cell)));
  end

  // dispatched again in a later period
  if (later <= overflow)
    tb_error($sformatf("%0d cells reported after period 0, no cell shown to be dispatched again", later));
  tb_info($sformatf("%0d of %0d cells reported, %0d after period 0, created %0d, dropped %0d, retired %0d", reported,
                    cells, later, rec_created(completion_record[0]), rec_dropped(completion_record[0]),
                    completion_record[0][4][15:0]));

  u_apb.check(RegCntOverrun, rec_dropped(completion_record[0]), 32'hffff_ffff,
              "CNT_OVERRUN against the dropped candidates");
  u_apb.check(RegCntBeatDrop, 32'h0, 32'hffff_ffff, "beat drops");
  u_apb.check(RegCntBusError, 32'h0, 32'hffff_ffff, "bus errors");
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

// firmware leaves a result ring of two entries full while the capture ring overwrites the first block of a
// queued dispatch's window, so that its open is answered stale and creates no candidate
task automatic test_stale_window();
  logic [31:0] value;
  record_t model_completion;
  record_t model_cell;
  int unsigned created;
  int unsigned reported;
  int found;

  // the candidates whose windows are overwritten during the hold end as dropped
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqBusError) | (1 << IrqFatal);
  job_mode[0] = ModeRule;
  if (event_hold == 0) tb_error("the case gives no hold event");
  if (num_jobs != 1 || desc_type(job_words[0]) == JobTracking) tb_error("the case must post exactly one search job");
  if (expected_jobs != 1) tb_error($sformatf("the model wrote %0d completions", expected_jobs));
  if (errors != 0) return;

  // without the hold every dispatch of the model creates a candidate that ends in the detectors
  model_completion = expected_value[expected_completion[0]];
  if (rec_created(model_completion) != rec_reported(model_completion) + rec_failed(model_completion))
    tb_error($sformatf("without the hold the model creates %0d candidates, reports %0d and fails %0d",
                       rec_created(model_completion), rec_reported(model_completion), rec_failed(model_completion)));
  if (rec_reported(model_completion) == 0) tb_error("the model reports no cell ahead of the hold");
  if (errors != 0) return;

  // hold
  fw_hold = 1;
  hard_reset(8);
  start_session();
  u_stream.wait_samples(event_hold);
  fw_sync();
  u_apb.read(RegStatus, value);
  if (!irq_seen[IrqResultFull] || !value[StatusResultWait])
    tb_error("the result ring was not full with a record waiting at the end of the hold");
  tb_info($sformatf("result ring released at sample %0d", u_stream.samples_sent()));
  fw_hold = 0;
  finish_session(0);

  // the cells ahead of the hold as the model reports them
  reported = rec_reported(completion_record[0]);
  if (reported != rec_reported(model_completion))
    tb_error($sformatf("%0d cells reported, the model reports %0d", reported, rec_reported(model_completion)));
  for (int r = 0; r < reported && r < MaxJobCells; r++) begin
    found = -1;
    for (int c = 0; c < expected_cell_count[0] && found < 0; c++) begin
      model_cell = expected_value[expected_cell_first[0]+c];
      if (rec_nid(model_cell) == job_cell_nid[r] && rec_timing(model_cell) == job_cell_timing[r]) found = c;
    end
    if (found < 0)
      tb_error($sformatf("N_ID %0d at timing %0d is not a record of the model", job_cell_nid[r],
                         job_cell_timing[r]));
  end

  // each peak is dispatched once, and exactly one dispatch finds its first block overwritten
  created = rec_created(completion_record[0]);
  if (created + 1 != rec_created(model_completion))
    tb_error($sformatf("%0d candidates created, expected one fewer than the %0d of the model", created,
                       rec_created(model_completion)));
  if (rec_dropped(completion_record[0]) == 0) tb_error("no candidate dropped during the hold");
  if (rec_duplicate(completion_record[0]) != 0 || rec_aborted(completion_record[0]) != 0)
    tb_error("a candidate ended as duplicate or aborted");
  tb_info($sformatf("created %0d of %0d dispatches, reported %0d, failed %0d, dropped %0d", created,
                    rec_created(model_completion), reported, rec_failed(completion_record[0]),
                    rec_dropped(completion_record[0])));

  u_apb.check(RegCntOverrun, rec_dropped(completion_record[0]), 32'hffff_ffff,
              "CNT_OVERRUN against the dropped candidates");
  u_apb.check(RegCntBeatDrop, 32'h0, 32'hffff_ffff, "beat drops");
  u_apb.check(RegCntBusError, 32'h0, 32'hffff_ffff, "bus errors");
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

// search jobs that the specification rejects for their window or CELLS_WANTED, each status decided here from
// the descriptor
task automatic test_malformed_window();
  localparam int unsigned CellsWantedMax = 32;
  longint unsigned period;
  longint unsigned window_end;
  int unsigned wanted;
  int unsigned rejected;
  bit window_bad;

  rejected = 0;
  for (int j = 0; j < num_jobs; j++) begin
    if (desc_type(job_words[j]) != JobNeighbour && desc_type(job_words[j]) != JobInitial) continue;
    window_bad = 0;
    if (desc_type(job_words[j]) == JobNeighbour) begin
      period = desc_period_samples(job_words[j]) >> job_words[j][1][6:4];
      window_end = longint'(job_words[j][6][23:0]) + longint'(job_words[j][7][23:0]);
      window_bad = job_words[j][7][23:0] == 24'h0 || window_end > period;
    end
    wanted = job_words[j][3][31:24];
    if (window_bad || wanted == 0 || wanted > CellsWantedMax) begin
      job_status[j] = StatusMalformed;
      rejected++;
    end else begin
      job_status[j] = StatusDone;
    end
  end
  if (rejected == 0) tb_error("the case posts no malformed search job");

  test_program();
  if (!irq_seen[IrqJobRejected]) tb_error("JOB_REJECTED not raised by the malformed jobs");
  tb_info($sformatf("%0d search jobs rejected as malformed", rejected));
endtask

// the bits of a descriptor word that carry a field of the job type, from the field tables of the interface
// specification (Job descriptor); a tracking job's cells at and above NUM_CELLS are ignored whole
function automatic logic [31:0] field_bits(descriptor_t d, int unsigned word);
  int unsigned cells;
  case (word)
    0: return 32'hffff_000f;
    1: return 32'hff0f_1f77;
    2, 4: return 32'hffff_ffff;
    3: return 32'hff0f_ffff;
    5: return 32'h0000_ffff;
    default: ;
  endcase
  case (desc_type(d))
    JobInitial: begin
      if (word == 6 || word == 8) return 32'h0000_ffff;
      if (word == 7) return 32'hffff_ffff;
    end
    JobNeighbour: if (word == 6 || word == 7) return 32'h00ff_ffff;
    JobTracking: begin
      if (word == 6) return 32'h0000_000f;
      cells = desc_num_cells(d);
      if (word >= 8 && cells >= 1 && cells <= 8) begin
        if ((word - 8) / 3 >= cells) return 32'hffff_ffff;
        if ((word - 8) % 3 == 0) return 32'h003f_03ff;
        return 32'hffff_ffff;
      end
    end
    default: ;
  endcase
  return 32'h0;
endfunction

// A malformed job only reads its descriptor and writes its completion, so each must complete within a bound of
// the completion before it. A reserved bit that the block misses lets its job run, and the test then fails here
// rather than at the watchdog.
task automatic pace_malformed();
  localparam longint unsigned PaceCycles = 2000;
  int unsigned seen;
  longint unsigned since;
  longint unsigned slowest;
  logic [31:0] reserved;
  seen = sb_completions;
  since = cycle;
  slowest = 0;
  while (sb_completions < num_jobs && errors == 0) begin
    @(posedge clk);
    if (sb_completions != seen) begin
      if (job_status[seen] == StatusMalformed && cycle - since > slowest) slowest = cycle - since;
      seen = sb_completions;
      since = cycle;
    end else if (job_status[seen] == StatusMalformed && cycle - since > PaceCycles) begin
      for (int w = 0; w < DescriptorWords; w++) begin
        reserved = job_words[seen][w] & ~field_bits(job_words[seen], w);
        if (reserved != '0)
          tb_error($sformatf({"job %0d (JOB_ID 0x%04h, reserved bits %h of word %0d) not complete %0d cycles ",
                              "after the job before it"}, seen, desc_job_id(job_words[seen]), reserved, w,
                             PaceCycles));
      end
    end
  end
  tb_info($sformatf("malformed jobs completed at most %0d cycles after the job before each", slowest));
endtask

// A walk of the reserved bits: every job of the case that sets a reserved bit sets exactly one and must complete
// malformed, and every other job must complete done. The case must walk every reserved bit of the words that
// also carry a field, of each type, and at least one bit of every wholly reserved word.
task automatic test_malformed_reserved();
  logic [31:0] walked[4][DescriptorWords];
  logic [31:0] reserved;
  logic [31:0] want;
  int unsigned set;
  int unsigned rejected;
  descriptor_t probe;

  for (int t = 0; t < 4; t++) for (int w = 0; w < DescriptorWords; w++) walked[t][w] = '0;
  rejected = 0;
  for (int j = 0; j < num_jobs; j++) begin
    set = 0;
    for (int w = 0; w < DescriptorWords; w++) begin
      reserved = job_words[j][w] & ~field_bits(job_words[j], w);
      set += $countones(reserved);
      // a bit of a cell's first word counts for every cell, and a common word's bit for every type
      if (desc_type(job_words[j]) == JobTracking && w >= 8 && (w - 8) % 3 == 0) walked[3][8] |= reserved;
      else if (w <= 5) walked[0][w] |= reserved;
      else if (desc_type(job_words[j]) <= 3) walked[desc_type(job_words[j])][w] |= reserved;
    end
    if (set > 1) tb_error($sformatf("job %0d sets %0d reserved bits, the walk sets one", j, set));
    if (desc_type(job_words[j]) < 1 || desc_type(job_words[j]) > 3)
      tb_error($sformatf("job %0d has JOB_TYPE %0d", j, desc_type(job_words[j])));
    if (set != 0) begin
      job_status[j] = StatusMalformed;
      rejected++;
    end else begin
      job_status[j] = StatusDone;
    end
  end
  // walked[0] holds the common words, walked[t] words 6 to 31 of job type t
  for (int t = 0; t < 4; t++) begin
    // a descriptor of type t with eight cells, so that no word is ignored
    probe = '0;
    probe[0][3:0] = 4'(t == 0 ? 1 : t);
    probe[6][3:0] = 4'd8;
    for (int w = 0; w < DescriptorWords; w++) begin
      if ((t == 0) != (w <= 5)) continue;
      if (t == 3 && w >= 8 && (w - 8) % 3 == 0 && w != 8) continue;
      want = ~field_bits(probe, w);
      if (want == '1 && walked[t][w] != '0) continue;
      if (walked[t][w] != want) begin
        tb_error($sformatf("the walk misses reserved bits %h of word %0d of type %0d", want & ~walked[t][w], w,
                           t));
      end
    end
  end
  if (rejected == 0 || rejected == num_jobs) tb_error("the case needs both walked and well-formed jobs");

  fork
    test_program();
    pace_malformed();
  join
  if (!irq_seen[IrqJobRejected]) tb_error("JOB_REJECTED not raised by the malformed jobs");
  tb_info($sformatf("%0d jobs rejected for one reserved bit each, %0d well formed", rejected, num_jobs - rejected));
endtask

// firmware posts one job, lets the ring run empty, then refills it
task automatic test_job_ring_empty();
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  fw_post_limit = 1;
  hard_reset(8);
  start_session();
  wait_completions(1);
  while (!irq_seen[IrqJobEmpty] && errors == 0) fw_sync();
  u_apb.check(RegIrqRaw, 32'h8, 32'h8, "IRQ_RAW job ring empty");
  u_apb.check(RegStatus, 32'h0, 32'h1, "STATUS.ACTIVE with the ring empty");
  irq_seen = 0;
  fw_post_limit = MaxJobs;
  fw_sync();
  finish_session(1);
  if (!irq_seen[IrqJobEmpty]) tb_error("JOB_EMPTY not raised again after the refilled ring ran empty");
endtask

// firmware stops reading until the block waits on a full result ring
task automatic test_result_ring_full();
  logic [31:0] value;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  fw_hold = 1;
  hard_reset(8);
  start_session();
  while (!irq_seen[IrqResultFull] && errors == 0) fw_sync();
  u_apb.read(RegStatus, value);
  if (!value[StatusResultWait]) tb_error("STATUS.RESULT_WAIT clear with the result ring full");
  u_apb.read(RegResPi, value);
  if ((value[11:0] + 1) % res_size != fw_res_ci)
    tb_error($sformatf("RES_PI %0d with RES_CI %0d and the ring full", value[11:0], fw_res_ci));
  u_apb.check(RegIrqRaw, 32'h4, 32'h4, "IRQ_RAW result ring full");
  fw_hold = 0;
  finish_session(1);
endtask

// bus errors on descriptor reads: beats 1 to 7 of job 1, every beat of job 2
task automatic test_err_descriptor();
  logic [31:0] value;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqFatal);
  job_mode[1] = ModeRule;
  job_status[1] = StatusBusError;
  job_mode[2] = ModeRule;
  job_status[2] = StatusBusError;
  job_id_expected[2] = 0;
  u_mem.inject_error(0, descriptor_addr(job_ring_index[1]) + 40'd16,
                     descriptor_addr(job_ring_index[1]) + 40'(DescriptorBytes - 1), 0, ff_pkg::AxiRespSlverr, -1);
  u_mem.inject_error(1, descriptor_addr(job_ring_index[2]), descriptor_addr(job_ring_index[2]) + 40'(DescriptorBytes - 1),
                     0, ff_pkg::AxiRespDecerr, -1);
  hard_reset(8);
  start_session();
  finish_session(0);
  if (!irq_seen[IrqBusError]) tb_error("BUS_ERROR cause not raised");
  u_apb.read(RegCntBusError, value);
  if (value != u_mem.errors_injected)
    tb_error($sformatf("CNT_BUS_ERROR %0d with %0d error responses", value, u_mem.errors_injected));
endtask

// bus error on a cell record write (second record) or a soft-bit write (first record)
task automatic test_err_result(input bit on_soft);
  logic [31:0] value;
  int unsigned entry;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqFatal);
  job_mode[0] = ModePrefix;
  job_status[0] = StatusBusError;
  sb_soft_on_completion_ok = 1;
  if (on_soft) begin
    entry = res_first;
    u_mem.inject_error(0, soft_addr(entry) + 40'd256, soft_addr(entry) + 40'd511, 1, ff_pkg::AxiRespDecerr, 1);
  end else begin
    entry = (res_first + 1) % res_size;
    u_mem.inject_error(0, entry_addr(entry), entry_addr(entry) + 40'(RecordBytes - 1), 1, ff_pkg::AxiRespSlverr, 1);
  end
  hard_reset(8);
  start_session();
  finish_session(0);
  if (u_mem.errors_injected != 1) tb_error($sformatf("%0d error responses given, expected 1", u_mem.errors_injected));
  if (rec_aborted(completion_record[0]) == 0) tb_error("the failed record's candidate is not counted as aborted");
  if (!irq_seen[IrqBusError]) tb_error("BUS_ERROR cause not raised");
  u_apb.check(RegCntBusError, 32'h1, 32'hffff_ffff, "CNT_BUS_ERROR");
endtask

// STATUS after a failed completion write, which shows FATAL with no job held or prefetched from its first read
// and IDLE once every unit has drained and no bus transaction is open, with every clock-gate enable low then
task automatic check_fatal_status();
  localparam longint unsigned DrainCycles = 20000;
  logic [31:0] value;
  logic [31:0] wrong_value;
  longint unsigned since;
  longint unsigned wrong_first;
  longint unsigned wrong_last;
  bit fatal_seen;
  bit idle_seen;
  bit wrong_seen;
  fatal_seen = 0;
  idle_seen = 0;
  wrong_seen = 0;
  since = cycle;

  // the whole drain is watched, so that a wrong field is reported with how long it lasted
  while (!idle_seen && errors == 0 && cycle - since < DrainCycles) begin
    u_apb.read(RegStatus, value);
    if (value[StatusFatal]) begin
      if (!fatal_seen) tb_info($sformatf("STATUS 0x%08h %0d cycles after the failed completion write", value,
                                         cycle - since));
      fatal_seen = 1;
      if (value[StatusActive] || value[StatusPrefetched] || value[StatusResultWait] || value[31:16] != 16'h0) begin
        if (!wrong_seen) begin
          wrong_first = cycle - since;
          wrong_value = value;
        end
        wrong_seen = 1;
        wrong_last = cycle - since;
      end
      if (value[StatusIdle]) begin
        idle_seen = 1;
        if (u_mem.outstanding() != 0)
          tb_error($sformatf("STATUS.IDLE with %0d AXI transactions open", u_mem.outstanding()));
      end
    end else if (fatal_seen) begin
      tb_error($sformatf("STATUS.FATAL cleared without a reset: 0x%08h", value));
    end
  end
  if (wrong_seen)
    tb_error($sformatf("STATUS 0x%08h with FATAL names a job or shows one held, prefetched or waiting, %0d to %0d %s",
                       wrong_value, wrong_first, wrong_last, "cycles after the failed completion write"));
  if (errors != 0) return;
  if (!fatal_seen) tb_error($sformatf("STATUS.FATAL not set %0d cycles after the failed completion write",
                                      DrainCycles));
  else if (!idle_seen) tb_error($sformatf("STATUS.IDLE not set %0d cycles after the failed completion write",
                                          DrainCycles));
  else tb_info($sformatf("STATUS.IDLE %0d cycles after the failed completion write", cycle - since));
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables of the stopped engine");
endtask

// bus error on a completion write stops the engine until a hard reset
task automatic test_err_completion();
  logic [31:0] value;
  int unsigned reads;
  int unsigned writes;
  u_mem.inject_error(0, entry_addr(res_first), entry_addr(res_first) + 40'(RecordBytes - 1), 1,
                     ff_pkg::AxiRespSlverr, 1);
  hard_reset(8);
  fw_setup(1);
  while (u_mem.errors_injected == 0 && errors == 0) @(posedge clk);
  check_fatal_status();
  repeat (200) @(posedge clk);
  u_apb.read(RegIrqStatus, value);
  if (!value[IrqFatal]) tb_error("FATAL cause not raised");
  if (!irq) tb_error("irq_o low with FATAL enabled");
  reads = u_mem.read_log_size();
  writes = u_mem.write_log_size();
  repeat (5000) @(posedge clk);
  if (u_mem.read_log_size() != reads) tb_error("descriptor fetched after the engine stopped");
  if (u_mem.write_log_size() != writes) tb_error("memory written after the engine stopped");
  u_apb.check(RegResPi, 32'(res_first), 32'hffff_ffff, "RES_PI after the failed completion");
  u_apb.check(RegJobCi, 32'(job_first), 32'hffff_ffff, "JOB_CI after the failed completion");

  // an empty job ring with ENABLE set and IDLE raises no JOB_EMPTY in the stopped engine
  u_apb.write(RegIrqStatus, 32'h0000_03ff);
  u_apb.write(RegJobPi, 32'(job_first));
  repeat (200) @(posedge clk);
  u_apb.check(RegIrqStatus, 32'h0, 32'(1 << IrqJobEmpty), "JOB_EMPTY in the stopped engine");
  hard_reset(4);
  u_apb.check(RegStatus, 32'h10, 32'hffff_ffff, "STATUS after the hard reset");
  u_apb.check(RegIrqStatus, 32'h0, 32'hffff_ffff, "IRQ_STATUS after the hard reset");
endtask

// ABORT in a tracking job at the case event, with every record and count against the model run with --abort at
task automatic test_track_abort();
  logic [31:0] value;
  record_t model_completion;
  string point;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  if (event_at == 0) tb_error("the case gives no abort event");
  if (!expected_loaded || expected_jobs == 0 || errors != 0) return;

  // the model's outcome must be the one the test is named for
  model_completion = expected_value[expected_completion[0]];
  if (!$value$plusargs("abort_point=%s", point)) point = "";
  if (rec_status(model_completion) != StatusAborted)
    tb_error("the model does not abort the first job at the event");
  if (point == "early" && rec_created(model_completion) != 0)
    tb_error($sformatf("the model creates %0d candidates before the abort", rec_created(model_completion)));
  if (point == "in_flight" && (rec_reported(model_completion) == 0 || rec_aborted(model_completion) == 0))
    tb_error($sformatf("the model reports %0d and aborts %0d candidates, expected a report and one in flight",
                       rec_reported(model_completion), rec_aborted(model_completion)));
  if (point == "window" && (rec_reported(model_completion) != 0 || rec_aborted(model_completion) < 2))
    tb_error($sformatf("the model reports %0d and aborts %0d candidates, expected two in flight and none reported",
                       rec_reported(model_completion), rec_aborted(model_completion)));
  if (errors != 0) return;

  hard_reset(8);
  start_session();
  u_stream.wait_samples(event_at);
  if (sb_completions != 0) tb_error("abort point missed: the job had already completed");
  u_apb.read(RegStatus, value);
  if (!value[StatusActive]) tb_error("abort point missed: no job active");
  u_apb.read(RegCgStatus, value);
  u_apb.write(RegCtrl, 32'h3);
  tb_info($sformatf("abort in cycle %0d at sample %0d, clock-gate enables 0x%03h", cycle, u_stream.samples_sent(),
                    value[9:0]));
  finish_session(1);
  check_model_registers();
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

// ABORT swept across the cycle in which a tracking job decides its completion: one job per SSB of the case, each
// aborted a number of cycles after the address of its last cell record is accepted, one cycle later per job
task automatic test_track_abort_decision();
  // a fixed memory latency keeps the record's response at the same distance from its address
  localparam int unsigned MemoryLatency = 16;
  record_t model_completion;
  record_t completion;
  int unsigned offset;
  int unsigned cells;
  int unsigned last_entry;
  int unsigned outcome_count[3];
  int outcome_first[3];
  longint unsigned seen_cycle;
  bit killed;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  sb_soft_on_completion_ok = 1;
  if (!$value$plusargs("abort_offset=%d", offset)) offset = 0;
  for (int o = 0; o < 3; o++) begin
    outcome_count[o] = 0;
    outcome_first[o] = -1;
  end
  // the visible records of each job against the model's run without the abort, the completion by rule
  for (int j = 0; j < num_jobs; j++) begin
    job_mode[j] = ModePrefix;
    if (desc_type(job_words[j]) != JobTracking) tb_error("the case must post tracking jobs only");
  end
  if (!expected_loaded || expected_jobs != num_jobs || errors != 0) return;
  u_mem.set_latency(MemoryLatency, MemoryLatency, seed + 11);

  hard_reset(8);
  start_session();
  last_entry = res_first;
  for (int j = 0; j < num_jobs && errors == 0; j++) begin
    cells = expected_cell_count[j];
    model_completion = expected_value[expected_completion[j]];
    if (cells == 0 || rec_reported(model_completion) != cells || rec_created(model_completion) != cells) begin
      tb_error($sformatf("the model reports %0d of %0d candidates of job %0d", cells, rec_created(model_completion),
                         j));
      break;
    end

    // the address of the job's last cell record, with firmware kept off the APB bus until the abort is written
    last_entry = (last_entry + cells - 1) % res_size;
    fw_stop();
    do @(posedge clk);
    while (!(axi_req.aw_valid && axi_rsp.aw_ready && axi_req.aw.addr == entry_addr(last_entry)) && errors == 0);
    seen_cycle = cycle;
    repeat (offset + j) @(posedge clk);
    u_apb.write(RegCtrl, 32'h3);
    tb_info($sformatf("job %0d: abort written %0d cycles after the address of its last record", j,
                      cycle - seen_cycle));
    fw_start();
    wait_completions(j + 1);
    if (errors != 0) break;

    // discarded, taken after the last end but before the decision, or taken before the last end
    completion = completion_record[j];
    killed = 0;
    if (rec_status(completion) == StatusDone && rec_reported(completion) == cells) begin
      outcome_count[0]++;
      if (outcome_first[0] < 0) outcome_first[0] = j;
    end else if (rec_status(completion) == StatusAborted && rec_aborted(completion) == 0 &&
                 rec_reported(completion) == cells) begin
      outcome_count[1]++;
      if (outcome_first[1] < 0) outcome_first[1] = j;
    end else if (rec_status(completion) == StatusAborted && rec_aborted(completion) == 1 &&
                 rec_reported(completion) == cells - 1) begin
      outcome_count[2]++;
      if (outcome_first[2] < 0) outcome_first[2] = j;
      killed = 1;
    end else begin
      tb_error($sformatf("job %0d completes with status %0d, reported %0d, aborted %0d", j, rec_status(completion),
                         rec_reported(completion), rec_aborted(completion)));
    end
    if (rec_created(completion) != cells || rec_failed(completion) != 0 || rec_skipped(completion) != 0)
      tb_error($sformatf("job %0d completion: created %0d, failed %0d, skipped %0d, expected %0d created", j,
                         rec_created(completion), rec_failed(completion), rec_skipped(completion), cells));
    last_entry = (last_entry + (killed ? 1 : 2)) % res_size;
  end
  fw_final_checks(1);
  $display("DECISION %0d aborted before the last end (first job %0d), %0d after it (first job %0d), %0d discarded (first job %0d)",
           outcome_count[2], outcome_first[2], outcome_count[1], outcome_first[1], outcome_count[0],
           outcome_first[0]);
  if (outcome_count[0] == 0 || outcome_count[0] == num_jobs)
    tb_error("the sweep did not cross the completion decision");
  for (int j = 1; j < num_jobs; j++)
    if (rec_status(completion_record[j-1]) == StatusDone && rec_status(completion_record[j]) != StatusDone)
      tb_error($sformatf("job %0d was aborted one cycle later than job %0d, whose abort was discarded", j, j - 1));
endtask

// a failed write of a job's soft bits or record, or a failed descriptor read, against the model run with the
// same error
task automatic test_bus_error();
  string kind;
  int unsigned index;
  int unsigned latency;
  int unsigned younger;
  logic [31:0] value;
  axi_log_t entry;
  longint unsigned failed_done;
  bit younger_started;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqFatal);
  sb_soft_on_completion_ok = 1;
  sb_soft_rewrite_ok = 1;
  if (!$value$plusargs("bus_error=%s", kind)) kind = "";
  if (!$value$plusargs("bus_index=%d", index)) index = 0;
  if (kind == "soft")
    u_mem.inject_error(0, soft_addr(index), soft_addr(index) + 40'(SoftBytes - 1), 1, ff_pkg::AxiRespDecerr, 1);
  else if (kind == "record")
    u_mem.inject_error(0, entry_addr(index), entry_addr(index) + 40'(RecordBytes - 1), 1, ff_pkg::AxiRespSlverr, 1);
  else if (kind == "descriptor")
    u_mem.inject_error(0, descriptor_addr(index), descriptor_addr(index) + 40'(DescriptorBytes - 1), 0,
                       ff_pkg::AxiRespSlverr, -1);
  else tb_error($sformatf("unknown +bus_error=%s", kind));
  // every beat of the descriptor fails, word 0 among them
  if (kind == "descriptor")
    for (int j = 0; j < num_jobs; j++) if (job_ring_index[j] == index) job_id_expected[j] = 0;
  if ($value$plusargs("write_latency=%d", latency)) u_mem.set_latency(latency - latency / 8, latency, seed + 11);
  hard_reset(8);
  start_session();
  finish_session(0);
  check_model_registers();
  if (!irq_seen[IrqBusError]) tb_error("BUS_ERROR cause not raised");
  u_apb.read(RegCntBusError, value);
  if (value != u_mem.errors_injected)
    tb_error($sformatf("CNT_BUS_ERROR %0d with %0d error responses", value, u_mem.errors_injected));

  // the next entry's soft bits were issued before the failed record's response returned
  if ($test$plusargs("younger")) begin
    younger = (index + 1) % res_size;
    failed_done = 0;
    younger_started = 0;
    for (int i = 0; i < u_mem.write_log_size(); i++) begin
      entry = u_mem.write_log_entry(i);
      if (entry.resp != 2'b00 && entry.addr == entry_addr(index)) failed_done = entry.done;
    end
    for (int i = 0; i < u_mem.write_log_size(); i++) begin
      entry = u_mem.write_log_entry(i);
      if (entry.addr >= soft_addr(younger) && entry.addr < soft_addr(younger) + 40'(SoftBytes) &&
          entry.accept < failed_done)
        younger_started = 1;
    end
    if (failed_done == 0 || !younger_started)
      tb_error($sformatf("no soft-bit write of entry %0d was issued before the failed record write returned",
                         younger));
  end
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

function automatic int unsigned descriptor_reads(input int unsigned index);
  axi_log_t entry;
  int unsigned count;
  count = 0;
  for (int i = 0; i < u_mem.read_log_size(); i++) begin
    entry = u_mem.read_log_entry(i);
    if (entry.addr == descriptor_addr(index)) count++;
  end
  return count;
endfunction

// a failed completion write of the first job stops the engine with the second job prefetched, and after a
// hard reset both jobs run again
task automatic test_fatal();
  string plain_dir;
  int unsigned index;
  int unsigned reads;
  int unsigned writes;
  int unsigned fetched;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError);
  if (!$value$plusargs("bus_index=%d", index)) index = 0;
  if (!$value$plusargs("plain=%s", plain_dir)) tb_error("the test names no +plain model run");
  if (expected_jobs != 0) tb_error($sformatf("the model writes %0d completions before the failed one", expected_jobs));
  if (num_jobs < 2) tb_error("the case must post a second job to be prefetched");
  if (errors != 0) return;
  u_mem.inject_error(0, entry_addr(index), entry_addr(index) + 40'(RecordBytes - 1), 1, ff_pkg::AxiRespSlverr, 1);
  hard_reset(8);
  start_session();
  while (u_mem.errors_injected == 0 && errors == 0) @(posedge clk);
  check_fatal_status();

  // the second descriptor was fetched before the failure, so the stopped engine discarded a prefetch
  fetched = descriptor_reads(job_ring_index[1]);
  if (fetched == 0) tb_error("the second job was not prefetched when the completion write failed");

  // the job's cell records are read, and nothing moves afterwards
  while (!irq_seen[IrqFatal] && errors == 0) fw_sync();
  repeat (200) @(posedge clk);
  fw_sync();
  reads = u_mem.read_log_size();
  writes = u_mem.write_log_size();
  repeat (5000) @(posedge clk);
  fw_sync();
  if (u_mem.read_log_size() != reads) tb_error("descriptor fetched after the engine stopped");
  if (u_mem.write_log_size() != writes) tb_error("memory written after the engine stopped");
  if (sb_completions != 0) tb_error($sformatf("%0d completions read after a failed completion write",
                                              sb_completions));
  if (sb_cells != expected_cell_count[0])
    tb_error($sformatf("%0d cell records read before the failed completion, the model %0d", sb_cells,
                       expected_cell_count[0]));
  check_model_registers();
  if (!irq_seen[IrqFatal]) tb_error("FATAL cause not raised");
  fw_stop();
  u_stream.stop();

  // both jobs again from the start of the stream, against the model's run without the error
  hard_reset(4);
  u_apb.check(RegStatus, 32'h10, 32'hffff_ffff, "STATUS after the hard reset");
  u_apb.check(RegIrqStatus, 32'h0, 32'hffff_ffff, "IRQ_STATUS after the hard reset");
  u_mem.clear_errors();
  load_expected(plain_dir);
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  irq_seen = 0;
  u_stream.rewind();
  fw_resume();
  u_stream.start();
  fw_start();
  finish_session(1);
  fetched = descriptor_reads(job_ring_index[1]);
  if (fetched < 2) tb_error("the discarded prefetch was not fetched again after the reset");
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

// input FIFO overflow just before the first SSB
task automatic test_beat_drop();
  logic [31:0] value;
  job_mode[0] = ModeRule;
  job_status[0] = StatusDone;
  irq_forbidden = (1 << IrqBusError) | (1 << IrqFatal);
  hard_reset(8);
  start_session();
  u_stream.wait_samples(ssb_pss[0] - 16 * oversample);
  u_stream.flood(64);
  finish_session(0);
  while (!u_stream.finished()) @(posedge clk);
  repeat (50) @(posedge clk);
  u_apb.check(RegTimebaseLo, 32'(u_stream.samples_sent()), 32'hffff_ffff, "timebase counts dropped beats");
  u_apb.read(RegCntBeatDrop, value);
  if (value == 0) tb_error("no beat dropped by a 64-beat burst");
  u_apb.read(RegCntOverrun, value);
  if (value == 0) tb_error("no candidate dropped over the bad block");
  if (!irq_seen[IrqBeatDrop] || !irq_seen[IrqOverrun]) tb_error("BEAT_DROP or OVERRUN cause not raised");
  if (rec_dropped(completion_record[0]) == 0) tb_error("the completion counts no dropped candidate");
endtask

// a burst of back-to-back beats in the first job's window, then the stream at its rate again: drops only within
// the bound after the burst, the first job completes with its candidates over the bad blocks dropped, and the
// second job, whose window lies after the overload, matches the model
task automatic test_overload();
  localparam int unsigned BurstBeats = 40;
  localparam int unsigned FifoDepth = 8;
  // from a dropped beat to CNT_BEAT_DROP, allowed generously
  localparam int unsigned CountLatency = 16;
  logic [31:0] value;
  longint unsigned burst_end;
  longint unsigned limit;
  int unsigned read_interval;
  int unsigned drops_settled;
  int unsigned drops_first;
  int unsigned drops_least;
  int unsigned drops_most;
  int unsigned after_most;
  int unsigned dropped;

  // the model runs the stream without the drops, so the first job is checked by rule
  job_mode[0] = ModeRule;
  job_status[0] = StatusDone;
  job_status[1] = StatusDone;
  irq_forbidden = (1 << IrqBusError) | (1 << IrqFatal);
  if (event_at == 0 || num_jobs != 2) tb_error("the case must give the burst event and two jobs");
  if (!$value$plusargs("complete_within=%d", limit)) limit = 0;
  if (limit == 0) tb_error("no cycle limit for the first job's completion after the burst (+complete_within)");
  if (errors != 0) return;

  // R(D) of the ingress, and the beats of the stream's rate that may be dropped after the burst: those arriving
  // less than 7 R + 23 cycles after its last beat
  case (job_words[0][1][6:4])
    3'd0: read_interval = 12;
    3'd1: read_interval = 6;
    default: read_interval = 3;
  endcase
  after_most = (7 * read_interval + 22) / stream_interval;

  // the FIFO fills with at least 8 beats less the one it may hold, and the reader takes one every R cycles at most
  drops_least = BurstBeats - FifoDepth - 1 - (BurstBeats + read_interval - 1) / read_interval;
  drops_most = BurstBeats - FifoDepth + 1 + after_most;

  hard_reset(8);
  start_session();
  u_stream.wait_samples(event_at);
  u_stream.burst(BurstBeats);
  while (u_stream.flooding()) @(posedge clk);
  @(posedge clk);
  burst_end = u_stream.flood_last_cycle;
  tb_info($sformatf("burst of %0d beats up to cycle %0d, sample %0d", BurstBeats, burst_end,
                    u_stream.samples_sent()));

  // no beat may be dropped after the bound
  while (cycle < burst_end + 7 * read_interval + 23 + CountLatency) @(posedge clk);
  u_apb.read(RegCntBeatDrop, value);
  drops_settled = value;

  // a job that hangs on the overload fails here
  while (sb_completions == 0 && errors == 0 && cycle - burst_end < limit) @(posedge clk);
  if (errors != 0) return;
  if (sb_completions == 0) begin
    report_progress();
    u_apb.read(RegCntBeatDrop, value);
    tb_error($sformatf("the first job did not complete within %0d cycles of the burst, %0d beats dropped", limit,
                       value));
    return;
  end
  u_apb.read(RegCntBeatDrop, value);
  drops_first = value;
  tb_info($sformatf("first job complete %0d cycles after the burst, %0d beats dropped", cycle - burst_end,
                    drops_first));
  finish_session(0);
  while (!u_stream.finished()) @(posedge clk);
  repeat (50) @(posedge clk);
  u_apb.check(RegTimebaseLo, 32'(u_stream.samples_sent()), 32'hffff_ffff, "timebase counts dropped beats");

  u_apb.read(RegCntBeatDrop, value);
  $display("DROPS %0d beats dropped by a burst of %0d at one beat every %0d cycles, %0d to %0d allowed", value,
           BurstBeats, stream_interval, drops_least, drops_most);
  if (value < drops_least || value > drops_most)
    tb_error($sformatf("%0d beats dropped by a burst of %0d, expected %0d to %0d", value, BurstBeats, drops_least,
                       drops_most));
  if (value != drops_settled)
    tb_error($sformatf("%0d beats dropped more than %0d cycles after the burst, %0d before", value - drops_settled,
                       7 * read_interval + 23 + CountLatency, drops_settled));
  if (value != drops_first)
    tb_error($sformatf("%0d beats dropped after the first job had completed with %0d", value - drops_first,
                       drops_first));

  // the candidates over the bad blocks end as dropped, and the second job drops none
  dropped = rec_dropped(completion_record[0]) + rec_dropped(completion_record[1]);
  u_apb.check(RegCntOverrun, 32'(dropped), 32'hffff_ffff, "overruns against the dropped candidates");
  if (rec_dropped(completion_record[0]) == 0) tb_error("the first job counts no dropped candidate");
  if (rec_reported(completion_record[0]) != 0 || rec_skipped(completion_record[0]) != 0)
    tb_error("the first job reports a candidate or skips an occurrence over the overload");
  if (desc_type(job_words[0]) == JobTracking && rec_created(completion_record[0]) != desc_num_cells(job_words[0]))
    tb_error($sformatf("the first job creates %0d candidates for %0d cells", rec_created(completion_record[0]),
                       desc_num_cells(job_words[0])));
  if (rec_dropped(completion_record[1]) != 0) tb_error("the second job drops a candidate");
  if (!irq_seen[IrqBeatDrop] || !irq_seen[IrqOverrun]) tb_error("BEAT_DROP or OVERRUN cause not raised");
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

// ABORT in each of a row of tracking jobs of one entry, at its own event while fine sync or the demodulator
// reads the window: every job aborted with its candidate, against the model run with every abort
task automatic test_abort_sweep();
  logic [31:0] value;
  record_t completion;
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqOverrun) | (1 << IrqBusError) | (1 << IrqFatal);
  if (num_abort_events == 0 || num_abort_events != num_jobs)
    tb_error($sformatf("the case gives %0d abort events for %0d jobs", num_abort_events, num_jobs));
  for (int j = 0; j < num_jobs; j++) begin
    job_status[j] = StatusAborted;
    if (desc_type(job_words[j]) != JobTracking || desc_num_cells(job_words[j]) != 1)
      tb_error("the case must post tracking jobs of one entry");
  end
  if (errors != 0) return;

  hard_reset(8);
  start_session();
  for (int j = 0; j < num_jobs && errors == 0; j++) begin
    u_stream.wait_samples(abort_event[j]);
    if (sb_completions != j) tb_error($sformatf("abort point of job %0d missed: %0d jobs complete", j, sb_completions));
    u_apb.read(RegCgStatus, value);
    u_apb.write(RegCtrl, 32'h3);
    tb_info($sformatf("job %0d: abort in cycle %0d at sample %0d, %0d after the event, clock-gate enables 0x%03h", j,
                      cycle, u_stream.samples_sent(), u_stream.samples_sent() - abort_event[j], value[9:0]));
    wait_completions(j + 1);
    if (errors != 0) break;
    completion = completion_record[j];
    if (rec_created(completion) != 1 || rec_aborted(completion) != 1 || rec_reported(completion) != 0)
      tb_error($sformatf("job %0d completion: created %0d, reported %0d, aborted %0d, expected its one candidate aborted",
                         j, rec_created(completion), rec_reported(completion), rec_aborted(completion)));
  end
  finish_session(1);
  check_model_registers();
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

// every register at its reset value, as far as the ports can show it
task automatic check_reset_values(input string when);
  logic [31:0] build;
  build = {8'h01, 8'h00, 8'(SsbTableLen), 5'b0, BuildTrack, BuildFr2, BuildRx2};
  u_apb.check(RegId, IdValue, 32'hffff_ffff, {when, "ID"});
  u_apb.check(RegBuild, build, 32'hffff_ffff, {when, "BUILD"});
  u_apb.check(RegCtrl, 32'h0, 32'hffff_ffff, {when, "CTRL reset"});
  u_apb.check(RegStatus, 32'h10, 32'hffff_ffff, {when, "STATUS reset"});
  u_apb.check(RegJobSize, 32'd2, 32'hffff_ffff, {when, "JOB_SIZE reset"});
  u_apb.check(RegResSize, 32'd2, 32'hffff_ffff, {when, "RES_SIZE reset"});
  u_apb.check(RegThrPssQuality, 32'h0800, 32'hffff_ffff, {when, "THR_PSS_QUALITY reset"});
  u_apb.check(RegThrSss, 32'h0800, 32'hffff_ffff, {when, "THR_SSS reset"});
  u_apb.check(RegThrDmrs, 32'h0700, 32'hffff_ffff, {when, "THR_DMRS reset"});
  u_apb.check(RegFineSync, 32'h0004_1080, 32'hffff_ffff, {when, "FINE_SYNC reset"});
  u_apb.check(RegIngress, 32'h1, 32'hffff_ffff, {when, "INGRESS reset"});
  u_apb.check(RegSearchCfar, 32'h0c00, 32'hffff_ffff, {when, "SEARCH_CFAR reset"});
  u_apb.check(RegSearchDispatch, 32'h1000, 32'hffff_ffff, {when, "SEARCH_DISPATCH reset"});
  u_apb.check(RegSearchDominance, 32'h08, 32'hffff_ffff, {when, "SEARCH_DOMINANCE reset"});
  u_apb.check(RegSearchMerge, 32'h0f, 32'hffff_ffff, {when, "SEARCH_MERGE reset"});
  for (logic [11:0] a = RegJobBaseLo; a <= RegSoftBaseHi; a += 4)
    if (a != RegJobSize && a != RegResSize) u_apb.check(a, 32'h0, 32'hffff_ffff, {when, "ring register reset"});
  for (logic [11:0] a = RegIrqStatus; a <= RegCgStatus; a += 4)
    if (a != 12'h04C) u_apb.check(a, 32'h0, 32'hffff_ffff, {when, "interrupt and counter reset"});
  for (int i = 0; i < SsbTableLen; i++)
    u_apb.check(RegSsbTable + 12'(4 * i), 32'h0, 32'hffff_ffff, {when, "SSB_TABLE reset"});
  u_apb.check(RegTimebaseHi, 32'h0, 32'hffff_ffff, {when, "TIMEBASE_HI reset"});
endtask

// registers away from their reset values, the job ring empty with ENABLE set and JOB_EMPTY raised, and a
// stretch of stream for the timebase, all finished before the reset
task automatic leave_reset_values();
  u_apb.write(RegJobBaseLo, 32'h0001_0080);
  u_apb.write(RegJobBaseHi, 32'h0000_0012);
  u_apb.write(RegJobSize, 32'd8);
  u_apb.write(RegJobCi, 32'd5);
  u_apb.write(RegJobPi, 32'd5);
  u_apb.write(RegResBaseLo, 32'h0002_0040);
  u_apb.write(RegResSize, 32'd16);
  u_apb.write(RegResPi, 32'd3);
  u_apb.write(RegResCi, 32'd3);
  u_apb.write(RegSoftBaseLo, 32'h0010_0400);
  u_apb.write(RegThrSss, 32'h0000_0700);
  u_apb.write(RegFineSync, 32'h0003_0f40);
  u_apb.write(RegIngress, 32'h3);
  u_apb.write(RegSearchMerge, 32'h0000_0021);
  u_apb.write(RegSsbTable, 32'h0000_1234);
  u_apb.write(RegIrqEnable, 32'h0000_03ff);
  u_apb.write(RegCgOverride, 32'h0000_03ff);
  u_apb.write(RegCtrl, 32'h1);
  u_stream.rewind();
  u_stream.start();
  u_stream.wait_samples(2000);
  u_stream.stop();
  repeat (200) @(posedge clk);
  u_apb.check(RegIrqStatus, 32'h8, 32'h8, "JOB_EMPTY before the reset");
  u_apb.check(RegCgStatus, 32'h3ff, 32'h3ff, "forced clock-gate enables before the reset");
  if (!irq) tb_error("irq_o low before the reset with JOB_EMPTY enabled");
endtask

// a reset with nothing else going on, held for one clock edge and then for none, each followed by an access in
// its first cycle and every reset value
task automatic test_reset_alone();
  logic [31:0] value;
  hard_reset(8);
  u_stream.configure(3, 1, 0, seed);
  leave_reset_values();
  hard_reset(1);
  check_reset_values("after a reset of one clock edge: ");
  u_apb.check(RegTimebaseLo, 32'h0, 32'hffff_ffff, "timebase after a reset of one clock edge");
  leave_reset_values();
  short_reset();
  check_reset_values("after a reset between two clock edges: ");
  u_apb.check(RegTimebaseLo, 32'h0, 32'hffff_ffff, "timebase after a reset between two clock edges");

  // ENABLE on the empty ring raises JOB_EMPTY once more
  u_apb.write(RegIrqEnable, 32'h8);
  u_apb.write(RegCtrl, 32'h1);
  repeat (200) @(posedge clk);
  u_apb.read(RegIrqStatus, value);
  if (!value[IrqJobEmpty] || !irq) tb_error("JOB_EMPTY not raised after the resets");
endtask

// register map, access rules and reset values
task automatic test_regs();
  logic [31:0] value;
  logic [31:0] first;
  logic [11:0] locked[7];
  logic [11:0] unmapped[9];
  hard_reset(8);
  foreach (locked[i]) locked[i] = 12'h0;

  check_reset_values("");

  // read-write fields
  write_read(RegJobBaseLo, 32'hffff_ffff, 32'hffff_ff80);
  write_read(RegJobBaseHi, 32'h0000_00a5, 32'h0000_00a5);
  write_read(RegResBaseLo, 32'h1234_5678, 32'h1234_5640);
  write_read(RegResBaseHi, 32'h0000_005a, 32'h0000_005a);
  write_read(RegSoftBaseLo, 32'hffff_ffff, 32'hffff_fc00);
  write_read(RegSoftBaseHi, 32'h0000_00ff, 32'h0000_00ff);
  write_read(RegJobSize, 32'd4096, 32'd4096);
  write_read(RegJobPi, 32'd4095, 32'd4095);
  write_read(RegJobCi, 32'd17, 32'd17);
  write_read(RegResSize, 32'd4096, 32'd4096);
  write_read(RegResCi, 32'd4095, 32'd4095);
  write_read(RegResPi, 32'd33, 32'd33);
  write_read(RegIrqEnable, 32'h0000_03ff, 32'h0000_03ff);
  write_read(RegThrPssQuality, 32'h0000_ffff, 32'h0000_ffff);
  write_read(RegThrSss, 32'hffff_a5a5, 32'h0000_a5a5);
  write_read(RegThrDmrs, 32'h0000_5a5a, 32'h0000_5a5a);
  write_read(RegFineSync, 32'h001f_3fff, 32'h001f_3fff);
  write_read(RegIngress, 32'h7, 32'h7);
  write_read(RegSearchCfar, 32'h0000_ffff, 32'h0000_ffff);
  write_read(RegSearchDispatch, 32'h0000_1234, 32'h0000_1234);
  write_read(RegSearchDominance, 32'h0000_00ff, 32'h0000_00ff);
  write_read(RegSearchMerge, 32'h0000_0081, 32'h0000_0081);
  for (int i = 0; i < SsbTableLen; i += 7)
    write_read(RegSsbTable + 12'(4 * i), 32'(20'hf_0000 + i), 32'(20'hf_0000 + i));
  write_read(RegSsbTable + 12'(4 * (SsbTableLen - 1)), 32'h000f_ffff, 32'h000f_ffff);

  // out-of-range ring values, with the indices inside the smaller rings first
  u_apb.write(RegJobPi, 32'd0);
  u_apb.write(RegJobCi, 32'd0);
  u_apb.write(RegResCi, 32'd0);
  u_apb.write(RegResPi, 32'd0);
  u_apb.write(RegJobSize, 32'd1, 1);
  u_apb.write(RegJobSize, 32'd0, 1);
  u_apb.write(RegJobSize, 32'd4097, 1);
  u_apb.write(RegResSize, 32'd1, 1);
  u_apb.write(RegResSize, 32'd4097, 1);
  u_apb.write(RegJobSize, 32'd8);
  u_apb.write(RegResSize, 32'd8);
  u_apb.write(RegJobPi, 32'd8, 1);
  u_apb.write(RegResCi, 32'd8, 1);
  u_apb.write(RegJobCi, 32'd8, 1);
  u_apb.write(RegResPi, 32'd8, 1);
  u_apb.write(RegJobPi, 32'h0000_1001, 1);
  u_apb.write(RegResCi, 32'h8000_0001, 1);
  u_apb.write(RegJobSize, 32'h0000_2004, 1);
  u_apb.check(RegJobSize, 32'd8, 32'hffff_ffff, "JOB_SIZE after refused writes");
  u_apb.check(RegJobPi, 32'd0, 32'hffff_ffff, "JOB_PI after a refused write");
  u_apb.write(RegJobPi, 32'd7);
  u_apb.write(RegJobPi, 32'd0);

  // unmapped, read-only and partial writes
  unmapped[0] = 12'h002;
  unmapped[1] = 12'h04c;
  unmapped[2] = 12'h078;
  unmapped[3] = 12'h07c;
  unmapped[4] = 12'h0a4;
  unmapped[5] = 12'h0fc;
  unmapped[6] = 12'h200;
  unmapped[7] = 12'h400;
  unmapped[8] = 12'hffc;
  foreach (unmapped[i]) begin
    u_apb.read(unmapped[i], value, 1);
    u_apb.write(unmapped[i], 32'hffff_ffff, 1);
  end
  u_apb.write(RegId, 32'h0, 1);
  u_apb.write(RegBuild, 32'h0, 1);
  u_apb.write(RegStatus, 32'hffff_ffff, 1);
  u_apb.write(RegIrqRaw, 32'hffff_ffff, 1);
  u_apb.write(RegCgStatus, 32'hffff_ffff, 1);
  u_apb.write(RegTotalCycles, 32'h0, 1);
  u_apb.write(RegTimebaseLo, 32'h0, 1);
  u_apb.write(RegTimebaseHi, 32'h0, 1);
  u_apb.check(RegId, IdValue, 32'hffff_ffff, "ID after a refused write");
  u_apb.write_strobe(RegThrSss, 32'h0000_0123, 4'h7, 1);
  u_apb.write_strobe(RegThrSss, 32'h0000_0123, 4'h0, 1);
  u_apb.check(RegThrSss, 32'h0000_a5a5, 32'hffff_ffff, "THR_SSS after partial-strobe writes");
  if (SsbTableLen < 64) begin
    for (int i = SsbTableLen; i < 64; i += 5) begin
      u_apb.read(RegSsbTable + 12'(4 * i), value, 1);
      u_apb.write(RegSsbTable + 12'(4 * i), 32'h1, 1);
    end
  end

  // counters clear on any write
  u_apb.write(RegCntBeatDrop, 32'h0);
  u_apb.write(RegCntSaturation, 32'h0);
  u_apb.write(RegCntOverrun, 32'h0);
  u_apb.write(RegCntBusError, 32'h0);

  // cycle counters and the clock-gate override
  u_apb.read(RegTotalCycles, first);
  repeat (100) @(posedge clk);
  u_apb.read(RegTotalCycles, value);
  if (value - first < 100 || value - first > 110)
    tb_error($sformatf("TOTAL_CYCLES advanced by %0d over about 104 cycles", value - first));
  u_apb.write(RegCgOverride, 32'h0000_03ff);
  u_apb.check(RegCgOverride, 32'h0000_03ff, 32'hffff_ffff, "CG_OVERRIDE");
  u_apb.check(RegCgStatus, 32'h0000_03ff, 32'h0000_03ff, "CG_STATUS with every enable forced");
  u_apb.write(RegActiveCycles, 32'h0);
  repeat (50) @(posedge clk);
  u_apb.read(RegActiveCycles, first);
  u_apb.read(RegTotalCycles, value);
  if (first < 50 || value < first || value > 70)
    tb_error($sformatf("ACTIVE_CYCLES %0d, TOTAL_CYCLES %0d about 55 cycles after clearing with gates forced", first,
                       value));
  u_apb.write(RegCgOverride, 32'h0);
  repeat (20) @(posedge clk);
  u_apb.write(RegActiveCycles, 32'h0);
  u_apb.read(RegActiveCycles, value);
  if (value > 8) tb_error($sformatf("ACTIVE_CYCLES %0d while idle", value));

  // locked registers and the empty-ring interrupt
  locked[0] = RegJobBaseLo;
  locked[1] = RegJobSize;
  locked[2] = RegJobCi;
  locked[3] = RegResBaseHi;
  locked[4] = RegResSize;
  locked[5] = RegResPi;
  locked[6] = RegSoftBaseLo;
  u_apb.write(RegJobBaseLo, 32'h0001_0000);
  u_apb.write(RegIrqStatus, 32'h0000_03ff);
  u_apb.write(RegIrqEnable, 32'h0);
  u_apb.write(RegCtrl, 32'h1);
  repeat (200) @(posedge clk);
  foreach (locked[i]) u_apb.write(locked[i], 32'h2, 1);
  u_apb.check(RegJobBaseLo, 32'h0001_0000, 32'hffff_ffff, "locked JOB_BASE_LO");
  u_apb.check(RegJobSize, 32'd8, 32'hffff_ffff, "locked JOB_SIZE");
  u_apb.write(RegThrDmrs, 32'h0000_0400);
  u_apb.write(RegResCi, 32'd1);
  u_apb.check(RegIrqStatus, 32'h8, 32'h8, "JOB_EMPTY with ENABLE set and the ring empty");
  u_apb.check(RegIrqRaw, 32'h8, 32'h8, "IRQ_RAW job ring empty");
  if (irq) tb_error("irq_o high with every cause disabled");
  u_apb.write(RegIrqEnable, 32'h8);
  repeat (2) @(posedge clk);
  if (!irq) tb_error("irq_o low with JOB_EMPTY set and enabled");
  u_apb.write(RegIrqStatus, 32'h8);
  repeat (2) @(posedge clk);
  if (irq) tb_error("irq_o high after JOB_EMPTY was cleared");
  u_apb.check(RegIrqStatus, 32'h0, 32'h8, "JOB_EMPTY after write one to clear");
  u_apb.write(RegCtrl, 32'h2);
  u_apb.check(RegCtrl, 32'h0, 32'hffff_ffff, "CTRL after an abort with no job");
  repeat (20) @(posedge clk);
  u_apb.write(RegJobSize, 32'd16);
  u_apb.check(RegJobSize, 32'd16, 32'hffff_ffff, "JOB_SIZE writable with ENABLE clear");

  // timebase counts the samples of the stream
  u_stream.configure(3, 1, 0, seed);
  u_apb.check(RegTimebaseLo, 32'h0, 32'hffff_ffff, "timebase before the stream");
  u_stream.start();
  while (!u_stream.finished()) @(posedge clk);
  repeat (50) @(posedge clk);
  u_apb.check(RegTimebaseLo, 32'(u_stream.samples_sent()), 32'hffff_ffff, "timebase after the stream");
  u_apb.check(RegTimebaseHi, 32'h0, 32'hffff_ffff, "TIMEBASE_HI");
endtask

task automatic write_read(input logic [11:0] addr, input logic [31:0] data, input logic [31:0] expected);
  u_apb.write(addr, data);
  u_apb.check(addr, expected, 32'hffff_ffff, "read after write");
endtask

// search timing: every record of a search job lies within the fine-sync timing tolerance of its own first path
task automatic test_search_timing();
  logic [31:0] fine_sync;
  longint unsigned timing;
  longint unsigned pss;
  longint unsigned early;
  longint unsigned late;
  int unsigned advance;
  int unsigned checked;
  int found;
  record_t record;
  test_program();
  u_apb.read(RegFineSync, fine_sync);
  advance = fine_sync[20:16];
  checked = 0;
  if (sb_records > res_size) begin
    tb_error($sformatf("%0d records passed through a result ring of %0d entries", sb_records, res_size));
    return;
  end
  for (int i = 0; i < sb_records; i++) begin
    record = read_record((res_first + i) % res_size);
    if (rec_type(record) != RecordCell) continue;
    timing = (rec_timing(record) - timebase_offset[47:0]) & 48'hffff_ffff_ffff;
    found = find_ssb(rec_nid(record), timing);
    if (found < 0) continue;
    pss = ssb_pss[found];
    early = pss - longint'(18 - advance) * oversample;
    late = pss + longint'(advance) * oversample;
    if (timing < early || timing > late)
      tb_error($sformatf("N_ID %0d reported at timing %0d, its first path at %0d allows %0d to %0d",
                         rec_nid(record), timing, pss, early, late));
    else
      tb_info($sformatf("N_ID %0d at timing %0d, %0d samples from its first path", rec_nid(record), timing,
                        longint'(timing) - longint'(pss)));
    checked++;
  end
  if (checked == 0) tb_error("no search record to check against the timing tolerance");
endtask

// search jobs whose candidate counts depend on cycle timing. The model refuses such a case, because its timing
// bounds create different candidates, so every record and completion is checked by rule alone.
task automatic test_search_rule();
  int unsigned listed;
  int unsigned dropped;

  // a candidate whose window the ring has overwritten ends as dropped, which the rule allows
  irq_forbidden = (1 << IrqBeatDrop) | (1 << IrqBusError) | (1 << IrqFatal);
  if (num_jobs == 0) tb_error("the case posts no job");
  for (int j = 0; j < num_jobs; j++) begin
    if (desc_type(job_words[j]) == JobTracking) tb_error($sformatf("job %0d is a tracking job", j));
    if (!expect_cells_listed[j]) tb_error($sformatf("the case does not list the cells of job %0d", j));
    job_mode[j] = ModeRule;
  end
  if (errors != 0) return;

  hard_reset(8);
  start_session();
  finish_session(0);

  // completions
  dropped = 0;
  for (int j = 0; j < num_jobs; j++) begin
    listed = 0;
    for (int c = 0; c < num_expect_cells; c++) if (expect_cell_job[c] == j) listed++;
    if (rec_status(completion_record[j]) != StatusDone)
      tb_error($sformatf("job %0d completed with status %0d", j, rec_status(completion_record[j])));
    if (rec_reported(completion_record[j]) < listed)
      tb_error($sformatf("job %0d reports %0d cells, the case lists %0d", j, rec_reported(completion_record[j]),
                         listed));
    dropped += rec_dropped(completion_record[j]);
  end
  if (irq_seen[IrqOverrun] != (dropped != 0))
    tb_error($sformatf("OVERRUN seen %0d with %0d candidates dropped", irq_seen[IrqOverrun], dropped));

  u_apb.check(RegCntOverrun, dropped, 32'hffff_ffff, "CNT_OVERRUN against the dropped candidates");
  u_apb.check(RegCntBeatDrop, 32'h0, 32'hffff_ffff, "beat drops");
  u_apb.check(RegCntBusError, 32'h0, 32'hffff_ffff, "bus errors");
  u_apb.check(RegCgStatus, 32'h0, 32'h0000_03ff, "clock-gate enables once every job has completed");
endtask

task automatic run_test(input string name);
  if (name == "top_regs") begin
    max_cycles = 200_000;
    test_regs();
  end else if (name == "top_program") begin
    test_program();
  end else if (name == "top_latency") begin
    test_latency();
  end else if (name == "top_search_queue") begin
    test_search_queue();
  end else if (name == "top_axi_stress") begin
    test_axi_stress();
  end else if (name == "top_power") begin
    test_power();
  end else if (name == "top_result_hold") begin
    test_result_hold();
  end else if (name == "top_stale_window") begin
    test_stale_window();
  end else if (name == "top_malformed_window") begin
    test_malformed_window();
  end else if (name == "top_malformed_reserved") begin
    test_malformed_reserved();
  end else if (name == "top_reset_mid_job") begin
    test_reset(1);
  end else if (name == "top_reset_alone") begin
    max_cycles = 200_000;
    test_reset_alone();
  end else if (name == "top_reset_resume") begin
    test_reset(0);
  end else if (name == "top_abort_in_flight") begin
    test_abort();
  end else if (name == "top_enable_clear") begin
    test_enable_clear();
  end else if (name == "top_job_ring_empty") begin
    test_job_ring_empty();
  end else if (name == "top_result_ring_full") begin
    test_result_ring_full();
  end else if (name == "top_err_descriptor") begin
    test_err_descriptor();
  end else if (name == "top_err_record") begin
    test_err_result(0);
  end else if (name == "top_err_soft") begin
    test_err_result(1);
  end else if (name == "top_err_completion") begin
    test_err_completion();
  end else if (name == "top_track_abort") begin
    test_track_abort();
  end else if (name == "top_track_abort_decision") begin
    test_track_abort_decision();
  end else if (name == "top_bus_error") begin
    test_bus_error();
  end else if (name == "top_fatal") begin
    test_fatal();
  end else if (name == "top_beat_drop") begin
    test_beat_drop();
  end else if (name == "top_overload") begin
    test_overload();
  end else if (name == "top_abort_sweep") begin
    test_abort_sweep();
  end else if (name == "top_search_timing") begin
    test_search_timing();
  end else if (name == "top_search_rule") begin
    test_search_rule();
  end else begin
    tb_error($sformatf("unknown test '%s'", name));
  end
endtask
