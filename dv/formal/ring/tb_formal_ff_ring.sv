module formal_ff_ring_sva (
    input logic                   clk_i,
    input logic                   rst_ni,
    input ff_pkg::ff_slot_t       watch_slot_q,
    input logic [ff_pkg::NumSlots-1:0] open,
    input logic [ff_pkg::NumSlots-1:0] held,
    input logic [ff_pkg::NumSlots-1:0] bad,
    input logic                   watched_written,
    input logic                   tag_valid_q,
    input logic [ff_pkg::SampleIndexW-4:0] tag_q,
    input logic [ff_pkg::SampleIndexW-4:0] watched_word,
    input ff_pkg::ff_slot_mask_t  win_complete,
    input ff_pkg::ff_sidx_t       watched_last,
    input ff_pkg::ff_sidx_t       write_index,
    input logic [1:0]             rd_valid,
    input ff_pkg::ff_ring_rd_beat_t rd_beat,
    input logic                   stream_matches,
    input logic                   received_matches,
    input logic                   write_index_matches,
    input logic                   slots_match,
    input logic                   stored_word_written,
    input logic [ff_pkg::NumSlots-1:0] window_shape,
    input logic [ff_pkg::NumSlots-1:0] window_near,
    input logic [ff_pkg::NumSlots-1:0] window_blocks_good,
    input logic [ff_pkg::NumSlots-1:0] held_blocks_stored,
    input logic                   reader_inside,
    input logic [1:0]             request_inside,
    input logic                   fifo_matches,
    input logic                   beats_of_reader
);

  import ff_ring_pkg::*;

  window_intact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open[watch_slot_q] && (held[watch_slot_q] || !bad[watch_slot_q]) && watched_written |->
      tag_valid_q && tag_q == watched_word);

  complete_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_complete[watch_slot_q] |-> index_before(watched_last, write_index));

  no_beat_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !open[watch_slot_q] ##1 !open[watch_slot_q] |->
      !(rd_valid != '0 && rd_beat.slot == watch_slot_q));

  // invariants of the induction
  inv_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_matches);

  inv_received :
  assert property (@(posedge clk_i) disable iff (!rst_ni) received_matches);

  inv_write_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_index_matches);

  inv_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_match);

  inv_stored_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_word_written);

  inv_window_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_shape == '1);

  inv_window_near :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_near == '1);

  inv_window_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_blocks_good == '1);

  inv_held_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_blocks_stored == '1);

  inv_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reader_inside);

  inv_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_inside == '1);

  inv_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_matches);

  inv_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beats_of_reader);

endmodule

