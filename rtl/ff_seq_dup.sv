module ff_seq_dup (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        start_i,
    input  logic                        search_i,
    input  logic                  [7:0] dominance_i,
    input  ff_pkg::ff_sidx_t            grid_i,
    input  ff_pkg::ff_sidx_t            period_i,
    input  logic                        snoop_valid_i,
    input  ff_pkg::ff_sss_res_t         snoop_i,
    input  ff_pkg::ff_slot_mask_t       ended_i,
    input  ff_pkg::ff_slot_mask_t       reported_i,
    input  ff_pkg::ff_slot_mask_t       owned_i,
    output ff_pkg::ff_slot_mask_t       dup_kill_o,
    output ff_pkg::ff_slot_mask_t       dup_wait_o,
    output logic                        info_valid_o,
    output ff_pkg::ff_slot_t            info_slot_o,
    output logic                  [8:0] info_nid1_o,
    output logic                        info_second_valid_o,
    output logic                  [8:0] info_second_nid1_o,
    output logic                        info_second_dominant_o
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  localparam int unsigned NumStages = 6;
  localparam int unsigned LowW = 32;
  localparam int unsigned MetricW = 16;
  localparam int unsigned ShareW = 17;
  localparam int unsigned ProductW = MetricW + ShareW;
  localparam int unsigned PtrW = $clog2(DupEntries + 1);

  typedef logic [GridPhaseW-1:0] grid_phase_t;

  // snoop pipeline, one candidate at a time
  logic [NumStages-1:0] valid_q;
  ff_slot_t slot_q[NumStages];
  logic [NidW-1:0] nid_q;
  ff_sidx_t timing_q;
  logic [MetricW-1:0] metric_q;
  logic [MetricW-1:0] second_metric_q;
  logic second_valid_q;
  logic [8:0] second_nid1_q;
  logic [ShareW-1:0] share_q;
  logic [8:0] nid1_q;
  logic [ProductW-1:0] floor_q;
  ff_sidx_t offset_q;
  ff_sidx_t offset_plus;
  ff_sidx_t offset_minus;
  grid_phase_t phase_q;
  logic dominant_q;
  logic [GridPhaseW:0] low_a_q;
  grid_phase_t low_b_q;
  grid_phase_t high_a_q;
  logic [GridPhaseW:0] high_b_q;
  grid_phase_t low_q;
  grid_phase_t high_q;
  logic wrapped_q;
  logic [DupEntries-1:0] table_match_q;
  ff_slot_mask_t claim_match_q;
  ff_slot_mask_t live_stage;

  // reported cells and the claims of candidates past the SSS detector
  logic [DupEntries-1:0] table_valid_q;
  logic [NidW-1:0] table_nid_q[DupEntries];
  grid_phase_t table_phase_q[DupEntries];
  logic [PtrW-1:0] table_ptr_q;
  ff_slot_mask_t claim_valid_q;
  logic [NidW-1:0] claim_nid_q[NumSlots];
  grid_phase_t claim_phase_q[NumSlots];
  ff_slot_mask_t confirm;
  ff_slot_t confirm_slot;
  logic table_full;
  ff_slot_mask_t ended_q;
  ff_slot_mask_t confirm_q;
  ff_slot_mask_t claim_reported;
  ff_slot_mask_t matched;
  logic duplicate;
  logic dup_kill_valid_q;
  ff_slot_t dup_kill_slot_q;

  // earlier claims each deferred candidate matched, per slot
  ff_slot_mask_t pending_q[NumSlots];
  ff_slot_mask_t pending_next[NumSlots];
  ff_slot_mask_t wait_q;
  ff_slot_mask_t deferred_kill;

  // a candidate that ends while in the pipeline leaves it
  always_comb begin
    for (int unsigned i = 0; i < NumStages; i++) begin
      live_stage[i] = valid_q[i] && !ended_i[slot_q[i]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned i = 0; i < NumStages; i++) begin
        slot_q[i] <= '0;
      end
    end else begin
      valid_q[0] <= snoop_valid_i && search_i;
      slot_q[0]  <= snoop_i.demod.sync.cand.slot;
      for (int unsigned i = 1; i < NumStages; i++) begin
        valid_q[i] <= live_stage[i-1];
        slot_q[i]  <= slot_q[i-1];
      end
    end
  end

  // stage 0, the snooped result
  always_ff @(posedge clk_i) begin
    if (snoop_valid_i) begin
      nid_q           <= snoop_i.nid;
      timing_q        <= snoop_i.demod.sync.fine_timing;
      metric_q        <= snoop_i.sss_metric;
      second_metric_q <= snoop_i.second_metric;
      second_valid_q  <= snoop_i.second_valid;
      second_nid1_q   <= snoop_i.second_nid1;
    end
    share_q <= dominance_share(dominance_i);
  end

  // stage 1, the offset from the grid, N_ID1 and the share of the best metric
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      offset_q <= timing_q - grid_i;
      nid1_q   <= nid_div3(nid_q);
      floor_q  <= ProductW'(metric_q) * ProductW'(share_q);
    end
  end

  // stage 2, the phase within the period, which the offset misses by at most one period
  assign offset_plus  = offset_q + period_i;
  assign offset_minus = offset_q - period_i;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      if (offset_q[LowW-1]) begin
        phase_q <= GridPhaseW'(offset_plus);
      end else if (!offset_minus[LowW-1]) begin
        phase_q <= GridPhaseW'(offset_minus);
      end else begin
        phase_q <= GridPhaseW'(offset_q);
      end
      dominant_q <= second_valid_q && (ProductW'({second_metric_q, 16'd0}) >= floor_q);
    end
  end

  // stage 3, the match range of one symbol either side
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      low_a_q  <= {1'b0, phase_q} - (GridPhaseW + 1)'(DupSpan);
      low_b_q  <= phase_q + GridPhaseW'(period_i) - GridPhaseW'(DupSpan);
      high_a_q <= phase_q + GridPhaseW'(DupSpan);
      high_b_q <= {1'b0, phase_q} + (GridPhaseW + 1)'(DupSpan) - (GridPhaseW + 1)'(period_i);
    end
  end

  // stage 4, the range folded into the period
  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      low_q     <= low_a_q[GridPhaseW] ? low_b_q : low_a_q[GridPhaseW-1:0];
      high_q    <= high_b_q[GridPhaseW] ? high_a_q : high_b_q[GridPhaseW-1:0];
      wrapped_q <= low_a_q[GridPhaseW] || !high_b_q[GridPhaseW];
    end
  end

  // stage 5, every reported cell and every claim compared at once
  function automatic logic in_range(grid_phase_t phase, grid_phase_t low, grid_phase_t high,
                                    logic wrapped);
    return wrapped ? ((phase >= low) || (phase <= high)) : ((phase >= low) && (phase <= high));
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < DupEntries; e++) begin
      table_match_q[e] <= table_valid_q[e] && (table_nid_q[e] == nid_q) &&
          in_range(table_phase_q[e], low_q, high_q, wrapped_q);
    end
    for (int unsigned s = 0; s < NumSlots; s++) begin
      claim_match_q[s] <= claim_valid_q[s] && (claim_nid_q[s] == nid_q) &&
          in_range(claim_phase_q[s], low_q, high_q, wrapped_q);
    end
  end

  // stage 6, a match with a reported cell kills, any other candidate claims its cell
  // and waits on the earlier claims it matched. A claim reported during the
  // compare reaches the table too late for it, so its report is kept a cycle.
  assign claim_reported = claim_match_q & (confirm_q | confirm);
  assign duplicate = (table_match_q != '0) || (claim_reported != '0);
  assign matched = claim_match_q & ~ended_q & ~ended_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dup_kill_valid_q <= 1'b0;
      dup_kill_slot_q  <= '0;
    end else begin
      dup_kill_valid_q <= live_stage[NumStages-1] && duplicate;
      dup_kill_slot_q  <= slot_q[NumStages-1];
    end
  end

  // claims and the table of reported cells
  assign table_full = table_ptr_q == PtrW'(DupEntries);

  always_comb begin
    confirm = '0;
    confirm_slot = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      confirm[s] = reported_i[s] && claim_valid_q[s];
      if (confirm[s]) begin
        confirm_slot = SlotW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q   <= '0;
      confirm_q <= '0;
    end else begin
      ended_q   <= ended_i;
      confirm_q <= confirm;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_valid_q <= '0;
      table_valid_q <= '0;
      table_ptr_q   <= '0;
    end else if (start_i) begin
      claim_valid_q <= '0;
      table_valid_q <= '0;
      table_ptr_q   <= '0;
    end else begin
      claim_valid_q <= claim_valid_q & ~ended_i;
      if (live_stage[NumStages-1] && !duplicate) begin
        claim_valid_q[slot_q[NumStages-1]] <= 1'b1;
      end
      if ((confirm != '0) && !table_full) begin
        table_valid_q[table_ptr_q] <= 1'b1;
        table_ptr_q <= table_ptr_q + PtrW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (live_stage[NumStages-1] && !duplicate) begin
      claim_nid_q[slot_q[NumStages-1]]   <= nid_q;
      claim_phase_q[slot_q[NumStages-1]] <= phase_q;
    end
    if ((confirm != '0) && !table_full) begin
      table_nid_q[table_ptr_q]   <= claim_nid_q[confirm_slot];
      table_phase_q[table_ptr_q] <= claim_phase_q[confirm_slot];
    end
  end

  // pending masks, cleared by the ends of the slots they name
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      pending_next[s] = ended_i[s] ? '0 : pending_q[s] & ~ended_i;
    end
    if (live_stage[NumStages-1] && !duplicate) begin
      pending_next[slot_q[NumStages-1]] = matched;
    end
  end

  // Each wait flag is registered beside its mask, so the measurement engine reads a flop. A report
  // leaves the flag of its waiting slot set in its own cycle, and the kill follows in the next.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        pending_q[s] <= '0;
      end
      wait_q <= '0;
    end else if (start_i) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        pending_q[s] <= '0;
      end
      wait_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        pending_q[s] <= pending_next[s];
        wait_q[s]    <= pending_next[s] != '0;
      end
    end
  end

  // The kill of a deferred candidate goes out in the cycle of the report, so
  // the slots end it in the next cycle. That is the earliest cycle in which
  // its own record could become visible, and the kill wins there.
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      deferred_kill[s] = (pending_q[s] & reported_i) != '0;
    end
  end

  // outputs
  assign dup_kill_o = (dup_kill_valid_q ? NumSlots'(1) << dup_kill_slot_q : '0) | deferred_kill;
  assign dup_wait_o = wait_q;
  assign info_valid_o = live_stage[2];
  assign info_slot_o = slot_q[2];
  assign info_nid1_o = nid1_q;
  assign info_second_valid_o = second_valid_q;
  assign info_second_nid1_o = second_nid1_q;
  assign info_second_dominant_o = dominant_q;

  logic unused;
  assign unused = ^{offset_plus[LowW-1:GridPhaseW]};

  // assertions
  logic [3:0] confirm_count;

  assign confirm_count = popcount8(confirm);

  a_snoop_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(snoop_valid_i && search_i) || (valid_q == '0))
  else $error("SSS result snooped while the previous one is still compared");

  a_one_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) confirm_count <= 4'd1)
  else $error("two reported candidates confirmed in one cycle");

  a_table_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !((confirm != '0) && table_full))
  else $error("reported cell with the duplicate table full");

  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(live_stage[NumStages-1] && !duplicate) || !claim_valid_q[slot_q[NumStages-1]])
  else $error("second claim for one slot");

  for (genvar s = 0; s < NumSlots; s++) begin : g_pending_checks
    a_pending_report :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !reported_i[s] || (pending_q[s] == '0))
    else $error("slot reported while an earlier candidate it matched has not ended");

    a_wait_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[s] == (pending_q[s] != '0))
    else $error("wait flag differs from its pending mask");

    a_pending_claims :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((pending_q[s] & ~claim_valid_q) == '0) && !pending_q[s][s] &&
        ((pending_q[s] == '0) || claim_valid_q[s]))
    else $error("pending mask names a slot without a claim");
  end

  a_wait_in_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_i || (wait_q == '0))
  else $error("duplicate wait outside a search job");

  a_claim_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (claim_valid_q & ~owned_i) == '0)
  else $error("claim held by a slot that is not owned");

  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_q[2] || (ff_sidx_t'(phase_q) < period_i))
  else $error("phase outside the burst period");

endmodule
