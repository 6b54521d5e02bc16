module tb_ff_demod;

  import ff_pkg::*;

`ifdef FF_BUILD_MIN
  localparam ff_cfg_t Cfg = FfCfgMin;
`else
  localparam ff_cfg_t Cfg = FfCfgFull;
`endif
  localparam int unsigned NumAnt = cfg_num_ant(Cfg);
  localparam int unsigned MaxSamples = 2048;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned ReqLatency = 3;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned BudgetCycles = 1500;
  localparam int unsigned QuietCycles = 200;
  localparam int unsigned MetricInvariant = 127;

  logic clk;
  logic rst_n;
  ff_job_par_t job;
  ff_thresholds_t thr;
  logic sync_valid;
  logic sync_ready;
  ff_sync_res_t sync;
  logic rd_req_valid;
  logic rd_req_ready;
  ff_ring_rd_req_t rd_req;
  logic rd_valid;
  logic rd_ready;
  ff_ring_rd_beat_t rd_beat;
  logic [1:0] fft_in_valid;
  logic [1:0] fft_in_ready;
  ff_fft_beat_t [1:0] fft_in_beat;
  logic [1:0] fft_out_valid;
  logic [1:0] fft_out_ready;
  ff_fft_beat_t fft_out_beat;
  logic fft_idle;
  logic fft_active;
  logic release_valid;
  ff_slot_t release_slot;
  logic rebuf_wr_valid;
  ff_rebuf_req_t rebuf_wr;
  logic res_valid;
  logic res_ready;
  ff_demod_res_t res;
  logic [2:0] rebuf_free;
  ff_slot_mask_t kill;
  logic idle;
  logic sss_valid;
  ff_rebuf_req_t sss_req;
  ff_iq16_t [7:0] sss_rdata;
  ff_iq16_t [7:0] dmrs_rdata;
  ff_fft_beat_t demod_fft_in;

  ff_demod #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (job),
      .thr_i           (thr),
      .sync_valid_i    (sync_valid),
      .sync_ready_o    (sync_ready),
      .sync_i          (sync),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_o        (rd_req),
      .rd_valid_i      (rd_valid),
      .rd_ready_o      (rd_ready),
      .rd_beat_i       (rd_beat),
      .fft_in_valid_o  (fft_in_valid[1]),
      .fft_in_ready_i  (fft_in_ready[1]),
      .fft_in_beat_o   (demod_fft_in),
      .fft_out_valid_i (fft_out_valid[1]),
      .fft_out_ready_o (fft_out_ready[1]),
      .fft_out_beat_i  (fft_out_beat),
      .release_valid_o (release_valid),
      .release_slot_o  (release_slot),
      .rebuf_wr_valid_o(rebuf_wr_valid),
      .rebuf_wr_o      (rebuf_wr),
      .res_valid_o     (res_valid),
      .res_ready_i     (res_ready),
      .res_o           (res),
      .rebuf_free_i    (rebuf_free),
      .kill_i          (kill),
      .idle_o          (idle)
  );

  assign fft_in_valid[0]  = 1'b0;
  assign fft_in_beat      = {demod_fft_in, {$bits(ff_fft_beat_t) {1'b0}}};
  assign fft_out_ready[0] = 1'b1;

  ff_fft #(
      .NumClients(2)
  ) u_fft (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(1'b0),
      .in_valid_i (fft_in_valid),
      .in_ready_o (fft_in_ready),
      .in_beat_i  (fft_in_beat),
      .out_valid_o(fft_out_valid),
      .out_ready_i(fft_out_ready),
      .out_beat_o (fft_out_beat),
      .idle_o     (fft_idle),
      .active_o   (fft_active)
  );

  ff_rebuf #(
      .Cfg(Cfg)
  ) u_rebuf (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .wr_valid_i  (rebuf_wr_valid),
      .wr_i        (rebuf_wr),
      .sss_valid_i (sss_valid),
      .sss_req_i   (sss_req),
      .sss_rdata_o (sss_rdata),
      .dmrs_valid_i(1'b0),
      .dmrs_req_i  ('0),
      .dmrs_rdata_o(dmrs_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  integer sample_exp[MaxSamples];
  integer sample_re[2][MaxSamples];
  integer sample_im[2][MaxSamples];
  integer expect_word[256];
  integer expect_re[256][8];
  integer expect_im[256][8];
  integer case_first;
  integer case_length;
  integer window_first;
  integer window_last;
  integer errors;
  integer cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // ring model, in-order beats of word-aligned requests
  integer req_slot[ReqDepth];
  integer req_start[ReqDepth];
  integer req_words[ReqDepth];
  integer req_time[ReqDepth];
  integer req_count;
  integer req_head;
  integer req_tail;
  integer beat_word;
  integer beat_re[2][8];
  integer beat_im[2][8];
  integer beat_exp[8];
  integer gap_percent;
  integer ready_percent;
  logic [SlotW-1:0] beat_slot;
  logic beat_last;

  // Icarus cannot drive a member of one element of a packed struct array, so
  // the beat is assembled as a flat vector.
  logic [MaxAnt-1:0][7:0][2*RingSampleW-1:0] beat_samples;
  logic [7:0][BlockExpW-1:0] beat_exps;

  for (genvar a = 0; a < MaxAnt; a++) begin : g_beat_ant
    for (genvar i = 0; i < 8; i++) begin : g_beat_lane
      assign beat_samples[a][i] = {RingSampleW'(beat_im[a][i]), RingSampleW'(beat_re[a][i])};
    end
  end
  for (genvar i = 0; i < 8; i++) begin : g_beat_exp
    assign beat_exps[i] = BlockExpW'(beat_exp[i]);
  end
  assign rd_beat.sample = beat_samples;
  assign rd_beat.exp    = beat_exps;
  assign rd_beat.slot   = beat_slot;
  assign rd_beat.last   = beat_last;

  task automatic load_beat(input integer start, input integer word);
    integer index;
    for (int i = 0; i < 8; i++) begin
      index = start + 8 * word + i - case_first;
      if (index < 0 || index >= case_length) begin
        $display("read of sample %0d outside the case data", start + 8 * word + i);
        errors = errors + 1;
        index  = 0;
      end
      beat_exp[i] <= sample_exp[index];
      for (int a = 0; a < 2; a++) begin
        beat_re[a][i] <= sample_re[a][index];
        beat_im[a][i] <= sample_im[a][index];
      end
    end
  endtask

  integer release_count;

  always @(posedge clk) begin
    integer push;
    integer pop;
    logic   serve;
    if (!rst_n) begin
      req_count    <= 0;
      req_head     <= 0;
      req_tail     <= 0;
      rd_valid     <= 1'b0;
      rd_req_ready <= 1'b0;
      beat_word    <= 0;
    end else begin
      rd_req_ready <= ($urandom % 100) < ready_percent && req_count < ReqDepth - 1;
      push = (rd_req_valid && rd_req_ready) ? 1 : 0;
      pop  = 0;
      if (release_valid) begin
        release_count = release_count + 1;
      end
      if (kill != '0) begin
        req_count <= 0;
        req_head  <= 0;
        req_tail  <= 0;
        rd_valid  <= 1'b0;
        beat_word <= 0;
      end else begin
        if (push != 0) begin
          if (rd_req.start % 8 != 0 || rd_req.words == 0) begin
            $display("malformed ring request start %0d words %0d", rd_req.start, rd_req.words);
            errors = errors + 1;
          end
          if ($signed(
                  rd_req.start
              ) < (window_first & ~7) || $signed(
                  rd_req.start
              ) + 8 * $signed(
                  {1'b0, rd_req.words}
              ) - 1 > (window_last | 7)) begin
            $display("ring request %0d+%0d words outside window %0d..%0d", rd_req.start,
                     rd_req.words, window_first, window_last);
            errors = errors + 1;
          end
          if (release_count != 0) begin
            $display("ring request after the window release");
            errors = errors + 1;
          end
          req_slot[req_tail]  <= rd_req.slot;
          req_start[req_tail] <= rd_req.start;
          req_words[req_tail] <= rd_req.words;
          req_time[req_tail]  <= cycle;
          req_tail            <= (req_tail + 1) % ReqDepth;
        end
        if (rd_valid && rd_ready) begin
          rd_valid <= 1'b0;
        end
        serve = (!rd_valid || rd_ready) && req_count > 0 && cycle >= req_time[req_head] + ReqLatency
             && ($urandom % 100) >= gap_percent;
        if (serve) begin
          load_beat(req_start[req_head], beat_word);
          beat_slot <= SlotW'(req_slot[req_head]);
          beat_last <= beat_word == req_words[req_head] - 1;
          rd_valid  <= 1'b1;
          if (beat_word == req_words[req_head] - 1) begin
            beat_word <= 0;
            req_head  <= (req_head + 1) % ReqDepth;
            pop = 1;
          end else begin
            beat_word <= beat_word + 1;
          end
        end
        req_count <= req_count + push - pop;
      end
    end
  end

  // outcomes
  integer outcome_res;
  integer outcome_cycle;
  ff_demod_res_t seen_res;

  always @(posedge clk) begin
    if (rst_n) begin
      if (res_valid && res_ready) begin
        outcome_res <= outcome_res + 1;
        seen_res    <= res;
      end
      if (res_valid && outcome_cycle < 0) begin
        outcome_cycle <= cycle;
      end
    end
  end

  always @(posedge clk) begin
    res_ready <= ($urandom % 100) < 60;
  end

  integer file;
  integer num_cases;
  integer scanned;
  integer c_kill;
  integer c_slot;
  integer c_nid2;
  integer c_timing;
  integer c_cfo;
  integer c_advance;
  integer c_phase;
  integer c_invariant;
  integer c_re_exp;
  integer c_metric;
  integer c_rssi;
  integer c_rssi_exp;
  integer c_words;
  integer max_cycles;

  task automatic read_case();
    integer v[17];
    scanned = $fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        c_kill,
        c_slot,
        c_nid2,
        window_first,
        window_last,
        c_timing,
        c_cfo,
        c_advance,
        c_phase,
        c_invariant,
        c_re_exp,
        c_metric,
        c_rssi,
        c_rssi_exp,
        case_first,
        case_length,
        c_words
    );
    if (scanned != 17 || case_length > MaxSamples || c_words > 256) begin
      $display("TEST FAILED case file header unreadable");
      $finish;
    end
    for (int n = 0; n < case_length; n++) begin
      scanned = $fscanf(file, "%d %d %d %d %d\n", v[0], v[1], v[2], v[3], v[4]);
      if (scanned != 5) begin
        $display("TEST FAILED case file sample line unreadable");
        $finish;
      end
      sample_exp[n]   = v[0];
      sample_re[0][n] = v[1];
      sample_im[0][n] = v[2];
      sample_re[1][n] = v[3];
      sample_im[1][n] = v[4];
    end
    for (int w = 0; w < c_words; w++) begin
      scanned = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7],
          v[8],
          v[9],
          v[10],
          v[11],
          v[12],
          v[13],
          v[14],
          v[15],
          v[16]
      );
      if (scanned != 17) begin
        $display("TEST FAILED case file RE line unreadable");
        $finish;
      end
      expect_word[w] = v[0];
      for (int e = 0; e < 8; e++) begin
        expect_re[w][e] = v[1+2*e];
        expect_im[w][e] = v[2+2*e];
      end
    end
  endtask

  // read back every written word through the SSS port, two cycles per read
  task automatic check_buffer(input integer number, input integer buffer);
    integer mismatches;
    mismatches = 0;
    for (int w = 0; w < c_words; w++) begin
      @(negedge clk);
      sss_valid      = 1'b1;
      sss_req        = '0;
      sss_req.buffer = ff_rebuf_t'(buffer);
      sss_req.addr   = 8'(expect_word[w]);
      @(negedge clk);
      sss_valid = 1'b0;
      @(negedge clk);
      for (int e = 0; e < 8; e++) begin
        if ($signed(
                sss_rdata[e].re
            ) != expect_re[w][e] || $signed(
                sss_rdata[e].im
            ) != expect_im[w][e]) begin
          if (mismatches < 4) begin
            $display("case %0d: word %0d element %0d got %0d %0d expected %0d %0d", number,
                     expect_word[w], e, $signed(sss_rdata[e].re), $signed(sss_rdata[e].im),
                     expect_re[w][e], expect_im[w][e]);
          end
          mismatches = mismatches + 1;
        end
      end
    end
    if (mismatches != 0) begin
      $display("case %0d: %0d RE mismatches", number, mismatches);
      errors = errors + 1;
    end
  endtask

  task automatic drive_case(input integer number);
    integer start_cycle;
    integer wait_cycles;
    sync                   = '0;
    sync.cand.slot         = SlotW'(c_slot);
    sync.cand.nid2         = 2'(c_nid2);
    sync.cand.window_first = window_first;
    sync.cand.window_last  = window_last;
    sync.fine_timing       = c_timing;
    sync.cfo               = CfoW'(c_cfo);
    sync.pss_quality       = 16'(number);
    thr                    = '0;
    thr.fft_advance        = 5'(c_advance);
    job                    = '0;
    job.symbol_phase_step  = 16'(c_phase);
    outcome_res            = 0;
    outcome_cycle          = -1;
    release_count          = 0;
    @(negedge clk);
    sync_valid = 1'b1;
    @(posedge clk);
    while (!sync_ready) @(posedge clk);
    start_cycle = cycle;
    @(negedge clk);
    sync_valid  = 1'b0;
    sync        = '0;
    wait_cycles = 0;
    while (outcome_res == 0 && wait_cycles < 4 * BudgetCycles) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
      if (c_kill != 0 && wait_cycles == c_kill) begin
        kill = '0;
        kill[c_slot] = 1'b1;
        @(negedge clk);
        kill = '0;
        repeat (QuietCycles) @(negedge clk);
        if (outcome_res != 0 || res_valid) begin
          $display("case %0d: result after the kill", number);
          errors = errors + 1;
        end
        if (release_count != 0) begin
          $display("case %0d: window released although killed before the last read", number);
          errors = errors + 1;
        end
        if (!idle || !sync_ready) begin
          $display("case %0d: demodulator not idle and ready after the kill", number);
          errors = errors + 1;
        end
        $display("case %0d: killed after %0d cycles", number, c_kill);
        return;
      end
    end
    @(negedge clk);
    if (outcome_res != 1) begin
      $display("case %0d: no result", number);
      errors = errors + 1;
      return;
    end
    if (outcome_cycle - start_cycle > max_cycles) begin
      max_cycles = outcome_cycle - start_cycle;
    end
    if (release_count != 1) begin
      $display("case %0d: %0d window releases", number, release_count);
      errors = errors + 1;
    end
    if (seen_res.re_exp != ff_fexp_t'(c_re_exp) || seen_res.pss_metric != 16'(c_metric)
        || seen_res.rssi_energy != 32'(c_rssi) || seen_res.rssi_exp != ff_bexp_t'(c_rssi_exp)
        || seen_res.sync.pss_quality != 16'(number) || seen_res.sync.cand.slot != SlotW'(c_slot)) begin
      $display("case %0d: got re_exp %0d metric %0d rssi %0d/%0d, expected %0d %0d %0d/%0d",
               number, seen_res.re_exp, seen_res.pss_metric, seen_res.rssi_energy,
               seen_res.rssi_exp, c_re_exp, c_metric, c_rssi, c_rssi_exp);
      errors = errors + 1;
    end
    if (c_invariant != 0 && seen_res.pss_metric != 16'(MetricInvariant)) begin
      $display("case %0d: aligned noiseless PSS gave metric %0d, not 127", number,
               seen_res.pss_metric);
      errors = errors + 1;
    end
    check_buffer(number, int'(seen_res.rebuf));
    @(negedge clk);
    rebuf_free = '0;
    rebuf_free[seen_res.rebuf] = 1'b1;
    @(negedge clk);
    rebuf_free = '0;
    $display("case %0d: %0d cycles, buffer %0d, metric %0d", number, outcome_cycle - start_cycle,
             seen_res.rebuf, seen_res.pss_metric);
  endtask

  string path;

  initial begin
    errors        = 0;
    cycle         = 0;
    max_cycles    = 0;
    rst_n         = 1'b0;
    sync_valid    = 1'b0;
    sync          = '0;
    kill          = '0;
    job           = '0;
    thr           = '0;
    rebuf_free    = '0;
    sss_valid     = 1'b0;
    sss_req       = '0;
    gap_percent   = 20;
    ready_percent = 70;
    release_count = 0;
    case_first    = 0;
    case_length   = 0;
    window_first  = 0;
    window_last   = 0;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("TEST FAILED no +cases file");
      $finish;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED cannot open %s", path);
      $finish;
    end
    scanned = $fscanf(file, "%d\n", num_cases);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle || !sync_ready) begin
      $display("demodulator not idle and ready out of reset");
      errors = errors + 1;
    end
    for (int number = 0; number < num_cases; number++) begin
      read_case();
      gap_percent = (number % 3 == 2) ? 0 : 20;
      drive_case(number);
    end
    repeat (QuietCycles) @(negedge clk);
    if (!idle) begin
      $display("demodulator not idle at the end");
      errors = errors + 1;
    end
    $display("longest candidate %0d cycles", max_cycles);
    if (max_cycles > BudgetCycles) begin
      $display("candidate exceeded the %0d-cycle budget", BudgetCycles);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
