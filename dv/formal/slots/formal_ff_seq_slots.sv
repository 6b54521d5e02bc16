module formal_ff_seq_slots (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,
    input logic                  terminate_i,
    input logic                  decide_i,
    input logic                  create_valid_i,
    input ff_pkg::ff_cand_t      create_cand_i,
    input logic                  win_open_ok_i,
    input logic                  win_open_stale_i,
    input ff_pkg::ff_slot_mask_t win_complete_i,
    input ff_pkg::ff_slot_mask_t win_drop_i,
    input ff_pkg::ff_slot_mask_t dup_kill_i,
    input logic                  cand_ready_i,
    input ff_pkg::ff_end_t       end_fine_i,
    input ff_pkg::ff_end_t       end_sss_i,
    input ff_pkg::ff_end_t       end_dmrs_i,
    input ff_pkg::ff_end_t       end_dma_i,
    input ff_pkg::ff_slot_t      first_slot_i,
    input ff_pkg::ff_slot_t      second_slot_i
);

  import ff_pkg::*;
  import ff_seq_pkg::*;

  localparam int unsigned SumW = CountW + 3;

  logic create_ready;
  ff_slot_mask_t created;
  ff_slot_mask_t stale;
  logic win_open_valid;
  ff_win_open_t win_open;
  logic win_close_valid;
  ff_slot_t win_close_slot;
  logic cand_valid;
  ff_cand_t cand;
  ff_slot_mask_t kill;
  ff_slot_mask_t ended;
  ff_slot_mask_t reported;
  ff_end_e [NumSlots-1:0] end_code;
  ff_slot_mask_t free;
  ff_slot_mask_t capturing;
  logic idle;
  ff_seq_counts_t counts;
  logic ev_overrun;
  logic [3:0] overrun_count;

  ff_seq_slots dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .terminate_i       (terminate_i),
      .decide_i          (decide_i),
      .create_valid_i    (create_valid_i),
      .create_ready_o    (create_ready),
      .create_cand_i     (create_cand_i),
      .created_o         (created),
      .stale_o           (stale),
      .win_open_valid_o  (win_open_valid),
      .win_open_o        (win_open),
      .win_open_ok_i     (win_open_ok_i),
      .win_open_stale_i  (win_open_stale_i),
      .win_close_valid_o (win_close_valid),
      .win_close_slot_o  (win_close_slot),
      .win_complete_i    (win_complete_i),
      .win_drop_i        (win_drop_i),
      .dup_kill_i        (dup_kill_i),
      .ring_write_index_i(ff_sidx_t'(1)),
      .cand_valid_o      (cand_valid),
      .cand_ready_i      (cand_ready_i),
      .cand_o            (cand),
      .end_fine_i        (end_fine_i),
      .end_sss_i         (end_sss_i),
      .end_dmrs_i        (end_dmrs_i),
      .end_dma_i         (end_dma_i),
      .kill_o            (kill),
      .ended_o           (ended),
      .reported_o        (reported),
      .end_code_o        (end_code),
      .free_o            (free),
      .capturing_o       (capturing),
      .idle_o            (idle),
      .counts_o          (counts),
      .ev_overrun_o      (ev_overrun),
      .overrun_count_o   (overrun_count)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // reference slot state, from the outputs only
  ff_slot_mask_t live_q;
  ff_slot_mask_t live_next;
  ff_slot_mask_t done_q;
  ff_slot_mask_t sent_q;
  ff_slot_mask_t close_owed_q;
  ff_slot_mask_t fine_end;
  ff_slot_mask_t unit_end;
  ff_slot_mask_t transfer;
  ff_slot_mask_t close_sent;
  logic open_wait_q;
  ff_slot_t open_slot_q;
  logic create_take;

  assign create_take = create_valid_i && create_ready;
  assign close_sent = win_close_valid ? NumSlots'(1) << win_close_slot : '0;
  assign live_next = (live_q & ~ended) | created;

  always_comb begin
    fine_end = '0;
    unit_end = '0;
    transfer = '0;
    if (end_fine_i.valid) begin
      fine_end[end_fine_i.slot] = 1'b1;
    end
    unit_end = fine_end;
    if (end_sss_i.valid) begin
      unit_end[end_sss_i.slot] = 1'b1;
    end
    if (end_dmrs_i.valid) begin
      unit_end[end_dmrs_i.slot] = 1'b1;
    end
    if (end_dma_i.valid) begin
      unit_end[end_dma_i.slot] = 1'b1;
    end
    if (cand_valid && cand_ready_i) begin
      transfer[cand.slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= '0;
      done_q       <= '0;
      sent_q       <= '0;
      close_owed_q <= '0;
      open_wait_q  <= 1'b0;
      open_slot_q  <= '0;
    end else begin
      live_q       <= live_next;
      done_q       <= (done_q & ~ended) | (win_complete_i & live_next);
      sent_q       <= (sent_q | transfer) & ~ended;
      close_owed_q <= (close_owed_q | (ended & (kill | fine_end))) &
          ~close_sent;
      open_wait_q  <= win_open_valid;
      open_slot_q  <= win_open.slot;
    end
  end

  // environment: the ring answers every open in the next cycle, ring drops and duplicate kills
  // are free, units end only issued live candidates, one unit at most per slot and cycle, and
  // jobs start and decide with idle slots
  logic [NumSlots-1:0][2:0] end_hits;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      end_hits[s] = 3'(end_fine_i.valid && end_fine_i.slot == SlotW'(s)) +
          3'(end_sss_i.valid && end_sss_i.slot == SlotW'(s)) +
          3'(end_dmrs_i.valid && end_dmrs_i.slot == SlotW'(s)) +
          3'(end_dma_i.valid && end_dma_i.slot == SlotW'(s));
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume ((win_open_ok_i || win_open_stale_i) == open_wait_q);
      assume (!(win_open_ok_i && win_open_stale_i));
      assume ((unit_end & ~(live_q & sent_q)) == '0);
      for (int s = 0; s < NumSlots; s++) begin
        assume (end_hits[s] <= 3'd1);
      end
      assume (!end_fine_i.valid || end_fine_i.code <= EndAborted);
      assume (!end_sss_i.valid || end_sss_i.code <= EndAborted);
      assume (!end_dmrs_i.valid || end_dmrs_i.code <= EndAborted);
      assume (!end_dma_i.valid || end_dma_i.code <= EndAborted);
      assume (!start_i || idle);
      assume (!decide_i || idle);
    end
  end

  ff_slot_mask_t stored_nonzero;
  logic age_order;

  // the age matrix orders every pair of queued slots one way
  always_comb begin
    age_order = 1'b1;
    for (int x = 0; x < NumSlots; x++) begin
      for (int y = 0; y < NumSlots; y++) begin
        if (dut.queued[x] && dut.queued[y] && x != y) begin
          age_order &= dut.older_q[x][y] != dut.older_q[y][x];
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      stored_nonzero[s] = dut.store_q[s].window_last != '0;
    end
  end

  // reference counts since the job start
  logic [SumW-1:0] created_total_q;
  logic [SumW-1:0] ended_total_q;
  logic [SumW-1:0] ended_sum;
  logic saturated;

  assign ended_sum = SumW'(counts.reported) + SumW'(counts.failed) + SumW'(counts.duplicate) +
      SumW'(counts.dropped) + SumW'(counts.aborted);
  assign saturated = (counts.created == '1) || (counts.reported == '1) ||
      (counts.failed == '1) || (counts.duplicate == '1) || (counts.dropped == '1) ||
      (counts.aborted == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      created_total_q <= '0;
      ended_total_q   <= '0;
    end else if (start_i) begin
      created_total_q <= '0;
      ended_total_q   <= '0;
    end else begin
      created_total_q <= created_total_q + SumW'(popcount8(created));
      ended_total_q   <= ended_total_q + SumW'(popcount8(ended));
    end
  end

  // completion order of two chosen slots, and the candidate created on the first
  logic first_ahead_q;
  ff_cand_t first_cand_q;
  logic first_pending;
  logic second_done_now;
  logic first_done_now;

  ff_slot_t first_slot_q;
  ff_slot_t second_slot_q;

  always_ff @(posedge clk_i) begin
    first_slot_q  <= first_slot_i;
    second_slot_q <= second_slot_i;
  end

  always_comb begin
    if (started_q) begin
      assume (first_slot_i == first_slot_q && second_slot_i == second_slot_q);
    end
    assume (first_slot_i != second_slot_i);
  end

  // the store is a plain register array, so a few free fields are enough to tell candidates apart
  always_comb begin
    assume (create_cand_i.window_first == '0 && create_cand_i.window_last == '0 &&
            create_cand_i.coarse_timing == '0 && create_cand_i.coarse_cfo == '0);
  end

  assign first_pending = live_q[first_slot_i] && done_q[first_slot_i] && !sent_q[first_slot_i];
  assign first_done_now = win_complete_i[first_slot_i] && live_next[first_slot_i] &&
      !(done_q[first_slot_i] && live_q[first_slot_i]);
  assign second_done_now = win_complete_i[second_slot_i] && live_next[second_slot_i] &&
      !(done_q[second_slot_i] && live_q[second_slot_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_ahead_q <= 1'b0;
    end else if (ended[first_slot_i] || transfer[first_slot_i] || ended[second_slot_i]) begin
      first_ahead_q <= 1'b0;
    end else if (second_done_now && (first_pending || (first_done_now &&
                                                        first_slot_i < second_slot_i))) begin
      first_ahead_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (create_take && create_cand_i.slot == first_slot_i) begin
      first_cand_q <= create_cand_i;
    end
  end

  // closes owed for more than a cycle
  ff_slot_mask_t close_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_waiting_q <= '0;
    end else begin
      close_waiting_q <= close_owed_q & ~close_sent;
    end
  end

  // properties
  always_comb begin
    if (rst_ni && started_q) begin
      create_only_free : assert ((created & live_q) == '0);
      end_only_live : assert ((ended & ~live_q) == '0);
      kill_only_live : assert ((kill & ~live_q) == '0);
      kill_wins : assert ((kill & ~ended) == '0 && (kill & reported) == '0);
      reported_is_end : assert ((reported & ~ended) == '0);
      open_only_free : assert (!win_open_valid || (!live_q[win_open.slot] &&
          !close_owed_q[win_open.slot] && !(open_wait_q && open_slot_q == win_open.slot)));
      create_answers_open : assert ((created | stale) == (open_wait_q ?
          NumSlots'(1) << open_slot_q : '0) || !(win_open_ok_i || win_open_stale_i));
      close_only_owed : assert (!win_close_valid || close_owed_q[win_close_slot]);
      close_progress : assert ((close_waiting_q & close_owed_q) == '0 || win_close_valid);
      issue_after_complete : assert (!cand_valid || (live_q[cand.slot] && done_q[cand.slot]));
      issue_once : assert ((transfer & sent_q) == '0);
      issue_not_killed : assert ((transfer & kill) == '0);
      issue_in_order : assert (!(transfer[second_slot_i] && first_ahead_q));
      issue_data : assert (!transfer[first_slot_i] || cand == first_cand_q);
      data_held : assert (!(live_q[first_slot_i] || dut.opening[first_slot_i]) ||
          (dut.store_q[first_slot_i] == first_cand_q && first_cand_q.slot == first_slot_i));
      data_issued : assert (!(cand_valid && cand.slot == first_slot_i) || cand == first_cand_q);
      counts_created : assert (saturated || SumW'(counts.created) == created_total_q);
      counts_ended : assert (saturated || ended_sum == ended_total_q);
      totals_balance : assert (saturated ||
          created_total_q == ended_total_q + SumW'(popcount8(live_q)));
      counts_balance : assert (saturated ||
          SumW'(counts.created) == ended_sum + SumW'(popcount8(live_q)));
      idle_at_decision : assert (!decide_i || live_q == '0);
      live_matches : assert (dut.live_q == live_q && dut.complete_q == done_q &&
          (done_q & ~live_q) == '0 && (sent_q & ~done_q) == '0 &&
          (dut.issued_q & ~(dut.out_valid_q ? NumSlots'(1) << cand.slot : '0)) == sent_q);
      age_matches : assert (age_order && popcount8(dut.pick) <= 4'd1);
      close_matches : assert (close_owed_q == (dut.close_pending_q | close_sent));
      open_matches : assert (open_wait_q == dut.answer_valid_q && open_slot_q == dut.answer_slot_q);
      store_reduced : assert ((stored_nonzero & (live_q | dut.opening)) == '0);
    end
  end

endmodule
