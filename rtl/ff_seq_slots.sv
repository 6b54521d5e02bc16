module ff_seq_slots (
    input  logic                                              clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                              start_i,
    input  logic                                              terminate_i,
    input  logic                                              decide_i,
    input  logic                                              create_valid_i,
    output logic                                              create_ready_o,
    input  ff_pkg::ff_cand_t                                  create_cand_i,
    output ff_pkg::ff_slot_mask_t                             created_o,
    output ff_pkg::ff_slot_mask_t                             stale_o,
    output logic                                              win_open_valid_o,
    output ff_pkg::ff_win_open_t                              win_open_o,
    input  logic                                              win_open_ok_i,
    input  logic                                              win_open_stale_i,
    output logic                                              win_close_valid_o,
    output ff_pkg::ff_slot_t                                  win_close_slot_o,
    input  ff_pkg::ff_slot_mask_t                             win_complete_i,
    input  ff_pkg::ff_slot_mask_t                             win_drop_i,
    input  ff_pkg::ff_slot_mask_t                             dup_kill_i,
    input  ff_pkg::ff_sidx_t                                  ring_write_index_i,
    output logic                                              cand_valid_o,
    input  logic                                              cand_ready_i,
    output ff_pkg::ff_cand_t                                  cand_o,
    input  ff_pkg::ff_end_t                                   end_fine_i,
    input  ff_pkg::ff_end_t                                   end_sss_i,
    input  ff_pkg::ff_end_t                                   end_dmrs_i,
    input  ff_pkg::ff_end_t                                   end_dma_i,
    output ff_pkg::ff_slot_mask_t                             kill_o,
    output ff_pkg::ff_slot_mask_t                             ended_o,
    output ff_pkg::ff_slot_mask_t                             reported_o,
    output ff_pkg::ff_end_e            [ff_pkg::NumSlots-1:0] end_code_o,
    output ff_pkg::ff_slot_mask_t                             free_o,
    output ff_pkg::ff_slot_mask_t                             capturing_o,
    output logic                                              idle_o,
    output ff_seq_pkg::ff_seq_counts_t                        counts_o,
    output logic                                              ev_overrun_o,
    output logic                       [                 3:0] overrun_count_o
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  localparam int unsigned NumSources = 4;

  ff_end_t [NumSources-1:0] sources;
  ff_slot_mask_t unit_end;
  ff_slot_mask_t fine_end;
  ff_end_e [NumSlots-1:0] unit_code;
  logic [NumSlots-1:0][2:0] end_hits;
  ff_slot_mask_t end_now;
  ff_end_e [NumSlots-1:0] end_code;
  ff_slot_mask_t created_now;
  ff_slot_mask_t stale_now;
  ff_slot_mask_t live_q;
  ff_slot_mask_t live_next;
  ff_slot_mask_t complete_q;
  ff_slot_mask_t issued_q;
  ff_slot_mask_t opening;
  ff_slot_mask_t free_slots;
  ff_slot_mask_t kill_q;
  ff_slot_mask_t kill_drop_q;
  ff_slot_mask_t kill_dup_q;
  ff_slot_mask_t kill_next;
  ff_slot_mask_t close_pending_q;
  ff_slot_mask_t close_request;
  ff_slot_mask_t close_pick;
  logic close_valid_q;
  ff_slot_t close_slot_q;
  logic create_take;
  logic open_valid_q;
  ff_win_open_t open_q;
  logic answer_valid_q;
  ff_slot_t answer_slot_q;
  ff_cand_t [NumSlots-1:0] store_q;
  ff_slot_mask_t complete_now;
  ff_slot_mask_t queued;
  ff_slot_mask_t eligible;
  ff_slot_mask_t pick;
  ff_slot_t pick_slot;
  ff_slot_mask_t older_q[NumSlots];
  logic out_valid_q;
  ff_cand_t out_q;
  logic out_free;
  logic out_ended;
  logic load;
  ff_slot_mask_t reported_now;
  ff_slot_mask_t failed_now;
  ff_slot_mask_t duplicate_now;
  ff_slot_mask_t dropped_now;
  ff_slot_mask_t aborted_now;
  ff_seq_counts_t counts_q;
  logic count_event;
  logic [3:0] created_inc;
  logic [3:0] reported_inc;
  logic [3:0] failed_inc;
  logic [3:0] duplicate_inc;
  logic [3:0] dropped_inc;
  logic [3:0] aborted_inc;
  logic ev_overrun_q;
  logic [3:0] overrun_count_q;

  // unit ends, fine sync wins a clash so that the window is closed
  assign sources = {end_fine_i, end_sss_i, end_dmrs_i, end_dma_i};

  always_comb begin
    unit_end = '0;
    fine_end = '0;
    end_hits = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      unit_code[s] = EndReported;
      for (int unsigned i = 0; i < NumSources; i++) begin
        if (sources[i].valid && (sources[i].slot == SlotW'(s))) begin
          unit_end[s]  = 1'b1;
          unit_code[s] = sources[i].code;
          end_hits[s]  = end_hits[s] + 3'd1;
        end
      end
      fine_end[s] = end_fine_i.valid && (end_fine_i.slot == SlotW'(s));
    end
  end

  // a kill of this cycle overrides any unit end for the same slot
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (kill_q[s] && kill_drop_q[s]) begin
        end_code[s] = EndDropped;
      end else if (kill_q[s] && kill_dup_q[s]) begin
        end_code[s] = EndDuplicate;
      end else if (kill_q[s]) begin
        end_code[s] = EndAborted;
      end else begin
        end_code[s] = unit_code[s];
      end
    end
  end

  assign end_now = kill_q | (unit_end & live_q);

  // window opens
  assign opening = (open_valid_q ? NumSlots'(1) << open_q.slot : '0) |
      (answer_valid_q ? NumSlots'(1) << answer_slot_q : '0);
  assign free_slots = ~live_q & ~opening & ~close_pending_q;
  assign create_ready_o = free_slots[create_cand_i.slot] && !terminate_i;
  assign create_take = create_valid_i && create_ready_o;
  assign created_now = (answer_valid_q && win_open_ok_i) ? NumSlots'(1) << answer_slot_q : '0;
  assign stale_now = (answer_valid_q && win_open_stale_i) ? NumSlots'(1) << answer_slot_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q   <= 1'b0;
      open_q         <= '0;
      answer_valid_q <= 1'b0;
      answer_slot_q  <= '0;
    end else begin
      open_valid_q   <= create_take;
      answer_valid_q <= open_valid_q;
      answer_slot_q  <= open_q.slot;
      if (create_take) begin
        open_q.slot  <= create_cand_i.slot;
        open_q.first <= create_cand_i.window_first;
        open_q.last  <= create_cand_i.window_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (create_take) begin
      store_q[create_cand_i.slot] <= create_cand_i;
    end
  end

  // slot life
  assign live_next = (live_q & ~end_now) | created_now;
  assign kill_next = live_next & (terminate_i ? '1 : (win_drop_i | dup_kill_i));
  assign complete_now = win_complete_i & live_next & ~(complete_q & live_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      complete_q  <= '0;
      issued_q    <= '0;
      kill_q      <= '0;
      kill_drop_q <= '0;
      kill_dup_q  <= '0;
    end else begin
      live_q      <= live_next;
      complete_q  <= (complete_q & ~end_now) | complete_now;
      issued_q    <= (issued_q & ~end_now) | (load ? pick : '0);
      kill_q      <= kill_next;
      kill_drop_q <= kill_next & win_drop_i;
      kill_dup_q  <= kill_next & dup_kill_i;
    end
  end

  // issue in window-completion order, lowest slot first within a cycle
  assign queued   = live_q & complete_q & ~issued_q;
  assign eligible = queued & ~end_now;

  always_comb begin
    pick = '0;
    pick_slot = '0;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      if (eligible[i] && ((eligible & older_q[i]) == '0)) begin
        pick[i]   = 1'b1;
        pick_slot = SlotW'(i);
      end
    end
  end

  // older_q[j][i] is set when slot i entered the queue before slot j
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned x = 0; x < NumSlots; x++) begin
        older_q[x] <= '0;
      end
    end else begin
      for (int unsigned x = 0; x < NumSlots; x++) begin
        if (complete_now[x]) begin
          for (int unsigned y = 0; y < NumSlots; y++) begin
            older_q[x][y] <= (y != x) && (queued[y] || (complete_now[y] && (y < x)));
            older_q[y][x] <= (y != x) && complete_now[y] && (x < y);
          end
        end
      end
    end
  end

  assign out_ended = end_now[out_q.slot];
  assign out_free = !out_valid_q || cand_ready_i || out_ended;
  assign load = out_free && (pick != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q      <= store_q[pick_slot];
      out_q.slot <= pick_slot;
    end
  end

  // windows closed by the sequencer, one per cycle
  assign close_request = end_now & (kill_q | fine_end);

  always_comb begin
    close_pick = '0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      if (close_pending_q[i]) begin
        close_pick = NumSlots'(1) << i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_pending_q <= '0;
      close_valid_q   <= 1'b0;
      close_slot_q    <= '0;
    end else begin
      close_pending_q <= (close_pending_q & ~close_pick) | close_request;
      close_valid_q   <= close_pick != '0;
      for (int unsigned i = 0; i < NumSlots; i++) begin
        if (close_pick[i]) begin
          close_slot_q <= SlotW'(i);
        end
      end
    end
  end

  // completion counts
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      reported_now[s] = end_now[s] && (end_code[s] == EndReported);
      failed_now[s] = end_now[s] && ((end_code[s] == EndFreqFail) ||
          (end_code[s] == EndIdentityFail) || (end_code[s] == EndDmrsFail));
      duplicate_now[s] = end_now[s] && (end_code[s] == EndDuplicate);
      dropped_now[s] = end_now[s] && (end_code[s] == EndDropped);
      aborted_now[s] = end_now[s] && (end_code[s] == EndAborted);
    end
  end

  assign count_event = (created_now | end_now) != '0;

  always_comb begin
    created_inc   = popcount8(created_now);
    reported_inc  = popcount8(reported_now);
    failed_inc    = popcount8(failed_now);
    duplicate_inc = popcount8(duplicate_now);
    dropped_inc   = popcount8(dropped_now);
    aborted_inc   = popcount8(aborted_now);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counts_q        <= '0;
      ev_overrun_q    <= 1'b0;
      overrun_count_q <= '0;
    end else begin
      if (start_i) begin
        counts_q <= '0;
      end else if (count_event) begin
        counts_q.created   <= count_add(counts_q.created, created_inc);
        counts_q.reported  <= count_add(counts_q.reported, reported_inc);
        counts_q.failed    <= count_add(counts_q.failed, failed_inc);
        counts_q.duplicate <= count_add(counts_q.duplicate, duplicate_inc);
        counts_q.dropped   <= count_add(counts_q.dropped, dropped_inc);
        counts_q.aborted   <= count_add(counts_q.aborted, aborted_inc);
      end
      ev_overrun_q    <= dropped_now != '0;
      overrun_count_q <= dropped_inc;
    end
  end

  // outputs
  assign created_o = created_now;
  assign stale_o = stale_now;
  assign win_open_valid_o = open_valid_q;
  assign win_open_o = open_q;
  assign win_close_valid_o = close_valid_q;
  assign win_close_slot_o = close_slot_q;
  // a candidate killed while it waits in the output register is never handed over
  assign cand_valid_o = out_valid_q && !kill_q[out_q.slot];
  assign cand_o = out_q;
  assign kill_o = kill_q;
  assign ended_o = end_now;
  assign reported_o = reported_now;
  assign end_code_o = end_code;
  assign free_o = free_slots;
  assign capturing_o = opening | (live_q & ~complete_q);
  assign idle_o = (live_q == '0) && (opening == '0) && (close_pending_q == '0) && !close_valid_q;
  assign counts_o = counts_q;
  assign ev_overrun_o = ev_overrun_q;
  assign overrun_count_o = overrun_count_q;

  // assertions
  logic [CountW+3:0] accounted;
  logic [3:0] live_count;
  logic saturated;

  assign live_count = popcount8(live_q);

  assign accounted = (CountW + 4)'(counts_q.reported) + (CountW + 4)'(counts_q.failed) +
      (CountW + 4)'(counts_q.duplicate) + (CountW + 4)'(counts_q.dropped) +
      (CountW + 4)'(counts_q.aborted) + (CountW + 4)'(live_count);
  assign saturated = (counts_q.created == '1) || (counts_q.reported == '1) ||
      (counts_q.failed == '1) || (counts_q.duplicate == '1) || (counts_q.dropped == '1) ||
      (counts_q.aborted == '1);

  a_end_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (unit_end & ~live_q) == '0)
  else $error("unit ended a slot that holds no candidate");

  a_end_code_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!end_fine_i.valid || (end_fine_i.code <= EndAborted)) &&
      (!end_sss_i.valid || (end_sss_i.code <= EndAborted)) &&
      (!end_dmrs_i.valid || (end_dmrs_i.code <= EndAborted)) &&
      (!end_dma_i.valid || (end_dma_i.code <= EndAborted)))
  else $error("candidate end with an undefined code");

  a_end_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (end_hits[0] <= 3'd1) && (end_hits[1] <= 3'd1) && (end_hits[2] <= 3'd1) &&
      (end_hits[3] <= 3'd1) && (end_hits[4] <= 3'd1) && (end_hits[5] <= 3'd1) &&
      (end_hits[6] <= 3'd1) && (end_hits[7] <= 3'd1))
  else $error("two units ended one slot in the same cycle");

  a_create_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (created_now & live_q) == '0)
  else $error("slot created while it holds a candidate");

  a_end_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (end_now & ~live_q) == '0)
  else $error("slot ended twice");

  a_kill_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kill_q & ~live_q) == '0)
  else $error("kill for a slot without a candidate");

  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(win_open_ok_i || win_open_stale_i) ||
      (answer_valid_q && !(win_open_ok_i && win_open_stale_i)))
  else $error("window open answer without a request");

  a_answer_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !answer_valid_q || win_open_ok_i || win_open_stale_i)
  else $error("window open request not answered");

  a_counts_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      saturated || (accounted == (CountW + 4)'(counts_q.created)))
  else $error("created candidates differ from ended and live ones");

  a_idle_at_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !decide_i || (live_q == '0))
  else $error("job decided with a live candidate");

  // written with $past because the formal flow cannot read $stable
  a_cand_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      cand_valid_o && !cand_ready_i && !out_ended
  ) || ((cand_valid_o || kill_q[cand_o.slot]) && (cand_o == $past(
      cand_o
  ))))
  else $error("candidate withdrawn or changed without a kill");

  a_issue_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cand_valid_o || (live_q[cand_o.slot] && complete_q[cand_o.slot]))
  else $error("candidate issued before its window completed");

  a_slot_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((complete_q & ~live_q) == '0) && ((issued_q & ~complete_q) == '0) &&
      ((opening & live_q) == '0) && ((close_pending_q & (live_q | opening)) == '0) &&
      !(open_valid_q && answer_valid_q && (open_q.slot == answer_slot_q)))
  else $error("slot state flags disagree");

  a_issue_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid_q || issued_q[out_q.slot])
  else $error("issued candidate not marked as issued");

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_checks
    a_complete_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(win_complete_i[s] && live_q[s]) ||
        $signed(
        ring_write_index_i - store_q[s].window_last
    ) > 0)
    else $error("window reported complete before its last sample was written");
  end

endmodule
