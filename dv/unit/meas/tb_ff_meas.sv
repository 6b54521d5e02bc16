module tb_ff_meas;

  localparam ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild;
  localparam int unsigned MaxItems = 128;
  localparam int unsigned Fields = 21;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned HandItems = 32;
  localparam int unsigned WrapCells = 8;
  localparam int unsigned WrapNidBase = 900;
  localparam int unsigned Tolerance = 64;
  // FR2 search at 120 kHz with a 20 ms period, so s = 13 and P = 75 x 2^13
  localparam int unsigned WrapScs = 3;
  localparam int unsigned WrapPeriodCode = 2;
  localparam longint WrapPeriod = 75 * (64'd1 << 13);
  localparam longint Wrap = 64'h1_0000_0000;
  localparam longint Epoch = 64'd1 << 28;
  localparam longint Latency = 500;
  localparam int unsigned AgedNid = 950;
  localparam int unsigned AgedPhaseNid = 960;

  logic clk;
  logic rst_n;
  ff_pkg::ff_job_par_t job;
  ff_pkg::ff_time_t timebase;
  logic in_valid;
  logic in_ready;
  ff_pkg::ff_dmrs_res_t in_data;
  logic out_valid;
  logic out_ready;
  ff_pkg::ff_meas_res_t out_data;
  ff_pkg::ff_slot_mask_t kill;
  ff_pkg::ff_slot_mask_t hold;
  logic idle;

  int items[MaxItems][Fields];
  int num_items;
  int errors = 0;
  int cycle = 0;
  int outputs = 0;
  int current = 0;
  logic stall;
  int accepted_cycle;
  int offer_latency;
  int free_latency = -1;

  // SSBs with counts derived by hand: timings across the 32-bit wrap, extended timings of every
  // age, and other numerologies

  bit hand_phase = 1'b0;
  int hand_scs[HandItems];
  int hand_dec_stages[HandItems];
  bit hand_index_known[HandItems];
  int hand_nid[HandItems];
  longint hand_timing[HandItems];
  int hand_count[HandItems];
  int num_hand;
  int num_wrap;
  logic signed [15:0] hand_first;

  ff_meas #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_i      (job),
      .timebase_i (timebase),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_data),
      .kill_i     (kill),
      .hold_i     (hold),
      .idle_o     (idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    stall <= ($urandom % 3) == 0;
    if (cycle > Watchdog) begin
      $display("TEST FAILED watchdog at item %0d", current);
      $finish;
    end
  end

  assign out_ready = !stall;

  task automatic fail(input string text);
    errors++;
    $display("error: item %0d: %s", current, text);
  endtask

  function automatic bit phase_near(longint timing, longint last);
    longint offset;
    offset = (timing - last) % WrapPeriod;
    if (offset < 0) begin
      offset += WrapPeriod;
    end
    return offset <= Tolerance || WrapPeriod - offset <= Tolerance;
  endfunction

  task automatic add_hand(input int scs, input int dec_stages, input bit index_known, input int nid,
                          input longint timing, input int count);
    hand_scs[num_hand] = scs;
    hand_dec_stages[num_hand] = dec_stages;
    hand_index_known[num_hand] = index_known;
    hand_nid[num_hand] = nid;
    hand_timing[num_hand] = timing;
    hand_count[num_hand] = count;
    num_hand++;
  endtask

  task automatic add_wrap(input int nid, input longint timing);
    add_hand(WrapScs, 0, 1'b0, nid, timing, 0);
    num_wrap++;
  endtask

  // an item continues the entry of the last earlier item of its cell when their timings are near
  task automatic wrap_expectations();
    longint last_timing[WrapCells];
    int last_count[WrapCells];
    for (int c = 0; c < WrapCells; c++) begin
      last_count[c] = 0;
    end
    for (int i = 0; i < num_wrap; i++) begin
      int offset;
      offset = hand_nid[i] - WrapNidBase;
      if (last_count[offset] != 0 && phase_near(hand_timing[i], last_timing[offset])) begin
        hand_count[i] = last_count[offset] + 1;
      end else begin
        hand_count[i] = 1;
      end
      last_timing[offset] = hand_timing[i];
      last_count[offset]  = hand_count[i];
    end
  endtask

  // the first offer of each SSB, and no offer while its slot is held
  always @(posedge clk) begin
    if (rst_n && out_valid && (offer_latency < 0)) begin
      offer_latency <= cycle - accepted_cycle;
    end
    if (rst_n && out_valid && hold[out_data.dmrs.sss.demod.sync.cand.slot]) begin
      fail("output offered while its slot is held");
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && hand_phase) begin
      outputs <= outputs + 1;
      if (current == 0) begin
        hand_first = out_data.meas.rsrp;
      end
      if (out_data.meas.count != 8'(hand_count[current])
          || out_data.dmrs.sss.nid != 10'(hand_nid[current])
          || out_data.meas.rsrp != hand_first) begin
        fail($sformatf(
             "hand item: nid %0d count %0d rsrp %0d, expected %0d %0d %0d",
             out_data.dmrs.sss.nid,
             out_data.meas.count,
             $signed(
                 out_data.meas.rsrp
             ),
             hand_nid[current],
             hand_count[current],
             $signed(
                 hand_first
             )
             ));
      end
    end else if (rst_n && out_valid && out_ready) begin
      outputs <= outputs + 1;
      if (items[current][14] != 0) begin
        fail("output for a killed SSB");
      end else if (out_data.meas.rsrp != 16'(items[current][15])
                   || out_data.meas.rssi != 16'(items[current][16])
                   || out_data.meas.sinr != 16'(items[current][17])
                   || out_data.meas.count != 8'(items[current][18])
                   || out_data.dmrs.sss.nid != 10'(items[current][3])) begin
        fail($sformatf(
             "rsrp %0d rssi %0d sinr %0d count %0d, expected %0d %0d %0d %0d",
             $signed(
                 out_data.meas.rsrp
             ),
             $signed(
                 out_data.meas.rssi
             ),
             $signed(
                 out_data.meas.sinr
             ),
             out_data.meas.count,
             items[current][15],
             items[current][16],
             items[current][17],
             items[current][18]
             ));
      end
    end
  end

  initial begin
    string path;
    int fd;
    int n;
    int value;
    int outputs_before;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    kill = '0;
    hold = '0;
    job = '0;
    timebase = '0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST FAILED no +vectors");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED cannot open %s", path);
      $finish;
    end
    n = $fscanf(fd, "%d", num_items);
    for (int i = 0; i < num_items; i++) begin
      for (int f = 0; f < Fields; f++) begin
        n = $fscanf(fd, "%d", value);
        if (n != 1) begin
          $display("TEST FAILED malformed item %0d", i);
          $finish;
        end
        items[i][f] = value;
      end
    end
    $fclose(fd);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int i = 0; i < num_items; i++) begin
      current = i;
      outputs_before = outputs;
      job.scs = ff_pkg::ff_scs_e'(items[i][0]);
      job.lmax = ff_pkg::ff_lmax_e'(items[i][1]);
      job.period_code = 3'(items[i][2]);
      in_data = '0;
      in_data.sss.nid = 10'(items[i][3]);
      in_data.issb = 3'(items[i][4]);
      in_data.sss.demod.sync.fine_timing = 32'(items[i][5]);
      in_data.sss.demod.sync.cand.ssb_index_known = items[i][6] != 0;
      in_data.sss.demod.sync.cand.tracking = items[i][6] != 0;
      in_data.sss.demod.sync.cand.ssb_index = 6'(items[i][7]);
      in_data.sss.demod.sync.cand.slot = 3'(i % 8);
      in_data.signal_power = 32'(items[i][8]);
      in_data.noise_power = 32'(items[i][9]);
      in_data.power_exp = 6'(items[i][10]);
      in_data.sss.demod.re_exp = 6'(items[i][11]);
      in_data.sss.demod.rssi_energy = 32'(items[i][12]);
      in_data.sss.demod.rssi_exp = 4'(items[i][13]);
      timebase = ff_pkg::ff_time_t'(items[i][5]) + ff_pkg::ff_time_t'(Latency);
      if (items[i][19] != 0) begin
        hold = ff_pkg::ff_slot_mask_t'(1) << (i % 8);
      end else if (items[i][20] != 0) begin
        hold = ff_pkg::ff_slot_mask_t'(1) << ((i + 1) % 8);
      end
      in_valid = 1'b1;
      while (!in_ready) @(negedge clk);
      accepted_cycle = cycle;
      offer_latency  = -1;
      @(negedge clk);
      in_valid = 1'b0;
      if (items[i][19] != 0) begin
        // the latest kill of a duplicate, in the first cycle in which its hold is clear
        repeat (items[i][19]) @(negedge clk);
        if (outputs != outputs_before) fail("held SSB produced an output");
        hold = '0;
        if (items[i][14] != 0) begin
          kill = ff_pkg::ff_slot_mask_t'(1) << (i % 8);
          @(negedge clk);
          kill = '0;
          repeat (40) @(negedge clk);
          if (outputs != outputs_before) fail("SSB killed while held produced an output");
          if (!idle) fail("not idle after the kill");
        end else begin
          while (outputs == outputs_before) @(negedge clk);
        end
      end else if (items[i][14] != 0) begin
        repeat (3) @(negedge clk);
        kill = ff_pkg::ff_slot_mask_t'(1) << (i % 8);
        @(negedge clk);
        kill = '0;
        repeat (40) @(negedge clk);
        if (outputs != outputs_before) fail("killed SSB produced an output");
        if (!idle) fail("not idle after the kill");
      end else begin
        while (outputs == outputs_before) @(negedge clk);
        if (free_latency < 0) begin
          free_latency = offer_latency;
        end else if (offer_latency != free_latency) begin
          fail($sformatf("output offered %0d cycles after acceptance, expected %0d", offer_latency,
                         free_latency));
        end
      end
      hold = '0;
    end

    // FR2 search SSBs whose timings cross the wrap of the 32-bit index
    num_hand = 0;
    num_wrap = 0;
    for (int burst = 0; burst < 4; burst++) begin
      add_wrap(WrapNidBase, Wrap - 2 * WrapPeriod + 1000 + burst * WrapPeriod + (burst % 2) * 3);
    end
    add_wrap(WrapNidBase + 1, Wrap + 300);
    add_wrap(WrapNidBase + 1, Wrap + 305 - WrapPeriod);
    add_wrap(WrapNidBase + 2, Wrap - 500);
    add_wrap(WrapNidBase + 2, Wrap - 500 + WrapPeriod + Tolerance);
    add_wrap(WrapNidBase + 2, Wrap - 500 + 2 * WrapPeriod - 1);
    add_wrap(WrapNidBase + 3, Wrap - 40);
    add_wrap(WrapNidBase + 3, Wrap - 40 + WrapPeriod - Tolerance);
    add_wrap(WrapNidBase + 4, Wrap - 700);
    add_wrap(WrapNidBase + 4, Wrap - 700 + WrapPeriod + Tolerance + 1);
    wrap_expectations();

    // a tracked beam is kept apart by subcarrier spacing and by decimation
    add_hand(WrapScs, 0, 1'b1, AgedNid, 32 * Epoch + 5000, 1);
    add_hand(WrapScs, 0, 1'b1, AgedNid, 32 * Epoch + 5000 + WrapPeriod, 2);
    add_hand(4, 0, 1'b1, AgedNid, 32 * Epoch + 5000 + 2 * WrapPeriod, 1);
    add_hand(WrapScs, 1, 1'b1, AgedNid, 32 * Epoch + 5000 + 3 * WrapPeriod, 1);
    add_hand(WrapScs, 0, 1'b1, AgedNid, 32 * Epoch + 5000 + 4 * WrapPeriod, 3);

    // a beam by timing phase, continued from the next epoch, refused two epochs on, and refused
    // 2^32 samples on, where its 32-bit timing is the same
    add_hand(WrapScs, 0, 1'b0, AgedPhaseNid, 64 * Epoch + 7000, 1);
    add_hand(WrapScs, 0, 1'b0, AgedPhaseNid, 64 * Epoch + 7000 + 437 * WrapPeriod, 2);
    add_hand(WrapScs, 0, 1'b0, AgedPhaseNid, 64 * Epoch + 7000 + 1312 * WrapPeriod, 1);
    add_hand(WrapScs, 0, 1'b0, AgedPhaseNid, 64 * Epoch + 7000 + 1312 * WrapPeriod + Wrap, 1);
    add_hand(WrapScs, 0, 1'b0, AgedPhaseNid, 64 * Epoch + 7000 + 1412 * WrapPeriod + Wrap, 2);

    // a tracked beam after 2^30 samples
    add_hand(WrapScs, 0, 1'b1, AgedNid, 36 * Epoch + 5000 + 4 * WrapPeriod, 1);

    hand_phase = 1'b1;
    for (int i = 0; i < num_hand; i++) begin
      current = i;
      outputs_before = outputs;
      job.scs = ff_pkg::ff_scs_e'(hand_scs[i]);
      job.dec_stages = 3'(hand_dec_stages[i]);
      job.lmax = ff_pkg::Lmax64;
      job.period_code = 3'(WrapPeriodCode);
      in_data = '0;
      in_data.sss.nid = 10'(hand_nid[i]);
      in_data.issb = 3'd2;
      in_data.sss.demod.sync.fine_timing = 32'(hand_timing[i]);
      in_data.sss.demod.sync.cand.ssb_index_known = hand_index_known[i];
      in_data.sss.demod.sync.cand.tracking = hand_index_known[i];
      in_data.sss.demod.sync.cand.ssb_index = 6'd5;
      in_data.sss.demod.sync.cand.slot = 3'(i % 8);
      in_data.signal_power = 32'd5_000_000;
      in_data.noise_power = 32'd400_000;
      in_data.power_exp = 6'd20;
      in_data.sss.demod.re_exp = 6'd9;
      in_data.sss.demod.rssi_energy = 32'd90_000_000;
      in_data.sss.demod.rssi_exp = 4'd3;
      timebase = ff_pkg::ff_time_t'((hand_timing[i] << hand_dec_stages[i]) + Latency);
      in_valid = 1'b1;
      while (!in_ready) @(negedge clk);
      @(negedge clk);
      in_valid = 1'b0;
      while (outputs == outputs_before) @(negedge clk);
    end
    hand_phase = 1'b0;

    repeat (4) @(negedge clk);
    if (!idle) fail("not idle at the end");
    $display("%0d SSBs checked from the model, %0d by hand, %0d of them across the index wrap",
             num_items, num_hand, num_wrap);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
