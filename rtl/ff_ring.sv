module ff_ring #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild
) (
    input  logic                           clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset, no flop takes it as data
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    // samples from the ingress
    input  logic                           sample_valid_i,
    input  ff_pkg::ff_ssb_sample_t         sample_i,
    input  ff_pkg::ff_time_t               timebase_i,
    input  logic                     [2:0] dec_stages_i,
    // windows
    input  logic                           win_open_valid_i,
    input  ff_pkg::ff_win_open_t           win_open_i,
    output logic                           win_open_ok_o,
    output logic                           win_open_stale_o,
    input  logic                           win_close_valid_i,
    input  ff_pkg::ff_slot_t               win_close_slot_i,
    input  logic                           release_valid_i,
    input  ff_pkg::ff_slot_t               release_slot_i,
    output ff_pkg::ff_slot_mask_t          win_complete_o,
    output ff_pkg::ff_slot_mask_t          win_drop_o,
    output ff_pkg::ff_sidx_t               write_index_o,
    input  ff_pkg::ff_slot_mask_t          kill_i,
    // reads, 0 fine sync, 1 demodulator
    input  logic                     [1:0] rd_req_valid_i,
    output logic                     [1:0] rd_req_ready_o,
    input  ff_pkg::ff_ring_rd_req_t  [1:0] rd_req_i,
    output logic                     [1:0] rd_valid_o,
    input  logic                     [1:0] rd_ready_i,
    output ff_pkg::ff_ring_rd_beat_t       rd_beat_o,
    output logic                           idle_o
);

  import ff_ring_pkg::*;

  localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg);
  localparam int unsigned Lanes = ff_pkg::WordSamples;
  localparam int unsigned SlotW = ff_pkg::RingBlocksW;
  localparam int unsigned WordIndexW = ff_pkg::SampleIndexW - 3;
  localparam int unsigned RingSamplesW = ff_pkg::BlockLenW + ff_pkg::RingBlocksW;
  localparam ff_pkg::ff_time_t StopLimit = ff_pkg::ff_time_t'(1) << 30;

  // long stops, by the timebase, and changes of decimation
  // the difference is taken live rather than registered, because the ring's clock may have been
  // gated through the whole stop and the first open or sample after it must already see it
  ff_pkg::ff_time_t last_time_q;
  logic [2:0] last_dec_stages_q;
  ff_pkg::ff_time_t stopped_for;
  logic long_stop;
  logic expire;

  // input register
  logic in_valid_q;
  ff_pkg::ff_ssb_sample_t in_q;
  logic in_long_stop_q;
  logic ev_valid_q;

  assign stopped_for = timebase_i - last_time_q;
  assign long_stop   = stopped_for >= StopLimit || dec_stages_i != last_dec_stages_q;
  assign expire      = long_stop && !in_valid_q && !ev_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_time_q       <= '0;
      last_dec_stages_q <= '0;
    end else if (sample_valid_i || expire) begin
      last_time_q       <= timebase_i;
      last_dec_stages_q <= dec_stages_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= sample_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      in_q           <= sample_i;
      in_long_stop_q <= long_stop;
    end
  end

  // slot table: the block each slot holds, its exponent and bad flag
  ff_block_t [ff_pkg::RingBlocks-1:0] slot_block_q;
  logic [ff_pkg::RingBlocks-1:0] slot_valid_q;
  logic [ff_pkg::RingBlocks-1:0] slot_bad_q;
  ff_pkg::ff_bexp_t [ff_pkg::RingBlocks-1:0] slot_exp_q;

  // sequence of received samples
  logic have_prev_q;
  ff_pkg::ff_sidx_t expected_q;
  ff_block_t current_block_q;

  ff_block_t in_block;
  logic [SlotW-1:0] in_slot;
  ff_pkg::ff_sidx_t jump;
  ff_pkg::ff_sidx_t step_back;
  logic far;
  logic gap;
  logic restart;
  logic claim;
  ff_block_t block_step;
  ff_block_count_t skip_count;
  logic [WordIndexW-1:0] in_word;
  logic [2:0] in_lane;

  assign in_block   = block_of(in_q.index);
  assign in_slot    = in_block[SlotW-1:0];
  assign jump       = in_q.index - expected_q;
  assign step_back  = expected_q - in_q.index;
  assign far        = jump[ff_pkg::SampleIndexW-1:RingSamplesW] != '0;
  assign gap        = !restart && jump != '0;
  assign restart    = !have_prev_q || far || in_long_stop_q;
  assign claim      = restart || in_block != current_block_q;
  assign block_step = in_block - current_block_q;
  assign in_word    = in_q.index[ff_pkg::SampleIndexW-1:3];
  assign in_lane    = in_q.index[2:0];

  // blocks that a gap skips, which lie strictly between the last received block and the new one
  always_comb begin
    skip_count = '0;
    if (gap && block_step > ff_block_t'(1)) begin
      skip_count = ff_block_count_t'(block_step - ff_block_t'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_prev_q     <= 1'b0;
      expected_q      <= '0;
      current_block_q <= '0;
    end else if (in_valid_q) begin
      have_prev_q     <= 1'b1;
      expected_q      <= in_q.index + 1'b1;
      current_block_q <= in_block;
    end else if (expire) begin
      have_prev_q <= 1'b0;
    end
  end

  // gather eight samples per word
  // lanes that a gap skipped keep old samples, which is harmless because their block is bad
  ff_pkg::ff_iq10_t [NumAnt-1:0][Lanes-1:0] gather_q;
  ff_pkg::ff_iq10_t [NumAnt-1:0][Lanes-1:0] gather_next;

  for (genvar a = 0; a < NumAnt; a++) begin : g_gather
    for (genvar j = 0; j < Lanes; j++) begin : g_lane
      assign gather_next[a][j] = (in_lane == 3'(j)) ? in_q.sample[a] : gather_q[a][j];
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      gather_q <= gather_next;
    end
  end

  // events, applied one cycle after the sample
  logic ev_claim_q;
  logic ev_old_valid_q;
  ff_block_t ev_old_block_q;
  logic ev_bad_q;
  ff_block_t ev_block_q;
  logic ev_tail_bad_q;
  ff_block_t ev_tail_block_q;
  logic ev_gap_q;
  ff_block_count_t ev_skip_count_q;
  logic ev_restart_q;
  ff_pkg::ff_sidx_t ev_gap_first_q;
  ff_pkg::ff_sidx_t ev_index_q;
  ff_pkg::ff_bexp_t ev_exp_q;
  logic ev_write_q;
  logic [WordIndexW-1:0] ev_word_q;
  ff_pkg::ff_iq10_t [NumAnt-1:0][Lanes-1:0] ev_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
      ev_write_q <= 1'b0;
    end else begin
      ev_valid_q <= in_valid_q;
      ev_write_q <= in_valid_q && in_lane == 3'd7;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      ev_claim_q      <= claim;
      ev_old_valid_q  <= slot_valid_q[in_slot] && !restart;
      ev_old_block_q  <= slot_block_q[in_slot];
      ev_block_q      <= in_block;
      ev_bad_q        <= in_q.bad || (claim && in_q.index[ff_pkg::BlockLenW-1:0] != '0);
      ev_tail_bad_q   <= gap && expected_q[ff_pkg::BlockLenW-1:0] != '0;
      ev_tail_block_q <= current_block_q;
      ev_gap_q        <= gap;
      ev_skip_count_q <= skip_count;
      ev_restart_q    <= restart;
      ev_gap_first_q  <= expected_q;
      ev_index_q      <= in_q.index;
      ev_exp_q        <= in_q.exp;
      ev_word_q       <= in_word;
      ev_data_q       <= gather_next;
    end
  end

  // slot table updates
  logic [SlotW-1:0] ev_slot;
  logic [SlotW-1:0] ev_tail_slot;
  logic [ff_pkg::RingBlocks-1:0] skipped;

  assign ev_slot      = ev_block_q[SlotW-1:0];
  assign ev_tail_slot = ev_tail_block_q[SlotW-1:0];

  for (genvar s = 0; s < ff_pkg::RingBlocks; s++) begin : g_skip
    logic [SlotW-1:0] offset;

    assign offset = SlotW'(s) - ev_tail_slot - SlotW'(1);
    assign skipped[s] = ff_block_count_t'(offset) < ev_skip_count_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_bad_q   <= '0;
      slot_block_q <= '0;
      slot_exp_q   <= '0;
    end else if (expire) begin
      slot_valid_q <= '0;
    end else if (ev_valid_q) begin
      if (ev_restart_q) begin
        slot_valid_q <= '0;
      end else begin
        slot_valid_q <= slot_valid_q & ~skipped;
      end
      if (ev_tail_bad_q) begin
        slot_bad_q[ev_tail_slot] <= 1'b1;
      end
      if (ev_claim_q) begin
        slot_valid_q[ev_slot] <= 1'b1;
        slot_block_q[ev_slot] <= ev_block_q;
        slot_exp_q[ev_slot]   <= ev_exp_q;
        slot_bad_q[ev_slot]   <= ev_bad_q;
      end else if (ev_bad_q) begin
        slot_bad_q[ev_slot] <= 1'b1;
      end
    end
  end

  // received index and write index
  // a gap moves the write index to the word of the new sample, so it never trails the received
  // index by more than a word, and the gap marks every window over the samples passed over bad
  logic received_q;
  ff_pkg::ff_sidx_t received_index_q;
  ff_pkg::ff_sidx_t write_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q       <= 1'b0;
      received_index_q <= '0;
      write_index_q    <= '0;
    end else if (expire) begin
      received_q <= 1'b0;
    end else if (ev_valid_q) begin
      received_q       <= 1'b1;
      received_index_q <= ev_index_q + 1'b1;
      if (ev_write_q) begin
        write_index_q <= {ev_word_q + 1'b1, 3'b000};
      end else if (ev_gap_q || ev_restart_q) begin
        write_index_q <= {ev_word_q, 3'b000};
      end
    end
  end

  // windows
  ff_pkg::ff_slot_mask_t end_now;
  ff_pkg::ff_slot_mask_t open_mask;
  ff_pkg::ff_slot_mask_t held_mask;
  logic windows_pending;

  ff_ring_windows u_windows (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ev_valid_i      (ev_valid_q),
      .ev_claim_i      (ev_claim_q),
      .ev_old_valid_i  (ev_old_valid_q),
      .ev_old_block_i  (ev_old_block_q),
      .ev_bad_i        (ev_bad_q),
      .ev_block_i      (ev_block_q),
      .ev_tail_bad_i   (ev_tail_bad_q),
      .ev_tail_block_i (ev_tail_block_q),
      .ev_gap_i        (ev_gap_q),
      .ev_skip_count_i (ev_skip_count_q),
      .ev_restart_i    (ev_restart_q),
      .expire_i        (expire),
      .ev_gap_first_i  (ev_gap_first_q),
      .ev_index_i      (ev_index_q),
      .received_i      (received_q),
      .received_index_i(received_index_q),
      .write_index_i   (write_index_q),
      .slot_block_i    (slot_block_q),
      .slot_valid_i    (slot_valid_q),
      .slot_bad_i      (slot_bad_q),
      .open_valid_i    (win_open_valid_i),
      .open_i          (win_open_i),
      .close_valid_i   (win_close_valid_i),
      .close_slot_i    (win_close_slot_i),
      .release_valid_i (release_valid_i),
      .release_slot_i  (release_slot_i),
      .open_ok_o       (win_open_ok_o),
      .open_stale_o    (win_open_stale_o),
      .complete_o      (win_complete_o),
      .drop_o          (win_drop_o),
      .end_now_o       (end_now),
      .open_o          (open_mask),
      .held_o          (held_mask),
      .pending_o       (windows_pending)
  );

  // reads
  // a window that ends stops its reads one cycle later, which is safe because a block is taken
  // over at least 7 samples before its first word is written
  ff_pkg::ff_slot_mask_t end_q;
  logic [1:0] read_req;
  logic [1:0][BankAddrW-1:0] read_addr;
  ff_ring_word_t [NumAnt-1:0][1:0] bank_rdata;
  logic read_busy;

  ff_ring_read #(
      .NumAnt(NumAnt)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (rd_req_valid_i),
      .req_ready_o  (rd_req_ready_o),
      .req_i        (rd_req_i),
      .beat_valid_o (rd_valid_o),
      .beat_ready_i (rd_ready_i),
      .beat_o       (rd_beat_o),
      .alive_i      (open_mask),
      .cancel_i     (kill_i | end_q),
      .write_busy_i (ev_write_q),
      .written_i    (received_q),
      .write_index_i(write_index_q),
      .slot_exp_i   (slot_exp_q),
      .ram_req_o    (read_req),
      .ram_addr_o   (read_addr),
      .ram_rdata_i  (bank_rdata),
      .busy_o       (read_busy)
  );

  // even and odd word banks per antenna, writes first
  logic write_odd;
  logic [BankAddrW-1:0] write_addr;

  assign write_odd  = ev_word_q[0];
  assign write_addr = ev_word_q[BankAddrW:1];

  for (genvar a = 0; a < NumAnt; a++) begin : g_ant
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic write;

      assign write = ev_write_q && write_odd == bank[0];

      ff_ram_1p #(
          .Depth(BankDepth),
          .Width(WordW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (write || read_req[bank]),
          .we_i   (write),
          .addr_i (write ? write_addr : read_addr[bank]),
          .wdata_i(ev_data_q[a]),
          .rdata_o(bank_rdata[a][bank])
      );
    end
  end

  // idle
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
      end_q  <= '0;
    end else begin
      idle_q <= !sample_valid_i && !in_valid_q && !ev_valid_q && !read_busy &&
          !windows_pending && rd_req_valid_i == '0 && end_now == '0;
      end_q <= end_now;
    end
  end

  assign write_index_o = write_index_q;
  assign idle_o        = idle_q;

  // assertions
  // yosys reads these in the ring proof and takes no implication, so each is one expression
  a_sample_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_valid_q && ev_valid_q))
  else $error("samples closer than two cycles");

  a_block_exp_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(in_valid_q && !claim && slot_block_q[in_slot] == in_block && slot_valid_q[in_slot]) ||
      slot_exp_q[in_slot] == in_q.exp)
  else $error("exponent changed within a block");

  a_index_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(in_valid_q && have_prev_q && step_back != '0) ||
      step_back[ff_pkg::SampleIndexW-1:RingSamplesW] != '0)
  else $error("sample index went backwards");

  ff_block_t received_block;

  assign received_block = block_of(received_index_q - 1'b1);

  for (genvar s = 0; s < ff_pkg::RingBlocks; s++) begin : g_recent
    ff_block_t age;

    assign age = received_block - slot_block_q[s];

    a_slot_recent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(received_q && slot_valid_q[s]) || age < ff_block_t'(ff_pkg::RingBlocks))
    else $error("slot holds a block from an earlier lap");
  end

  a_held_is_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held_mask & ~open_mask) == '0)
  else $error("held window that is not open");

  // The sequencer opens every window within a quarter of the index range of timebase >> D, so
  // the received index stays less than half the range from it across a wrap and a long stop.
  localparam ff_pkg::ff_sidx_t TimeReach = ff_pkg::ff_sidx_t'(1) << (ff_pkg::SampleIndexW - 2);

  ff_pkg::ff_sidx_t now_index;
  ff_pkg::ff_sidx_t first_reach;
  ff_pkg::ff_sidx_t last_reach;

  assign now_index   = ff_pkg::ff_sidx_t'(timebase_i >> dec_stages_i);
  assign first_reach = win_open_i.first - now_index + TimeReach;
  assign last_reach  = win_open_i.last - now_index + TimeReach;

  a_open_near_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !win_open_valid_i || !(first_reach[ff_pkg::SampleIndexW-1] ||
                             last_reach[ff_pkg::SampleIndexW-1]))
  else $error("window opened a quarter of the index range or more from timebase >> D");

endmodule
