module tb_ff_ring;

  localparam ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild;
  localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg);
  localparam int unsigned Lanes = ff_pkg::WordSamples;
  localparam longint unsigned BlockLen = ff_pkg::BlockLen;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam longint unsigned LapCycles = 4;
  localparam longint unsigned AliasLaps = 64'd1 << 20;
  localparam int unsigned EventWait = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic sample_valid;
  ff_pkg::ff_ssb_sample_t sample;
  longint unsigned timebase_count = 0;
  longint unsigned timebase_jump = 0;
  ff_pkg::ff_time_t timebase;
  logic [2:0] dec_stages = '0;
  logic open_valid;
  ff_pkg::ff_win_open_t open_req;
  logic open_ok;
  logic open_stale;
  logic close_valid;
  ff_pkg::ff_slot_t close_slot;
  logic release_valid;
  ff_pkg::ff_slot_t release_slot;
  ff_pkg::ff_slot_mask_t complete;
  ff_pkg::ff_slot_mask_t dropped;
  ff_pkg::ff_sidx_t write_index;
  ff_pkg::ff_slot_mask_t kill;
  logic [1:0] req_valid;
  logic [1:0] req_ready;
  ff_pkg::ff_ring_rd_req_t [1:0] req;
  logic [1:0] beat_valid;
  logic [1:0] beat_ready;
  ff_pkg::ff_ring_rd_beat_t beat;
  logic idle;

  ff_ring #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sample_valid_i   (sample_valid),
      .sample_i         (sample),
      .timebase_i       (timebase),
      .dec_stages_i     (dec_stages),
      .win_open_valid_i (open_valid),
      .win_open_i       (open_req),
      .win_open_ok_o    (open_ok),
      .win_open_stale_o (open_stale),
      .win_close_valid_i(close_valid),
      .win_close_slot_i (close_slot),
      .release_valid_i  (release_valid),
      .release_slot_i   (release_slot),
      .win_complete_o   (complete),
      .win_drop_o       (dropped),
      .write_index_o    (write_index),
      .kill_i           (kill),
      .rd_req_valid_i   (req_valid),
      .rd_req_ready_o   (req_ready),
      .rd_req_i         (req),
      .rd_valid_o       (beat_valid),
      .rd_ready_i       (beat_ready),
      .rd_beat_o        (beat),
      .idle_o           (idle)
  );

  // reference content: every sample and block exponent is a function of its index
  function automatic ff_pkg::ff_iq10_t sample_value(longint unsigned n, int ant);
    ff_pkg::ff_iq10_t value;
    value.re = 10'((n * 37 + 101 * ant) ^ (n >> 9));
    value.im = 10'(n * 13 + 5 + 59 * ant);
    return value;
  endfunction

  function automatic ff_pkg::ff_iq10_t [ff_pkg::MaxAnt-1:0] lanes(longint unsigned n);
    ff_pkg::ff_iq10_t [ff_pkg::MaxAnt-1:0] value;
    value = '0;
    for (int a = 0; a < NumAnt; a++) begin
      value[a] = sample_value(n, a);
    end
    return value;
  endfunction

  function automatic ff_pkg::ff_bexp_t block_exp(longint unsigned n);
    return 4'((n >> 8) * 5 + 3);
  endfunction

  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned phase_cycle = 0;
  longint unsigned phase_budget = WatchdogCycles;
  int complete_count[ff_pkg::NumSlots];
  int drop_count[ff_pkg::NumSlots];
  longint unsigned drop_cycle[ff_pkg::NumSlots];
  ff_pkg::ff_slot_mask_t cancelled = '0;

  task automatic error(input string text);
    errors++;
    $display("error at cycle %0d: %s", cycle, text);
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED %s", reason);
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - phase_cycle > phase_budget) begin
      fail("watchdog");
    end
  end

  task automatic start_phase(input string name, input longint unsigned budget);
    $display("phase: %s", name);
    phase_cycle  = cycle;
    phase_budget = budget;
  endtask

  // the timebase runs one input sample per cycle from reset, and a stop of the stream moves it on
  always @(posedge clk) begin
    if (!rst_n) begin
      timebase_count <= 0;
    end else begin
      timebase_count <= timebase_count + 1;
    end
  end

  assign timebase = ff_pkg::ff_time_t'(timebase_count + timebase_jump);

  // window events
  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < ff_pkg::NumSlots; k++) begin
        if (complete[k]) begin
          complete_count[k]++;
        end
        if (dropped[k]) begin
          drop_count[k]++;
          drop_cycle[k] = cycle;
        end
      end
      if ((complete & dropped) != '0) begin
        error("window completed and dropped together");
      end
    end
  end

  // writer
  longint unsigned next_sample = 0;
  int spacing = 2;
  longint unsigned bad_from = '1;
  longint unsigned bad_to = 0;

  task automatic write_samples(input longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) begin
      @(negedge clk);
      sample_valid = 1'b1;
      sample.index = ff_pkg::ff_sidx_t'(next_sample);
      sample.exp = block_exp(next_sample);
      sample.bad = next_sample >= bad_from && next_sample <= bad_to;
      sample.sample = lanes(next_sample);
      next_sample++;
      @(negedge clk);
      sample_valid = 1'b0;
      repeat (spacing - 2) @(negedge clk);
    end
  endtask

  task automatic write_until(input longint unsigned index);
    if (index > next_sample) begin
      write_samples(index - next_sample);
    end
  endtask

  // window requests, answered one cycle later
  task automatic open_window(input int slot, input longint unsigned first,
                             input longint unsigned last, input bit expect_ok);
    @(negedge clk);
    open_valid = 1'b1;
    open_req.slot = ff_pkg::ff_slot_t'(slot);
    open_req.first = ff_pkg::ff_sidx_t'(first);
    open_req.last = ff_pkg::ff_sidx_t'(last);
    complete_count[slot] = 0;
    drop_count[slot] = 0;
    cancelled[slot] = 1'b0;
    @(negedge clk);
    open_valid = 1'b0;
    if (open_ok !== expect_ok || open_stale !== !expect_ok) begin
      error($sformatf(
            "open of slot %0d [%0d, %0d]: ok %b stale %b", slot, first, last, open_ok, open_stale));
    end
  endtask

  task automatic close_window(input int slot, input bit by_release);
    @(negedge clk);
    if (by_release) begin
      release_valid = 1'b1;
      release_slot  = ff_pkg::ff_slot_t'(slot);
    end else begin
      close_valid = 1'b1;
      close_slot  = ff_pkg::ff_slot_t'(slot);
    end
    cancelled[slot] = 1'b1;
    @(negedge clk);
    release_valid = 1'b0;
    close_valid   = 1'b0;
  endtask

  task automatic expect_events(input int slot, input int completes, input int drops);
    repeat (4) @(negedge clk);
    if (complete_count[slot] != completes || drop_count[slot] != drops) begin
      error($sformatf(
            "slot %0d: %0d completions and %0d drops, expected %0d and %0d",
            slot,
            complete_count[slot],
            drop_count[slot],
            completes,
            drops
            ));
    end
  endtask

  task automatic wait_complete(input int slot);
    int waited = 0;
    while (complete_count[slot] == 0 && drop_count[slot] == 0) begin
      @(negedge clk);
      if (++waited > EventWait) begin
        error($sformatf("slot %0d never completed", slot));
        return;
      end
    end
  endtask

  // read clients with random backpressure
  int unsigned ready_percent[2] = '{70, 40};
  int beats_seen[2];
  int beats_after_end[2];

  task automatic read_window(input int client, input int slot, input longint unsigned start,
                             input int words, input bit may_end);
    int received = 0;
    int quiet = 0;
    ff_pkg::ff_ring_rd_req_t request;
    ff_pkg::ff_bexp_t [Lanes-1:0] exps;
    logic [ff_pkg::MaxAnt*Lanes*2*ff_pkg::RingSampleW-1:0] values;
    request.slot  = ff_pkg::ff_slot_t'(slot);
    request.start = ff_pkg::ff_sidx_t'(start);
    request.words = 8'(words);
    @(negedge clk);
    req_valid[client] = 1'b1;
    req[client] = request;
    #1;
    while (!req_ready[client]) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    req_valid[client] = 1'b0;
    while (received < words) begin
      beat_ready[client] = ($urandom % 100) < ready_percent[client];
      #1;
      if (beat_valid[client] && beat_ready[client]) begin
        if (cancelled[slot] && quiet > 1) begin
          beats_after_end[client]++;
          error($sformatf("client %0d got a beat of ended window %0d", client, slot));
        end
        if (beat.slot != ff_pkg::ff_slot_t'(slot) || beat.last != (received == words - 1)) begin
          error($sformatf(
                "client %0d beat %0d: slot %0d last %b", client, received, beat.slot, beat.last));
        end
        exps   = beat.exp;
        values = beat.sample;
        for (int j = 0; j < Lanes; j++) begin
          longint unsigned n = start + 8 * received + j;
          ff_pkg::ff_iq10_t [ff_pkg::MaxAnt-1:0] want;
          want = lanes(n);
          if (exps[j] != block_exp(n)) begin
            error($sformatf(
                  "client %0d sample %0d: exponent %0d, expected %0d",
                  client,
                  n,
                  exps[j],
                  block_exp(
                      n
                  )
                  ));
          end
          for (int a = 0; a < ff_pkg::MaxAnt; a++) begin
            ff_pkg::ff_iq10_t got;
            got = values[(a*Lanes+j)*2*ff_pkg::RingSampleW+:2*ff_pkg::RingSampleW];
            if (got != want[a]) begin
              error($sformatf(
                    "client %0d sample %0d antenna %0d: %h, expected %h", client, n, a, got, want[a]
                    ));
            end
          end
        end
        received++;
        beats_seen[client]++;
      end
      @(negedge clk);
      if (cancelled[slot] || drop_count[slot] != 0) begin
        quiet++;
        if (!may_end) begin
          error($sformatf("client %0d read of slot %0d ended early", client, slot));
          break;
        end
        if (quiet > 8) begin
          break;
        end
      end
    end
    beat_ready[client] = 1'b0;
  endtask

  task automatic reset_ring(input longint unsigned first_index);
    @(negedge clk);
    rst_n = 1'b0;
    timebase_jump = 0;
    reset_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    next_sample = first_index;
  endtask

  task automatic reset_inputs();
    sample_valid = 1'b0;
    sample = '0;
    open_valid = 1'b0;
    open_req = '0;
    close_valid = 1'b0;
    close_slot = '0;
    release_valid = 1'b0;
    release_slot = '0;
    kill = '0;
    req_valid = '0;
    req = '0;
    beat_ready = '0;
  endtask

  initial begin
    longint unsigned alias_laps;
    longint unsigned base;
    longint unsigned wrap;
    longint unsigned held_first;

    if (!$value$plusargs("gap_laps=%d", alias_laps)) begin
      alias_laps = AliasLaps;
    end
    reset_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // reads of complete windows from both clients, unaligned, across block edges
    start_phase("reads", WatchdogCycles);
    write_until(4 * BlockLen + 40);
    open_window(0, 100, 900, 1'b1);
    wait_complete(0);
    expect_events(0, 1, 0);
    open_window(1, 245, 1000, 1'b1);
    wait_complete(1);
    fork
      read_window(0, 0, 104, 90, 1'b0);
      read_window(1, 1, 251, 90, 1'b0);
    join
    fork
      read_window(0, 1, 250, 5, 1'b0);
      read_window(1, 0, 101, 60, 1'b0);
      write_samples(200);
    join
    close_window(0, 1'b1);
    close_window(1, 1'b1);
    expect_events(0, 1, 0);
    expect_events(1, 1, 0);

    // a window opened a period ahead is kept through several wraps
    start_phase("window ahead", WatchdogCycles);
    base = next_sample + 40 * BlockLen + 77;
    open_window(2, base, base + 1130, 1'b1);
    write_until(base + 1000);
    expect_events(2, 0, 0);
    write_until(((base + 1130) | 7) + 1);
    wait_complete(2);
    expect_events(2, 1, 0);
    read_window(1, 2, base, 141, 1'b0);
    close_window(2, 1'b1);

    // a held window is dropped exactly when its first block is taken over
    start_phase("wrap", WatchdogCycles);
    held_first = (next_sample / BlockLen - 3) * BlockLen + 10;
    open_window(3, held_first, held_first + 600, 1'b1);
    wait_complete(3);
    write_until((held_first / BlockLen + 16) * BlockLen);
    expect_events(3, 1, 0);
    write_samples(1);
    expect_events(3, 1, 1);
    open_window(3, held_first, held_first + 600, 1'b0);
    expect_events(3, 0, 0);

    // overrun in the middle of a slow read
    start_phase("overrun during a read", WatchdogCycles);
    held_first = (next_sample / BlockLen - 14) * BlockLen;
    open_window(4, held_first, held_first + 1500, 1'b1);
    wait_complete(4);
    ready_percent[1] = 3;
    fork
      read_window(1, 4, held_first, 180, 1'b1);
      write_samples(3 * BlockLen);
    join
    ready_percent[1] = 40;
    expect_events(4, 1, 1);
    if (beats_seen[1] == 0) begin
      error("no beat before the overrun");
    end

    // the block being taken over in the cycle of the open is stale
    start_phase("stale", WatchdogCycles);
    held_first = (next_sample / BlockLen - 15) * BlockLen;
    write_until((next_sample / BlockLen + 1) * BlockLen);
    fork
      write_samples(1);
      begin
        @(negedge clk);
        @(negedge clk);
        open_window(5, held_first + 3, held_first + 700, 1'b0);
      end
    join
    expect_events(5, 0, 0);
    open_window(5, held_first + BlockLen + 3, held_first + 900, 1'b1);
    wait_complete(5);
    close_window(5, 1'b0);

    // a bad block drops the windows that cover it when they complete
    start_phase("bad block", WatchdogCycles);
    base = (next_sample / BlockLen + 2) * BlockLen;
    bad_from = base + 300;
    bad_to = base + 300;
    open_window(6, base, base + 700, 1'b1);
    open_window(7, base + 2 * BlockLen, base + 2 * BlockLen + 200, 1'b1);
    write_until(base + 4 * BlockLen);
    expect_events(6, 0, 1);
    expect_events(7, 1, 0);
    open_window(6, base + BlockLen + 10, base + BlockLen + 20, 1'b1);
    expect_events(6, 0, 1);
    close_window(7, 1'b1);

    // a kill cancels the reads of its slot, the window stays open
    start_phase("kill", WatchdogCycles);
    write_samples(7 * BlockLen);
    held_first = next_sample - 6 * BlockLen;
    open_window(0, held_first, held_first + 1400, 1'b1);
    wait_complete(0);
    ready_percent[0] = 20;
    fork
      read_window(0, 0, held_first, 170, 1'b1);
      begin
        repeat (60) @(negedge clk);
        kill = 8'b0000_0001;
        cancelled[0] = 1'b1;
        @(negedge clk);
        kill = '0;
      end
    join
    ready_percent[0] = 70;
    cancelled[0] = 1'b0;
    read_window(0, 0, held_first + 8, 10, 1'b0);
    close_window(0, 1'b0);

    // a held window outlives a stop shorter than the ring until its first slot is taken again
    start_phase("stop for 5 blocks", WatchdogCycles);
    held_first = (next_sample / BlockLen - 2) * BlockLen + 20;
    open_window(1, held_first, held_first + 300, 1'b1);
    wait_complete(1);
    next_sample = (next_sample / BlockLen + 5) * BlockLen;
    write_until((held_first / BlockLen + 16) * BlockLen);
    expect_events(1, 1, 0);
    write_samples(1);
    expect_events(1, 1, 1);

    // a stop of 300 blocks restarts the ring, which drops the windows over earlier samples at the
    // first sample, held or not, and keeps a window ahead of it
    start_phase("stop for 300 blocks", WatchdogCycles);
    held_first = (next_sample / BlockLen - 2) * BlockLen + 20;
    open_window(1, held_first, held_first + 300, 1'b1);
    wait_complete(1);
    base = (next_sample / BlockLen + 300) * BlockLen;
    open_window(2, base + 100, base + 1100, 1'b1);
    open_window(3, next_sample + 100, next_sample + 2000, 1'b1);
    next_sample = base;
    write_samples(1);
    expect_events(1, 1, 1);
    expect_events(3, 0, 1);
    open_window(4, held_first + 8, held_first + 200, 1'b0);
    write_until(base + 16 * BlockLen);
    expect_events(2, 1, 0);
    read_window(1, 2, base + 100, 120, 1'b0);
    close_window(2, 1'b1);

    // the timebase runs 2^32 samples on while the stream stops, and the stream resumes at the index
    // it stopped at, so only the timebase tells the ring that its samples belong to another time
    start_phase("stop for 2^32 samples", WatchdogCycles);
    write_until((next_sample / BlockLen + 1) * BlockLen + 40);
    held_first = next_sample - 3 * BlockLen;
    open_window(3, held_first, held_first + 500, 1'b1);
    wait_complete(3);
    timebase_jump += 64'd1 << 32;
    expect_events(3, 1, 1);
    base = (next_sample / BlockLen + 1) * BlockLen;
    open_window(4, held_first, held_first + 500, 1'b1);
    open_window(5, base + 20, base + 400, 1'b1);
    write_samples(1);
    expect_events(4, 0, 1);
    open_window(6, held_first, held_first + 500, 1'b0);
    write_until(base + 410);
    wait_complete(5);
    expect_events(5, 1, 0);
    read_window(0, 5, base + 20, 40, 1'b0);
    close_window(5, 1'b1);

    // the same jump between two samples, with no cycle free for the expiry, restarts the ring at
    // the second sample
    start_phase("timebase jump between two samples", WatchdogCycles);
    held_first = (next_sample / BlockLen - 1) * BlockLen + 10;
    open_window(1, held_first, held_first + 100, 1'b1);
    wait_complete(1);
    base = next_sample;
    fork
      write_samples(2);
      begin
        @(negedge clk);
        @(negedge clk);
        timebase_jump += 64'd1 << 32;
      end
    join
    expect_events(1, 1, 1);
    open_window(2, held_first, held_first + 100, 1'b0);
    open_window(3, base - 4, base + 30, 1'b1);
    write_until(base + 40);
    expect_events(3, 0, 1);
    base = (next_sample / BlockLen + 1) * BlockLen;
    open_window(4, base + 1, base + 30, 1'b1);
    write_until(base + 40);
    wait_complete(4);
    expect_events(4, 1, 0);
    read_window(1, 4, base + 1, 3, 1'b0);
    close_window(4, 1'b1);

    // samples of another decimation count other input samples, so a change expires the ring
    // D = 1 keeps timebase >> D near the sample index, which the two stops of 2^32 samples have
    // moved by 2^31 for D = 2
    start_phase("decimation change", WatchdogCycles);
    write_until((next_sample / BlockLen + 1) * BlockLen + 40);
    held_first = next_sample - BlockLen;
    open_window(5, held_first, held_first + 100, 1'b1);
    wait_complete(5);
    @(negedge clk);
    dec_stages = 3'd1;
    expect_events(5, 1, 1);
    write_samples(1);
    open_window(5, held_first, held_first + 100, 1'b0);
    @(negedge clk);
    dec_stages = 3'd0;
    write_samples(8 * BlockLen);

    // windows opened behind the stream, as search windows are
    start_phase("behind the stream", WatchdogCycles);
    write_until((next_sample / BlockLen + 1) * BlockLen + 3);
    base = next_sample;
    open_window(0, base - 1500, base - 700, 1'b1);
    wait_complete(0);
    expect_events(0, 1, 0);
    read_window(0, 0, base - 1497, 90, 1'b0);
    close_window(0, 1'b1);
    open_window(1, base - 3, base - 1, 1'b1);
    open_window(2, base - 2, base + 100, 1'b1);
    expect_events(1, 0, 0);
    write_until(base + 5);
    wait_complete(1);
    expect_events(1, 1, 0);
    write_until(base + 110);
    wait_complete(2);
    expect_events(2, 1, 0);
    read_window(0, 1, base - 3, 1, 1'b0);
    read_window(1, 2, base - 2, 12, 1'b0);
    close_window(1, 1'b1);
    close_window(2, 1'b1);

    // the ingress stops in the middle of a word and resumes three blocks on, so the word and the
    // skipped blocks are never written and no window over them may complete
    write_until((next_sample / BlockLen + 1) * BlockLen + 100);
    base = (next_sample / BlockLen) * BlockLen;
    next_sample = base + 3 * BlockLen + 40;
    write_samples(1);
    open_window(3, base + 120, base + 400, 1'b1);
    open_window(4, base + BlockLen + 10, base + 2 * BlockLen + 10, 1'b0);
    open_window(5, base + 3 * BlockLen + 20, base + 3 * BlockLen + 60, 1'b1);
    open_window(6, base + 4 * BlockLen + 8, base + 4 * BlockLen + 80, 1'b1);
    write_until(base + 4 * BlockLen + 100);
    expect_events(3, 0, 1);
    expect_events(4, 0, 0);
    expect_events(5, 0, 1);
    expect_events(6, 1, 0);
    read_window(1, 6, base + 4 * BlockLen + 8, 9, 1'b0);
    close_window(6, 1'b1);

    // reset in mid-traffic, then a sample and an open in the first cycle after it
    start_phase("reset", WatchdogCycles);
    fork
      write_samples(50);
      begin
        repeat (40) @(negedge clk);
        rst_n = 1'b0;
        timebase_jump = 0;
        repeat (3) @(negedge clk);
        if (complete != '0 || dropped != '0 || beat_valid != '0 || write_index != '0 || !idle) begin
          error("ring not cleared by reset");
        end
      end
    join
    reset_inputs();
    rst_n = 1'b1;
    next_sample = 5 * BlockLen;
    open_window(4, 5 * BlockLen + 2, 5 * BlockLen + 90, 1'b1);
    write_until(5 * BlockLen + 100);
    wait_complete(4);
    read_window(0, 4, 5 * BlockLen + 2, 11, 1'b0);
    close_window(4, 1'b1);

    // nothing before the first sample after reset exists
    start_phase("first sample after reset", WatchdogCycles);
    reset_ring(8 * BlockLen);
    open_window(5, 7 * BlockLen + 10, 7 * BlockLen + 300, 1'b1);
    open_window(6, 8 * BlockLen, 8 * BlockLen + 100, 1'b1);
    open_window(0, 8 * BlockLen - 4, 8 * BlockLen + 2, 1'b1);
    write_samples(3);
    open_window(7, 6 * BlockLen, 6 * BlockLen + 50, 1'b0);
    write_until(8 * BlockLen + 320);
    expect_events(5, 0, 1);
    expect_events(6, 1, 0);
    expect_events(7, 0, 0);
    expect_events(0, 0, 1);
    read_window(0, 6, 8 * BlockLen, 13, 1'b0);
    close_window(6, 1'b1);

    // windows across the wrap of the 32-bit index, overwrite and stale after it
    start_phase("index wrap", WatchdogCycles);
    wrap = 64'h1_0000_0000;
    reset_ring(wrap - 10 * BlockLen);
    write_until(wrap - 3 * BlockLen + 5);
    open_window(0, wrap - 2 * BlockLen + 17, wrap + 3 * BlockLen + 40, 1'b1);
    open_window(1, wrap - 9 * BlockLen + 3, wrap - 4 * BlockLen, 1'b1);
    wait_complete(1);
    expect_events(1, 1, 0);
    write_until(wrap + 3 * BlockLen + 40);
    expect_events(0, 0, 0);
    write_until(wrap + 3 * BlockLen + 48);
    wait_complete(0);
    expect_events(0, 1, 0);
    fork
      read_window(0, 0, wrap - 2 * BlockLen + 17, 160, 1'b0);
      read_window(1, 1, wrap - 9 * BlockLen + 3, 100, 1'b0);
    join
    close_window(0, 1'b1);
    write_until(wrap + 7 * BlockLen);
    expect_events(1, 1, 0);
    write_samples(1);
    expect_events(1, 1, 1);
    write_until(wrap + 7 * BlockLen + 30);
    open_window(2, wrap - 10 * BlockLen, wrap - 8 * BlockLen, 1'b0);
    open_window(3, wrap - 2 * BlockLen + 5, wrap + 2 * BlockLen + 9, 1'b1);
    wait_complete(3);
    expect_events(3, 1, 0);
    read_window(1, 3, wrap - 2 * BlockLen + 5, 129, 1'b0);
    close_window(3, 1'b0);

    // a stop of 3 x 2^30 samples expires the ring, and a window opened ahead of the stream before
    // it resumes waits for it, although in the 32-bit index it lies 2^30 behind the last sample
    held_first = next_sample - 2 * BlockLen;
    open_window(4, held_first, held_first + 100, 1'b1);
    wait_complete(4);
    next_sample = (next_sample / BlockLen + 3 * (64'd1 << 22)) * BlockLen;
    timebase_jump += 3 * (64'd1 << 30);
    expect_events(4, 1, 1);
    open_window(6, next_sample + 20, next_sample + 200, 1'b1);
    write_samples(1);
    open_window(5, next_sample + 7, next_sample + 300, 1'b1);
    write_until(next_sample + 320);
    wait_complete(5);
    expect_events(5, 1, 0);
    expect_events(6, 1, 0);
    read_window(0, 5, next_sample - 313, 30, 1'b0);
    read_window(1, 6, next_sample - 300, 20, 1'b0);
    close_window(5, 1'b1);
    close_window(6, 1'b1);

    // gaps skip the same slot in every lap of the ring, and empty it each time, so after 2^20 laps
    // the block 2^24 blocks on, whose number matches the one the slot held, is stale
    start_phase("gap laps", alias_laps * LapCycles + WatchdogCycles);
    reset_ring(20 * BlockLen);
    base = 21 * BlockLen;
    write_until(base + 15 * BlockLen);
    open_window(7, base + 10, base + 200, 1'b1);
    wait_complete(7);
    for (longint unsigned lap = 1; lap <= alias_laps; lap++) begin
      next_sample = base + 16 * lap * BlockLen - 1;
      write_samples(1);
      next_sample = base + (16 * lap + 1) * BlockLen;
      write_samples(1);
      if (lap == 1) begin
        expect_events(7, 1, 1);
      end
    end
    held_first = base + 16 * alias_laps * BlockLen;
    repeat (2) @(negedge clk);
    open_window(0, held_first + 10, held_first + 100, 1'b0);
    expect_events(0, 0, 0);

    repeat (10) @(negedge clk);
    if (!idle) begin
      error("ring not idle at the end");
    end
    $display("beats read: %0d and %0d", beats_seen[0], beats_seen[1]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
