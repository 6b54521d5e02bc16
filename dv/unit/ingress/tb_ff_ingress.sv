module tb_ff_ingress;

  localparam ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild;
  localparam int unsigned NumAnt = ff_pkg::cfg_num_ant(Cfg);
  localparam int unsigned TdataW = ff_pkg::cfg_tdata_width(Cfg);
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned DrainCycles = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // stimulus
  logic run;
  logic beat_valid;
  logic [TdataW-1:0] beat_data;
  ff_pkg::ff_time_t beat_index;
  ff_pkg::ff_job_par_t job;
  logic [2:0] headroom;

  // DUT outputs
  logic sample_valid;
  ff_pkg::ff_ssb_sample_t sample;
  logic search_valid;
  ff_pkg::ff_search_sample_t search;
  logic drop;
  logic [2:0] saturation_count;
  logic idle;

  ff_ingress #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_i             (job),
      .headroom_i        (headroom),
      .run_i             (run),
      .beat_valid_i      (beat_valid),
      .beat_data_i       (beat_data),
      .beat_index_i      (beat_index),
      .sample_valid_o    (sample_valid),
      .sample_o          (sample),
      .search_valid_o    (search_valid),
      .search_o          (search),
      .drop_o            (drop),
      .saturation_count_o(saturation_count),
      .idle_o            (idle)
  );

  // the stream interface sees the same beats as a bus
  ff_pkg::ff_axis_req_t axis_req;
  ff_pkg::ff_axis_rsp_t axis_rsp;
  logic stream_valid;
  logic [TdataW-1:0] stream_data;
  ff_pkg::ff_time_t stream_index;
  ff_pkg::ff_time_t timebase;

  always_comb begin
    axis_req        = '0;
    axis_req.tvalid = beat_valid;
    axis_req.tdata  = beat_data;
  end

  ff_stream_in #(
      .Cfg(Cfg)
  ) u_stream (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .s_axis_req_i(axis_req),
      .s_axis_rsp_o(axis_rsp),
      .beat_valid_o(stream_valid),
      .beat_data_o (stream_data),
      .beat_index_o(stream_index),
      .timebase_o  (timebase)
  );

  // scaling stage on its own, driven with chosen chain values
  localparam int unsigned VectorW = 16;
  typedef logic [VectorW-1:0] vector_t;

  logic scale_valid;
  ff_ingress_pkg::ff_iq18_t [NumAnt-1:0] scale_data;
  ff_pkg::ff_bexp_t scale_exp;
  vector_t scale_number;
  logic scale_out_valid;
  ff_pkg::ff_iq10_t [NumAnt-1:0] scale_mantissa;
  vector_t scale_out_number;
  logic [1:0] scale_saturated;
  ff_pkg::ff_clip_t scale_clip;
  logic scale_busy;
  int scale_re[NumAnt];
  int scale_im[NumAnt];
  logic [ff_pkg::RingSampleW-1:0] scale_out_re[NumAnt];
  logic [ff_pkg::RingSampleW-1:0] scale_out_im[NumAnt];

  // Lanes pass through unpacked arrays and whole elements. Icarus takes no variable index into
  // a packed array and mishandles member selects on a packed dimension of one.
  for (genvar a = 0; a < NumAnt; a++) begin : g_scale_lanes
    ff_ingress_pkg::ff_iq18_t lane_in;
    ff_pkg::ff_iq10_t lane_out;

    assign lane_in.re      = ff_ingress_pkg::ChainW'(scale_re[a]);
    assign lane_in.im      = ff_ingress_pkg::ChainW'(scale_im[a]);
    assign scale_data[a]   = lane_in;
    assign lane_out        = scale_mantissa[a];
    assign scale_out_re[a] = lane_out.re;
    assign scale_out_im[a] = lane_out.im;
  end

  ff_ingress_scale #(
      .NumAnt(NumAnt),
      .meta_t(vector_t)
  ) u_scale (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (scale_valid),
      .data_i     (scale_data),
      .exp_i      (scale_exp),
      .meta_i     (scale_number),
      .valid_o    (scale_out_valid),
      .mantissa_o (scale_mantissa),
      .meta_o     (scale_out_number),
      .saturated_o(scale_saturated),
      .clip_o     (scale_clip),
      .busy_o     (scale_busy)
  );

  int log_fd;
  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned low_count = 0;
  longint unsigned stream_beats = 0;
  logic [TdataW-1:0] last_data;
  logic accepted_q = 1'b0;
  ff_pkg::ff_time_t accepted_index_q;
  longint unsigned accepted_low_q;

  function automatic int value(input logic [ff_pkg::RingSampleW-1:0] field);
    return int'($signed(field));
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED %s", reason);
    $finish;
  endtask

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      fail("watchdog");
    end
  end

  // beats taken by the ingress, resolved against drop_o one cycle later
  always @(posedge clk) begin
    accepted_q       <= rst_n && beat_valid && run && dut.awake_q;
    accepted_index_q <= beat_index;
    accepted_low_q   <= low_count;
    if (rst_n && !run) begin
      low_count <= low_count + 1;
    end
  end

  always @(negedge clk) begin
    string line;
    if (accepted_q) begin
      $fdisplay(log_fd, "R %012x %0d %0d", accepted_index_q, !drop, accepted_low_q);
      if (drop) begin
        $fdisplay(log_fd, "D");
      end
    end else if (drop) begin
      errors++;
      $display("drop without an accepted beat at cycle %0d", cycle);
    end
    if (sample_valid) begin
      if (NumAnt == 2) begin
        $fdisplay(log_fd, "O %08x %0d %0d %0d %0d %0d %0d", sample.index, sample.exp, sample.bad,
                  value(sample.sample[0].re), value(sample.sample[0].im), value(sample.sample[1].re
                  ), value(sample.sample[1].im));
      end else begin
        $fdisplay(log_fd, "O %08x %0d %0d %0d %0d", sample.index, sample.exp, sample.bad, value(
                  sample.sample[0].re), value(sample.sample[0].im));
      end
    end
    if (search_valid) begin
      if (NumAnt == 2) begin
        $fdisplay(log_fd, "Q %08x %0d %0d %0d %0d %0d %0d", search.index, search.exp, search.clip,
                  value(search.sample[0].re), value(search.sample[0].im), value(search.sample[1].re
                  ), value(search.sample[1].im));
      end else begin
        $fdisplay(log_fd, "Q %08x %0d %0d %0d %0d", search.index, search.exp, search.clip, value(
                  search.sample[0].re), value(search.sample[0].im));
      end
    end
    if (saturation_count != 0) begin
      $fdisplay(log_fd, "C %0d", saturation_count);
    end
    if (scale_out_valid) begin
      line = $sformatf("K %0d %0d %0d", scale_out_number, scale_clip, scale_saturated);
      for (int a = 0; a < NumAnt; a++) begin
        line = {line, $sformatf(" %0d %0d", value(scale_out_re[a]), value(scale_out_im[a]))};
      end
      $fdisplay(log_fd, "%s", line);
    end
    if (rst_n && (sample_valid || search_valid) && NumAnt == 1 &&
        (sample.sample[1] != '0 || search.sample[1] != '0)) begin
      errors++;
      $display("antenna 1 lanes not zero without RX2");
    end
  end

  // stream interface: tready, beat register and timebase
  always @(posedge clk) begin
    if (!rst_n) begin
      if (axis_rsp.tready !== 1'b0) begin
        errors++;
        $display("tready high in reset");
      end
      stream_beats <= 0;
    end else begin
      if (axis_rsp.tready !== 1'b1) begin
        errors++;
        $display("tready low out of reset at cycle %0d", cycle);
      end
      if (stream_valid) begin
        if (stream_data !== last_data || stream_index != ff_pkg::ff_time_t'(2 * (stream_beats - 1)))
        begin
          errors++;
          $display("stream beat %0d wrong", stream_beats - 1);
        end
      end
      if (timebase != ff_pkg::ff_time_t'(2 * stream_beats)) begin
        errors++;
        $display("timebase %0d after %0d beats", timebase, stream_beats);
      end
      if (beat_valid) begin
        stream_beats <= stream_beats + 1;
        last_data    <= beat_data;
      end
    end
  end

  task automatic idle_cycle(input logic run_level);
    @(negedge clk);
    beat_valid = 1'b0;
    run        = run_level;
  endtask

  task automatic drain();
    int waited;
    idle_cycle(1'b0);
    waited = 0;
    while (!idle) begin
      idle_cycle(1'b0);
      waited++;
      if (waited > DrainCycles) begin
        fail("ingress not idle after the run");
      end
    end
    repeat (4) idle_cycle(1'b0);
  endtask

  initial begin
    string stim_path;
    string log_path;
    string tag;
    int fd;
    int number;
    int dec;
    int step;
    int floor_exp;
    int room;
    int idle_cycles;
    int run_level;
    int shift;
    logic [47:0] index;
    logic [127:0] data;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("log=%s", log_path)) begin
      fail("missing +stim or +log");
    end
    fd = $fopen(stim_path, "r");
    log_fd = $fopen(log_path, "w");
    if (fd == 0 || log_fd == 0) begin
      fail("cannot open the stimulus or the log");
    end

    // delays that the sequencer takes from the package
    for (int d = 0; d <= 6; d++) begin
      $fdisplay(log_fd, "G %0d %0d %0d", d, ff_ingress_pkg::group_delay(3'(d)),
                ff_ingress_pkg::warmup_samples(3'(d)));
    end

    job = '0;
    headroom = 3'd1;
    scale_valid = 1'b0;
    for (int a = 0; a < NumAnt; a++) begin
      scale_re[a] = 0;
      scale_im[a] = 0;
    end
    scale_exp = '0;
    scale_number = '0;
    run = 1'b0;
    beat_valid = 1'b0;
    beat_data = '0;
    beat_index = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    forever begin
      if ($fscanf(fd, "%s", tag) != 1) begin
        fail("stimulus ends without X");
      end
      if (tag == "S") begin
        void'($fscanf(fd, "%d %d %h %d %d", number, dec, step, floor_exp, room));
        job.dec_stages = 3'(dec);
        job.nco_step = step;
        job.exp_floor = 4'(floor_exp);
        headroom = 3'(room);
        $fdisplay(log_fd, "S %0d", number);
        $display("scenario %0d at cycle %0d", number, cycle);
      end else if (tag == "B") begin
        void'($fscanf(fd, "%d %d %h %h", idle_cycles, run_level, index, data));
        repeat (idle_cycles) idle_cycle(run_level[0]);
        @(negedge clk);
        run        = run_level[0];
        beat_valid = 1'b1;
        beat_index = ff_pkg::ff_time_t'(index);
        beat_data  = data[TdataW-1:0];
      end else if (tag == "K") begin
        void'($fscanf(fd, "%d %d", number, shift));
        @(negedge clk);
        for (int a = 0; a < NumAnt; a++) begin
          void'($fscanf(fd, "%d %d", scale_re[a], scale_im[a]));
        end
        scale_valid  = 1'b1;
        scale_exp    = ff_pkg::ff_bexp_t'(shift);
        scale_number = vector_t'(number);
        @(negedge clk);
        scale_valid = 1'b0;
      end else if (tag == "E") begin
        drain();
      end else if (tag == "X") begin
        break;
      end else begin
        fail({"unknown stimulus line ", tag});
      end
    end

    // reset in mid-traffic, then a beat in the first cycle after it
    $fdisplay(log_fd, "S -1");
    job.dec_stages = 3'd1;
    for (int beat = 0; beat < 300; beat++) begin
      @(negedge clk);
      run        = 1'b1;
      beat_valid = 1'b1;
      beat_index = ff_pkg::ff_time_t'(2 * beat);
      beat_data  = {TdataW{1'b1}} ^ TdataW'(beat);
      if (beat == 200) begin
        rst_n = 1'b0;
      end
      if (beat == 203) begin
        rst_n = 1'b1;
      end
      if (beat > 200 && beat <= 203) begin
        if (sample_valid || search_valid || drop || !idle) begin
          fail("ingress active in reset");
        end
      end
    end
    drain();

    $fclose(log_fd);
    if (errors != 0) begin
      $display("TEST FAILED %0d testbench errors", errors);
    end else begin
      $display("SIM DONE");
    end
    $finish;
  end

endmodule
