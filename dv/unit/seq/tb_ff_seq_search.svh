// search-job stand-ins of tb_ff_seq, included inside the module

function automatic longint search_period(input job_t j);
  return longint'(19200) << (j.period_code + j.scs + j.dec);
endfunction

function automatic longint search_period_ssb(input job_t j);
  return longint'(19200) << (j.period_code + j.scs);
endfunction

function automatic longint search_lead(input job_t j);
  return (longint'(LeadBlocks) << j.dec) + warmup(j.dec) + OpenMargin;
endfunction

function automatic longint search_tail(input job_t j);
  return (longint'(TailBlocks) << j.dec) + group_delay(j.dec);
endfunction

function automatic longint search_offset(input job_t j);
  return (j.kind == 2) ? (longint'(j.window_offset) << j.dec) : 0;
endfunction

function automatic longint search_length(input job_t j);
  return (j.kind == 2) ? (longint'(j.window_length) << j.dec) : search_period(j);
endfunction

// the first period start of point 0: the first START + kP, k >= 0, that
// leaves the lead and the setup margin after the setup time t
function automatic longint first_period(input job_t j, input longint t);
  longint bound;
  longint k;
  bound = t + search_lead(j) + PointMargin;
  if (longint'(j.start) >= bound) begin
    return longint'(j.start);
  end
  k = (bound - longint'(j.start) + search_period(j) - 1) / search_period(j);
  return longint'(j.start) + k * search_period(j);
endfunction

// the first START + kP, k >= 0, at or after t
function automatic longint grid_from(input job_t j, input longint t);
  longint k;
  if (longint'(j.start) >= t) begin
    return longint'(j.start);
  end
  k = (t - longint'(j.start) + search_period(j) - 1) / search_period(j);
  return longint'(j.start) + k * search_period(j);
endfunction

task automatic entries_clear();
  e_count = 0;
  for (int e = 0; e < MaxEntries; e++) begin
    e_state[e]   = EntryIdle;
    e_outcome[e] = 1'b0;
    e_snooped[e] = 1'b0;
    e_refuse[e]  = 1'b0;
    e_align[e]   = -1;
    e_when[e]    = 0;
    e_slot[e]    = -1;
  end
endtask

// one dispatch of the script, times in input samples after the point start
task automatic entry_add(input int point, input longint due, input longint sample, input int nid,
                         input int plan);
  int e;
  e = e_count;
  e_count++;
  e_point[e]         = point;
  e_due[e]           = due;
  e_sample[e]        = sample;
  e_nid[e]           = nid;
  e_plan[e]          = plan;
  e_fine[e]          = 3 - (e % 7);
  e_metric[e]        = 4000 + 97 * e;
  e_second_metric[e] = (e % 3 == 0) ? 300 : 1200;
  e_second_valid[e]  = (e % 2 == 0);
  e_second_nid1[e]   = (3 * e + 11) % 336;
  e_refuse[e]        = (plan == PlanRefuse);
endtask

// the SSB-rate index that an input sample represents
function automatic longint ssb_of(input longint t);
  return (t + group_delay(cur_dec)) >>> cur_dec;
endfunction

function automatic longint fold(input longint d, input longint period);
  longint m;
  m = d % period;
  if (m < 0) m = m + period;
  if (m > period / 2) m = m - period;
  return m;
endfunction

// candidate manager stand-in, clocked by its enable

function automatic int due_entry();
  longint now;
  now = longint'(timebase);
  for (int e = 0; e < e_count; e++) begin
    if ((e_point[e] == point_index) && (e_state[e] == EntryIdle) && pss_run_seen &&
        (now >= point_start + e_due[e]) && !stopping) begin
      return e;
    end
  end
  return -1;
endfunction

// The stand-in keeps the rules that the manager asserts: start and clear
// only when settled with nothing outstanding, no dispatch taken with them or
// while done, and a run lowered stays low until the manager is idle.
task automatic cand_step();
  int e;
  if (cand_start || cand_clear) begin
    if (cand_run) fail("candidate lists cleared while the manager runs");
    if (!cand_settled || (cand_outstanding != 0)) fail("candidate lists cleared while unsettled");
    if (dispatch_valid && dispatch_ready) fail("dispatch taken with a start or clear");
    point_index    = cand_start ? 0 : point_index + 1;
    pss_run_seen   = 1'b0;
    dispatch_valid <= 1'b0;
    if (cand_start) begin
      job_reported = 0;
      job_retired  = 0;
      cand_done <= 1'b0;
    end
  end
  if (cand_run && !cand_run_q) begin
    if (cand_run_low > 0) fail("manager run raised before the manager was idle");
    cand_run_rise();
  end
  if (!cand_run && cand_run_q) begin
    // the flush of the last block keeps the manager busy for a few cycles
    cand_run_low = 4;
  end else if (cand_run_low > 0) begin
    cand_run_low--;
  end
  cand_idle_q <= (cand_run_low <= 1);
  cand_run_q = cand_run;
  if (dispatch_valid && dispatch_ready) begin
    if (cand_done) fail("dispatch taken while the manager is done");
    cand_outstanding++;
    e_state[pending_entry] = EntrySent;
    if (((e_when[pending_entry] == 1) && pss_run) || ((e_when[pending_entry] == 2) && ingress_run)) begin
      fail($sformatf("tag %0d dispatched while the search or the ingress ran", pending_entry));
    end
    dispatch_valid <= 1'b0;
  end else if (!dispatch_valid && !cand_done && !cand_start && !cand_clear) begin
    e = due_entry();
    if (e >= 0) begin
      present_entry(e);
    end
  end
  // outcomes are applied a few cycles after they arrive
  if (outcome_valid) begin
    cand_outstanding--;
    cand_quiet = 5;
    check_outcome(outcome);
  end else if (cand_quiet > 0) begin
    cand_quiet--;
  end
  cand_settled <= (cand_quiet == 0);
  if (cand_quiet == 1) begin
    cand_retired_count <= 16'(job_retired);
    if ((cand_cells_wanted != 0) && (job_reported >= int'(cand_cells_wanted))) begin
      cand_done <= 1'b1;
      stopping = 1'b1;
    end
  end
endtask

task automatic cand_run_rise();
  longint expected_start;
  longint expected_nco;
  int expected_phase;
  if (!search_valid) begin
    fail("candidate manager run outside a search job");
    return;
  end
  if (pss_run_seen) return;
  pss_run_seen  = 1'b1;
  pss_intervals = 0;
  point_start   = longint'(timebase) + search_lead(search_job) - search_offset(search_job);
  // every point starts on the grid of START, the first one as modelled at the job start
  expected_start = (point_index == 0) ? first_start : grid_from(search_job, point_start - 24);
  // the run rises within a few cycles of the interval start
  if ((point_start < expected_start) || (point_start > expected_start + 24)) begin
    fail($sformatf("point %0d first period at %0d, expected %0d", point_index, point_start,
                   expected_start));
  end
  point_start = expected_start;
  // entries aligned with an earlier cell land early in this point's first period
  for (int e = 0; e < e_count; e++) begin
    if ((e_point[e] == point_index) && (e_align[e] >= 0)) begin
      e_c[e] = e_c[e_align[e]] + e_sample[e];
      while (e_c[e] < ssb_of(point_start) + 500) begin
        e_c[e] = e_c[e] + search_period_ssb(search_job);
      end
      e_due[e] = (e_c[e] << cur_dec) - point_start + 400;
    end
  end
  expected_nco = longint'(search_job.nco_step) + longint'(point_index) *
      longint'($signed(search_job.raster_nco));
  expected_phase = int'(search_job.symbol_phase) + point_index * int'(search_job.raster_phase);
  if ((job.nco_step != 32'(expected_nco)) || (job.symbol_phase_step != 16'(expected_phase))) begin
    fail($sformatf("point %0d runs with NCO %0h and phase %0h", point_index, job.nco_step,
                   job.symbol_phase_step));
  end
  if (cand_period != 32'(search_period_ssb(search_job))) fail("burst period to the manager");
  if (int'(cand_cells_wanted) != int'(search_job.cells_wanted)) fail("cells wanted");
endtask

task automatic present_entry(input int e);
  longint c;
  longint period_ssb;
  period_ssb = search_period_ssb(search_job);
  if (e_align[e] >= 0) begin
    c = e_c[e];
  end else begin
    c = ssb_of(point_start + e_sample[e]);
  end
  e_c[e] = c;
  pending_entry = e;
  dispatch_valid <= 1'b1;
  dispatch.tag <= 6'(e);
  dispatch.nid2 <= 2'(e_nid[e] % 3);
  dispatch.coarse_timing <= 32'(c);
  dispatch.coarse_cfo <= ff_cfo_t'(17 * e - 200);
  dispatch.metric <= CandMetricW'(1000 + e);
  dispatch.retry <= 1'b0;
  dispatch.exclude_valid <= (e % 4 == 1);
  dispatch.exclude_nid1 <= 9'(e);
endtask

task automatic check_outcome(input ff_outcome_t o);
  int e;
  e = int'(o.tag);
  outcomes_seen++;
  if ((e >= e_count) || (e_state[e] == EntryIdle)) begin
    fail($sformatf("outcome for tag %0d that was never dispatched", e));
    return;
  end
  if (e_outcome[e]) begin
    fail($sformatf("second outcome for tag %0d", e));
    return;
  end
  e_outcome[e] = 1'b1;
  case (e_state[e])
    EntryEnded: begin
      if (!o.created || (o.code != ff_end_e'(e_code[e]))) begin
        fail($sformatf("tag %0d outcome created %0d code %0d, expected created with code %0d", e,
                       o.created, o.code, e_code[e]));
      end
      if (e_snooped[e]) begin
        if ((o.nid1 != 9'(e_nid[e] / 3)) || (o.second_valid != e_second_valid[e]) ||
            (o.second_nid1 != 9'(e_second_nid1[e])) || (o.second_dominant != dominant_of(e))) begin
          fail($sformatf("tag %0d outcome identity fields", e));
        end
      end else if ((o.nid1 != 0) || o.second_valid || o.second_dominant) begin
        fail($sformatf("tag %0d outcome carries an identity it never had", e));
      end
      if (o.code == EndReported) job_reported++;
      if ((o.code == EndIdentityFail) || (o.code == EndDmrsFail)) begin
        // the entry awaits a retry that this point will not reach
        job_retired++;
        seen_retired++;
      end
    end
    EntryStale: begin
      if (o.created || (o.code != EndDropped)) fail($sformatf("tag %0d stale outcome", e));
    end
    EntrySent: begin
      refusals_seen++;
      if (o.created) fail($sformatf("tag %0d created without a window", e));
      if (!e_refuse[e] && !stopping && !ended_early) fail($sformatf("tag %0d refused", e));
      if (e_refuse[e] && (o.code != EndDropped)) fail($sformatf("tag %0d refusal code", e));
    end
    default: begin
      fail($sformatf("tag %0d outcome while its candidate is live", e));
    end
  endcase
endtask

// dominance of the second N_ID1 in whole dB
function automatic logic dominant_of(input int e);
  real ratio_db;
  if (!e_second_valid[e]) return 1'b0;
  ratio_db = 10.0 * $log10(real'(e_metric[e]) / real'(e_second_metric[e]));
  return ratio_db <= real'(ctrl.search_dominance);
endfunction

// PSS search stand-in, busy for a few cycles after its run falls

always @(posedge clk) begin
  if (!rst_n) begin
    pss_drain <= 0;
  end else if (gate_en[GatePss]) begin
    pss_drain <= pss_run ? 20 : (pss_drain == 0) ? 0 : pss_drain - 1;
  end
end

// search windows at the ring
task automatic search_window_open(input int s, input logic [31:0] first, input logic [31:0] last);
  int found;
  longint c;
  c = longint'(first) + WindowLead + half_range;
  found = -1;
  for (int e = 0; e < e_count; e++) begin
    if ((e_state[e] == EntrySent) && (32'(e_c[e]) == 32'(c))) begin
      found = e;
    end
  end
  if (found < 0) begin
    fail($sformatf("window %0d..%0d matches no dispatch", first, last));
    win_open_stale <= 1'b1;
    return;
  end
  if (e_refuse[found]) fail($sformatf("tag %0d opened a window it should not have", found));
  if (last != 32'(c + WindowTail + half_range)) fail($sformatf("tag %0d window end", found));
  slot_entry[s] = found;
  e_slot[found] = s;
  slot_plan[s] = e_plan[found];
  slot_fine[s] = e_c[found] + e_fine[found];
  ring_first[s] = e_c[found] - WindowLead - half_range;
  ring_last[s] = e_c[found] + WindowTail + half_range;
  ring_deadline[s] = ((ring_first[s] & ~longint'(255)) << cur_dec) - warmup(cur_dec);
  ring_input_last[s] = ring_last[s] << cur_dec;
  ring_complete_sent[s] = 1'b0;
  dup_expected[s] = 1'b0;
  dup_at_once[s] = 1'b0;
  dup_defer[s] = '0;
  wait_match[s] = '0;
  if (e_plan[found] == PlanStale) begin
    win_open_stale <= 1'b1;
    e_state[found] = EntryStale;
    stale_answers++;
  end else begin
    win_open_ok <= 1'b1;
    e_state[found] = EntryOpen;
    ring_open[s] = 1'b1;
    slot_live[s] = 1'b1;
    slot_generation[s]++;
    seen_created++;
  end
endtask

task automatic check_search_candidate(input ff_cand_t c);
  int s;
  int e;
  s = int'(c.slot);
  e = slot_entry[s];
  if (c.tracking || c.nid_known || c.ssb_index_known) fail("search candidate flags");
  if ((c.nid2 != 2'(e_nid[e] % 3)) || (c.exclude_valid != (e % 4 == 1)) ||
      (c.exclude_valid && (c.exclude_nid1 != 9'(e)))) begin
    fail($sformatf("tag %0d candidate identity", e));
  end
  if ((c.coarse_timing != 32'(e_c[e])) || (c.window_first != 32'(ring_first[s])) ||
      (c.window_last != 32'(ring_last[s])) || (c.coarse_cfo != ff_cfo_t'(17 * e - 200))) begin
    fail($sformatf("tag %0d candidate timing", e));
  end
endtask

function automatic logic dup_match(input int nid, input longint t, input int other_nid,
                                   input longint other_t);
  longint e;
  e = fold(t - other_t, search_period_ssb(search_job));
  return (nid == other_nid) && (e <= DupSpan) && (e >= -DupSpan);
endfunction

// The SSS result of a search candidate and the duplicate rule applied to it.
// A match with a reported cell kills at once. A match with earlier claims
// waits for their ends, and the candidate claims its own cell meanwhile.
task automatic search_snoop(input int s);
  int e;
  longint t;
  logic duplicate;
  e = slot_entry[s];
  t = e_c[e] + e_fine[e];
  e_snooped[e] = 1'b1;
  snoop_cycle[s] = cycle;
  duplicate = 1'b0;
  dup_defer[s] = '0;
  for (int r = 0; r < report_count; r++) begin
    if (dup_match(e_nid[e], t, report_nid[r], report_timing[r])) begin
      duplicate = 1'b1;
    end
  end
  if (duplicate) begin
    dup_expected[s] = 1'b1;
    dup_at_once[s] = 1'b1;
    dup_since[s] = 0;
  end else begin
    for (int o = 0; o < 8; o++) begin
      if (claim_valid[o] && dup_match(e_nid[e], t, claim_nid[o], claim_timing[o])) begin
        dup_defer[s][o] = 1'b1;
      end
    end
    claim_valid[s]  = 1'b1;
    claim_nid[s]    = e_nid[e];
    claim_timing[s] = t;
    wait_match[s]   = dup_defer[s];
  end
  sss_snoop_valid <= 1'b1;
  sss_snoop <= '0;
  sss_snoop.demod.sync.cand.slot <= ff_slot_t'(s);
  sss_snoop.demod.sync.fine_timing <= 32'(t);
  sss_snoop.nid <= 10'(e_nid[e]);
  sss_snoop.sss_metric <= 16'(e_metric[e]);
  sss_snoop.second_metric <= 16'(e_second_metric[e]);
  sss_snoop.second_valid <= e_second_valid[e];
  sss_snoop.second_nid1 <= 9'(e_second_nid1[e]);
endtask

task automatic search_end(input int s, input int code);
  int e;
  e = slot_entry[s];
  e_state[e] = EntryEnded;
  e_code[e]  = code;
  if (claim_valid[s] && (code == EndReported)) begin
    report_nid[report_count] = claim_nid[s];
    report_timing[report_count] = claim_timing[s];
    report_count++;
  end
  // a reported end decides the candidates that wait for it, any other end releases them
  for (int x = 0; x < 8; x++) begin
    if (dup_defer[x][s]) begin
      if (code == EndReported) begin
        dup_expected[x] = 1'b1;
        // a record that meets the compare pipeline of the later candidate kills it from there
        dup_at_once[x] = (cycle < snoop_cycle[x] + 8);
        if (dup_at_once[x]) wait_match[x] = '0;
        dup_since[x] = 0;
        dup_defer[x] = '0;
        deferred_kills++;
      end else begin
        dup_defer[x][s] = 1'b0;
        if (dup_defer[x] == '0) deferred_releases++;
      end
    end
    wait_match[x][s] = 1'b0;
  end
  claim_valid[s]  = 1'b0;
  wait_match[s]   = '0;
  dup_expected[s] = 1'b0;
  dup_at_once[s]  = 1'b0;
  dup_defer[s]    = '0;
endtask

task automatic search_begin(input job_t j);
  search_valid = 1'b1;
  search_job = j;
  cur_dec = j.dec;
  first_start = first_period(j, longint'(timebase));
  point_index = -1;
  job_reported = 0;
  job_retired = 0;
  search_reports = 0;
  ended_early = 1'b0;
  outcomes_seen = 0;
  refusals_seen = 0;
  report_count = 0;
  stopping = 1'b0;
  deferred_kills = 0;
  deferred_releases = 0;
  wait_rises = 0;
  for (int s = 0; s < 8; s++) begin
    claim_valid[s]  = 1'b0;
    wait_match[s]   = '0;
    dup_expected[s] = 1'b0;
    dup_at_once[s]  = 1'b0;
    dup_defer[s]    = '0;
  end
endtask

// The wait flag of a slot, read here for the previous cycle, is set from the
// cycle after its claim, seven cycles after the snooped transfer, while any
// slot it matched has not ended. The ends of that cycle are not yet counted.
task automatic check_dup_wait();
  ff_slot_mask_t expected;
  for (int s = 0; s < 8; s++) begin
    expected[s] = search_valid && (wait_match[s] != '0) && (cycle >= snoop_cycle[s] + 8);
    if (dup_wait[s] && !wait_seen[s]) wait_rises++;
  end
  if (dup_wait != expected) begin
    fail($sformatf("duplicate wait flags %b, expected %b", dup_wait, expected));
  end
  wait_seen = dup_wait;
endtask

// every dispatch answered once, and no entry of a point that ran left out
task automatic search_finish();
  for (int e = 0; e < e_count; e++) begin
    if ((e_state[e] != EntryIdle) && !e_outcome[e]) begin
      fail($sformatf("tag %0d has no outcome at the job end", e));
    end
    if ((e_state[e] == EntryIdle) && (e_point[e] <= point_index) && !stopping) begin
      fail($sformatf("tag %0d was never dispatched", e));
    end
  end
endtask

// interval checks of the PSS search run

task automatic pss_step();
  longint now;
  longint expected_on;
  longint expected_off;
  longint k;
  now = longint'(timebase);
  if (!search_valid || !pss_run_seen || stopping || ended_early) return;
  k = longint'(pss_intervals);
  if (search_job.kind == 2) begin
    expected_on  = point_start + k * search_period(search_job) + search_offset(search_job) -
        search_lead(search_job);
    expected_off = expected_on + search_lead(search_job) + search_length(search_job) +
        search_tail(search_job);
  end else begin
    expected_on  = point_start - search_lead(search_job);
    expected_off = point_start + longint'(search_job.num_periods) * search_period(search_job) +
        search_tail(search_job);
  end
  if (pss_run && !pss_q) begin
    pss_rise = now;
    if ((now < expected_on) || (now > expected_on + 24)) begin
      fail($sformatf("search interval %0d on at %0d, expected %0d", pss_intervals, now,
                     expected_on));
    end
  end
  if (!pss_run && pss_q) begin
    if ((now < expected_off) || (now > expected_off + 24)) begin
      fail($sformatf("search interval %0d off at %0d, expected %0d", pss_intervals, now,
                     expected_off));
    end
    pss_intervals++;
  end
endtask