module tb_formal_ff_ring;

  import ff_pkg::*;
  import ff_ring_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam ff_sidx_t HoldReach = 256;

  logic clk = 1'b0;
  logic rst_n;
  int cycle;

  always #5 clk = !clk;

  logic sample_valid;
  ff_sidx_t sample_index;
  ff_time_t timebase = '0;
  int expiries = 0;
  logic sample_bad = 1'b0;
  logic open_valid;
  ff_win_open_t open_request;
  logic close_valid;
  ff_slot_t close_slot;
  logic release_valid;
  ff_slot_t release_slot;
  ff_slot_mask_t kill = '0;
  logic [1:0] rd_req_valid;
  ff_ring_rd_req_t [1:0] rd_req;
  logic [1:0] rd_ready = '0;

  formal_ff_ring u_formal (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sample_valid_i   (sample_valid),
      .sample_index_i   (sample_index),
      .sample_bad_i     (sample_bad),
      .timebase_i       (timebase),
      .win_open_valid_i (open_valid),
      .win_open_i       (open_request),
      .win_close_valid_i(close_valid),
      .win_close_slot_i (close_slot),
      .release_valid_i  (release_valid),
      .release_slot_i   (release_slot),
      .kill_i           (kill),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_i         (rd_req),
      .rd_ready_i       (rd_ready),
      .watch_slot_i     (ff_slot_t'(1)),
      .watch_address_i  (RingWordsW'(3))
  );

  bind formal_ff_ring formal_ff_ring_sva u_sva (
      .bad         (dut.u_windows.bad_q),
      .watched_last(last[watch_slot_q]),
      .*
  );

  // registered random draws, applied in the cycle after from the ring state
  logic [15:0] pick = '0;
  ff_sidx_t step = '0;
  ff_sidx_t reach = '0;
  ff_sidx_t span = '0;
  ff_slot_t slot_pick = '0;
  logic sample_gap = 1'b0;
  logic close_pick = 1'b0;
  logic release_pick = 1'b0;
  logic [1:0] req_hold_q = '0;
  ff_ring_rd_req_t [1:0] req_q = '0;
  logic [7:0] words_pick = '0;
  ff_sidx_t offset_pick = '0;

  // The timebase follows the stream index, as timebase >> D follows the SSB-rate index in the
  // block, so that opens near the stream are near the timebase. Now and then it jumps by a long
  // stop, which leaves its low bits unchanged.
  ff_sidx_t stream_next;

  assign stream_next = u_formal.have_prev_q ? u_formal.next_index_q : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timebase <= '0;
    end else begin
      timebase <= timebase + (($urandom_range(0, 999) == 0) ? ff_time_t'(1) << 30 : '0) +
          (sample_valid ? ff_time_t'(ff_sidx_t'(sample_index - stream_next)) + 1'b1 : '0);
    end
    expiries <= expiries + int'(rst_n && u_formal.dut.expire);
  end

  always_ff @(posedge clk) begin
    pick <= 16'($urandom);
    step <= ff_sidx_t'(($urandom_range(0, 7) == 0) ? $urandom_range(16, 199) :
                                                    $urandom_range(1, 15));
    reach <= ff_sidx_t'($urandom_range(0, 100));
    span <= ff_sidx_t'($urandom_range(0, 40));
    slot_pick <= ff_slot_t'($urandom);
    sample_gap <= $urandom_range(0, 39) == 0;
    close_pick <= $urandom_range(0, 299) == 0;
    release_pick <= $urandom_range(0, 299) == 0;
    sample_bad <= $urandom_range(0, 499) == 0;
    kill <= $urandom_range(0, 199) == 0 ? ff_slot_mask_t'(1) << $urandom_range(0, NumSlots - 1) :
        '0;
    rd_ready <= 2'($urandom);
    words_pick <= 8'($urandom_range(1, 3));
    offset_pick <= ff_sidx_t'($urandom_range(0, 20));
    for (int c = 0; c < 2; c++) begin
      req_hold_q[c] <= rst_n && rd_req_valid[c] && !u_formal.rd_req_ready[c];
      req_q[c] <= rd_req[c];
    end
  end

  always_comb begin
    ff_sidx_t next;
    ff_sidx_t ahead;
    ff_slot_t slot;
    logic far_valid;
    ff_slot_t far_slot;
    next = stream_next;
    sample_valid = rst_n && !u_formal.sample_q && pick[1:0] != '0;
    sample_index = next + (sample_gap ? step : '0);

    // a window that the stream would leave too far behind is released, and the stream waits
    far_valid = 1'b0;
    far_slot = '0;
    for (int k = 0; k < NumSlots; k++) begin
      if (u_formal.open[k] && !index_before(sample_index, u_formal.last[k]) &&
          ff_sidx_t'(sample_index - u_formal.last[k]) >= HoldReach) begin
        far_valid = 1'b1;
        far_slot = ff_slot_t'(k);
      end
    end
    sample_valid = sample_valid && !far_valid;

    // windows ahead of the stream, or behind it down to stale ones, also before the first sample
    slot = slot_pick;
    ahead = next + ((sample_valid && step < 16) ? step + 1'b1 : '0) + reach;
    open_valid = rst_n && pick[4:2] == '0 && !u_formal.open[slot] &&
        !(req_hold_q[0] && req_q[0].slot == slot) && !(req_hold_q[1] && req_q[1].slot == slot);
    open_request.slot = slot;
    open_request.first = pick[5] ? next - (reach >> {pick[6], 1'b0}) - 1'b1 : ahead;
    open_request.last = open_request.first + span;
    close_valid = rst_n && close_pick;
    close_slot = ff_slot_t'(pick[9]);
    if (open_valid && close_slot == slot) begin
      close_valid = 1'b0;
    end
    release_valid = rst_n && release_pick && u_formal.open[ff_slot_t'(pick[13])] &&
        !(open_valid && ff_slot_t'(pick[13]) == slot);
    release_slot = ff_slot_t'(pick[13]);
    if (rst_n && far_valid) begin
      release_valid = 1'b1;
      release_slot  = far_slot;
    end

    // reads of held windows, kept until taken
    for (int c = 0; c < 2; c++) begin
      ff_slot_t read_slot;
      read_slot = ff_slot_t'(pick[14] ^ c[0]);
      rd_req[c] = '0;
      rd_req_valid[c] = 1'b0;
      if (req_hold_q[c]) begin
        rd_req_valid[c] = 1'b1;
        rd_req[c] = req_q[c];
      end else if (rst_n && pick[15] && u_formal.held[read_slot]) begin
        rd_req[c].slot = read_slot;
        rd_req[c].start = u_formal.first[read_slot] + offset_pick;
        rd_req[c].words = words_pick;
        rd_req_valid[c] = !index_before(u_formal.last[read_slot],
            rd_req[c].start + ff_sidx_t'({rd_req[c].words, 3'b000}) - 1'b1);
      end
    end
  end

  int completed = 0;
  int dropped = 0;
  int beats = 0;
  int gap_opens = 0;

  // opens that start between the write index and the received index after a gap
  logic gap_seen = 1'b0;
  logic gap_open;

  assign gap_open = open_valid && gap_seen && u_formal.dut.received_q &&
      !index_before(open_request.first, u_formal.write_index) &&
      index_before(open_request.first, u_formal.dut.received_index_q);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      completed <= completed + $countones(u_formal.win_complete);
      dropped <= dropped + $countones(u_formal.win_drop);
      beats <= beats + $countones(u_formal.rd_valid & rd_ready);
      gap_opens <= gap_opens + int'(gap_open);
      if (u_formal.dut.ev_valid_q && u_formal.dut.ev_gap_q) begin
        gap_seen <= 1'b1;
      end else if (u_formal.dut.ev_write_q) begin
        gap_seen <= 1'b0;
      end
    end else begin
      gap_seen <= 1'b0;
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < Cycles; i++) begin
      @(posedge clk);
      cycle <= i;
      if (i == Cycles / 2) begin
        rst_n <= 1'b0;
      end else if (i == Cycles / 2 + 2) begin
        rst_n <= 1'b1;
      end
    end
    $display("windows: %0d completed, %0d dropped, %0d beats read, %0d opened after a gap, %0d expiries",
             completed, dropped, beats, gap_opens, expiries);
    if (completed == 0 || dropped == 0 || beats == 0 || gap_opens == 0 || expiries == 0) begin
      $display("TEST FAILED: the stimulus did not complete, drop or read windows, open after a gap or expire");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
