module ff_seq_dispatch (
    input  logic                                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                         start_i,
    input  logic                                         point_i,
    input  ff_seq_pkg::ff_point_t                        point_index_i,
    input  logic                  [                 2:0] dec_stages_i,
    input  logic                  [                 5:0] half_range_i,
    input  logic                                         accepting_i,
    input  ff_pkg::ff_time_t                             timebase_i,
    input  logic                                         ingress_run_i,
    input  ff_pkg::ff_sidx_t                             ring_write_index_i,
    input  logic                                         window_check_i,
    input  logic                  [                24:0] window_first_i,
    input  logic                  [                24:0] window_end_i,
    input  ff_pkg::ff_sidx_t                             grid_i,
    input  ff_pkg::ff_sidx_t                             period_i,
    input  logic                                         take_allow_i,
    input  logic                                         dispatch_valid_i,
    output logic                                         dispatch_ready_o,
    input  ff_pkg::ff_dispatch_t                         dispatch_i,
    input  ff_pkg::ff_slot_mask_t                        free_i,
    output logic                                         create_valid_o,
    input  logic                                         create_ready_i,
    output ff_pkg::ff_cand_t                             create_cand_o,
    input  ff_pkg::ff_slot_mask_t                        created_i,
    input  ff_pkg::ff_slot_mask_t                        stale_i,
    input  ff_pkg::ff_slot_mask_t                        ended_i,
    input  ff_pkg::ff_end_e       [ff_pkg::NumSlots-1:0] end_code_i,
    input  logic                                         info_valid_i,
    input  ff_pkg::ff_slot_t                             info_slot_i,
    input  logic                  [                 8:0] info_nid1_i,
    input  logic                                         info_second_valid_i,
    input  logic                  [                 8:0] info_second_nid1_i,
    input  logic                                         info_second_dominant_i,
    output logic                                         outcome_valid_o,
    output ff_pkg::ff_outcome_t                          outcome_o,
    output ff_seq_pkg::ff_point_t [ff_pkg::NumSlots-1:0] slot_points_o,
    output logic                                         hold_ingress_o,
    output logic                                         idle_o
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = 8;
  // input samples added to the warm-up for the compare latency and the
  // cycle in which the ingress takes its first beat
  localparam int unsigned RunMargin = 32;
  // once the ingress has run this long, every window still in the ring is warm
  localparam int unsigned WarmSpan = 8192;

  typedef enum logic [2:0] {
    StepIdle,
    StepSpan,
    StepPhase,
    StepDecide,
    StepCreate
  } step_e;

  // job constants
  logic [DecW-1:0] dec_q;
  logic [LowW-1:0] lead_span_q;
  logic [LowW-1:0] tail_span_q;
  logic [LowW-1:0] warm_add_q;

  // first warm block of the current ingress run
  logic [LowW:0] warm_low_q;
  logic [HighW-1:0] warm_high_q;
  logic [LowW+HighW-1:0] warm_sum;
  ff_sidx_t warm_now_q;
  ff_sidx_t now_ssb_q;
  logic run_prev_q;
  logic run_ready_q;
  ff_sidx_t warm_run_q;
  ff_sidx_t run_age;
  logic warm_q;

  // what the last finished run of this point wrote whole
  logic prev_valid_q;
  logic prev_follow_q;
  ff_sidx_t prev_low_q;
  ff_sidx_t prev_high_q;
  ff_sidx_t prev_age;
  ff_sidx_t run_span;

  // the dispatch under evaluation
  step_e step_q;
  ff_dispatch_t disp_q;
  ff_sidx_t first_q;
  ff_sidx_t last_q;
  ff_sidx_t offset_q;
  ff_sidx_t offset_plus;
  ff_sidx_t offset_minus;
  ff_sidx_t offset_beyond;
  logic bound_bad_q;
  logic [GridPhaseW-1:0] phase_q;
  ff_sidx_t cover_q;
  ff_sidx_t prev_first_q;
  ff_sidx_t prev_last_q;
  logic cover_run;
  logic cover_prev;
  logic in_window;
  logic covered;
  logic disp_take;
  logic refuse;
  ff_end_e refuse_code;
  logic refuse_valid_q;
  ff_entry_tag_t refuse_tag_q;
  ff_end_e refuse_code_q;

  // slot choice
  ff_slot_mask_t usable;
  ff_slot_t pick_slot;
  logic create_take;

  // slots owned by search candidates until their outcome leaves
  ff_slot_mask_t owned_q;
  ff_slot_mask_t pending_q;
  ff_slot_mask_t pend_created_q;
  ff_end_e [NumSlots-1:0] pend_code_q;
  ff_entry_tag_t tag_q[NumSlots];
  ff_points_t point_q;
  logic [8:0] nid1_q[NumSlots];
  ff_slot_mask_t second_valid_q;
  logic [8:0] second_nid1_q[NumSlots];
  ff_slot_mask_t second_dominant_q;
  ff_slot_mask_t emit_pick;
  ff_slot_t emit_slot;
  logic emit_refusal;
  logic outcome_valid_q;
  ff_outcome_t outcome_q;

  // job constants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q       <= '0;
      lead_span_q <= '0;
      tail_span_q <= '0;
      warm_add_q  <= '0;
    end else if (start_i) begin
      dec_q <= dec_stages_i;
      lead_span_q <= LowW'(WindowLead) + LowW'(half_range_i);
      tail_span_q <= LowW'(WindowTail) + LowW'(half_range_i);
      warm_add_q <= LowW'(ff_ingress_pkg::warmup_samples(
          dec_stages_i
      )) + (LowW'(1) << dec_stages_i) - LowW'(1) + LowW'(RunMargin);
    end
  end

  // The ingress presents block b whole if it runs from input sample
  // 256 b 2^D - W(D). warm_now_q is the first SSB-rate index from which
  // a run starting now covers whole blocks, rounded up to the sample.
  always_ff @(posedge clk_i) begin
    warm_low_q  <= {1'b0, timebase_i[LowW-1:0]} + {1'b0, warm_add_q};
    warm_high_q <= timebase_i[LowW+HighW-1:LowW];
    warm_now_q  <= LowW'(warm_sum >> dec_q);
    now_ssb_q   <= LowW'(timebase_i >> dec_q);
  end

  assign warm_sum = {warm_high_q + HighW'(warm_low_q[LowW]), warm_low_q[LowW-1:0]};
  assign run_age  = now_ssb_q - warm_run_q;
  assign prev_age = now_ssb_q - prev_high_q;
  assign run_span = now_ssb_q - warm_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_prev_q  <= 1'b0;
      run_ready_q <= 1'b0;
      warm_run_q  <= '0;
      warm_q      <= 1'b0;
    end else begin
      run_prev_q  <= ingress_run_i;
      run_ready_q <= ingress_run_i && run_prev_q;
      if (ingress_run_i && !run_prev_q) begin
        warm_run_q <= warm_now_q;
      end
      if (!ingress_run_i) begin
        warm_q <= 1'b0;
      end else if (run_ready_q && !run_age[LowW-1] && (run_age >= LowW'(WarmSpan))) begin
        warm_q <= 1'b1;
      end
    end
  end

  // A run that stops keeps its range for windows already written. A short
  // run that never became warm leaves the older range in place, and a new
  // raster point or a range older than the ring discards it.
  //
  // The range ends at the ring's write index, not at the timebase of the
  // stop. A word left incomplete by the stop is never written, and a window
  // admitted over it would never complete. The index follows the flush of
  // the ingress pipeline until the next run starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q  <= 1'b0;
      prev_follow_q <= 1'b0;
      prev_low_q    <= '0;
      prev_high_q   <= '0;
    end else begin
      if (start_i || point_i) begin
        prev_valid_q  <= 1'b0;
        prev_follow_q <= 1'b0;
      end else if (!ingress_run_i && run_prev_q && run_ready_q && !run_span[LowW-1] &&
                   (run_span != '0)) begin
        prev_valid_q  <= 1'b1;
        prev_follow_q <= 1'b1;
        prev_low_q    <= warm_q ? now_ssb_q - LowW'(WarmSpan) : warm_run_q;
        prev_high_q   <= ring_write_index_i;
      end else begin
        if (prev_valid_q && !prev_age[LowW-1] && (prev_age >= LowW'(WarmSpan))) begin
          prev_valid_q <= 1'b0;
        end
        if (ingress_run_i) begin
          prev_follow_q <= 1'b0;
        end else if (prev_follow_q) begin
          prev_high_q <= ring_write_index_i;
        end
      end
    end
  end

  // evaluation of one dispatch
  assign dispatch_ready_o = (step_q == StepIdle) && take_allow_i && (usable != '0);
  assign disp_take = dispatch_valid_i && dispatch_ready_o;

  assign offset_plus = offset_q + period_i;
  assign offset_minus = offset_q - period_i;
  assign offset_beyond = offset_minus - period_i;
  assign in_window = !window_check_i ||
      ((GridPhaseW'(window_first_i) <= phase_q) && (phase_q < GridPhaseW'(window_end_i)));
  assign cover_run = warm_q || !cover_q[LowW-1];
  assign cover_prev = prev_valid_q && !prev_first_q[LowW-1] && !prev_last_q[LowW-1] &&
      (prev_last_q != '0);
  assign covered = cover_run || cover_prev;

  always_comb begin
    refuse = 1'b0;
    refuse_code = EndDropped;
    if (!refuse_valid_q) begin
      case (step_q)
        StepPhase: begin
          refuse = !accepting_i;
          refuse_code = EndAborted;
        end
        StepDecide: begin
          refuse = !accepting_i || bound_bad_q || !in_window || !covered;
          if (!accepting_i) begin
            refuse_code = EndAborted;
          end
        end
        StepCreate: begin
          refuse = !accepting_i;
          refuse_code = EndAborted;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepIdle;
    end else begin
      case (step_q)
        StepIdle: begin
          if (disp_take) begin
            step_q <= StepSpan;
          end
        end
        StepSpan: step_q <= StepPhase;
        StepPhase: begin
          if (refuse) begin
            step_q <= StepIdle;
          end else if (run_ready_q) begin
            step_q <= StepDecide;
          end
        end
        StepDecide: begin
          if (refuse) begin
            step_q <= StepIdle;
          end else if (!refuse_valid_q) begin
            step_q <= StepCreate;
          end
        end
        StepCreate: begin
          if (refuse || create_take) begin
            step_q <= StepIdle;
          end
        end
        default:  step_q <= StepIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_take) begin
      disp_q <= dispatch_i;
    end
    if (step_q == StepSpan) begin
      first_q  <= disp_q.coarse_timing - lead_span_q;
      last_q   <= disp_q.coarse_timing + tail_span_q;
      offset_q <= disp_q.coarse_timing - grid_i;
    end
    // one fold is exact for offsets from -P_s to 2 P_s - 1, and anything
    // further out is refused
    if (step_q == StepPhase) begin
      bound_bad_q <= offset_plus[LowW-1] || !offset_beyond[LowW-1];
      if (offset_q[LowW-1]) begin
        phase_q <= GridPhaseW'(offset_plus);
      end else if (!offset_minus[LowW-1]) begin
        phase_q <= GridPhaseW'(offset_minus);
      end else begin
        phase_q <= GridPhaseW'(offset_q);
      end
      cover_q      <= {first_q[LowW-1:BlockLenW], BlockLenW'(0)} - warm_run_q;
      prev_first_q <= {first_q[LowW-1:BlockLenW], BlockLenW'(0)} - prev_low_q;
      prev_last_q  <= prev_high_q - last_q;
    end
  end

  // the lowest slot that is free and owes no outcome
  assign usable = free_i & ~owned_q;

  always_comb begin
    pick_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (usable[s]) begin
        pick_slot = SlotW'(s);
      end
    end
  end

  always_comb begin
    create_cand_o = '0;
    create_cand_o.slot = pick_slot;
    create_cand_o.nid2 = disp_q.nid2;
    create_cand_o.exclude_valid = disp_q.exclude_valid;
    create_cand_o.exclude_nid1 = disp_q.exclude_nid1;
    create_cand_o.window_first = first_q;
    create_cand_o.window_last = last_q;
    create_cand_o.coarse_timing = disp_q.coarse_timing;
    create_cand_o.coarse_cfo = disp_q.coarse_cfo;
  end

  assign create_valid_o = (step_q == StepCreate) && accepting_i && (usable != '0);
  assign create_take = create_valid_o && create_ready_i;

  // refusals wait for the outcome port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refuse_valid_q <= 1'b0;
      refuse_tag_q   <= '0;
      refuse_code_q  <= EndDropped;
    end else if (refuse) begin
      refuse_valid_q <= 1'b1;
      refuse_tag_q   <= disp_q.tag;
      refuse_code_q  <= refuse_code;
    end else if (emit_refusal) begin
      refuse_valid_q <= 1'b0;
    end
  end

  // slot outcomes
  always_comb begin
    emit_pick = '0;
    emit_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        emit_pick = NumSlots'(1) << s;
        emit_slot = SlotW'(s);
      end
    end
    emit_refusal = refuse_valid_q;
    if (emit_refusal) begin
      emit_pick = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q        <= '0;
      pending_q      <= '0;
      pend_created_q <= '0;
      pend_code_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (create_take && (pick_slot == SlotW'(s))) begin
          owned_q[s] <= 1'b1;
        end else if (emit_pick[s]) begin
          owned_q[s] <= 1'b0;
        end
        if (owned_q[s] && stale_i[s]) begin
          pending_q[s]      <= 1'b1;
          pend_created_q[s] <= 1'b0;
          pend_code_q[s]    <= EndDropped;
        end else if (owned_q[s] && ended_i[s]) begin
          pending_q[s]      <= 1'b1;
          pend_created_q[s] <= 1'b1;
          pend_code_q[s]    <= end_code_i[s];
        end else if (emit_pick[s]) begin
          pending_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (create_take && (pick_slot == SlotW'(s))) begin
        tag_q[s]             <= disp_q.tag;
        point_q[s]           <= point_index_i;
        nid1_q[s]            <= '0;
        second_valid_q[s]    <= 1'b0;
        second_nid1_q[s]     <= '0;
        second_dominant_q[s] <= 1'b0;
      end else if (info_valid_i && (info_slot_i == SlotW'(s)) && owned_q[s]) begin
        nid1_q[s]            <= info_nid1_i;
        second_valid_q[s]    <= info_second_valid_i;
        second_nid1_q[s]     <= info_second_nid1_i;
        second_dominant_q[s] <= info_second_dominant_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_valid_q <= 1'b0;
      outcome_q       <= '0;
    end else begin
      outcome_valid_q <= emit_refusal || (emit_pick != '0);
      if (emit_refusal) begin
        outcome_q         <= '0;
        outcome_q.tag     <= refuse_tag_q;
        outcome_q.created <= 1'b0;
        outcome_q.code    <= refuse_code_q;
      end else if (emit_pick != '0) begin
        outcome_q.tag             <= tag_q[emit_slot];
        outcome_q.created         <= pend_created_q[emit_slot];
        outcome_q.code            <= ff_end_e'(pend_code_q[emit_slot]);
        outcome_q.nid1            <= nid1_q[emit_slot];
        outcome_q.second_valid    <= second_valid_q[emit_slot];
        outcome_q.second_nid1     <= second_nid1_q[emit_slot];
        outcome_q.second_dominant <= second_dominant_q[emit_slot];
      end
    end
  end

  // outputs
  assign outcome_valid_o = outcome_valid_q;
  assign outcome_o = outcome_q;
  assign slot_points_o = point_q;
  assign hold_ingress_o = (step_q != StepIdle) && accepting_i;
  assign idle_o = (step_q == StepIdle) && !refuse_valid_q && (owned_q == '0) && !outcome_valid_q;

  logic unused;
  assign unused = ^{created_i, disp_q.metric, disp_q.retry, offset_plus[LowW-1:GridPhaseW]};

  // assertions
  a_create_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !create_take || !owned_q[pick_slot])
  else $error("slot created while it still owes an outcome");

  a_answer_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (((stale_i | ended_i) & owned_q & pending_q) == '0))
  else $error("second outcome for one candidate");

  a_refusal_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(refuse && refuse_valid_q))
  else $error("refusal overwrote a refusal not yet sent");

  a_warm_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !create_take || warm_q || ingress_run_i)
  else $error("candidate created while the ingress was stopped");

  // Icarus 13 cannot parse an implication and checks no concurrent assertion
`ifndef __ICARUS__
  // a new point or search wipes the manager, which withdraws its offer in the next cycle
  a_dispatch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_valid_i && !dispatch_ready_o && !point_i |=> dispatch_valid_i)
  else $error("dispatch withdrawn before it was taken");
`endif

endmodule
