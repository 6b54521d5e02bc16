module tb_ff_meas;

  localparam ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild;
  localparam int unsigned MaxItems = 128;
  localparam int unsigned Fields = 19;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned WrapItems = 16;
  localparam int unsigned WrapCells = 8;
  localparam int unsigned WrapNidBase = 900;
  localparam int unsigned Tolerance = 64;
  // FR2 search at 120 kHz with a 20 ms period, so s = 13 and P = 75 x 2^13
  localparam int unsigned WrapScs = 3;
  localparam int unsigned WrapPeriodCode = 2;
  localparam longint WrapPeriod = 75 * (64'd1 << 13);
  localparam longint Wrap = 64'h1_0000_0000;

  logic clk;
  logic rst_n;
  ff_pkg::ff_job_par_t job;
  logic in_valid;
  logic in_ready;
  ff_pkg::ff_dmrs_res_t in_data;
  logic out_valid;
  logic out_ready;
  ff_pkg::ff_meas_res_t out_data;
  ff_pkg::ff_slot_mask_t kill;
  logic idle;

  int items[MaxItems][Fields];
  int num_items;
  int errors = 0;
  int cycle = 0;
  int outputs = 0;
  int current = 0;
  logic stall;

  // timings across the 32-bit wrap, unwrapped here, with counts from the matching rule
  bit wrap_phase = 1'b0;
  longint wrap_timing[WrapItems];
  int wrap_nid[WrapItems];
  int wrap_count[WrapItems];
  int num_wrap;
  logic signed [15:0] wrap_first;

  ff_meas #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_i      (job),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_data),
      .kill_i     (kill),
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

  task automatic add_wrap(input int nid, input longint timing);
    wrap_nid[num_wrap] = nid;
    wrap_timing[num_wrap] = timing;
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
      offset = wrap_nid[i] - WrapNidBase;
      if (last_count[offset] != 0 && phase_near(wrap_timing[i], last_timing[offset])) begin
        wrap_count[i] = last_count[offset] + 1;
      end else begin
        wrap_count[i] = 1;
      end
      last_timing[offset] = wrap_timing[i];
      last_count[offset]  = wrap_count[i];
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && wrap_phase) begin
      outputs <= outputs + 1;
      if (current == 0) begin
        wrap_first = out_data.meas.rsrp;
      end
      if (out_data.meas.count != 8'(wrap_count[current])
          || out_data.dmrs.sss.nid != 10'(wrap_nid[current])
          || out_data.meas.rsrp != wrap_first) begin
        fail($sformatf(
             "wrap item: nid %0d count %0d rsrp %0d, expected %0d %0d %0d",
             out_data.dmrs.sss.nid,
             out_data.meas.count,
             $signed(
                 out_data.meas.rsrp
             ),
             wrap_nid[current],
             wrap_count[current],
             $signed(
                 wrap_first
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
    job = '0;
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
      in_valid = 1'b1;
      while (!in_ready) @(negedge clk);
      @(negedge clk);
      in_valid = 1'b0;
      if (items[i][14] != 0) begin
        repeat (3) @(negedge clk);
        kill = ff_pkg::ff_slot_mask_t'(1) << (i % 8);
        @(negedge clk);
        kill = '0;
        repeat (40) @(negedge clk);
        if (outputs != outputs_before) fail("killed SSB produced an output");
        if (!idle) fail("not idle after the kill");
      end else begin
        while (outputs == outputs_before) @(negedge clk);
      end
    end

    // FR2 search SSBs whose timings cross the wrap of the 32-bit index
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
    wrap_phase = 1'b1;
    for (int i = 0; i < num_wrap; i++) begin
      current = i;
      outputs_before = outputs;
      job.scs = ff_pkg::ff_scs_e'(WrapScs);
      job.lmax = ff_pkg::Lmax64;
      job.period_code = 3'(WrapPeriodCode);
      in_data = '0;
      in_data.sss.nid = 10'(wrap_nid[i]);
      in_data.issb = 3'd2;
      in_data.sss.demod.sync.fine_timing = 32'(wrap_timing[i]);
      in_data.sss.demod.sync.cand.slot = 3'(i % 8);
      in_data.signal_power = 32'd5_000_000;
      in_data.noise_power = 32'd400_000;
      in_data.power_exp = 6'd20;
      in_data.sss.demod.re_exp = 6'd9;
      in_data.sss.demod.rssi_energy = 32'd90_000_000;
      in_data.sss.demod.rssi_exp = 4'd3;
      in_valid = 1'b1;
      while (!in_ready) @(negedge clk);
      @(negedge clk);
      in_valid = 1'b0;
      while (outputs == outputs_before) @(negedge clk);
    end
    wrap_phase = 1'b0;

    repeat (4) @(negedge clk);
    if (!idle) fail("not idle at the end");
    $display("%0d SSBs checked, %0d across the index wrap", num_items, num_wrap);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
