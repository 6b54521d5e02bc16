module tb_ff_chain;

  import ff_pkg::*;

  localparam ff_cfg_t Cfg = FfCfgBuild;
  localparam int unsigned NumAnt = cfg_num_ant(Cfg);
  localparam int unsigned MaxSamples = 2048;
  localparam int unsigned ReWords = 256;
  localparam int unsigned TrialCycles = 60000;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned ReadyPercent = 70;
  localparam int EndReportedCode = 0;
  localparam int EndFreqCode = 1;
  localparam int EndIdentityCode = 2;
  localparam int EndDmrsCode = 3;

  logic clk;
  logic rst_n;
  ff_job_par_t job;
  ff_thresholds_t thr;
  ff_slot_mask_t kill;

  // ring
  logic sample_valid;
  ff_ssb_sample_t sample;
  logic win_open_valid;
  ff_win_open_t win_open;
  logic win_open_ok;
  logic win_open_stale;
  logic win_close_valid;
  ff_slot_t win_close_slot;
  logic release_valid;
  ff_slot_t release_slot;
  ff_slot_mask_t win_complete;
  ff_slot_mask_t win_drop;
  ff_sidx_t write_index;
  logic [1:0] rd_req_valid;
  logic [1:0] rd_req_ready;
  ff_ring_rd_req_t [1:0] rd_req;
  logic [1:0] rd_valid;
  logic [1:0] rd_ready;
  ff_ring_rd_beat_t rd_beat;
  logic ring_idle;

  // fine sync
  logic cand_valid;
  logic cand_ready;
  ff_cand_t cand;
  logic sync_valid;
  logic sync_ready;
  ff_sync_res_t sync_res;
  ff_end_t sync_end;
  logic sync_idle;

  // demodulator and FFT engine
  logic [1:0] fft_in_valid;
  logic [1:0] fft_in_ready;
  ff_fft_beat_t [1:0] fft_in_beat;
  logic [1:0] fft_out_valid;
  logic [1:0] fft_out_ready;
  ff_fft_beat_t fft_out_beat;
  logic fft_idle;
  logic fft_active;
  logic rebuf_wr_valid;
  ff_rebuf_req_t rebuf_wr;
  logic demod_valid;
  logic demod_ready;
  ff_demod_res_t demod_res;
  logic [2:0] rebuf_free;
  logic demod_idle;

  // RE buffer and detectors
  logic sss_rebuf_valid;
  ff_rebuf_req_t sss_rebuf_req;
  ff_iq16_t [7:0] sss_rebuf_rdata;
  logic dmrs_rebuf_valid;
  ff_rebuf_req_t dmrs_rebuf_req;
  ff_iq16_t [7:0] dmrs_rebuf_rdata;
  logic sss_valid;
  logic sss_ready;
  ff_sss_res_t sss_res;
  ff_end_t sss_end;
  logic [2:0] sss_free;
  logic sss_idle;
  logic dmrs_valid;
  logic dmrs_ready;
  ff_dmrs_res_t dmrs_res;
  logic soft_valid;
  logic soft_ready;
  ff_soft_beat_t soft_beat;
  ff_end_t dmrs_end;
  logic [2:0] dmrs_free;
  logic dmrs_idle;

  // measurement engine
  logic meas_valid;
  logic meas_ready;
  ff_meas_res_t meas_res;
  logic meas_idle;
  logic all_idle;

  ff_ring #(
      .Cfg(Cfg)
  ) u_ring (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sample_valid_i   (sample_valid),
      .sample_i         (sample),
      .timebase_i       ('0),
      .dec_stages_i     ('0),
      .win_open_valid_i (win_open_valid),
      .win_open_i       (win_open),
      .win_open_ok_o    (win_open_ok),
      .win_open_stale_o (win_open_stale),
      .win_close_valid_i(win_close_valid),
      .win_close_slot_i (win_close_slot),
      .release_valid_i  (release_valid),
      .release_slot_i   (release_slot),
      .win_complete_o   (win_complete),
      .win_drop_o       (win_drop),
      .write_index_o    (write_index),
      .kill_i           (kill),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_ready_o   (rd_req_ready),
      .rd_req_i         (rd_req),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready),
      .rd_beat_o        (rd_beat),
      .idle_o           (ring_idle)
  );

  ff_fine_sync #(
      .Cfg(Cfg)
  ) u_fine_sync (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_i         (job),
      .thr_i         (thr),
      .cand_valid_i  (cand_valid),
      .cand_ready_o  (cand_ready),
      .cand_i        (cand),
      .res_valid_o   (sync_valid),
      .res_ready_i   (sync_ready),
      .res_o         (sync_res),
      .end_o         (sync_end),
      .kill_i        (kill),
      .rd_req_valid_o(rd_req_valid[0]),
      .rd_req_ready_i(rd_req_ready[0]),
      .rd_req_o      (rd_req[0]),
      .rd_valid_i    (rd_valid[0]),
      .rd_ready_o    (rd_ready[0]),
      .rd_beat_i     (rd_beat),
      .idle_o        (sync_idle)
  );

  ff_demod #(
      .Cfg(Cfg)
  ) u_demod (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (job),
      .thr_i           (thr),
      .sync_valid_i    (sync_valid),
      .sync_ready_o    (sync_ready),
      .sync_i          (sync_res),
      .rd_req_valid_o  (rd_req_valid[1]),
      .rd_req_ready_i  (rd_req_ready[1]),
      .rd_req_o        (rd_req[1]),
      .rd_valid_i      (rd_valid[1]),
      .rd_ready_o      (rd_ready[1]),
      .rd_beat_i       (rd_beat),
      .fft_in_valid_o  (fft_in_valid[1]),
      .fft_in_ready_i  (fft_in_ready[1]),
      .fft_in_beat_o   (fft_in_beat[1]),
      .fft_out_valid_i (fft_out_valid[1]),
      .fft_out_ready_o (fft_out_ready[1]),
      .fft_out_beat_i  (fft_out_beat),
      .release_valid_o (release_valid),
      .release_slot_o  (release_slot),
      .rebuf_wr_valid_o(rebuf_wr_valid),
      .rebuf_wr_o      (rebuf_wr),
      .res_valid_o     (demod_valid),
      .res_ready_i     (demod_ready),
      .res_o           (demod_res),
      .rebuf_free_i    (rebuf_free),
      .kill_i          (kill),
      .idle_o          (demod_idle)
  );

  // the PSS search port stays silent
  assign fft_in_valid[0]  = 1'b0;
  assign fft_in_beat[0]   = '0;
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
      .sss_valid_i (sss_rebuf_valid),
      .sss_req_i   (sss_rebuf_req),
      .sss_rdata_o (sss_rebuf_rdata),
      .dmrs_valid_i(dmrs_rebuf_valid),
      .dmrs_req_i  (dmrs_rebuf_req),
      .dmrs_rdata_o(dmrs_rebuf_rdata)
  );

  ff_sss #(
      .Cfg(Cfg)
  ) u_sss (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .thr_i        (thr),
      .in_valid_i   (demod_valid),
      .in_ready_o   (demod_ready),
      .in_i         (demod_res),
      .rebuf_valid_o(sss_rebuf_valid),
      .rebuf_req_o  (sss_rebuf_req),
      .rebuf_rdata_i(sss_rebuf_rdata),
      .res_valid_o  (sss_valid),
      .res_ready_i  (sss_ready),
      .res_o        (sss_res),
      .end_o        (sss_end),
      .rebuf_free_o (sss_free),
      .kill_i       (kill),
      .idle_o       (sss_idle)
  );

  ff_dmrs #(
      .Cfg(Cfg)
  ) u_dmrs (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .thr_i        (thr),
      .in_valid_i   (sss_valid),
      .in_ready_o   (sss_ready),
      .in_i         (sss_res),
      .rebuf_valid_o(dmrs_rebuf_valid),
      .rebuf_req_o  (dmrs_rebuf_req),
      .rebuf_rdata_i(dmrs_rebuf_rdata),
      .res_valid_o  (dmrs_valid),
      .res_ready_i  (dmrs_ready),
      .res_o        (dmrs_res),
      .soft_valid_o (soft_valid),
      .soft_ready_i (soft_ready),
      .soft_o       (soft_beat),
      .end_o        (dmrs_end),
      .rebuf_free_o (dmrs_free),
      .kill_i       (kill),
      .idle_o       (dmrs_idle)
  );

  assign rebuf_free = sss_free | dmrs_free;
  assign all_idle = ring_idle && sync_idle && demod_idle && fft_idle && sss_idle && dmrs_idle
      && meas_idle;

  ff_meas #(
      .Cfg(Cfg)
  ) u_meas (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_i      (job),
      .timebase_i ('0),
      .in_valid_i (dmrs_valid),
      .in_ready_o (dmrs_ready),
      .in_i       (dmrs_res),
      .out_valid_o(meas_valid),
      .out_ready_i(meas_ready),
      .out_o      (meas_res),
      .kill_i     (kill),
      .hold_i     ('0),
      .idle_o     (meas_idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // trial stimulus
  int fd;
  int num_trials;
  int trial_number;
  int trial_slot;
  int sample_count;
  int sample_index[MaxSamples];
  int sample_exp[MaxSamples];
  int sample_bad[MaxSamples];
  int sample_re[2][MaxSamples];
  int sample_im[2][MaxSamples];
  ff_cand_t trial_cand;

  // expected outputs
  int expected_end;
  longint expected_sync[3];
  longint expected_demod[4];
  longint expected_sss[6];
  longint expected_dmrs[6];
  longint expected_meas[4];
  int expected_soft[PbchSoftBits];
  ff_iq16_t [7:0] expected_words[ReWords];
  logic expected_written[ReWords];

  // seen outputs
  ff_sync_res_t seen_sync;
  ff_demod_res_t seen_demod;
  ff_demod_res_t passed_demod;
  ff_sss_res_t seen_sss;
  ff_dmrs_res_t seen_dmrs;
  ff_iq16_t [7:0] seen_words[ReWords];
  int seen_writes[ReWords];
  int soft_beats;
  logic meas_taken;
  logic released;
  logic open_ok;
  logic open_stale;
  logic trial_done;
  logic trial_active;
  logic trial_clear;
  logic [SoftBitW-1:0] soft_value;
  logic [SoftBitsPerBeat*SoftBitW-1:0] soft_word;

  int mismatches;
  int trial_mismatches;
  int failed_trials;
  int trials_run;
  int cycle;
  int trial_start;
  int fields_checked;

  function automatic string end_name(int code);
    case (code)
      EndReportedCode: return "reported";
      EndFreqCode: return "frequency failure";
      EndIdentityCode: return "identity failure";
      EndDmrsCode: return "DMRS failure";
      default: return "none";
    endcase
  endfunction

  task automatic mismatch(input string unit, input string field, input string expected,
                          input string seen);
    mismatches++;
    trial_mismatches++;
    $display("mismatch: trial %0d %s %s expected %s seen %s", trial_number, unit, field, expected,
             seen);
  endtask

  task automatic check(input string unit, input string field, input longint expected,
                       input longint seen);
    fields_checked++;
    if (expected != seen) begin
      mismatch(unit, field, $sformatf("%0d", expected), $sformatf("%0d", seen));
    end
  endtask

  task automatic fatal(input string text);
    $display("TEST FAILED %s", text);
    $finish;
  endtask

  // file reading
  task automatic expect_key(input string key);
    string word;
    int n;
    n = $fscanf(fd, "%s", word);
    if (n != 1 || word != key) begin
      fatal($sformatf(
            "trial %0d: expected '%s' in the vector file, read '%s'", trial_number, key, word));
    end
  endtask

  task automatic read_trial();
    int n;
    int number;
    int thr_pss;
    int thr_sss;
    int thr_dmrs;
    int peak_fraction;
    int half_range;
    int advance;
    int symbol_phase;
    int nid2;
    longint coarse;
    int coarse_cfo;
    longint first;
    longint last;
    int words;
    int word;
    int index;
    int exponent;
    int bad;
    int re;
    int im;
    int re1;
    int im1;

    expect_key("trial");
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        number,
        trial_slot,
        thr_pss,
        thr_sss,
        thr_dmrs,
        peak_fraction,
        half_range,
        advance,
        symbol_phase,
        nid2,
        coarse,
        coarse_cfo,
        first,
        last,
        sample_count
    );
    if (n != 15 || sample_count > MaxSamples) begin
      fatal($sformatf("malformed trial header after trial %0d", trial_number));
    end
    trial_number = number;

    thr = '0;
    thr.pss_quality_min = 16'(thr_pss);
    thr.sss_metric_min = 16'(thr_sss);
    thr.dmrs_metric_min = 16'(thr_dmrs);
    thr.fine_peak_fraction = 8'(peak_fraction);
    thr.fine_half_range = 6'(half_range);
    thr.fft_advance = 5'(advance);

    job = '0;
    job.job_type = JobInitial;
    job.scs = Scs30;
    job.lmax = Lmax8;
    job.period_code = 3'd2;
    job.symbol_phase_step = ff_phase_t'(symbol_phase);

    trial_cand = '0;
    trial_cand.slot = ff_slot_t'(trial_slot);
    trial_cand.nid2 = 2'(nid2);
    trial_cand.window_first = ff_sidx_t'(first);
    trial_cand.window_last = ff_sidx_t'(last);
    trial_cand.coarse_timing = ff_sidx_t'(coarse);
    trial_cand.coarse_cfo = ff_cfo_t'(coarse_cfo);

    for (int s = 0; s < sample_count; s++) begin
      n = $fscanf(fd, "%d %d %d %d %d %d %d", index, exponent, bad, re, im, re1, im1);
      if (n != 7) begin
        fatal($sformatf("trial %0d: malformed sample line %0d", trial_number, s));
      end
      sample_index[s] = index;
      sample_exp[s]   = exponent;
      sample_bad[s]   = bad;
      sample_re[0][s] = re;
      sample_im[0][s] = im;
      sample_re[1][s] = re1;
      sample_im[1][s] = im1;
    end

    expect_key("end");
    n = $fscanf(fd, "%d", expected_end);
    for (int w = 0; w < ReWords; w++) begin
      expected_written[w] = 1'b0;
    end
    if (expected_end == EndFreqCode) return;

    expect_key("sync");
    n = $fscanf(fd, "%d %d %d", expected_sync[0], expected_sync[1], expected_sync[2]);
    expect_key("demod");
    n = $fscanf(
        fd,
        "%d %d %d %d %d",
        expected_demod[0],
        expected_demod[1],
        expected_demod[2],
        expected_demod[3],
        words
    );
    for (int i = 0; i < words; i++) begin
      n = $fscanf(fd, "%d", word);
      for (int e = 0; e < 8; e++) begin
        n = $fscanf(fd, "%d %d", re, im);
        expected_words[word][e] = {16'(im), 16'(re)};
      end
      expected_written[word] = 1'b1;
    end
    if (expected_end == EndIdentityCode) return;

    expect_key("sss");
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d",
        expected_sss[0],
        expected_sss[1],
        expected_sss[2],
        expected_sss[3],
        expected_sss[4],
        expected_sss[5]
    );
    if (expected_end == EndDmrsCode) return;

    expect_key("dmrs");
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d",
        expected_dmrs[0],
        expected_dmrs[1],
        expected_dmrs[2],
        expected_dmrs[3],
        expected_dmrs[4],
        expected_dmrs[5]
    );
    expect_key("soft");
    for (int b = 0; b < PbchSoftBits; b++) begin
      n = $fscanf(fd, "%d", expected_soft[b]);
    end
    expect_key("meas");
    n = $fscanf(fd, "%d %d %d %d", expected_meas[0], expected_meas[1], expected_meas[2],
                expected_meas[3]);
    if (n != 4) begin
      fatal($sformatf("trial %0d: malformed expected values", trial_number));
    end
  endtask

  // output monitors
  task automatic finish_trial(input int code, input string unit);
    if (code != expected_end) begin
      mismatch(unit, "end", end_name(expected_end), end_name(code));
    end
    trial_done = 1'b1;
  endtask

  task automatic check_end(input string unit, input ff_end_t pulse, input int code);
    check(unit, "end slot", trial_slot, pulse.slot);
    check(unit, "end code", code, pulse.code);
    finish_trial(code, unit);
  endtask

  task automatic check_words();
    int wrong;
    int word;
    int element;
    int expected_re;
    int expected_im;
    int seen_re;
    int seen_im;
    ff_iq16_t [7:0] expected_word;
    ff_iq16_t [7:0] seen_word;
    ff_iq16_t value;
    logic word_ok;
    wrong = 0;
    word = -1;
    element = 0;
    for (int w = 0; w < ReWords; w++) begin
      fields_checked++;
      if (expected_written[w]) begin
        word_ok = seen_writes[w] == 1 && seen_words[w] == expected_words[w];
      end else begin
        word_ok = seen_writes[w] == 0;
      end
      if (!word_ok) begin
        wrong++;
        if (word < 0) word = w;
      end
    end
    if (wrong != 0) begin
      expected_word = expected_words[word];
      seen_word = seen_words[word];
      for (int e = 7; e >= 0; e--) begin
        if (seen_word[e] != expected_word[e]) element = e;
      end
      value = expected_word[element];
      expected_re = $signed(value.re);
      expected_im = $signed(value.im);
      value = seen_word[element];
      seen_re = $signed(value.re);
      seen_im = $signed(value.im);
      mismatch("demod", $sformatf("RE word %0d element %0d", word, element), $sformatf(
               "(%0d, %0d) written %0d", expected_re, expected_im, expected_written[word]),
               $sformatf(
               "(%0d, %0d) written %0d, %0d of %0d words differ",
               seen_re,
               seen_im,
               seen_writes[word],
               wrong,
               ReWords
               ));
    end
  endtask

  always @(posedge clk) begin
    if (trial_clear) begin
      trial_done = 1'b0;
      soft_beats <= 0;
      meas_taken <= 1'b0;
      released <= 1'b0;
      open_ok <= 1'b0;
      open_stale <= 1'b0;
      for (int w = 0; w < ReWords; w++) begin
        seen_writes[w] <= 0;
      end
    end else if (rst_n && trial_active) begin
      // RE buffer writes
      if (rebuf_wr_valid) begin
        seen_words[rebuf_wr.addr]  <= rebuf_wr.data;
        seen_writes[rebuf_wr.addr] <= seen_writes[rebuf_wr.addr] + 1;
      end

      // fine sync
      if (sync_valid && sync_ready) begin
        seen_sync = sync_res;
        if (expected_end == EndFreqCode) begin
          mismatch("fine_sync", "end", end_name(EndFreqCode), "result");
        end else begin
          check("fine_sync", "fine_timing", expected_sync[0], longint'(sync_res.fine_timing));
          check("fine_sync", "cfo", expected_sync[1], longint'($signed(sync_res.cfo)));
          check("fine_sync", "pss_quality", expected_sync[2], longint'(sync_res.pss_quality));
        end
        if (sync_res.cand != trial_cand) begin
          mismatch("fine_sync", "cand", "issued candidate", "altered candidate");
        end
      end
      if (sync_end.valid) begin
        check_end("fine_sync", sync_end, EndFreqCode);
      end

      // demodulator
      if (demod_valid && demod_ready) begin
        seen_demod = demod_res;
        if (expected_end != EndFreqCode) begin
          check("demod", "re_exp", expected_demod[0], longint'(demod_res.re_exp));
          check("demod", "pss_metric", expected_demod[1], longint'(demod_res.pss_metric));
          check("demod", "rssi_energy", expected_demod[2], longint'(demod_res.rssi_energy));
          check("demod", "rssi_exp", expected_demod[3], longint'(demod_res.rssi_exp));
          check_words();
        end
        if (demod_res.sync != seen_sync) begin
          mismatch("demod", "sync", "fine sync result", "altered result");
        end
      end

      // SSS detector
      if (sss_valid && sss_ready) begin
        seen_sss = sss_res;
        if (expected_end == EndReportedCode || expected_end == EndDmrsCode) begin
          check("sss", "nid", expected_sss[0], longint'(sss_res.nid));
          check("sss", "sss_metric", expected_sss[1], longint'(sss_res.sss_metric));
          check("sss", "second_nid1", expected_sss[2], longint'(sss_res.second_nid1));
          check("sss", "second_metric", expected_sss[3], longint'(sss_res.second_metric));
          check("sss", "second_valid", expected_sss[4], longint'(sss_res.second_valid));
        end else begin
          mismatch("sss", "end", end_name(expected_end), "result");
        end
        // a measured candidate carries its cell timing in place of the fine timing
        passed_demod = seen_demod;
        if (expected_end == EndReportedCode || expected_end == EndDmrsCode) begin
          check("sss", "cell_timing", expected_sss[5], longint'(sss_res.demod.sync.fine_timing));
          passed_demod.sync.fine_timing = sss_res.demod.sync.fine_timing;
        end
        if (sss_res.demod != passed_demod) begin
          mismatch("sss", "demod", "demodulator result", "altered result");
        end
      end
      if (sss_end.valid) begin
        check_end("sss", sss_end, EndIdentityCode);
      end

      // DMRS detector
      if (dmrs_valid && dmrs_ready) begin
        seen_dmrs = dmrs_res;
        if (expected_end == EndReportedCode) begin
          check("dmrs", "issb", expected_dmrs[0], longint'(dmrs_res.issb));
          check("dmrs", "residual_cfo", expected_dmrs[1], longint'($signed(dmrs_res.residual_cfo)));
          check("dmrs", "dmrs_metric", expected_dmrs[2], longint'(dmrs_res.dmrs_metric));
          check("dmrs", "signal_power", expected_dmrs[3], longint'(dmrs_res.signal_power));
          check("dmrs", "noise_power", expected_dmrs[4], longint'(dmrs_res.noise_power));
          check("dmrs", "power_exp", expected_dmrs[5], longint'(dmrs_res.power_exp));
        end else begin
          mismatch("dmrs", "end", end_name(expected_end), "result");
        end
        if (dmrs_res.sss != seen_sss) begin
          mismatch("dmrs", "sss", "SSS result", "altered result");
        end
      end
      if (dmrs_end.valid) begin
        check_end("dmrs", dmrs_end, EndDmrsCode);
      end

      // soft bits, taken after the measurement result as the result DMA does
      if (soft_valid && soft_ready) begin
        if (!meas_taken) begin
          mismatch("dmrs", "soft beat", "after the measurement", "before it");
        end
        soft_word = soft_beat.value;
        if (expected_end == EndReportedCode && soft_beats < SoftBeats) begin
          for (int i = 0; i < SoftBitsPerBeat; i++) begin
            soft_value = soft_word[SoftBitW*i+:SoftBitW];
            check("dmrs", $sformatf("soft[%0d]", SoftBitsPerBeat * soft_beats + i),
                  expected_soft[SoftBitsPerBeat*soft_beats+i], longint'($signed(soft_value)));
          end
        end
        check("dmrs", "soft last", soft_beats == SoftBeats - 1, soft_beat.last);
        soft_beats <= soft_beats + 1;
        if (soft_beat.last) finish_trial(EndReportedCode, "dmrs");
      end

      // measurement engine
      if (meas_valid && meas_ready) begin
        meas_taken <= 1'b1;
        if (expected_end == EndReportedCode) begin
          check("meas", "rsrp", expected_meas[0], longint'($signed(meas_res.meas.rsrp)));
          check("meas", "rssi", expected_meas[1], longint'($signed(meas_res.meas.rssi)));
          check("meas", "sinr", expected_meas[2], longint'($signed(meas_res.meas.sinr)));
          check("meas", "count", expected_meas[3], longint'(meas_res.meas.count));
        end
        if (meas_res.dmrs != seen_dmrs) begin
          mismatch("meas", "dmrs", "DMRS result", "altered result");
        end
      end

      // ring
      if (win_open_ok) open_ok <= 1'b1;
      if (win_open_stale) open_stale <= 1'b1;
      if (release_valid) begin
        released <= 1'b1;
        check("demod", "release slot", trial_slot, release_slot);
      end
      if (win_drop != '0) begin
        mismatch("ring", "drop", "none", $sformatf("mask %b", win_drop));
      end
    end
  end

  // handshakes the testbench owns
  always @(posedge clk) begin
    cycle <= cycle + 1;
    meas_ready <= ($urandom_range(99) < ReadyPercent);
    soft_ready <= meas_taken && ($urandom_range(99) < ReadyPercent);
    if (cycle - trial_start > TrialCycles) begin
      fatal($sformatf("watchdog: no progress for %0d cycles in trial %0d", TrialCycles, trial_number
            ));
    end
  end

  task automatic write_samples();
    for (int s = 0; s < sample_count; s++) begin
      sample.index <= ff_sidx_t'(sample_index[s]);
      sample.exp <= ff_bexp_t'(sample_exp[s]);
      sample.bad <= sample_bad[s] != 0;
      sample.sample[0].re <= 10'(sample_re[0][s]);
      sample.sample[0].im <= 10'(sample_im[0][s]);
      sample.sample[1].re <= NumAnt > 1 ? 10'(sample_re[1][s]) : '0;
      sample.sample[1].im <= NumAnt > 1 ? 10'(sample_im[1][s]) : '0;
      sample_valid <= 1'b1;
      @(posedge clk);
      sample_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic issue_candidate();
    while (!win_complete[trial_slot]) @(posedge clk);
    cand <= trial_cand;
    cand_valid <= 1'b1;
    @(posedge clk);
    while (!cand_ready) @(posedge clk);
    cand_valid <= 1'b0;
  endtask

  task automatic wait_idle();
    while (!all_idle) @(posedge clk);
  endtask

  task automatic run_trial();
    int cycles;
    read_trial();
    wait_idle();
    @(posedge clk);
    trial_start  <= cycle;
    trial_active <= 1'b1;
    trial_mismatches = 0;
    trial_clear <= 1'b1;
    @(posedge clk);
    trial_clear <= 1'b0;

    // window opened ahead of its samples
    win_open.slot <= ff_slot_t'(trial_slot);
    win_open.first <= trial_cand.window_first;
    win_open.last <= trial_cand.window_last;
    win_open_valid <= 1'b1;
    @(posedge clk);
    win_open_valid <= 1'b0;
    repeat (3) @(posedge clk);
    if (!open_ok || open_stale) begin
      mismatch("ring", "window open", "ok", open_stale ? "stale" : "no answer");
    end

    fork
      write_samples();
      issue_candidate();
    join
    while (!trial_done) @(posedge clk);
    cycles = cycle - trial_start;

    // a frequency failure leaves the window held
    @(posedge clk);
    if (!released) begin
      win_close_slot  <= ff_slot_t'(trial_slot);
      win_close_valid <= 1'b1;
      @(posedge clk);
      win_close_valid <= 1'b0;
    end
    wait_idle();
    trial_active <= 1'b0;
    trials_run++;
    if (trial_mismatches != 0) failed_trials++;
    $display("trial %0d slot %0d: %s in %0d cycles, %0d mismatches", trial_number, trial_slot,
             end_name(expected_end), cycles, trial_mismatches);
    $fflush;
  endtask

  initial begin
    string path;
    int n;
    mismatches = 0;
    failed_trials = 0;
    trials_run = 0;
    fields_checked = 0;
    trial_number = -1;
    cycle = 0;
    trial_start = 0;
    trial_active = 1'b0;
    trial_done = 1'b0;
    rst_n = 1'b0;
    kill = '0;
    job = '0;
    thr = '0;
    sample_valid = 1'b0;
    sample = '0;
    win_open_valid = 1'b0;
    win_open = '0;
    win_close_valid = 1'b0;
    win_close_slot = '0;
    cand_valid = 1'b0;
    cand = '0;
    trial_clear = 1'b1;

    if (!$value$plusargs("vectors=%s", path)) fatal("no +vectors= file given");
    fd = $fopen(path, "r");
    if (fd == 0) fatal($sformatf("cannot open %s", path));
    n = $fscanf(fd, "%d", num_trials);
    if (n != 1 || num_trials <= 0) fatal("the vector file holds no trials");

    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (ResetCycles) @(posedge clk);

    for (int t = 0; t < num_trials; t++) begin
      run_trial();
    end
    $fclose(fd);

    $display("%0d trials, %0d fields compared, %0d mismatches in %0d trials", trials_run,
             fields_checked, mismatches, failed_trials);
    if (mismatches == 0 && trials_run == num_trials) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d mismatches in %0d of %0d trials", mismatches, failed_trials,
               trials_run);
    end
    $finish;
  end

endmodule
