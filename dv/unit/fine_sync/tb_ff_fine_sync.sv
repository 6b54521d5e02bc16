module tb_ff_fine_sync;

  import ff_pkg::*;

`ifdef FF_BUILD_MIN
  localparam ff_cfg_t Cfg = FfCfgMin;
`else
  localparam ff_cfg_t Cfg = FfCfgFull;
`endif
  localparam int unsigned NumAnt = cfg_num_ant(Cfg);
  localparam int unsigned MaxSamples = 2048;
  localparam int unsigned MaxCases = 32;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned ReqLatency = 3;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned BudgetCycles = 1500;
  localparam int unsigned QuietCycles = 60;

  logic clk;
  logic rst_n;
  ff_job_par_t job;
  ff_thresholds_t thr;
  logic cand_valid;
  logic cand_ready;
  ff_cand_t cand;
  logic res_valid;
  logic res_ready;
  ff_sync_res_t res;
  ff_end_t end_pulse;
  ff_slot_mask_t kill;
  logic rd_req_valid;
  logic rd_req_ready;
  ff_ring_rd_req_t rd_req;
  logic rd_valid;
  logic rd_ready;
  ff_ring_rd_beat_t rd_beat;
  logic idle;

  ff_fine_sync #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_i         (job),
      .thr_i         (thr),
      .cand_valid_i  (cand_valid),
      .cand_ready_o  (cand_ready),
      .cand_i        (cand),
      .res_valid_o   (res_valid),
      .res_ready_i   (res_ready),
      .res_o         (res),
      .end_o         (end_pulse),
      .kill_i        (kill),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o      (rd_req),
      .rd_valid_i    (rd_valid),
      .rd_ready_o    (rd_ready),
      .rd_beat_i     (rd_beat),
      .idle_o        (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // current case
  integer sample_exp[MaxSamples];
  integer sample_re[2][MaxSamples];
  integer sample_im[2][MaxSamples];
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

  logic [SlotW-1:0] beat_slot;
  logic beat_last;
  assign rd_beat.slot = beat_slot;
  assign rd_beat.last = beat_last;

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
  integer outcome_end;
  integer outcome_cycle;
  ff_sync_res_t seen_res;
  ff_end_t seen_end;

  always @(posedge clk) begin
    if (rst_n) begin
      if (res_valid && res_ready) begin
        outcome_res <= outcome_res + 1;
        seen_res    <= res;
      end
      if (end_pulse.valid) begin
        outcome_end <= outcome_end + 1;
        seen_end    <= end_pulse;
      end
      if ((res_valid || end_pulse.valid) && outcome_cycle < 0) begin
        outcome_cycle <= cycle;
      end
    end
  end

  always @(posedge clk) begin
    res_ready <= ($urandom % 100) < 60;
  end

  // case file
  integer file;
  integer num_cases;
  integer c_kill;
  integer c_slot;
  integer c_nid2;
  integer c_coarse;
  integer c_coarse_cfo;
  integer c_half;
  integer c_frac;
  integer c_qmin;
  integer c_fail;
  integer c_timing;
  integer c_cfo;
  integer c_quality;
  integer max_cycles;
  integer scanned;

  task automatic read_case();
    integer e;
    integer r0;
    integer i0;
    integer r1;
    integer i1;
    scanned = $fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        c_kill,
        c_slot,
        c_nid2,
        window_first,
        window_last,
        c_coarse,
        c_coarse_cfo,
        c_half,
        c_frac,
        c_qmin,
        c_fail,
        c_timing,
        c_cfo,
        c_quality,
        case_first,
        case_length
    );
    if (scanned != 16 || case_length > MaxSamples) begin
      $display("TEST FAILED case file header unreadable");
      $finish;
    end
    for (int n = 0; n < case_length; n++) begin
      scanned = $fscanf(file, "%d %d %d %d %d\n", e, r0, i0, r1, i1);
      if (scanned != 5) begin
        $display("TEST FAILED case file sample line unreadable");
        $finish;
      end
      sample_exp[n]   = e;
      sample_re[0][n] = r0;
      sample_im[0][n] = i0;
      sample_re[1][n] = r1;
      sample_im[1][n] = i1;
    end
  endtask

  task automatic drive_case(input integer number, input integer reset_at);
    integer start_cycle;
    integer wait_cycles;
    integer killed;
    cand                   = '0;
    cand.slot              = SlotW'(c_slot);
    cand.nid2              = 2'(c_nid2);
    cand.window_first      = window_first;
    cand.window_last       = window_last;
    cand.coarse_timing     = c_coarse;
    cand.coarse_cfo        = CfoW'(c_coarse_cfo);
    thr                    = '0;
    thr.fine_half_range    = 6'(c_half);
    thr.fine_peak_fraction = 8'(c_frac);
    thr.pss_quality_min    = 16'(c_qmin);
    thr.fft_advance        = 5'd4;
    outcome_res            = 0;
    outcome_end            = 0;
    outcome_cycle          = -1;
    killed                 = 0;
    @(negedge clk);
    cand_valid = 1'b1;
    @(posedge clk);
    while (!cand_ready) @(posedge clk);
    start_cycle = cycle;
    @(negedge clk);
    cand_valid  = 1'b0;
    cand        = '0;
    wait_cycles = 0;
    while (outcome_res + outcome_end == 0 && wait_cycles < 4 * BudgetCycles) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
      if (c_kill != 0 && wait_cycles == c_kill) begin
        kill = '0;
        kill[c_slot] = 1'b1;
        @(negedge clk);
        kill   = '0;
        killed = 1;
        repeat (QuietCycles) @(negedge clk);
        wait_cycles = 4 * BudgetCycles;
      end
      if (reset_at != 0 && wait_cycles == reset_at) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        return;
      end
    end
    if (killed != 0) begin
      if (outcome_res + outcome_end != 0) begin
        $display("case %0d: outcome after the kill", number);
        errors = errors + 1;
      end
      if (!idle) begin
        $display("case %0d: unit not idle after the kill", number);
        errors = errors + 1;
      end
      $display("case %0d: killed after %0d cycles, no outcome", number, c_kill);
      return;
    end
    repeat (3) @(negedge clk);
    if (outcome_res + outcome_end != 1) begin
      $display("case %0d: %0d results and %0d ends", number, outcome_res, outcome_end);
      errors = errors + 1;
      return;
    end
    if (outcome_cycle - start_cycle > max_cycles) begin
      max_cycles = outcome_cycle - start_cycle;
    end
    if (c_fail != 0) begin
      if (outcome_end != 1 || seen_end.code != EndFreqFail || seen_end.slot != SlotW'(c_slot)) begin
        $display("case %0d: expected a frequency failure end", number);
        errors = errors + 1;
      end
    end else begin
      if (outcome_res != 1 || $signed(
              seen_res.fine_timing
          ) != c_timing || $signed(
              seen_res.cfo
          ) != c_cfo || seen_res.pss_quality != 16'(c_quality) ||
              seen_res.cand.slot != SlotW'(c_slot) || $signed(
              seen_res.cand.coarse_timing
          ) != c_coarse) begin
        $display("case %0d: got timing %0d cfo %0d (%h) quality %0d, expected %0d %0d %0d", number,
                 $signed(seen_res.fine_timing), $signed(seen_res.cfo), seen_res.cfo,
                 seen_res.pss_quality, c_timing, c_cfo, c_quality);
        errors = errors + 1;
      end
    end
    $display("case %0d: %0d cycles, %s", number, outcome_cycle - start_cycle,
             c_fail != 0 ? "frequency failure" : "result");
  endtask

  string path;

  initial begin
    errors        = 0;
    cycle         = 0;
    max_cycles    = 0;
    rst_n         = 1'b0;
    cand_valid    = 1'b0;
    cand          = '0;
    kill          = '0;
    job           = '0;
    thr           = '0;
    gap_percent   = 20;
    ready_percent = 70;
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
    if (!idle || !cand_ready) begin
      $display("unit not idle out of reset");
      errors = errors + 1;
    end
    for (int number = 0; number < num_cases; number++) begin
      read_case();
      gap_percent = (number % 3 == 2) ? 0 : 20;
      if (number == 0) begin
        // reset in mid-search, then the same candidate from the first cycle after reset
        drive_case(number, 150);
        drive_case(number, 0);
      end else begin
        drive_case(number, 0);
      end
    end
    repeat (QuietCycles) @(negedge clk);
    if (!idle) begin
      $display("unit not idle at the end");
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
