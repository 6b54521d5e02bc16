module formal_ff_ring (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           sample_valid_i,
    input ff_pkg::ff_sidx_t               sample_index_i,
    input logic                           sample_bad_i,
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

  // the proof runs with a 10-bit sample index, so jumps and open distances stay well below half
  // its range, where the wrapped index compares would change their meaning, but a jump can still
  // pass the ring and restart it
  localparam ff_pkg::ff_sidx_t JumpMax = 200;
  localparam ff_pkg::ff_sidx_t OpenReach = 128;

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
  ff_sidx_t [NumSlots-1:0] first;
  ff_sidx_t [NumSlots-1:0] last;

  assign open = dut.u_windows.open_q;
  assign held = dut.u_windows.open_q & dut.u_windows.done_q;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      first[s] = dut.u_windows.first_q[s];
      last[s]  = dut.u_windows.last_q[s];
    end
  end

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

      // opens on a closed slot, at most the ring long, not closed in the same cycle
      if (win_open_valid_i) begin
        assume (!open[win_open_i.slot]);
        assume (ff_sidx_t'(win_open_i.first - next_index_q + OpenReach) < ff_sidx_t'(2 * OpenReach));
        assume (!index_before(win_open_i.last, win_open_i.first));
        assume (block_of(win_open_i.last) - block_of(win_open_i.first) <
                ff_block_t'(RingBlocks));
        assume (!(win_close_valid_i && win_close_slot_i == win_open_i.slot));
        assume (!(release_valid_i && release_slot_i == win_open_i.slot));
      end
      assume (!release_valid_i || open[release_slot_i]);

      // reads of held windows, inside the window, held until taken
      for (int c = 0; c < 2; c++) begin
        if (req_stall_q[c]) begin
          assume (rd_req_valid_i[c] && rd_req_i[c] == req_q[c]);
        end
        if (rd_req_valid_i[c] && !req_stall_q[c]) begin
          assume (held[rd_req_i[c].slot] && rd_req_i[c].words != '0);
          assume (!index_before(rd_req_i[c].start, first[rd_req_i[c].slot]));
          assume (!index_before(last[rd_req_i[c].slot], rd_req_i[c].start +
                                ff_sidx_t'({rd_req_i[c].words, 3'b000}) - 1'b1));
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

endmodule
