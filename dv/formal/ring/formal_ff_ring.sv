module formal_ff_ring (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           sample_valid_i,
    input ff_pkg::ff_sidx_t               sample_index_i,
    input logic                           sample_bad_i,
    input ff_pkg::ff_time_t               timebase_i,
    input logic                           win_open_valid_i,
    input ff_pkg::ff_win_open_t           win_open_i,
    input logic                           win_close_valid_i,
    input ff_pkg::ff_slot_t               win_close_slot_i,
    input logic                           release_valid_i,
    input ff_pkg::ff_slot_t               release_slot_i,
    input ff_pkg::ff_slot_mask_t          kill_i,
    input logic                     [1:0] rd_req_valid_i,
    input ff_pkg::ff_ring_rd_req_t  [1:0] rd_req_i,
    input logic                     [1:0] rd_ready_i,
    input ff_pkg::ff_slot_t               watch_slot_i,
    input logic [ff_pkg::RingWordsW-1:0]  watch_address_i
);

  import ff_pkg::*;
  import ff_ring_pkg::*;

  localparam int unsigned WordW = SampleIndexW - 3;
  localparam int unsigned BlockWordsW = BlockLenW - 3;

  // output queue of the read engine
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = 2;
  localparam int unsigned FifoCountW = 3;

  // the proof runs with a 10-bit sample index, so jumps and open distances stay well below half
  // its range, where the wrapped index compares would change their meaning, but a jump can still
  // pass the ring and restart it
  localparam ff_pkg::ff_sidx_t JumpMax = 200;
  localparam ff_pkg::ff_sidx_t OpenReach = 128;

  // an open window is released before the stream runs more than this past its last sample, which
  // stands in for the 2^31 samples of the 32-bit index
  localparam ff_pkg::ff_sidx_t HoldReach = 256;

  // opens lie within a quarter of the index range of the timebase, which the ring asserts
  localparam ff_pkg::ff_sidx_t TimeReach = ff_pkg::ff_sidx_t'(1) << (SampleIndexW - 2);

  // an open window's last sample lies from HoldReach behind the write index to
  // LastSpread - HoldReach ahead of it
  localparam ff_pkg::ff_sidx_t LastSpread = 704;

  typedef logic [WordW-1:0] word_t;

  ff_ssb_sample_t sample;
  logic win_open_ok;
  logic win_open_stale;
  ff_slot_mask_t win_complete;
  ff_slot_mask_t win_drop;
  ff_sidx_t write_index;
  logic [1:0] rd_req_ready;
  logic [1:0] rd_valid;
  ff_ring_rd_beat_t rd_beat;
  logic idle;

  always_comb begin
    sample = '0;
    sample.index = sample_index_i;
    sample.bad = sample_bad_i;
  end

  ff_ring #(
      .Cfg(FfCfgMin)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sample_valid_i   (sample_valid_i),
      .sample_i         (sample),
      .timebase_i       (timebase_i),
      .dec_stages_i     ('0),
      .win_open_valid_i (win_open_valid_i),
      .win_open_i       (win_open_i),
      .win_open_ok_o    (win_open_ok),
      .win_open_stale_o (win_open_stale),
      .win_close_valid_i(win_close_valid_i),
      .win_close_slot_i (win_close_slot_i),
      .release_valid_i  (release_valid_i),
      .release_slot_i   (release_slot_i),
      .win_complete_o   (win_complete),
      .win_drop_o       (win_drop),
      .write_index_o    (write_index),
      .kill_i           (kill_i),
      .rd_req_valid_i   (rd_req_valid_i),
      .rd_req_ready_o   (rd_req_ready),
      .rd_req_i         (rd_req_i),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready_i),
      .rd_beat_o        (rd_beat),
      .idle_o           (idle)
  );

  // reset in the first cycle, one watched window slot and one watched ring word
  logic started_q = 1'b0;
  ff_slot_t watch_slot_q;
  logic [RingWordsW-1:0] watch_address_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    started_q       <= 1'b1;
    watch_slot_q    <= watch_slot_i;
    watch_address_q <= watch_address_i;
  end

  // environment
  logic sample_q;
  logic have_prev_q;
  ff_sidx_t next_index_q;
  logic [1:0] req_stall_q;
  ff_ring_rd_req_t [1:0] req_q;
  logic [NumSlots-1:0] open;
  logic [NumSlots-1:0] held;
  logic [NumSlots-1:0] done;
  ff_sidx_t [NumSlots-1:0] first;
  ff_sidx_t [NumSlots-1:0] last;

  assign open = dut.u_windows.open_q;
  assign done = dut.u_windows.done_q;
  assign held = open & done;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      first[s] = dut.u_windows.first_q[s];
      last[s]  = dut.u_windows.last_q[s];
    end
  end

  // a request lies inside the window of its slot, counted without wrapping the index
  function automatic logic inside_window(ff_sidx_t start, logic [7:0] words, ff_sidx_t window_first,
                                         ff_sidx_t window_last);
    return 12'(ff_sidx_t'(start - window_first)) + {1'b0, words, 3'b000} <=
        12'(ff_sidx_t'(window_last - window_first)) + 12'd1;
  endfunction

  // a comes before b, by the sign of the wrapped block difference
  function automatic logic block_before(ff_block_t a, ff_block_t b);
    ff_block_t difference;
    difference = a - b;
    return difference[BlockW-1];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q     <= 1'b0;
      have_prev_q  <= 1'b0;
      next_index_q <= '0;
      req_stall_q  <= '0;
      req_q        <= '0;
    end else begin
      sample_q <= sample_valid_i;
      if (sample_valid_i) begin
        have_prev_q  <= 1'b1;
        next_index_q <= sample_index_i + 1'b1;
      end
      req_stall_q <= rd_req_valid_i & ~rd_req_ready;
      req_q       <= rd_req_i;
    end
  end

  always_comb begin
    if (started_q) begin
      assume (watch_slot_i == watch_slot_q && watch_address_i == watch_address_q);
    end
    if (!rst_ni) begin
      assume (!sample_valid_i && !win_open_valid_i && rd_req_valid_i == '0);
    end else begin
      // samples at most every second cycle, indices only forward
      assume (!(sample_valid_i && sample_q));
      assume (!(sample_valid_i && have_prev_q) || (!index_before(sample_index_i, next_index_q) &&
                                                   ff_sidx_t'(sample_index_i - next_index_q) < JumpMax));
      assume (!(sample_valid_i && !have_prev_q) || sample_index_i < OpenReach);
      for (int k = 0; k < NumSlots; k++) begin
        assume (!(sample_valid_i && open[k]) || index_before(sample_index_i, last[k]) ||
                ff_sidx_t'(sample_index_i - last[k]) < HoldReach);
      end

      // opens on a closed slot, at most the ring long, not closed in the same cycle
      if (win_open_valid_i) begin
        assume (!open[win_open_i.slot]);
        assume (ff_sidx_t'(win_open_i.first - next_index_q + OpenReach) < ff_sidx_t'(2 * OpenReach));
        assume (ff_sidx_t'(win_open_i.first - ff_sidx_t'(timebase_i) + TimeReach) <
                ff_sidx_t'(2 * TimeReach));
        assume (ff_sidx_t'(win_open_i.last - ff_sidx_t'(timebase_i) + TimeReach) <
                ff_sidx_t'(2 * TimeReach));
        assume (!index_before(win_open_i.last, win_open_i.first));
        assume (block_of(win_open_i.last) - block_of(win_open_i.first) <
                ff_block_t'(RingBlocks));
        assume (!(win_close_valid_i && win_close_slot_i == win_open_i.slot));
        assume (!(release_valid_i && release_slot_i == win_open_i.slot));
      end
      assume (!release_valid_i || open[release_slot_i]);

      // reads of held windows, inside the window, held until taken, and no new window on the
      // slot of a waiting request
      for (int c = 0; c < 2; c++) begin
        if (req_stall_q[c]) begin
          assume (rd_req_valid_i[c] && rd_req_i[c] == req_q[c]);
          assume (!(win_open_valid_i && win_open_i.slot == req_q[c].slot));
        end
        if (rd_req_valid_i[c] && !req_stall_q[c]) begin
          assume (held[rd_req_i[c].slot] && rd_req_i[c].words != '0);
          assume (!index_before(rd_req_i[c].start, first[rd_req_i[c].slot]));
          assume (inside_window(rd_req_i[c].start, rd_req_i[c].words, first[rd_req_i[c].slot],
                                last[rd_req_i[c].slot]));
        end
      end
    end
  end

  // the absolute word last written at the watched ring address
  logic tag_valid_q;
  word_t tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
      tag_q       <= '0;
    end else if (dut.ev_write_q && dut.ev_word_q[RingWordsW-1:0] == watch_address_q) begin
      tag_valid_q <= 1'b1;
      tag_q       <= dut.ev_word_q;
    end
  end

  // the word of the watched window at the watched address, if it is written already
  word_t first_word;
  word_t last_word;
  word_t watched_word;
  logic watched_written;

  assign first_word = word_t'(first[watch_slot_q] >> 3);
  assign last_word = word_t'(last[watch_slot_q] >> 3);
  assign watched_word = first_word +
      word_t'(RingWordsW'(watch_address_q - first_word[RingWordsW-1:0]));
  assign watched_written = dut.received_q && !index_before(last[watch_slot_q],
      ff_sidx_t'({watched_word, 3'b000})) && index_before(ff_sidx_t'({watched_word, 3'b000}),
      write_index);

  // properties
  logic ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= 1'b0;
    end else begin
      ended_q <= !open[watch_slot_q];
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      window_intact : assert (!(open[watch_slot_q] && (held[watch_slot_q] ||
          !dut.u_windows.bad_q[watch_slot_q]) && watched_written) ||
          (tag_valid_q && tag_q == watched_word));
      complete_written : assert (!win_complete[watch_slot_q] ||
          index_before(last[watch_slot_q], write_index));
      no_beat_after_end : assert (!(rd_valid != '0 && rd_beat.slot == watch_slot_q &&
          ended_q && !open[watch_slot_q]));
    end
  end

  // invariants for the induction
  ff_block_t received_block;
  logic [RingBlocksW-1:0] received_slot;
  logic [RingBlocksW-1:0] watched_slot;
  ff_block_t watched_block;
  word_t stored_word;
  logic stream_matches;
  logic received_matches;
  logic write_index_matches;
  logic slots_match;
  logic stored_word_written;
  logic [NumSlots-1:0] window_shape;
  logic [NumSlots-1:0] window_near;
  logic [NumSlots-1:0] window_blocks_good;
  logic [NumSlots-1:0] held_blocks_stored;
  logic reader_inside;
  logic [1:0] request_inside;
  logic fifo_matches;
  logic beats_of_reader;

  assign received_block = block_of(dut.received_index_q - 1'b1);
  assign received_slot = received_block[RingBlocksW-1:0];
  assign watched_slot = watch_address_q[RingWordsW-1:BlockWordsW];
  assign watched_block = dut.slot_block_q[watched_slot];
  assign stored_word = {watched_block, watch_address_q[BlockWordsW-1:0]};

  // the harness stream against the input and event stages
  // the timebase is free, so the ring may expire, or restart on a sample, in any cycle
  always_comb begin
    stream_matches = sample_q == dut.in_valid_q && (have_prev_q || next_index_q == '0);
    if (dut.in_valid_q) begin
      stream_matches &= have_prev_q && next_index_q == dut.in_q.index + 1'b1 &&
          dut.in_q.exp == '0;
      if (dut.have_prev_q) begin
        stream_matches &= !index_before(dut.in_q.index, dut.expected_q) &&
            ff_sidx_t'(dut.in_q.index - dut.expected_q) < JumpMax;
      end
    end else begin
      stream_matches &= (have_prev_q || !dut.have_prev_q) &&
          (!dut.have_prev_q || next_index_q == dut.expected_q);
    end
  end

  // the received index against the event stage
  always_comb begin
    received_matches = dut.slot_exp_q == '0;
    if (dut.ev_valid_q) begin
      received_matches &= dut.have_prev_q && dut.expected_q == dut.ev_index_q + 1'b1 &&
          dut.current_block_q == block_of(dut.ev_index_q) && dut.ev_exp_q == '0 &&
          !dut.in_valid_q;
    end else begin
      received_matches &= dut.received_q == dut.have_prev_q &&
          (!dut.received_q || (dut.received_index_q == dut.expected_q &&
                               dut.current_block_q == received_block));
    end
  end

  assign write_index_matches = !dut.received_q ||
      write_index == {dut.received_index_q[SampleIndexW-1:3], 3'b000};

  // each stored block sits in the slot of its low bits, and the latest received one is stored
  always_comb begin
    slots_match = dut.received_q || dut.slot_valid_q == '0;
    for (int s = 0; s < RingBlocks; s++) begin
      slots_match &= !dut.slot_valid_q[s] ||
          dut.slot_block_q[s][RingBlocksW-1:0] == RingBlocksW'(s);
    end
    if (dut.received_q) begin
      slots_match &= dut.slot_valid_q[received_slot] &&
          dut.slot_block_q[received_slot] == received_block;
    end
  end

  // a good stored block is written up to the write index, all of it when it is not the latest
  assign stored_word_written = !(dut.received_q && dut.slot_valid_q[watched_slot] &&
      !dut.slot_bad_q[watched_slot] && (watched_block != received_block ||
      index_before(ff_sidx_t'({stored_word, 3'b000}), write_index))) ||
      (tag_valid_q && tag_q == stored_word);

  ff_sidx_t first_jump;

  assign first_jump = (dut.in_valid_q || dut.ev_valid_q) ? JumpMax : '0;

  for (genvar k = 0; k < NumSlots; k++) begin : g_window
    ff_block_t first_block;
    ff_block_t last_block;
    ff_block_t span;

    assign first_block = block_of(first[k]);
    assign last_block = block_of(last[k]);
    assign span = last_block - first_block;

    assign window_shape[k] = !open[k] || (!index_before(last[k], first[k]) &&
        span < ff_block_t'(RingBlocks) && dut.u_windows.span_q[k] == RingBlocksW'(span) &&
        (!done[k] || dut.received_q));

    // an open window ends within a few samples after the write index passes it, and the stream
    // stays within reach of it, so every compare of its indices keeps its meaning. Before the
    // first sample after a reset or an expiry is received, a window lies within reach of the next
    // index, which that sample moves on by a jump while it is in the input or event stage.
    assign window_near[k] = !open[k] || (dut.received_q ?
        ff_sidx_t'(last[k] - write_index + HoldReach) < LastSpread :
        ff_sidx_t'(first[k] - next_index_q + OpenReach + first_jump) < OpenReach * 2 + first_jump);

    always_comb begin
      window_blocks_good[k] = 1'b1;
      held_blocks_stored[k] = 1'b1;
      for (int c = 0; c < RingBlocks; c++) begin
        ff_block_t block;
        logic [RingBlocksW-1:0] slot;
        logic stored;
        block = first_block + ff_block_t'(c);
        slot = block[RingBlocksW-1:0];
        stored = dut.slot_valid_q[slot] && dut.slot_block_q[slot] == block;
        if (ff_block_t'(c) <= span) begin
          if (open[k] && !done[k] && !dut.u_windows.bad_q[k] && dut.received_q &&
              !block_before(received_block, block)) begin
            window_blocks_good[k] &= stored && !dut.slot_bad_q[slot];
          end
          if (open[k] && done[k]) begin
            held_blocks_stored[k] &= stored && index_before(last[k], write_index);
          end
        end
      end
    end
  end

  // the read engine serves a held window inside its bounds, and a waiting request stays inside
  always_comb begin
    reader_inside = !dut.u_read.active_q || (dut.u_read.left_q != '0 &&
        (!open[dut.u_read.slot_q] || (done[dut.u_read.slot_q] &&
        !index_before(dut.u_read.next_q, first[dut.u_read.slot_q]) &&
        inside_window(dut.u_read.next_q, dut.u_read.left_q, first[dut.u_read.slot_q],
                      last[dut.u_read.slot_q]))));
    for (int c = 0; c < 2; c++) begin
      request_inside[c] = !req_stall_q[c] || !open[req_q[c].slot] || (done[req_q[c].slot] &&
          req_q[c].words != '0 && !index_before(req_q[c].start, first[req_q[c].slot]) &&
          inside_window(req_q[c].start, req_q[c].words, first[req_q[c].slot],
                        last[req_q[c].slot]));
    end
  end

  // the output queue holds beats of the request in progress only, and none of an ended window
  always_comb begin
    logic [FifoPtrW-1:0] entry;
    fifo_matches = dut.u_read.u_fifo.count_q <= FifoCountW'(FifoDepth) &&
        dut.u_read.u_fifo.write_ptr_q ==
        dut.u_read.u_fifo.read_ptr_q + FifoPtrW'(dut.u_read.u_fifo.count_q);
    beats_of_reader = !dut.u_read.r1_valid_q || (dut.u_read.r1_slot_q == dut.u_read.slot_q &&
        dut.u_read.r1_client_q == dut.u_read.client_q);
    for (int i = 0; i < FifoDepth; i++) begin
      entry = dut.u_read.u_fifo.read_ptr_q + FifoPtrW'(i);
      if (FifoCountW'(i) < dut.u_read.u_fifo.count_q) begin
        beats_of_reader &= dut.u_read.u_fifo.entry_q[entry].beat.slot == dut.u_read.slot_q &&
            dut.u_read.u_fifo.entry_q[entry].client == dut.u_read.client_q;
      end
    end
    if ((dut.u_read.u_fifo.count_q != '0 || dut.u_read.r1_valid_q) &&
        !open[dut.u_read.slot_q]) begin
      beats_of_reader &= dut.end_q[dut.u_read.slot_q];
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      inv_stream : assert (stream_matches);
      inv_received : assert (received_matches);
      inv_write_index : assert (write_index_matches);
      inv_slots : assert (slots_match);
      inv_stored_word : assert (stored_word_written);
      inv_window_shape : assert (window_shape == '1);
      inv_window_near : assert (window_near == '1);
      inv_window_blocks : assert (window_blocks_good == '1);
      inv_held_blocks : assert (held_blocks_stored == '1);
      inv_reader : assert (reader_inside);
      inv_requests : assert (request_inside == '1);
      inv_fifo : assert (fifo_matches);
      inv_beats : assert (beats_of_reader);
    end
  end

endmodule
