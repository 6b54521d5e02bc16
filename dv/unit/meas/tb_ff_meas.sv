module tb_ff_meas;

  localparam ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild;
  localparam int unsigned MaxItems = 128;
  localparam int unsigned Fields = 19;
  localparam int unsigned Watchdog = 100000;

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

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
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
    repeat (4) @(negedge clk);
    if (!idle) fail("not idle at the end");
    $display("%0d SSBs checked", num_items);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
