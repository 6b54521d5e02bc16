module ff_cand_list #(
    parameter type answer_t = ff_pkg::ff_outcome_t
) (
    input  logic                                                    clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                    clear_i,
    input  logic                        [                     15:0] dispatch_threshold_i,
    input  logic                        [                      7:0] merge_i,
    input  ff_pkg::ff_sidx_t                                        period_i,
    input  logic                        [ff_cand_pkg::RetriesW-1:0] budget_i,
    input  logic                                                    done_i,
    input  logic                                                    op_valid_i,
    output logic                                                    op_ready_o,
    input  ff_cand_pkg::ff_cand_op_t                                op_i,
    input  logic                                                    outcome_valid_i,
    output logic                                                    outcome_ready_o,
    input  answer_t                                                 outcome_i,
    output logic                                                    req_valid_o,
    output ff_cand_pkg::ff_cand_req_t                               req_o,
    output logic                                                    cell_o,
    output logic                                                    retired_o,
    output logic                                                    retry_o,
    output logic                                                    abandoned_o,
    input  ff_pkg::ff_entry_tag_t                                   lookup_tag_i,
    output ff_cand_pkg::ff_cand_entry_t                             lookup_o,
    output logic                                                    busy_o
);

  import ff_cand_pkg::*;

  localparam int unsigned PosW = IdW;
  localparam int unsigned EntryIndexW = Nid2W + PosW;
  localparam int unsigned DiffW = PhaseW + 1;
  localparam logic [EntryIndexW-1:0] LastEntry = EntryIndexW'(TotalEntries - 1);
  localparam int unsigned TimingW = ff_pkg::SampleIndexW;

  typedef enum logic [3:0] {
    EngIdle,
    EngMatch,
    EngChoose,
    EngMerge,
    EngPlace,
    EngWrite,
    EngFind,
    EngApply,
    EngScan
  } state_e;

  typedef logic signed [DiffW-1:0] diff_t;

  function automatic logic replaceable(ff_cand_state_e state);
    return (state == EntryEmpty) || (state == EntryWaiting) || (state == EntryRetry) ||
        (state == EntryConfirmed) || (state == EntryRetired);
  endfunction

  ff_cand_entry_t [TotalEntries-1:0] list_q;
  state_e state_q;
  ff_cand_op_t op_q;
  answer_t outcome_q;
  logic [ListLen-1:0] match_q;
  logic [ListLen-1:0] replace_q;
  logic [PosW-1:0] target_q;
  logic merge_q;
  logic room_q;
  ff_cand_entry_t base_q;
  logic [PosW-1:0] place_q;
  ff_cand_entry_t new_q;
  logic [EntryIndexW-1:0] scan_q;
  ff_pkg::ff_sidx_t scan_armed_q;
  ff_pkg::ff_sidx_t scan_retry_q;
  logic [PosW-1:0] found_q;

  // the list of the current operation, as a view
  ff_pkg::ff_entry_tag_t outcome_tag;
  logic [Nid2W-1:0] list_sel;

  assign outcome_tag = outcome_q.tag;

  ff_cand_entry_t [ListLen-1:0] view;

  always_comb begin
    list_sel = op_q.nid2;
    if (state_q == EngFind || state_q == EngApply) begin
      list_sel = outcome_tag[EntryIndexW-1-:Nid2W];
    end
    for (int unsigned k = 0; k < ListLen; k++) begin
      view[k] = list_q[{list_sel, PosW'(k)}];
    end
  end

  // phase match and replaceable masks
  logic [ListLen-1:0] match_next;
  logic [ListLen-1:0] replace_next;
  diff_t merge_pos;
  diff_t merge_neg;
  diff_t wrap_pos;
  diff_t wrap_neg;

  assign merge_pos = diff_t'(merge_i);
  assign merge_neg = -diff_t'(merge_i);
  assign wrap_pos  = diff_t'(period_i[PhaseW-1:0]) - diff_t'(merge_i);
  assign wrap_neg  = diff_t'(merge_i) - diff_t'(period_i[PhaseW-1:0]);

  always_comb begin
    for (int unsigned k = 0; k < ListLen; k++) begin
      diff_t distance;
      distance = diff_t'(op_q.phase) - diff_t'(view[k].phase);
      match_next[k]   = (view[k].state != EntryEmpty) && (((distance >= merge_neg) &&
          (distance <= merge_pos)) || (distance >= wrap_pos) || (distance <= wrap_neg));
      replace_next[k] = replaceable(view[k].state);
    end
  end

  // first match and last replaceable entry
  logic [PosW-1:0] match_head;
  logic [PosW-1:0] replace_tail;
  logic [PosW-1:0] choice;

  always_comb begin
    match_head   = '0;
    replace_tail = '0;
    for (int k = ListLen - 1; k >= 0; k--) begin
      if (match_q[k]) begin
        match_head = PosW'(k);
      end
    end
    for (int unsigned k = 0; k < ListLen; k++) begin
      if (replace_q[k]) begin
        replace_tail = PosW'(k);
      end
    end
  end

  assign choice = (match_q != '0) ? match_head : replace_tail;

  // held peak: a stronger one of this occurrence or any of a later one
  ff_pkg::ff_sidx_t occurrence_gap;
  logic later;
  logic stronger;
  logic take_peak;

  assign occurrence_gap = op_q.timing - base_q.timing;
  assign later = occurrence_gap > ff_pkg::ff_sidx_t'({merge_i, 1'b0});
  assign stronger = op_q.metric > base_q.peak;
  assign take_peak = ((base_q.state == EntryWaiting) || (base_q.state == EntryArmed)) &&
      (stronger || later);

  // merge into the first match or replace the last replaceable entry
  ff_cand_entry_t chosen;
  logic chosen_valid;

  always_comb begin
    chosen       = base_q;
    chosen_valid = 1'b1;
    if (merge_q) begin
      chosen.metric = metric_add(base_q.metric, op_q.metric);
      if (take_peak) begin
        chosen.timing = op_q.timing;
        chosen.hyp    = op_q.hyp;
        chosen.peak   = op_q.metric;
      end
    end else if (room_q && ((base_q.state == EntryEmpty) || (op_q.metric > base_q.metric))) begin
      chosen.state   = EntryWaiting;
      chosen.metric  = op_q.metric;
      chosen.phase   = op_q.phase;
      chosen.timing  = op_q.timing;
      chosen.hyp     = op_q.hyp;
      chosen.peak    = op_q.metric;
      chosen.retries = '0;
      chosen.exclude = 1'b0;
    end else begin
      chosen_valid = 1'b0;
    end
  end

  // a waiting entry above the threshold is armed with the peak it holds
  ff_cand_metric_t threshold;
  ff_cand_entry_t  placed;

  assign threshold = MetricW'(dispatch_threshold_i);

  always_comb begin
    placed = new_q;
    if ((new_q.state == EntryWaiting) && (new_q.metric > threshold) && !done_i) begin
      placed.state = EntryArmed;
    end
  end

  // new position: ahead of every entry before it that is empty or weaker
  logic [PosW-1:0] place_next;

  always_comb begin
    place_next = target_q;
    for (int k = ListLen - 1; k >= 0; k--) begin
      if ((PosW'(k) < target_q) && ((view[k].state == EntryEmpty) ||
          (view[k].metric < new_q.metric))) begin
        place_next = PosW'(k);
      end
    end
  end

  // outcome lookup and rules
  logic [PosW-1:0] found_next;
  logic [ListLen-1:0] found_hits;
  ff_cand_entry_t outcome_entry;
  ff_cand_entry_t outcome_new;
  logic outcome_cell;
  logic outcome_retired;
  logic outcome_retry;

  always_comb begin
    found_next = '0;
    found_hits = '0;
    for (int unsigned k = 0; k < ListLen; k++) begin
      if (view[k].id == outcome_tag[PosW-1:0]) begin
        found_next    = PosW'(k);
        found_hits[k] = 1'b1;
      end
    end
  end

  assign outcome_entry = view[found_q];

  always_comb begin
    outcome_new     = outcome_entry;
    outcome_cell    = 1'b0;
    outcome_retired = 1'b0;
    outcome_retry   = 1'b0;
    if (outcome_entry.exclude) begin
      outcome_new.state   = EntryConfirmed;
      outcome_new.exclude = 1'b0;
      outcome_cell        = outcome_q.created && (outcome_q.code == ff_pkg::EndReported);
    end else if (!outcome_q.created) begin
      outcome_new.state = EntryWaiting;
      outcome_new.peak  = '0;
    end else begin
      unique case (outcome_q.code)
        ff_pkg::EndReported: begin
          outcome_cell = 1'b1;
          if (outcome_q.second_valid && outcome_q.second_dominant) begin
            outcome_new.state        = EntryRetry;
            outcome_new.timing       = outcome_entry.timing + period_i;
            outcome_new.exclude      = 1'b1;
            outcome_new.exclude_nid1 = outcome_q.nid1;
            outcome_retry            = 1'b1;
          end else begin
            outcome_new.state = EntryConfirmed;
          end
        end
        ff_pkg::EndIdentityFail, ff_pkg::EndDmrsFail: begin
          if (outcome_entry.retries < budget_i) begin
            outcome_new.state   = EntryRetry;
            outcome_new.timing  = outcome_entry.timing + period_i;
            outcome_new.retries = outcome_entry.retries + 1'b1;
            outcome_retry       = 1'b1;
          end else begin
            outcome_new.state = EntryRetired;
            outcome_retired   = 1'b1;
          end
        end
        default: begin
          outcome_new.state = EntryWaiting;
          outcome_new.peak  = '0;
        end
      endcase
    end
  end

  // armed entries past their merge span and retries that fall due
  ff_cand_entry_t scan_entry;
  ff_pkg::ff_sidx_t armed_gap;
  ff_pkg::ff_sidx_t retry_gap;
  logic scan_armed;
  logic scan_retry;
  logic scan_due;

  assign scan_entry = list_q[scan_q];
  assign armed_gap  = scan_armed_q - scan_entry.timing;
  assign retry_gap  = scan_retry_q - scan_entry.timing;
  assign scan_armed = (scan_entry.state == EntryArmed) && (op_q.flush || !armed_gap[TimingW-1]);
  assign scan_retry = (scan_entry.state == EntryRetry) && !op_q.flush && !retry_gap[TimingW-1];
  assign scan_due   = (scan_armed || scan_retry) && !done_i;

  // engine, which takes new work in the last cycle of a peak update or an outcome
  logic free;

  assign free = (state_q == EngIdle) || (state_q == EngWrite) || (state_q == EngApply);
  assign outcome_ready_o = free;
  assign op_ready_o = free && !outcome_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= EngIdle;
      op_q         <= '0;
      outcome_q    <= '0;
      match_q      <= '0;
      replace_q    <= '0;
      target_q     <= '0;
      merge_q      <= 1'b0;
      room_q       <= 1'b0;
      base_q       <= '0;
      place_q      <= '0;
      new_q        <= '0;
      scan_q       <= '0;
      scan_armed_q <= '0;
      scan_retry_q <= '0;
      found_q      <= '0;
    end else if (clear_i) begin
      state_q <= EngIdle;
    end else begin
      unique case (state_q)
        EngMatch: begin
          match_q   <= match_next;
          replace_q <= replace_next;
          state_q   <= EngChoose;
        end

        EngChoose: begin
          target_q <= choice;
          base_q   <= view[choice];
          merge_q  <= match_q != '0;
          room_q   <= replace_q != '0;
          state_q  <= EngMerge;
        end

        EngMerge: begin
          new_q   <= chosen;
          state_q <= state_e'(chosen_valid ? EngPlace : EngIdle);
        end

        EngPlace: begin
          place_q <= place_next;
          new_q   <= placed;
          state_q <= EngWrite;
        end

        EngFind: begin
          found_q <= found_next;
          state_q <= EngApply;
        end

        EngScan: begin
          scan_q <= scan_q + 1'b1;
          if (scan_q == LastEntry) begin
            state_q <= EngIdle;
          end
        end

        default: state_q <= EngIdle;
      endcase

      // next operation, outcomes first
      if (free) begin
        if (outcome_valid_i) begin
          outcome_q <= outcome_i;
          state_q   <= EngFind;
        end else if (op_valid_i) begin
          op_q <= op_i;
          scan_q <= '0;
          scan_armed_q <= op_i.timing - ff_pkg::ff_sidx_t'(2 * merge_i) -
              ff_pkg::ff_sidx_t'(ArmedLead);
          scan_retry_q <= op_i.timing + ff_pkg::ff_sidx_t'(RetryLead);
          state_q <= state_e'(op_i.scan ? EngScan : EngMatch);
        end
      end
    end
  end

  // empty lists, ids in order
  ff_cand_entry_t [TotalEntries-1:0] list_empty;

  for (genvar i = 0; i < TotalEntries; i++) begin : g_empty
    assign list_empty[i] = {
      EntryEmpty, IdW'(i % ListLen), {($bits(ff_cand_entry_t) - 3 - IdW) {1'b0}}
    };
  end

  ff_cand_entry_t scan_busy;

  always_comb begin
    scan_busy       = scan_entry;
    scan_busy.state = EntryBusy;
  end

  // list storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= list_empty;
    end else if (clear_i) begin
      list_q <= list_empty;
    end else begin
      unique case (state_q)
        EngWrite: begin
          for (int unsigned k = 0; k < ListLen; k++) begin
            if (PosW'(k) == place_q) begin
              list_q[{list_sel, PosW'(k)}] <= new_q;
            end else if ((PosW'(k) > place_q) && (PosW'(k) <= target_q)) begin
              list_q[{list_sel, PosW'(k)}] <= view[(k==0)?0 : k-1];
            end
          end
        end

        EngApply: begin
          list_q[{list_sel, found_q}] <= outcome_new;
        end

        EngScan: begin
          if (scan_due) begin
            list_q[scan_q] <= scan_busy;
          end
        end

        default: ;
      endcase
    end
  end

  // requests and events
  always_comb begin
    req_valid_o = 1'b0;
    req_o       = '0;
    if (state_q == EngScan && scan_due) begin
      req_valid_o  = 1'b1;
      req_o.tag    = {scan_q[EntryIndexW-1-:Nid2W], scan_entry.id};
      req_o.metric = scan_entry.metric;
      req_o.retry  = scan_retry;
    end
  end

  assign cell_o    = (state_q == EngApply) && outcome_cell;
  assign retired_o = (state_q == EngApply) && outcome_retired;
  assign retry_o   = (state_q == EngApply) && outcome_retry;
  assign busy_o    = state_q != EngIdle;

  // a replaced retry entry gives up its retry, which then counts as retired
  assign abandoned_o = (state_q == EngWrite) && !merge_q && (base_q.state == EntryRetry);

  // dispatch lookup by tag
  always_comb begin
    lookup_o = list_q[{lookup_tag_i[EntryIndexW-1-:Nid2W], PosW'(0)}];
    for (int unsigned k = 0; k < ListLen; k++) begin
      if (list_q[{lookup_tag_i[EntryIndexW-1-:Nid2W], PosW'(k)}].id == lookup_tag_i[PosW-1:0]) begin
        lookup_o = list_q[{lookup_tag_i[EntryIndexW-1-:Nid2W], PosW'(k)}];
      end
    end
  end

  // list invariants
  logic [NumNid2-1:0] ids_complete;
  logic [NumNid2-1:0] sorted;

  always_comb begin
    for (int unsigned n = 0; n < NumNid2; n++) begin
      logic [ListLen-1:0] seen;
      seen = '0;
      sorted[n] = 1'b1;
      for (int unsigned k = 0; k < ListLen; k++) begin
        seen[list_q[n*ListLen+k].id] = 1'b1;
        if (k + 1 < ListLen) begin
          if ((list_q[n*ListLen+k].state == EntryEmpty) &&
              (list_q[n*ListLen+k+1].state != EntryEmpty)) begin
            sorted[n] = 1'b0;
          end
          if ((list_q[n*ListLen+k+1].state != EntryEmpty) &&
              (list_q[n*ListLen+k].metric < list_q[n*ListLen+k+1].metric)) begin
            sorted[n] = 1'b0;
          end
        end
      end
      ids_complete[n] = seen == '1;
    end
  end

  // metric codes are normalized, and the held peak is part of its entry's metric
  logic [TotalEntries-1:0] normal;

  always_comb begin
    for (int unsigned i = 0; i < TotalEntries; i++) begin
      normal[i] = (list_q[i].state == EntryEmpty) || (((list_q[i].metric.exponent == '0) ||
          list_q[i].metric.mantissa[MantissaW-1]) && (list_q[i].peak <= list_q[i].metric));
    end
  end

  // replacement of an entry that must be kept
  logic base_kept;
  logic replace_kept;

  assign base_kept    = !replaceable(base_q.state);
  assign replace_kept = (state_q == EngMerge) && !merge_q && chosen_valid && base_kept;

  // entries by tag
  function automatic ff_cand_entry_t [TotalEntries-1:0] tag_order(
      ff_cand_entry_t [TotalEntries-1:0] list);
    ff_cand_entry_t [TotalEntries-1:0] ordered;
    ordered = '0;
    for (int unsigned n = 0; n < NumNid2; n++) begin
      for (int unsigned k = 0; k < ListLen; k++) begin
        ordered[{Nid2W'(n), list[n*ListLen+k].id}] = list[n*ListLen+k];
      end
    end
    return ordered;
  endfunction

  // An armed entry leaves only by its request. A retry entry leaves by its
  // request or by a replacement, which starts it afresh at a new phase. A busy
  // entry, and a retry entry that stays, keep the fields that a request reads.
  function automatic logic history_kept(ff_cand_entry_t [TotalEntries-1:0] before_write,
                                        ff_cand_entry_t [TotalEntries-1:0] after_write);
    logic kept;
    kept = 1'b1;
    for (int unsigned t = 0; t < TotalEntries; t++) begin
      ff_cand_state_e previous;
      ff_cand_state_e current;
      logic request_changed;
      logic phase_changed;
      logic kept_state;
      logic replaced;
      previous = before_write[t].state;
      current = after_write[t].state;
      request_changed = {after_write[t].timing, after_write[t].hyp, after_write[t].exclude,
          after_write[t].exclude_nid1} != {before_write[t].timing, before_write[t].hyp,
          before_write[t].exclude, before_write[t].exclude_nid1};
      phase_changed = after_write[t].phase != before_write[t].phase;
      kept_state = (current == previous) || (current == EntryBusy);
      replaced = ((current == EntryWaiting) || (current == EntryArmed)) && phase_changed &&
          (after_write[t].retries == '0) && !after_write[t].exclude;
      if ((previous == EntryArmed) && !kept_state) begin
        kept = 1'b0;
      end
      if ((previous == EntryRetry) && !kept_state && !replaced) begin
        kept = 1'b0;
      end
      if (((previous == EntryArmed) || (previous == EntryBusy)) && phase_changed) begin
        kept = 1'b0;
      end
      if ((previous == EntryRetry) && phase_changed && !replaced) begin
        kept = 1'b0;
      end
      if (((previous == EntryBusy) || (previous == EntryRetry)) && kept_state &&
          request_changed) begin
        kept = 1'b0;
      end
    end
    return kept;
  endfunction

  // The lists are compared by tag only after the cycles that can write them,
  // to keep the check out of the simulation of every other cycle.
  logic written_q;
  ff_cand_entry_t [TotalEntries-1:0] by_tag_q;
  logic history_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q    <= 1'b0;
      by_tag_q     <= '0;
      history_ok_q <= 1'b1;
    end else if (clear_i) begin
      written_q    <= 1'b0;
      by_tag_q     <= '0;
      history_ok_q <= 1'b1;
    end else begin
      written_q <= (state_q == EngWrite) || (state_q == EngApply) || (state_q == EngScan);
      if (written_q) begin
        by_tag_q     <= tag_order(list_q);
        history_ok_q <= history_kept(by_tag_q, tag_order(list_q));
      end
    end
  end

  logic unused;

  assign unused = ^{op_q.scan, outcome_q.second_nid1, scan_entry.phase, scan_entry.peak,
      scan_entry.hyp, scan_entry.retries, scan_entry.exclude, scan_entry.exclude_nid1};

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ids_complete)
  else $error("the tags of a list are not a permutation");

  assert property (@(posedge clk_i) disable iff (!rst_ni) &sorted)
  else $error("a list is out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) &normal)
  else $error("metric code not normalized or held peak above the entry metric");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !replace_kept)
  else $error("entry replaced that is not replaceable");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_valid_o || !done_i)
  else $error("request queued while done");

  assert property (@(posedge clk_i) disable iff (!rst_ni) history_ok_q)
  else $error("armed, busy or retry entry left its state or changed its request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(state_q == EngFind) || ($countones(
      found_hits
  ) == 1))
  else $error("outcome tag not found exactly once");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q == EngApply) || (outcome_entry.state == EntryBusy))
  else $error("outcome for an entry that is not busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q == EngFind) || (outcome_tag[EntryIndexW-1-:Nid2W] < Nid2W'(NumNid2)))
  else $error("outcome tag beyond the three lists");

endmodule
