module tb_ff_cand_mgr;

  import ff_pkg::*;
  import ff_pss_pkg::*;

  localparam int unsigned MaxDispatches = 256;
  localparam int unsigned WatchdogCycles = 3000000;
  localparam int unsigned SettleLimit = 20000;
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned ResetBeats = 20;
  localparam int unsigned BlockBeats = 48;

  logic clk;
  logic rst_n;
  ff_job_par_t job;
  ff_csr_ctrl_t ctrl;
  logic [7:0] cells_wanted;
  ff_sidx_t period;
  logic start;
  logic clear;
  logic run;
  logic pss_valid;
  logic pss_ready;
  ff_pss_out_t pss;
  logic dispatch_valid;
  logic dispatch_ready;
  ff_dispatch_t dispatch;
  logic outcome_valid;
  ff_outcome_t outcome;
  logic done;
  logic [15:0] retired_count;
  logic settled;
  logic idle;

  ff_cand_mgr u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (job),
      .ctrl_i          (ctrl),
      .cells_wanted_i  (cells_wanted),
      .period_i        (period),
      .start_i         (start),
      .clear_i         (clear),
      .run_i           (run),
      .pss_valid_i     (pss_valid),
      .pss_ready_o     (pss_ready),
      .pss_i           (pss),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_ready_i(dispatch_ready),
      .dispatch_o      (dispatch),
      .outcome_valid_i (outcome_valid),
      .outcome_i       (outcome),
      .done_o          (done),
      .retired_count_o (retired_count),
      .settled_o       (settled),
      .idle_o          (idle)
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

  // beat bus, built flat because Icarus writes no member of a packed array element
  logic [31:0] drive_index;
  logic [1:0] drive_nid2;
  logic [3:0] drive_group;
  logic [8*14-1:0] drive_clip_loss;
  logic [5:0] drive_exp;
  logic [8*32-1:0] drive_power;
  logic [8*3-1:0] drive_hyp;

  assign pss = {
    drive_index,
    drive_nid2,
    drive_group,
    drive_group == 4'd15,
    drive_clip_loss,
    drive_exp,
    drive_power,
    drive_hyp
  };

  // expected dispatches of the case
  integer expect_count;
  integer exp_tag[MaxDispatches];
  integer exp_nid2[MaxDispatches];
  logic [31:0] exp_timing[MaxDispatches];
  logic [19:0] exp_cfo[MaxDispatches];
  logic [CandMetricW-1:0] exp_metric[MaxDispatches];
  integer exp_retry[MaxDispatches];
  integer exp_exclude[MaxDispatches];
  integer exp_exclude_nid1[MaxDispatches];

  // sequencer side: a slot count, and no take between an outcome and the next settle
  integer slots;
  integer outstanding;
  integer got;
  logic hold;
  string name;

  assign dispatch_ready = rst_n && (outstanding < slots) && !done && !hold;

  always @(posedge clk) begin
    if (rst_n && dispatch_valid && dispatch_ready) begin
      outstanding <= outstanding + 1;
      got <= got + 1;
      if (got >= expect_count) begin
        $display("%s: unexpected dispatch %0d, tag %0d timing %h", name, got, dispatch.tag,
                 dispatch.coarse_timing);
        errors = errors + 1;
      end else if (dispatch.tag != exp_tag[got] || dispatch.nid2 != exp_nid2[got] ||
                   dispatch.coarse_timing != exp_timing[got] ||
                   dispatch.coarse_cfo != exp_cfo[got] || dispatch.metric != exp_metric[got] ||
                   dispatch.retry != exp_retry[got] ||
                   dispatch.exclude_valid != exp_exclude[got] ||
                   dispatch.exclude_nid1 != exp_exclude_nid1[got]) begin
        $display(
            "%s: dispatch %0d got tag %0d nid2 %0d timing %h cfo %h metric %0d retry %0d excl %0d/%0d",
            name, got, dispatch.tag, dispatch.nid2, dispatch.coarse_timing, dispatch.coarse_cfo,
            dispatch.metric, dispatch.retry, dispatch.exclude_valid, dispatch.exclude_nid1);
        $display(
            "%s: dispatch %0d exp tag %0d nid2 %0d timing %h cfo %h metric %0d retry %0d excl %0d/%0d",
            name, got, exp_tag[got], exp_nid2[got], exp_timing[got], exp_cfo[got], exp_metric[got],
            exp_retry[got], exp_exclude[got], exp_exclude_nid1[got]);
        errors = errors + 1;
      end
    end
  end

  // no transfer while in reset
  always @(posedge clk) begin
    if (!rst_n && (pss_ready || dispatch_valid)) begin
      $display("%s: handshake offered during reset", name);
      errors = errors + 1;
    end
  end

  // idle stays low for a cycle after any beat, block-end or list work
  logic work_q;

  always @(posedge clk) begin
    work_q <= rst_n && (u_dut.lag_busy || u_dut.mask_busy || u_dut.list_busy || outcome_valid);
    if (rst_n && work_q && idle) begin
      $display("%s: idle while work is left", name);
      errors = errors + 1;
    end
  end

  // block budget, from one block start to the next with beats back to back
  integer block_start_cycle;
  integer block_max;
  integer block_measured;
  logic   block_chain;

  integer file;
  integer scanned;
  string  word;
  integer gaps;

  task automatic fail_read(input string what);
    $display("TEST FAILED case file unreadable at %s", what);
    $finish;
  endtask

  // every beat carries the clip losses of its 8 lags, the same in all three regions
  task automatic send_beat(input logic [31:0] index, input integer position, output integer ok);
    integer e;
    logic [31:0] p[8];
    integer h[8];
    integer c[8];
    scanned = $fscanf(
        file,
        "%d %h %h %h %h %h %h %h %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        e,
        p[0],
        p[1],
        p[2],
        p[3],
        p[4],
        p[5],
        p[6],
        p[7],
        h[0],
        h[1],
        h[2],
        h[3],
        h[4],
        h[5],
        h[6],
        h[7],
        c[0],
        c[1],
        c[2],
        c[3],
        c[4],
        c[5],
        c[6],
        c[7]
    );
    ok = scanned == 25;
    if (!ok) begin
      return;
    end
    if (gaps != 0) begin
      repeat ($urandom % 3) @(negedge clk);
    end
    drive_index = index;
    drive_nid2  = 2'(position / 16);
    drive_group = 4'(position % 16);
    drive_exp   = 6'(e);
    for (int i = 0; i < 8; i++) begin
      drive_power[32*i+:32]     = p[i];
      drive_hyp[3*i+:3]         = 3'(h[i]);
      drive_clip_loss[14*i+:14] = 14'(c[i]);
    end
    pss_valid = 1'b1;
    @(posedge clk);
    while (!pss_ready) begin
      @(posedge clk);
    end
    if (position == 0) begin
      if (block_chain && gaps == 0) begin
        block_measured = block_measured + 1;
        if (cycle - block_start_cycle > block_max) begin
          block_max = cycle - block_start_cycle;
        end
      end
      block_start_cycle = cycle;
    end
    @(negedge clk);
    pss_valid = 1'b0;
  endtask

  task automatic send_block(output integer ok);
    logic [31:0] index;
    scanned = $fscanf(file, "%h\n", index);
    ok = scanned == 1;
    for (int position = 0; position < BlockBeats && ok != 0; position++) begin
      send_beat(index, position, ok);
    end
  endtask

  // the engine, the mask and the lag pipeline are quiet and no take is possible
  task automatic settle();
    integer quiet;
    integer waited;
    quiet  = 0;
    waited = 0;
    while (quiet < QuietCycles) begin
      @(posedge clk);
      waited = waited + 1;
      if (settled && !u_dut.lag_busy && !u_dut.mask_busy && !u_dut.list_busy) begin
        quiet = quiet + 1;
      end else begin
        quiet = 0;
      end
      if (waited > SettleLimit) begin
        $display("%s: no settle within %0d cycles", name, SettleLimit);
        errors = errors + 1;
        quiet  = QuietCycles;
      end
    end
    @(negedge clk);
    hold  = 1'b0;
    quiet = 0;
    while (quiet < QuietCycles) begin
      @(posedge clk);
      if (!(dispatch_valid && dispatch_ready) && settled && !u_dut.list_busy) begin
        quiet = quiet + 1;
      end else begin
        quiet = 0;
      end
    end
    @(negedge clk);
  endtask

  task automatic pulse(input integer which);
    @(negedge clk);
    if (which == 0) begin
      start = 1'b1;
    end else begin
      clear = 1'b1;
    end
    @(negedge clk);
    start = 1'b0;
    clear = 1'b0;
  endtask

  task automatic send_outcome(output integer ok);
    integer tag;
    integer created;
    integer code;
    integer nid1;
    integer second_valid;
    integer second_nid1;
    integer second_dominant;
    scanned = $fscanf(
        file,
        "%d %d %d %d %d %d %d\n",
        tag,
        created,
        code,
        nid1,
        second_valid,
        second_nid1,
        second_dominant
    );
    ok = scanned == 7;
    if (!ok) begin
      return;
    end
    hold = 1'b1;
    @(negedge clk);
    outcome_valid           = 1'b1;
    outcome.tag             = 6'(tag);
    outcome.created         = created[0];
    outcome.code            = ff_end_e'(code);
    outcome.nid1            = 9'(nid1);
    outcome.second_valid    = second_valid[0];
    outcome.second_nid1     = 9'(second_nid1);
    outcome.second_dominant = second_dominant[0];
    outstanding             = outstanding - 1;
    @(negedge clk);
    outcome_valid = 1'b0;
    if (gaps != 0) begin
      repeat ($urandom % 2) @(negedge clk);
    end
  endtask

  task automatic check_counts(output integer ok);
    integer exp_retired;
    integer exp_done;
    integer exp_got;
    scanned = $fscanf(file, "%d %d %d\n", exp_retired, exp_done, exp_got);
    ok = scanned == 3;
    if (ok && (retired_count != 16'(exp_retired) || done != exp_done[0] || got != exp_got)) begin
      $display("%s: retired %0d done %0d dispatches %0d, expected %0d %0d %0d", name,
               retired_count, done, got, exp_retired, exp_done, exp_got);
      errors = errors + 1;
    end
  endtask

  // reset in the middle of a block, then a start in the first cycle after it or none
  task automatic mid_reset(input integer restart);
    @(negedge clk);
    drive_index = 32'hffff_ff80;
    for (int position = 0; position < ResetBeats; position++) begin
      drive_nid2  = 2'(position / 16);
      drive_group = 4'(position % 16);
      drive_power = {8{32'h0001_0000}};
      pss_valid   = 1'b1;
      @(posedge clk);
      while (!pss_ready) begin
        @(posedge clk);
      end
      @(negedge clk);
    end
    rst_n = 1'b0;
    outstanding = 0;
    hold = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    pss_valid = 1'b0;
    rst_n = 1'b1;
    start = restart[0];
    @(negedge clk);
    start = 1'b0;
    if (dispatch_valid || done || retired_count != 0) begin
      $display("%s: state left over after reset", name);
      errors = errors + 1;
    end

    // nothing is in progress after a reset that no start follows
    if (!restart[0]) begin
      repeat (8) begin
        if (!idle) begin
          $display("%s: work in progress after reset", name);
          errors = errors + 1;
        end
        @(negedge clk);
      end
    end
  endtask

  task automatic run_case(output integer ok);
    integer cfar;
    integer dispatch_thr;
    integer dominance;
    integer merge;
    integer period_value;
    integer budget;
    integer wanted;
    integer case_slots;
    integer case_gaps;
    integer running;
    integer value;
    ok = 0;
    scanned = $fscanf(
        file,
        "%s %s %d %d %d %d %d %d %d %d %d %d\n",
        word,
        name,
        cfar,
        dispatch_thr,
        dominance,
        merge,
        period_value,
        budget,
        wanted,
        case_slots,
        case_gaps,
        expect_count
    );
    if (scanned != 12 || word != "case" || expect_count > MaxDispatches) begin
      return;
    end
    for (int k = 0; k < expect_count; k++) begin
      scanned = $fscanf(
          file,
          "d %d %d %h %h %d %d %d %d\n",
          exp_tag[k],
          exp_nid2[k],
          exp_timing[k],
          exp_cfo[k],
          exp_metric[k],
          exp_retry[k],
          exp_exclude[k],
          exp_exclude_nid1[k]
      );
      if (scanned != 8) begin
        return;
      end
    end

    // a new job for every case, no take until it has started
    settle();
    hold = 1'b1;
    @(negedge clk);
    ctrl.search_cfar      = 16'(cfar);
    ctrl.search_dispatch  = 16'(dispatch_thr);
    ctrl.search_dominance = 8'(dominance);
    ctrl.search_merge     = 8'(merge);
    job.retry_budget      = 4'(budget);
    cells_wanted          = 8'(wanted);
    period                = 32'(period_value);
    slots                 = case_slots;
    gaps                  = case_gaps;
    got                   = 0;
    block_max             = 0;
    block_measured        = 0;
    block_chain           = 1'b0;
    pulse(0);

    running = 1;
    ok = 1;
    while (running != 0 && ok != 0) begin
      scanned = $fscanf(file, "%s", word);
      if (scanned != 1) begin
        ok = 0;
      end else if (word == "block") begin
        send_block(ok);
        block_chain = 1'b1;
      end else begin
        block_chain = 1'b0;
        if (word == "run") begin
          scanned = $fscanf(file, "%d\n", value);
          run = value[0];
        end else if (word == "settle") begin
          settle();
        end else if (word == "outcome") begin
          send_outcome(ok);
        end else if (word == "check") begin
          check_counts(ok);
        end else if (word == "start") begin
          pulse(0);
        end else if (word == "clear") begin
          pulse(1);
        end else if (word == "reset") begin
          scanned = $fscanf(file, "%d\n", value);
          ok = scanned == 1;
          if (ok != 0) begin
            mid_reset(value);
          end
        end else if (word == "budget") begin
          scanned = $fscanf(file, "%d\n", value);
          if (block_measured == 0 || block_max > value) begin
            $display("%s: block took %0d cycles over %0d blocks, budget %0d", name, block_max,
                     block_measured, value);
            errors = errors + 1;
          end else begin
            $display("%s: at most %0d cycles per block", name, block_max);
          end
        end else if (word == "end") begin
          running = 0;
        end else begin
          ok = 0;
        end
      end
    end
    settle();
    if (got != expect_count) begin
      $display("%s: %0d dispatches, expected %0d", name, got, expect_count);
      errors = errors + 1;
    end
    $display("%s: %0d dispatches checked", name, got);
  endtask

  string  path;
  integer num_cases;
  integer ok;

  initial begin
    errors          = 0;
    cycle           = 0;
    rst_n           = 1'b0;
    job             = '0;
    ctrl            = '0;
    cells_wanted    = '0;
    period          = 32'd19200;
    start           = 1'b0;
    clear           = 1'b0;
    run             = 1'b0;
    pss_valid       = 1'b0;
    drive_index     = '0;
    drive_nid2      = '0;
    drive_group     = '0;
    drive_clip_loss = '0;
    drive_exp       = '0;
    drive_power     = '0;
    drive_hyp       = '0;
    outcome_valid   = 1'b0;
    outcome         = '0;
    slots           = 0;
    outstanding     = 0;
    got             = 0;
    hold            = 1'b0;
    gaps            = 0;
    expect_count    = 0;
    name            = "reset";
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
      fail_read("the case count");
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    ok = 1;
    for (int number = 0; number < num_cases && ok != 0; number++) begin
      run_case(ok);
      if (ok == 0) begin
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
