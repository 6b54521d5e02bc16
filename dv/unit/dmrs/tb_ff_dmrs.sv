module tb_ff_dmrs;

  localparam ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild;
  localparam int unsigned MaxCases = 48;
  localparam int unsigned Words = 256;
  localparam int unsigned NumSoft = 864;
  localparam int unsigned Fields = 18;
  localparam int unsigned Budget = 1500;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned EndResult = 0;
  localparam int unsigned EndFail = 1;
  localparam int unsigned EndKill = 2;

  typedef struct packed {
    int slot;
    int rebuf;
    int nid;
    int lmax;
    int index_known;
    int ssb_index;
    int thr;
    int kill_at;
    int end_kind;
    int exp_issb;
    int exp_metric;
    int exp_cfo;
    int exp_signal;
    int exp_noise;
    int exp_power_exp;
    int exclude_valid;
    int exclude_nid1;
    int check;
  } case_t;

  logic clk;
  logic unit_clk;
  logic gate_en;
  logic clocked_q;
  logic end_valid;
  logic [2:0] freed;
  logic rst_n;
  ff_pkg::ff_job_par_t job;
  ff_pkg::ff_thresholds_t thr;
  logic in_valid;
  logic in_ready;
  ff_pkg::ff_sss_res_t in_data;
  logic rebuf_valid;
  ff_pkg::ff_rebuf_req_t rebuf_req;
  ff_pkg::ff_iq16_t [7:0] rebuf_rdata;
  logic res_valid;
  logic res_ready;
  ff_pkg::ff_dmrs_res_t res;
  logic soft_valid;
  logic soft_ready;
  ff_pkg::ff_soft_beat_t soft_beat;
  ff_pkg::ff_end_t end_pulse;
  logic [2:0] rebuf_free;
  ff_pkg::ff_slot_mask_t kill;
  logic idle;

  case_t cases[MaxCases];
  case_t chk;
  int soft_exp[MaxCases][NumSoft];
  ff_pkg::ff_iq16_t [7:0] case_words[MaxCases][Words];
  ff_pkg::ff_iq16_t [7:0] buffer[3][Words];
  ff_pkg::ff_rebuf_req_t req_q;
  logic req_valid_q;

  int num_cases;
  int errors = 0;
  int cycle = 0;
  int current = 0;
  int accept_cycle = 0;
  int result_seen = 0;
  int beats_seen = 0;
  int frees_seen = 0;
  int ends_seen = 0;
  int worst = 0;
  logic done_case = 1'b0;
  logic res_stall;
  logic [15:0][5:0] values;
  logic signed [5:0] got;
  logic soft_stall;
  ff_dmrs_pkg::state_e kill_state;

  ff_dmrs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (unit_clk),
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
      .soft_valid_o (soft_valid),
      .soft_ready_i (soft_ready),
      .soft_o       (soft_beat),
      .end_o        (end_pulse),
      .rebuf_free_o (rebuf_free),
      .kill_i       (kill),
      .idle_o       (idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // The unit clock is gated as in the block, open while the unit is busy, offered a candidate
  // or killed. A kill then closes it one cycle later, and whatever the kill leaves in a
  // pipeline moves on only once the next candidate opens it.
  assign gate_en = !idle || in_valid || kill != '0 || !rst_n;

  ff_clock_gate u_clock_gate (
      .clk_i      (clk),
      .en_i       (gate_en),
      .test_mode_i(1'b0),
      .clk_o      (unit_clk)
  );

  // a pulse of the unit counts only in a cycle after a unit clock edge, as in the block
  always @(posedge clk) begin
    clocked_q <= gate_en;
  end

  assign end_valid = end_pulse.valid && clocked_q;
  assign freed     = rebuf_free & {3{clocked_q}};

  // RE buffer with two cycles of read latency
  always @(posedge clk) begin
    req_valid_q <= rebuf_valid;
    req_q       <= rebuf_req;
    if (req_valid_q) begin
      rebuf_rdata <= buffer[req_q.buffer][req_q.addr];
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    res_stall <= ($urandom % 3) == 0;
    soft_stall <= ($urandom % 4) == 0;
    if (cycle > Watchdog) begin
      $display("TEST FAILED watchdog in case %0d", current);
      $finish;
    end
  end

  assign res_ready  = !res_stall;
  assign soft_ready = !soft_stall;
  assign chk        = cases[current];

  task automatic fail(input string text);
    errors++;
    $display("error: case %0d: %s", current, text);
  endtask

  task automatic load_cases(input string path);
    int fd;
    int n;
    int re;
    int im;
    int field[Fields];
    int value;
    ff_pkg::ff_iq16_t [7:0] load_word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED cannot open %s", path);
      $finish;
    end
    n = $fscanf(fd, "%d", num_cases);
    for (int c = 0; c < num_cases; c++) begin
      for (int f = 0; f < Fields; f++) begin
        n = $fscanf(fd, "%d", field[f]);
        if (n != 1) begin
          $display("TEST FAILED malformed case %0d", c);
          $finish;
        end
      end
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
        field[17]
      };
      for (int i = 0; i < NumSoft; i++) begin
        n = $fscanf(fd, "%d", value);
        soft_exp[c][i] = value;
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

  // checks of every output against the current case
  always @(posedge clk) begin
    if (rst_n) begin
      if (res_valid && res_ready) begin
        result_seen <= result_seen + 1;
        if (chk.end_kind == EndFail) begin
          fail("unexpected result");
        end else if (res.issb != 3'(chk.exp_issb) || res.sss.nid != 10'(chk.nid)
                     || (chk.check != 0 && (res.dmrs_metric != 16'(chk.exp_metric)
                     || res.residual_cfo != ff_pkg::ff_cfo_t'(chk.exp_cfo)
                     || res.signal_power != 32'(chk.exp_signal)
                     || res.noise_power != 32'(chk.exp_noise)
                     || res.power_exp != 6'(chk.exp_power_exp)))
                     || res.dmrs_metric < 16'(chk.thr)) begin
          fail($sformatf(
               "issb %0d metric %0d cfo %0d powers %0d %0d %0d, expected %0d %0d %0d %0d %0d %0d",
               res.issb,
               res.dmrs_metric,
               $signed(
                   res.residual_cfo
               ),
               res.signal_power,
               res.noise_power,
               res.power_exp,
               chk.exp_issb,
               chk.exp_metric,
               chk.exp_cfo,
               chk.exp_signal,
               chk.exp_noise,
               chk.exp_power_exp
               ));
        end
        if (cycle - accept_cycle > worst) worst = cycle - accept_cycle;
      end
      if (soft_valid && soft_ready) begin
        if (result_seen == 0) fail("soft bits before the result");
        values = soft_beat.value;
        for (int i = 0; i < 16; i++) begin
          got = values[i];
          if (chk.check != 0 && int'(got) != soft_exp[current][16*beats_seen+i]) begin
            fail($sformatf(
                 "soft value %0d is %0d, expected %0d",
                 16 * beats_seen + i,
                 got,
                 soft_exp[current][16*beats_seen+i]
                 ));
          end
        end
        if (soft_beat.last != (beats_seen == 53)) fail("last flag");
        beats_seen <= beats_seen + 1;
      end
      if (end_valid) begin
        ends_seen <= ends_seen + 1;
        if (chk.end_kind != EndFail || end_pulse.code != ff_pkg::EndDmrsFail
            || end_pulse.slot != 3'(chk.slot)) begin
          fail("unexpected end");
        end
        if (cycle - accept_cycle > worst) worst = cycle - accept_cycle;
      end
      if (freed != '0) begin
        frees_seen <= frees_seen + 1;
        if (freed != 3'(1 << chk.rebuf)) fail("wrong buffer freed");
        if (cycle - accept_cycle > worst) worst = cycle - accept_cycle;
        if (cycle - accept_cycle > Budget) begin
          fail($sformatf("processing took %0d cycles", cycle - accept_cycle));
        end
      end
      if (rebuf_valid && rebuf_req.buffer != 2'(chk.rebuf)) fail("read of another buffer");
    end
  end

  initial begin
    string path;
    int field_thr;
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
    for (int c = 0; c < num_cases; c++) begin
      current = c;
      @(negedge clk);
      result_seen = 0;
      beats_seen  = 0;
      frees_seen  = 0;
      ends_seen   = 0;
      for (int w = 0; w < Words; w++) begin
        buffer[chk.rebuf][w] = case_words[c][w];
      end
      thr.dmrs_metric_min = 16'(chk.thr);
      job.lmax = ff_pkg::ff_lmax_e'(chk.lmax);
      in_data = '0;
      in_data.nid = 10'(chk.nid);
      in_data.demod.rebuf = ff_pkg::ff_rebuf_t'(chk.rebuf);
      in_data.demod.sync.cand.slot = ff_pkg::ff_slot_t'(chk.slot);
      in_data.demod.sync.cand.ssb_index_known = chk.index_known != 0;
      in_data.demod.sync.cand.tracking = chk.index_known != 0;
      in_data.demod.sync.cand.ssb_index = 6'(chk.ssb_index);
      in_data.demod.sync.cand.nid2 = 2'(chk.nid % 3);
      in_data.demod.sync.cand.exclude_valid = chk.exclude_valid != 0;
      in_data.demod.sync.cand.exclude_nid1 = 9'(chk.exclude_nid1);
      in_valid = 1'b1;
      while (!in_ready) @(negedge clk);
      @(negedge clk);
      accept_cycle = cycle;
      in_valid = 1'b0;
      if (chk.kill_at != 0) begin
        repeat (chk.kill_at / 2) @(negedge clk);
        kill = ff_pkg::ff_slot_mask_t'(1) << ((chk.slot + 3) % 8);
        @(negedge clk);
        kill = '0;
        repeat (chk.kill_at / 2) @(negedge clk);
        kill = ff_pkg::ff_slot_mask_t'(1) << chk.slot;
        kill_state = dut.state_q;
        $display("case %0d: kill %0d cycles after acceptance in state %s", current,
                 cycle - accept_cycle, kill_state.name());
        @(negedge clk);
        kill = '0;
        repeat (4) @(negedge clk);
        if (!idle) fail("not idle after the kill");
        repeat (2000) @(negedge clk);
        if (result_seen > 1 || beats_seen == 54 || ends_seen != 0 || frees_seen > 1) begin
          fail("output after the kill");
        end
      end else if (chk.end_kind == EndFail) begin
        while (ends_seen == 0) @(negedge clk);
        repeat (4) @(negedge clk);
        if (result_seen != 0 || frees_seen != 1) fail("result or free count after a failure");
      end else begin
        while (beats_seen < 54) @(negedge clk);
        repeat (4) @(negedge clk);
        if (result_seen != 1 || frees_seen != 1) fail("result or free count");
      end
      if (!idle) begin
        repeat (20) @(negedge clk);
        if (!idle) fail("not idle after the case");
      end
    end
    $display("worst cycles from acceptance to the buffer free: %0d", worst);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
