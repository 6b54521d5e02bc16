module tb_ff_pss_search;

  import ff_pkg::*;
  import ff_pss_pkg::*;

`ifdef FF_BUILD_MIN
  localparam ff_cfg_t Cfg = FfCfgMin;
`else
  localparam ff_cfg_t Cfg = FfCfgFull;
`endif
  localparam int unsigned NumAnt = cfg_num_ant(Cfg);
  localparam int unsigned MaxSamples = 4096;
  localparam int unsigned MaxBeats = 1024;
  localparam int unsigned MaxChecks = 4;
  localparam int unsigned MaxBlocks = 64;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned CaseCycles = 200000;
  localparam int unsigned GapCycles = 4;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned BlockCycles240 = 1536;
  localparam int unsigned InverseFrames = NumNid2 * NumHyp * NumAnt;
  localparam int unsigned FramesPerBlock = NumAnt + InverseFrames;
  localparam int unsigned NeighbourLags = 4;
  localparam int unsigned ReadyAlways = 0;
  localparam int unsigned ReadyRandom = 1;
  localparam int unsigned ReadyHold = 2;
  localparam int unsigned ReadySlow = 3;
  localparam int unsigned SlowPercent = 12;

  logic clk;
  logic rst_n;
  ff_job_par_t job;
  logic run;
  logic sample_valid;
  ff_search_sample_t sample;
  logic [1:0] fft_in_valid;
  logic [1:0] fft_in_ready;
  ff_fft_beat_t [1:0] fft_in_beat;
  logic [1:0] fft_out_valid;
  logic [1:0] fft_out_ready;
  ff_fft_beat_t fft_out_beat;
  logic fft_idle;
  logic fft_active;
  logic out_valid;
  logic out_ready;
  ff_pss_out_t out;
  logic overflow;
  logic idle;

  ff_pss_search #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_i          (job),
      .run_i          (run),
      .sample_valid_i (sample_valid),
      .sample_i       (sample),
      .fft_in_valid_o (fft_in_valid[0]),
      .fft_in_ready_i (fft_in_ready[0]),
      .fft_in_beat_o  (fft_in_beat[0]),
      .fft_out_valid_i(fft_out_valid[0]),
      .fft_out_ready_o(fft_out_ready[0]),
      .fft_out_beat_i (fft_out_beat),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_o          (out),
      .overflow_o     (overflow),
      .idle_o         (idle)
  );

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

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  integer cycle;
  integer errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // second engine client, back-to-back dummy frames when busy
  integer busy_mode;
  integer client_beat;
  ff_fft_beat_t client_beat_data;

  always_comb begin
    client_beat_data      = '0;
    client_beat_data.last = client_beat == 31;
  end

  // a frame once started is finished even when the next case is quiet
  assign fft_in_valid[1]  = rst_n && (busy_mode != 0 || client_beat != 0);
  assign fft_in_beat[1]   = client_beat_data;
  assign fft_out_ready[1] = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      client_beat <= 0;
    end else if (fft_in_valid[1] && fft_in_ready[1]) begin
      client_beat <= (client_beat + 1) % 32;
    end
  end

  // case data
  integer sample_gap[MaxSamples];
  integer sample_silent[MaxSamples];
  logic [31:0] sample_index[MaxSamples];
  integer sample_exp[MaxSamples];
  integer sample_clip[MaxSamples];
  integer sample_value[MaxSamples][4];
  logic [31:0] exp_index[MaxBeats];
  integer exp_nid2[MaxBeats];
  integer exp_group[MaxBeats];
  integer exp_exp[MaxBeats];
  integer exp_clip_loss[MaxBeats][8];
  logic [31:0] exp_power[MaxBeats][8];
  integer exp_hyp[MaxBeats][8];
  integer check_nid2[MaxChecks];
  integer check_n0[MaxChecks];
  integer check_tol[MaxChecks];
  integer check_mask[MaxChecks];
  integer check_rel[MaxChecks];
  integer num_samples;
  integer num_beats;
  integer num_checks;
  integer c_period;
  integer c_ready;
  integer c_hold;
  integer c_reset;
  integer c_budget;

  // sample bus, built flat because Icarus cannot drive a member of one element of a packed array
  logic [31:0] drive_index;
  logic [BlockExpW-1:0] drive_exp;
  ff_clip_t drive_clip;
  logic [MaxAnt-1:0][2*RingSampleW-1:0] drive_sample;
  integer drive_value[4];

  for (genvar a = 0; a < MaxAnt; a++) begin : g_drive
    assign drive_sample[a] = {RingSampleW'(drive_value[2*a+1]), RingSampleW'(drive_value[2*a])};
  end

  assign sample = {drive_index, drive_exp, drive_clip, drive_sample};

  // received beats
  logic [31:0] got_index[MaxBeats];
  integer got_nid2[MaxBeats];
  integer got_group[MaxBeats];
  integer got_last[MaxBeats];
  integer got_exp[MaxBeats];
  integer got_clip_loss[MaxBeats][8];
  logic [31:0] got_power[MaxBeats][8];
  integer got_hyp[MaxBeats][8];
  integer got_count;
  integer case_start;
  ff_pss_power_t [7:0] out_power;
  ff_pss_hyp_t [7:0] out_hyp;
  ff_pss_clip_loss_t [7:0] out_clip_loss;

  // flat copies, Icarus reads no element of a packed array member with a variable index
  assign out_power = out.power;
  assign out_hyp = out.hyp;
  assign out_clip_loss = out.clip_loss;
  integer case_active;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else if (c_ready == ReadyRandom) begin
      out_ready <= ($urandom % 2) == 0;
    end else if (c_ready == ReadySlow) begin
      out_ready <= ($urandom % 100) < SlowPercent;
    end else if (c_ready == ReadyHold) begin
      out_ready <= cycle - case_start > c_hold;
    end else begin
      out_ready <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (got_count >= MaxBeats) begin
        $display("more output beats than the testbench holds");
        errors = errors + 1;
      end else begin
        got_index[got_count] = out.index;
        got_nid2[got_count]  = int'(out.nid2);
        got_group[got_count] = int'(out.group);
        got_last[got_count]  = int'(out.last);
        got_exp[got_count]   = int'(out.exp);
        for (int lane = 0; lane < 8; lane++) begin
          got_power[got_count][lane] = out_power[lane];
          got_hyp[got_count][lane] = int'(out_hyp[lane]);
          got_clip_loss[got_count][lane] = int'(out_clip_loss[lane]);
        end
        got_count = got_count + 1;
      end
    end
  end

  // no transfer offered while in reset
  always @(posedge clk) begin
    if (!rst_n && (out_valid || fft_in_valid[0] || fft_out_ready[0])) begin
      $display("handshake offered during reset at cycle %0d", cycle);
      errors = errors + 1;
    end
  end

  // overflows and the blocks they cost
  integer dropped[MaxBlocks];
  integer num_dropped;
  integer overflow_count;
  integer last_block;

  always @(posedge clk) begin
    if (rst_n && case_active != 0 && overflow) begin
      overflow_count = overflow_count + 1;
      if (num_dropped + 2 <= MaxBlocks) begin
        dropped[num_dropped]   = last_block;
        dropped[num_dropped+1] = last_block + 1;
        num_dropped            = num_dropped + 2;
      end
    end
  end

  // engine use and block latency
  integer complete_cycle[MaxBlocks];
  integer own_beats;
  integer inverse_first;
  integer inverse_span_min;
  integer inverse_span_max;
  integer latency_max;
  integer blocks_done;
  integer in_frame_beat;

  always @(posedge clk) begin
    if (rst_n && case_active != 0) begin
      if (fft_in_valid[0] && fft_in_ready[0]) begin
        own_beats = own_beats + 1;
        if (fft_in_beat[0].inverse && fft_in_beat[0].tag == '0 && in_frame_beat == 0) begin
          inverse_first = cycle;
        end
        if (fft_in_beat[0].inverse && fft_in_beat[0].last &&
            fft_in_beat[0].tag == {1'(NumAnt - 1), 2'd2, 3'd4}) begin
          if (cycle - inverse_first + 1 < inverse_span_min)
            inverse_span_min = cycle - inverse_first + 1;
          if (cycle - inverse_first + 1 > inverse_span_max)
            inverse_span_max = cycle - inverse_first + 1;
        end
        in_frame_beat = fft_in_beat[0].last ? 0 : in_frame_beat + 1;
      end
      if (out_valid && out_ready && out.nid2 == 2'd2 && out.last) begin
        blocks_done = blocks_done + 1;
        if (cycle - complete_cycle[((out.index>>7)+1)%MaxBlocks] > latency_max) begin
          latency_max = cycle - complete_cycle[((out.index>>7)+1)%MaxBlocks];
        end
      end
    end
  end

  // case file
  integer file;
  integer scanned;
  string  name;

  task automatic read_case(output integer ok);
    integer gap;
    integer silent;
    integer e;
    integer clip;
    integer values[8];
    logic [31:0] index;
    integer busy;
    integer beat_nid2;
    integer beat_group;
    integer beat_exp;
    integer clip_loss[8];
    logic [31:0] powers[8];
    ok = 0;
    scanned = $fscanf(
        file,
        "%s %d %d %d %d %d %d %d %d %d\n",
        name,
        c_period,
        busy,
        c_ready,
        c_hold,
        c_reset,
        c_budget,
        num_samples,
        num_beats,
        num_checks
    );
    if (scanned != 10 || num_samples > MaxSamples || num_beats > MaxBeats || num_checks > MaxChecks) begin
      return;
    end
    busy_mode = busy;
    for (int n = 0; n < num_samples; n++) begin
      scanned = $fscanf(
          file,
          "S %d %d %h %d %d %d %d %d %d\n",
          gap,
          silent,
          index,
          e,
          clip,
          values[0],
          values[1],
          values[2],
          values[3]
      );
      if (scanned != 9) begin
        return;
      end
      sample_gap[n] = gap;
      sample_silent[n] = silent;
      sample_index[n] = index;
      sample_exp[n] = e;
      sample_clip[n] = clip;
      for (int v = 0; v < 4; v++) begin
        sample_value[n][v] = values[v];
      end
    end
    for (int n = 0; n < num_beats; n++) begin
      scanned = $fscanf(
          file,
          "B %h %d %d %d %d %d %d %d %d %d %d %d %h %h %h %h %h %h %h %h %d %d %d %d %d %d %d %d\n",
          index,
          beat_nid2,
          beat_group,
          beat_exp,
          clip_loss[0],
          clip_loss[1],
          clip_loss[2],
          clip_loss[3],
          clip_loss[4],
          clip_loss[5],
          clip_loss[6],
          clip_loss[7],
          powers[0],
          powers[1],
          powers[2],
          powers[3],
          powers[4],
          powers[5],
          powers[6],
          powers[7],
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7]
      );
      if (scanned != 28) begin
        return;
      end
      exp_index[n] = index;
      exp_nid2[n]  = beat_nid2;
      exp_group[n] = beat_group;
      exp_exp[n]   = beat_exp;
      for (int lane = 0; lane < 8; lane++) begin
        exp_clip_loss[n][lane] = clip_loss[lane];
        exp_power[n][lane]     = powers[lane];
        exp_hyp[n][lane]       = values[lane];
      end
    end
    for (int n = 0; n < num_checks; n++) begin
      scanned = $fscanf(
          file,
          "C %d %d %d %d %d\n",
          check_nid2[n],
          check_n0[n],
          check_tol[n],
          check_mask[n],
          check_rel[n]
      );
      if (scanned != 5) begin
        return;
      end
    end
    ok = 1;
  endtask

  // samples, one every c_period cycles
  task automatic drive_samples(output integer was_reset);
    integer reset_cycle;
    was_reset   = 0;
    reset_cycle = (c_reset != 0) ? case_start + c_reset : -1;
    run         = 1'b1;
    for (int n = 0; n < num_samples; n++) begin
      if (sample_gap[n] != 0) begin
        run = 1'b0;
        repeat (GapCycles) @(negedge clk);
        run = 1'b1;
      end
      repeat (sample_silent[n] * c_period) @(negedge clk);
      drive_index = sample_index[n];
      drive_exp   = BlockExpW'(sample_exp[n]);
      drive_clip  = ff_clip_t'(sample_clip[n]);
      for (int v = 0; v < 4; v++) begin
        drive_value[v] = (v < 2 * NumAnt) ? sample_value[n][v] : 0;
      end
      sample_valid = 1'b1;
      last_block   = int'(sample_index[n] >> 7);
      if (sample_index[n][6:0] == 7'h7f) begin
        complete_cycle[int'((sample_index[n]>>7)%MaxBlocks)] = cycle;
      end
      @(negedge clk);
      sample_valid = 1'b0;
      for (int wait_cycle = 1; wait_cycle < c_period; wait_cycle++) begin
        if (reset_cycle >= 0 && cycle >= reset_cycle) begin
          run   = 1'b0;
          rst_n = 1'b0;
          repeat (ResetCycles) @(negedge clk);
          if (!idle) begin
            $display("%s: not idle in reset", name);
            errors = errors + 1;
          end
          rst_n     = 1'b1;
          was_reset = 1;
          return;
        end
        @(negedge clk);
      end
    end
    run = 1'b0;
  endtask

  function automatic integer is_dropped(logic [31:0] index);
    integer block;
    block = int'(index >> 7) + 1;
    for (int d = 0; d < num_dropped; d++) begin
      if (dropped[d] == block) return 1;
    end
    return 0;
  endfunction

  function automatic integer distinct_dropped();
    integer count;
    count = 0;
    for (int d = 0; d < num_dropped; d++) begin
      integer seen;
      seen = 0;
      for (int e = 0; e < d; e++) begin
        if (dropped[e] == dropped[d]) seen = 1;
      end
      count = count + (seen == 0 ? 1 : 0);
    end
    return count;
  endfunction

  task automatic compare_beats(input integer prefix_only);
    integer expected;
    integer bad;
    integer lossy;
    integer varying;
    bad = 0;
    expected = 0;
    lossy = 0;
    varying = 0;
    for (int n = 0; n < num_beats; n++) begin
      if (is_dropped(exp_index[n]) != 0) continue;
      if (expected >= got_count) begin
        if (prefix_only == 0) begin
          $display("%s: missing beat %0d (index %h nid2 %0d group %0d)", name, n, exp_index[n],
                   exp_nid2[n], exp_group[n]);
          bad = bad + 1;
        end
        break;
      end
      if (got_index[expected] != exp_index[n] || got_nid2[expected] != exp_nid2[n] ||
          got_group[expected] != exp_group[n] || got_exp[expected] != exp_exp[n] ||
          got_last[expected] != (exp_group[n] == 15 ? 1 : 0)) begin
        $display("%s: beat %0d header index %h nid2 %0d group %0d exp %0d, expected %h %0d %0d %0d",
                 name, expected, got_index[expected], got_nid2[expected], got_group[expected],
                 got_exp[expected], exp_index[n], exp_nid2[n], exp_group[n], exp_exp[n]);
        bad = bad + 1;
      end else begin
        for (int lane = 0; lane < 8; lane++) begin
          if (got_power[expected][lane] != exp_power[n][lane] || got_hyp[expected][lane] != exp_hyp[n][lane] ||
              got_clip_loss[expected][lane] != exp_clip_loss[n][lane]) begin
            if (bad < 8) begin
              $display("%s: beat %0d lane %0d power %h hyp %0d clip loss %0d, expected %h %0d %0d",
                       name, expected, lane, got_power[expected][lane], got_hyp[expected][lane],
                       got_clip_loss[expected][lane], exp_power[n][lane], exp_hyp[n][lane],
                       exp_clip_loss[n][lane]);
            end
            bad = bad + 1;
          end
        end
      end

      // beats with a clip loss, and those whose lanes differ
      for (int lane = 0; lane < 8; lane++) begin
        if (got_clip_loss[expected][lane] != 0) begin
          lossy = lossy + 1;
          break;
        end
      end
      for (int lane = 1; lane < 8; lane++) begin
        if (got_clip_loss[expected][lane] != got_clip_loss[expected][0]) begin
          varying = varying + 1;
          break;
        end
      end
      expected = expected + 1;
    end
    if (expected != got_count && prefix_only == 0) begin
      $display("%s: %0d beats received, %0d expected", name, got_count, expected);
      bad = bad + 1;
    end
    if (bad != 0) begin
      errors = errors + 1;
    end
    $display(
        "%s: %0d beats compared bit for bit, %0d with a nonzero clip loss, %0d with varying sums, %0d mismatches",
        name, expected, lossy, varying, bad);
  endtask

  // peak of the N_ID2 near the known PSS start, from the RTL output
  function automatic real lag_value(integer beat, integer lane);
    return $itor(got_power[beat][lane]) * (4.0 ** got_exp[beat]);
  endfunction

  function automatic integer lag_ssb(integer beat, integer lane);
    return 2 * (int'(got_index[beat]) + 8 * got_group[beat] + lane) - 27;
  endfunction

  task automatic check_peaks();
    real global_max;
    real near_max;
    real around_max;
    integer near_hyp;
    integer near_index;
    integer distance;
    for (int c = 0; c < num_checks; c++) begin
      global_max = 0.0;
      near_max   = -1.0;
      around_max = 0.0;
      near_hyp   = -1;
      near_index = 0;
      for (int b = 0; b < got_count; b++) begin
        if (got_nid2[b] != check_nid2[c]) continue;
        for (int lane = 0; lane < 8; lane++) begin
          distance = lag_ssb(b, lane) - check_n0[c];
          if (distance < 0) distance = -distance;
          if (lag_value(b, lane) > global_max) global_max = lag_value(b, lane);
          if (distance <= 2 * check_tol[c] && lag_value(b, lane) > near_max) begin
            near_max   = lag_value(b, lane);
            near_hyp   = got_hyp[b][lane];
            near_index = lag_ssb(b, lane);
          end else if (distance > 2 * check_tol[c] && distance <= 2 * NeighbourLags && lag_value(
                  b, lane
              ) > around_max) begin
            around_max = lag_value(b, lane);
          end
        end
      end
      if (near_hyp < 0 || ((check_mask[c] >> near_hyp) & 1) == 0 || near_max <= around_max ||
          near_max < global_max * (10.0 ** (-check_rel[c] / 1000.0))) begin
        $display(
            "%s: peak check %0d failed, peak at %0d hypothesis %0d (%0.1f dB to the maximum, %0.1f dB above its neighbours), PSS at %0d",
            name, c, near_index, near_hyp, 10.0 * $log10(near_max / global_max), 10.0 * $log10
            (near_max / around_max), check_n0[c]);
        errors = errors + 1;
      end else begin
        $display(
            "%s: peak at SSB-rate index %0d hypothesis %0d, PSS at %0d, %0.1f dB to the maximum",
            name, near_index, near_hyp, check_n0[c], 10.0 * $log10(near_max / global_max));
      end
    end
  endtask

  task automatic run_case(input integer number);
    integer was_reset;
    integer wait_cycles;
    got_count        = 0;
    num_dropped      = 0;
    overflow_count   = 0;
    own_beats        = 0;
    inverse_first    = 0;
    inverse_span_min = 1 << 30;
    inverse_span_max = 0;
    latency_max      = 0;
    blocks_done      = 0;
    in_frame_beat    = 0;
    case_start       = cycle;
    case_active      = 1;
    drive_samples(was_reset);
    if (was_reset != 0) begin
      case_active = 0;
      compare_beats(1);
      $display("%s: reset after %0d cycles with %0d beats out, idle after reset", name, c_reset,
               got_count);
      return;
    end
    wait_cycles = 0;
    while (!idle && wait_cycles < CaseCycles) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
    end
    case_active = 0;
    if (!idle) begin
      $display("%s: not idle %0d cycles after the last sample", name, CaseCycles);
      errors = errors + 1;
    end
    compare_beats(0);
    check_peaks();
    if (c_ready == ReadyHold && overflow_count == 0) begin
      $display("%s: output held for %0d cycles without an overflow", name, c_hold);
      errors = errors + 1;
    end
    if (c_ready != ReadyHold && overflow_count != 0) begin
      $display("%s: %0d unexpected overflows", name, overflow_count);
      errors = errors + 1;
    end
    if (c_ready == ReadyHold) begin
      $display("%s: %0d overflows, %0d blocks without output", name, overflow_count,
               distinct_dropped());
    end
    if (c_budget != 0) begin
      $display(
          "%s: budget %0d blocks, %0d engine beats per block, inverse frames span %0d to %0d cycles, latency from last sample to last beat at most %0d cycles",
          name, blocks_done, own_beats / (blocks_done > 0 ? blocks_done : 1), inverse_span_min,
          inverse_span_max, latency_max);
      if (own_beats != blocks_done * FramesPerBlock * 32 || inverse_span_max != InverseFrames * 32 ||
          inverse_span_min != InverseFrames * 32 || latency_max >= BlockCycles240) begin
        $display("%s: engine budget not met", name);
        errors = errors + 1;
      end
    end
  endtask

  string  path;
  integer num_cases;
  integer ok;

  initial begin
    errors       = 0;
    cycle        = 0;
    rst_n        = 1'b0;
    run          = 1'b0;
    sample_valid = 1'b0;
    drive_index  = '0;
    drive_exp    = '0;
    drive_clip   = '0;
    for (int v = 0; v < 4; v++) begin
      drive_value[v] = 0;
    end
    job         = '0;
    busy_mode   = 0;
    c_ready     = 0;
    c_hold      = 0;
    case_active = 0;
    case_start  = 0;
    got_count   = 0;
    last_block  = 0;
    num_dropped = 0;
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
    if (scanned != 1 || num_cases < 1) begin
      $display("TEST FAILED case file unreadable");
      $finish;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    ok = 1;
    for (int number = 0; number < num_cases && ok != 0; number++) begin
      read_case(ok);
      if (ok != 0) begin
        run_case(number);
      end else begin
        $display("case %0d unreadable", number);
      end
    end
    if (ok == 0) begin
      $display("TEST FAILED case file unreadable");
    end else if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
