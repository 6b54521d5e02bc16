module ff_ring_windows #(
    parameter int unsigned NumWin = ff_pkg::NumSlots
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // writer events of this cycle
    input  logic                                                  ev_valid_i,
    input  logic                                                  ev_claim_i,
    input  logic                                                  ev_old_valid_i,
    input  ff_ring_pkg::ff_block_t                                ev_old_block_i,
    input  logic                                                  ev_bad_i,
    input  ff_ring_pkg::ff_block_t                                ev_block_i,
    input  logic                                                  ev_tail_bad_i,
    input  ff_ring_pkg::ff_block_t                                ev_tail_block_i,
    input  logic                                                  ev_gap_i,
    input  ff_ring_pkg::ff_block_count_t                          ev_skip_count_i,
    input  logic                                                  ev_restart_i,
    input  logic                                                  expire_i,
    input  ff_pkg::ff_sidx_t                                      ev_gap_first_i,
    input  ff_pkg::ff_sidx_t                                      ev_index_i,
    // received and written part of the ring
    input  logic                                                  received_i,
    input  ff_pkg::ff_sidx_t                                      received_index_i,
    input  ff_pkg::ff_sidx_t                                      write_index_i,
    input  ff_ring_pkg::ff_block_t       [ff_pkg::RingBlocks-1:0] slot_block_i,
    input  logic                         [ff_pkg::RingBlocks-1:0] slot_valid_i,
    input  logic                         [ff_pkg::RingBlocks-1:0] slot_bad_i,
    // requests
    input  logic                                                  open_valid_i,
    input  ff_pkg::ff_win_open_t                                  open_i,
    input  logic                                                  close_valid_i,
    input  ff_pkg::ff_slot_t                                      close_slot_i,
    input  logic                                                  release_valid_i,
    input  ff_pkg::ff_slot_t                                      release_slot_i,
    // results
    output logic                                                  open_ok_o,
    output logic                                                  open_stale_o,
    output ff_pkg::ff_slot_mask_t                                 complete_o,
    output ff_pkg::ff_slot_mask_t                                 drop_o,
    output ff_pkg::ff_slot_mask_t                                 end_now_o,
    output ff_pkg::ff_slot_mask_t                                 open_o,
    output ff_pkg::ff_slot_mask_t                                 held_o,
    output logic                                                  pending_o
);

  import ff_ring_pkg::*;

  localparam int unsigned SpanW = ff_pkg::RingBlocksW;
  localparam int unsigned CountW = SpanW + 1;
  localparam int unsigned NumTested = NumWin + 1;

  function automatic logic covers(ff_block_t first_block, logic [SpanW-1:0] span, ff_block_t block);
    ff_block_t offset;
    offset = block - first_block;
    return offset <= ff_block_t'(span);
  endfunction

  // the window's blocks meet the count blocks from range_first on
  function automatic logic meets_blocks(ff_block_t first_block, logic [SpanW-1:0] span,
                                        ff_block_t range_first, ff_block_count_t count);
    ff_block_t range_offset;
    ff_block_t window_offset;
    range_offset  = range_first - first_block;
    window_offset = first_block - range_first;
    return count != '0 && (range_offset <= ff_block_t'(span) || window_offset < ff_block_t'(count));
  endfunction

  // [first, last] meets [gap_first, gap_end)
  function automatic logic meets_gap(ff_pkg::ff_sidx_t first, ff_pkg::ff_sidx_t last,
                                     ff_pkg::ff_sidx_t gap_first, ff_pkg::ff_sidx_t gap_end);
    return index_before(first, gap_end) && !index_before(last, gap_first);
  endfunction

  logic [NumWin-1:0] open_q;
  logic [NumWin-1:0] done_q;
  logic [NumWin-1:0] bad_q;
  ff_pkg::ff_sidx_t [NumWin-1:0] first_q;
  ff_pkg::ff_sidx_t [NumWin-1:0] last_q;
  logic [NumWin-1:0][SpanW-1:0] span_q;
  logic open_ok_q;
  logic open_stale_q;
  ff_pkg::ff_slot_mask_t complete_q;
  ff_pkg::ff_slot_mask_t drop_q;

  // open check against the received blocks
  // samples between the write index and the received index are written only if no gap follows,
  // and such a gap marks their block bad, so the received index bounds the checked blocks
  ff_block_t new_first_block;
  ff_block_t new_last_block;
  ff_block_t new_span_full;
  logic [SpanW-1:0] new_span;
  ff_block_t received_block;
  ff_block_t received_span;
  logic first_received;
  logic last_received;
  logic holds_first;
  logic [SpanW-1:0] checked_span;
  logic [ff_pkg::RingBlocks-1:0] slot_checked;
  logic [ff_pkg::RingBlocks-1:0] slot_covered;
  logic [CountW-1:0] present;
  logic restart_now;
  logic forget_now;
  ff_block_t overtaken_first;
  logic overtaken_now;
  logic open_stale;
  logic open_bad;
  logic [SpanW-1:0] first_slot;

  assign new_first_block = open_i.first[ff_pkg::BlockLenW+:BlockW];
  assign new_last_block  = open_i.last[ff_pkg::BlockLenW+:BlockW];
  assign new_span_full   = new_last_block - new_first_block;
  assign new_span        = new_span_full[SpanW-1:0];
  assign received_block  = block_of(received_index_i - ff_pkg::ff_sidx_t'(1));
  assign received_span   = received_block - new_first_block;
  assign restart_now     = ev_valid_i && ev_restart_i;
  assign forget_now      = restart_now || expire_i;
  assign first_received  = received_i && !forget_now && !received_span[BlockW-1];
  assign last_received   = first_received && received_span >= new_span_full;
  assign checked_span    = last_received ? new_span : received_span[SpanW-1:0];
  assign first_slot      = new_first_block[SpanW-1:0];
  assign holds_first     = slot_valid_i[first_slot] && slot_block_i[first_slot] == new_first_block;

  always_comb begin
    present = '0;
    for (int s = 0; s < ff_pkg::RingBlocks; s++) begin
      slot_checked[s] = slot_valid_i[s] && covers(new_first_block, checked_span, slot_block_i[s]);
      slot_covered[s] = slot_valid_i[s] && covers(new_first_block, new_span, slot_block_i[s]);
      present = present + CountW'(slot_checked[s]);
    end
  end

  // a gap takes over the blocks it skips, and with them the blocks a lap before, which start
  // 15 blocks before the last received one
  assign overtaken_first = ev_tail_block_i - ff_block_t'(ff_pkg::RingBlocks - 1);
  assign overtaken_now   = ev_valid_i && ev_gap_i;

  // writer events of this cycle, against every open window and the new one, which comes last
  ff_pkg::ff_sidx_t [NumTested-1:0] tested_first;
  ff_pkg::ff_sidx_t [NumTested-1:0] tested_last;
  logic [NumTested-1:0][SpanW-1:0] tested_span;
  logic [NumTested-1:0] taken_over;
  logic [NumTested-1:0] marked_bad;
  logic [NumTested-1:0] before_restart;

  for (genvar k = 0; k < NumTested; k++) begin : g_event
    ff_block_t first_block;

    if (k < NumWin) begin : g_open
      assign tested_first[k] = first_q[k];
      assign tested_last[k]  = last_q[k];
      assign tested_span[k]  = span_q[k];
    end else begin : g_new
      assign tested_first[k] = open_i.first;
      assign tested_last[k]  = open_i.last;
      assign tested_span[k]  = new_span;
    end

    assign first_block = tested_first[k][ff_pkg::BlockLenW+:BlockW];

    assign taken_over[k] = (ev_valid_i && ev_claim_i && ev_old_valid_i && covers(
        first_block, tested_span[k], ev_old_block_i
    )) || (overtaken_now && meets_blocks(
        first_block, tested_span[k], overtaken_first, ev_skip_count_i
    ));

    assign marked_bad[k] = ev_valid_i && ((ev_bad_i && covers(
        first_block, tested_span[k], ev_block_i
    )) || (ev_tail_bad_i && covers(
        first_block, tested_span[k], ev_tail_block_i
    )) || (ev_gap_i && meets_gap(
        tested_first[k], tested_last[k], ev_gap_first_i, ev_index_i
    )));

    assign before_restart[k] = restart_now && index_before(tested_first[k], ev_index_i);
  end

  assign open_stale = (first_received && !holds_first) || before_restart[NumWin] ||
      taken_over[NumWin];

  assign open_bad = (!expire_i && |(slot_covered & slot_bad_i)) ||
      (first_received && present != CountW'(checked_span) + CountW'(1)) || marked_bad[NumWin];

  // events against the open windows
  logic [NumWin-1:0] taken_drop;
  logic [NumWin-1:0] restart_drop;
  logic [NumWin-1:0] bad_mark;
  logic [NumWin-1:0] passed;
  logic [NumWin-1:0] complete_now;
  logic [NumWin-1:0] drop_now;
  logic [NumWin-1:0] close_mask;
  logic [NumWin-1:0] release_mask;
  logic [NumWin-1:0] open_mask;

  for (genvar k = 0; k < NumWin; k++) begin : g_win
    assign taken_drop[k] = open_q[k] && taken_over[k];

    // a restart or an expiry empties the slot table, so held windows go with it, and so does
    // every window over samples before the restarting one
    assign restart_drop[k] = open_q[k] && (expire_i || (restart_now && done_q[k]) ||
        before_restart[k]);

    assign bad_mark[k] = open_q[k] && marked_bad[k];

    assign passed[k] = open_q[k] && !done_q[k] && received_i && !forget_now && index_before(
        last_q[k], write_index_i
    );

    assign complete_now[k] = passed[k] && !bad_q[k] && !bad_mark[k] && !taken_drop[k];
    assign drop_now[k] = taken_drop[k] || restart_drop[k] ||
        (passed[k] && (bad_q[k] || bad_mark[k]));
    assign close_mask[k] = close_valid_i && close_slot_i == ff_pkg::ff_slot_t'(k);
    assign release_mask[k] = release_valid_i && release_slot_i == ff_pkg::ff_slot_t'(k);
    assign open_mask[k] = open_valid_i && open_i.slot == ff_pkg::ff_slot_t'(k) && !open_stale;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      done_q       <= '0;
      bad_q        <= '0;
      open_ok_q    <= 1'b0;
      open_stale_q <= 1'b0;
      complete_q   <= '0;
      drop_q       <= '0;
    end else begin
      open_ok_q    <= open_valid_i && !open_stale;
      open_stale_q <= open_valid_i && open_stale;
      complete_q   <= complete_now;
      drop_q       <= drop_now;
      for (int k = 0; k < NumWin; k++) begin
        if (open_mask[k]) begin
          open_q[k] <= 1'b1;
          done_q[k] <= 1'b0;
          bad_q[k]  <= open_bad;
        end else begin
          if (drop_now[k] || close_mask[k] || release_mask[k]) begin
            open_q[k] <= 1'b0;
          end
          if (complete_now[k]) begin
            done_q[k] <= 1'b1;
          end
          if (bad_mark[k]) begin
            bad_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  // The bounds decide completion and drops, so they are reset with the open
  // flags. A closed slot masks them in the logic, but a netlist started from X
  // would otherwise carry them to the completion outputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      last_q  <= '0;
      span_q  <= '0;
    end else begin
      for (int k = 0; k < NumWin; k++) begin
        if (open_mask[k]) begin
          first_q[k] <= open_i.first;
          last_q[k]  <= open_i.last;
          span_q[k]  <= new_span;
        end
      end
    end
  end

  assign open_ok_o = open_ok_q;
  assign open_stale_o = open_stale_q;
  assign complete_o = complete_q;
  assign drop_o = drop_q;
  assign end_now_o = drop_now | close_mask | release_mask;
  assign open_o = open_q;
  assign held_o = open_q & done_q;
  assign pending_o    = |passed || open_valid_i || open_ok_q || open_stale_q ||
      complete_q != '0 || drop_q != '0;

  // assertions
  // yosys reads these in the ring proof and takes no implication, so each is one expression
  logic open_ordered;

  assign open_ordered = !index_before(open_i.last, open_i.first);

  a_open_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_valid_i || !open_q[open_i.slot])
  else $error("window opened on a slot that is in use");

  a_open_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !open_valid_i || (open_ordered && new_span_full < ff_block_t'(ff_pkg::RingBlocks)))
  else $error("window empty or longer than the ring");

  a_open_not_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(open_valid_i && ((close_valid_i && close_slot_i == open_i.slot) ||
                         (release_valid_i && release_slot_i == open_i.slot))))
  else $error("window opened and closed in one cycle");

  a_one_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (complete_now & drop_now) == '0)
  else $error("window both completed and dropped");

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !release_valid_i || open_q[release_slot_i])
  else $error("release of a window that is not open");

endmodule
