module tb_ff_sss;

  localparam ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild;
  localparam int unsigned MaxCases = 48;
  localparam int unsigned Words = 256;
  localparam int unsigned Budget = 1500;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned EndResult = 0;
  localparam int unsigned EndFail = 1;
  localparam int unsigned EndKill = 2;
  localparam int unsigned CheckMetric = 1;
  localparam int unsigned CheckSecondNid1 = 2;
  localparam int unsigned CheckSecondMetric = 4;
  localparam int unsigned CheckSecondValid = 8;
  localparam int unsigned Fields = 24;
  localparam int unsigned HoldCycles = 1700;

  typedef struct packed {
    int slot;
    int rebuf;
    int nid2;
    int exclude_valid;
    int exclude_nid1;
    int nid_known;
    int nid;
    int thr;
    int kill_at;
    int end_kind;
    int exp_nid;
    int exp_metric;
    int exp_second_nid1;
    int exp_second_metric;
    int exp_second_valid;
    int fine_timing;
    int fraction;
    int measured;
    int lag_low;
    int lag_high;
    int check;
    int fine_lag;
    int half_range;
    int hold;
  } case_t;

  logic clk;
  logic rst_n;
  ff_pkg::ff_job_par_t job;
  ff_pkg::ff_thresholds_t thr;
  logic in_valid;
  logic in_ready;
  ff_pkg::ff_demod_res_t in_data;
  logic rebuf_valid;
  ff_pkg::ff_rebuf_req_t rebuf_req;
  ff_pkg::ff_iq16_t [7:0] rebuf_rdata;
  logic res_valid;
  logic res_ready;
  ff_pkg::ff_sss_res_t res;
  ff_pkg::ff_end_t end_pulse;
  logic [2:0] rebuf_free;
  ff_pkg::ff_slot_mask_t kill;
  logic idle;

  case_t cases[MaxCases];
  ff_pkg::ff_iq16_t [7:0] case_words[MaxCases][Words];
  int num_cases;
  ff_pkg::ff_iq16_t [7:0] buffer[3][Words];
  ff_pkg::ff_iq16_t [7:0] load_word;
  ff_pkg::ff_rebuf_req_t req_q;
  logic req_valid_q;

  int errors;
  int cycle = 0;
  int checked;
  int accept_cycle[MaxCases];
  logic held[MaxCases];
  logic killed[MaxCases];
  int corr_end_cycle[MaxCases];
  int worst_cycles;
  int worst_timing;
  int worst_first;
  int worst_stage;
  int stage_start;
  int stage_kills;
  int both_kills;
  int lag;
  logic in_ready_prev = 1'b1;
  int accepted;
  int outcome;
  logic stall;
  logic res_valid_prev = 1'b0;
  logic running;
  int hold_until;
  int holds;
  int early_second;

  ff_sss #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .thr_i        (thr),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_i         (in_data),
      .rebuf_valid_o(rebuf_valid),
      .rebuf_req_o  (rebuf_req),
      .rebuf_rdata_i(rebuf_rdata),
      .res_valid_o  (res_valid),
      .res_ready_i  (res_ready),
      .res_o        (res),
      .end_o        (end_pulse),
      .rebuf_free_o (rebuf_free),
      .kill_i       (kill),
      .idle_o       (idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // RE buffer with two cycles of read latency
  always_ff @(posedge clk) begin
    req_valid_q <= rebuf_valid;
    req_q       <= rebuf_req;
    if (req_valid_q) begin
      rebuf_rdata <= buffer[req_q.buffer][req_q.addr];
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    res_valid_prev <= res_valid;
    if (cycle > Watchdog) begin
      $display("TEST FAILED watchdog after %0d cycles, case %0d of %0d, accepted %0d", cycle,
               checked, num_cases, accepted);
      $finish;
    end
  end

  case_t drv;
  case_t chk;

  assign chk = cases[checked];

  task automatic fail(input string text);
    errors++;
    $display("error: %s", text);
  endtask

  task automatic load_cases(input string path);
    int fd;
    int n;
    int re;
    int im;
    int field[Fields];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED cannot open %s", path);
      $finish;
    end
    n = $fscanf(fd, "%d", num_cases);
    for (int c = 0; c < num_cases; c++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12],
          field[13],
          field[14],
          field[15],
          field[16],
          field[17],
          field[18],
          field[19],
          field[20],
          field[21],
          field[22],
          field[23]
      );
      cases[c] = {
        field[0],
        field[1],
        field[2],
        field[3],
        field[4],
        field[5],
        field[6],
        field[7],
        field[8],
        field[9],
        field[10],
        field[11],
        field[12],
        field[13],
        field[14],
        field[15],
        field[16],
        field[17],
        field[18],
        field[19],
        field[20],
        field[21],
        field[22],
        field[23]
      };
      if (n != Fields) begin
        $display("TEST FAILED malformed case %0d", c);
        $finish;
      end
      for (int w = 0; w < Words; w++) begin
        for (int e = 0; e < 8; e++) begin
          n = $fscanf(fd, "%d %d", re, im);
          load_word[e] = {16'(im), 16'(re)};
        end
        case_words[c][w] = load_word;
      end
    end
    $fclose(fd);
  endtask

  // candidates
  initial begin
    string path;
    errors = 0;
    checked = 0;
    worst_cycles = 0;
    worst_timing = 0;
    worst_first = 0;
    worst_stage = 0;
    stage_start = 0;
    stage_kills = 0;
    both_kills = 0;
    accepted = 0;
    hold_until = 0;
    holds = 0;
    early_second = 0;
    running = 1'b1;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    kill = '0;
    job = '0;
    thr = '0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST FAILED no +vectors");
      $finish;
    end
    load_cases(path);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int c = 0; c < MaxCases; c++) begin
      killed[c] = 1'b0;
    end
    for (int c = 0; c < num_cases; c++) begin
      // the buffer of this case is free once the case three back has ended
      drv = cases[c];
      wait (checked >= c - 2);
      // the thresholds are levels, so they change only between candidates
      if (16'(drv.thr) != thr.sss_metric_min || 6'(drv.half_range) != thr.fine_half_range) begin
        wait (checked == c);
      end
      @(negedge clk);
      for (int w = 0; w < Words; w++) begin
        buffer[drv.rebuf][w] = case_words[c][w];
      end
      thr.sss_metric_min = 16'(drv.thr);
      thr.fine_peak_fraction = 8'(drv.fraction);
      thr.fine_half_range = 6'(drv.half_range);
      in_data = '0;
      in_data.rebuf = ff_pkg::ff_rebuf_t'(drv.rebuf);
      in_data.sync.cand.slot = ff_pkg::ff_slot_t'(drv.slot);
      in_data.sync.cand.nid2 = 2'(drv.nid2);
      in_data.sync.cand.exclude_valid = drv.exclude_valid != 0;
      in_data.sync.cand.exclude_nid1 = 9'(drv.exclude_nid1);
      in_data.sync.cand.nid_known = drv.nid_known != 0;
      in_data.sync.cand.tracking = drv.nid_known != 0;
      in_data.sync.cand.nid = 10'(drv.nid);
      in_data.pss_metric = 16'(c);
      in_data.sync.fine_timing = ff_pkg::ff_sidx_t'(drv.fine_timing);
      in_data.sync.cand.coarse_timing = ff_pkg::ff_sidx_t'(drv.fine_timing - drv.fine_lag);
      in_valid = 1'b1;
      while (!in_ready) @(negedge clk);
      @(negedge clk);
      accept_cycle[c] = cycle;
      held[c] = drv.hold != 0;
      accepted = c + 1;
      in_valid = 1'b0;
      // the result port stalls until this candidate's second metric is known
      if (drv.hold != 0) begin
        hold_until = cycle + HoldCycles;
        holds++;
      end
      if (drv.kill_at != 0) begin
        repeat (drv.kill_at / 2) @(negedge clk);
        // a kill of another slot must be ignored
        kill = ff_pkg::ff_slot_mask_t'(1) << ((drv.slot + 1) % 8);
        @(negedge clk);
        kill = '0;
        repeat (drv.kill_at / 2) @(negedge clk);
        kill = ff_pkg::ff_slot_mask_t'(1) << drv.slot;
        @(negedge clk);
        kill = '0;
        killed[c] = 1'b1;
      end
    end
  end

  // outcomes in case order
  always_ff @(posedge clk) begin
    stall <= ($urandom % 4) == 0;
  end

  assign res_ready = !stall && cycle >= hold_until;

  always @(posedge clk) begin
    if (rst_n && dut.hand_off && dut.post_now && dut.search_first) begin
      early_second++;
    end
    if (rst_n && dut.time_start) begin
      stage_start = cycle;
    end
    if (rst_n && dut.time_done && cycle - stage_start > worst_stage) begin
      worst_stage = cycle - stage_start;
    end
    if (rst_n && dut.kill_hold && dut.kill_second) begin
      both_kills++;
    end
    if (rst_n && dut.kill_hold && !dut.second_hold_q) begin
      stage_kills++;
    end
  end

  // the correlator ends a candidate when it is ready for the next one
  always @(posedge clk) begin
    in_ready_prev <= in_ready;
    if (rst_n && running && in_ready && !in_ready_prev && accepted > 0) begin
      corr_end_cycle[accepted-1] = cycle;
      outcome = cycle - accept_cycle[accepted-1];
      if (outcome > worst_cycles && !held[accepted-1]) worst_cycles = outcome;
    end
  end

  always @(posedge clk) begin
    if (rst_n && running) begin
      // results leave in acceptance order, so a killed case is done once its kill is sampled
      if (checked < num_cases && chk.end_kind == EndKill && killed[checked]) begin
        checked <= checked + 1;
      end
      if (end_pulse.valid) begin
        if (checked >= num_cases || chk.end_kind != EndFail) begin
          fail($sformatf("unexpected end for case %0d", checked));
        end else begin
          if (end_pulse.slot != 3'(chk.slot) || end_pulse.code != ff_pkg::EndIdentityFail) begin
            fail($sformatf("case %0d: wrong end %p", checked, end_pulse));
          end
          if (rebuf_free != 3'(1 << chk.rebuf)) begin
            fail($sformatf("case %0d: free %b", checked, rebuf_free));
          end
          checked <= checked + 1;
        end
      end else if (rebuf_free != '0) begin
        fail("buffer freed without an end");
      end
      if (res_valid && res_ready) begin
        if (checked >= num_cases || chk.end_kind != EndResult) begin
          fail($sformatf("unexpected result for case %0d", checked));
        end else begin
          // a field outside the check mask is checked as directed by the vector script
          if (res.nid != 10'(chk.exp_nid)
              || ((chk.check & CheckMetric) != 0 && res.sss_metric != 16'(chk.exp_metric))
              || ((chk.check & CheckSecondNid1) != 0
                  && res.second_nid1 != 9'(chk.exp_second_nid1))
              || ((chk.check & CheckSecondMetric) != 0
                  && res.second_metric != 16'(chk.exp_second_metric))
              || ((chk.check & CheckSecondValid) != 0
                  && res.second_valid != (chk.exp_second_valid != 0))
              || res.sss_metric < 16'(chk.thr)
              || res.demod.pss_metric != 16'(checked)
              || res.demod.rebuf != ff_pkg::ff_rebuf_t'(chk.rebuf)) begin
            fail($sformatf(
                 "case %0d: nid %0d metric %0d second %0d %0d %0d, expected %0d %0d %0d %0d %0d",
                 checked,
                 res.nid,
                 res.sss_metric,
                 res.second_nid1,
                 res.second_metric,
                 res.second_valid,
                 chk.exp_nid,
                 chk.exp_metric,
                 chk.exp_second_nid1,
                 chk.exp_second_metric,
                 chk.exp_second_valid
                 ));
          end
          // the cell timing replaces the fine timing of a measured candidate only
          lag = int'($signed(res.demod.sync.fine_timing - ff_pkg::ff_sidx_t'(chk.fine_timing)));
          if (chk.measured == 0 && lag != 0) begin
            fail($sformatf("case %0d: fine timing moved by %0d", checked, lag));
          end
          if (chk.measured != 0 && (lag < chk.lag_low || lag > chk.lag_high)) begin
            fail($sformatf(
                 "case %0d: cell timing lag %0d, expected %0d to %0d",
                 checked,
                 lag,
                 chk.lag_low,
                 chk.lag_high
                 ));
          end
          if (chk.measured != 0) begin
            $display("case %0d: cell timing lag %0d", checked, lag);
          end
          checked <= checked + 1;
        end
      end
      if (res_valid && !res_valid_prev && checked < num_cases && chk.measured != 0) begin
        outcome = cycle - corr_end_cycle[checked];
        if (outcome > worst_timing) worst_timing = outcome;
        if (outcome > worst_first && chk.exclude_valid == 0) worst_first = outcome;
      end
      if (rebuf_valid && rebuf_req.write) begin
        fail("write on a read port");
      end
    end
  end

  initial begin
    wait (rst_n);
    wait (checked == num_cases && num_cases > 0);
    repeat (20) @(posedge clk);
    running = 1'b0;
    if (!idle) fail("not idle at the end");
    $display("worst cycles from acceptance to the correlator's end: %0d", worst_cycles);
    $display("worst cycles of the timing stage: %0d", worst_stage);
    $display("worst cycles from the correlator's end to a measured result: %0d", worst_timing);
    $display(
        "worst cycles from the correlator's end to a measured result without an exclusion: %0d",
        worst_first);
    $display("kills in the timing stage: %0d, with the second metric to come: %0d", stage_kills,
             both_kills);
    if (worst_cycles > Budget) fail("cycle budget of the correlator exceeded");
    if (worst_stage > Budget) fail("cycle budget of the timing stage exceeded");
    if (stage_kills == 0 || both_kills == 0) fail("a kill of a held candidate was not exercised");
    if (early_second < holds) begin
      fail($sformatf(
           "%0d of %0d stalled candidates had their second metric at the decision",
           early_second,
           holds
           ));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
