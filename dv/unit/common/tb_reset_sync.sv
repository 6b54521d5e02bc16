module tb_reset_sync;

  localparam int unsigned Trials = 40;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned Period = 2 * HalfPeriod;
  localparam int unsigned WatchdogCycles = 2000;

  logic clk;
  logic rst_n;
  logic test_mode;
  logic rst_sync;
  int   errors;
  bit   done;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  ff_reset_sync u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(test_mode),
      .rst_no     (rst_sync)
  );

  task automatic fail(input string what);
    errors++;
    if (errors <= 5) begin
      $display("at %0t: %s", $time, what);
    end
  endtask

  // assert at a random point, hold, release at a random point away from an edge
  task automatic pulse(input int hold_cycles, input int assert_offset, input int release_offset);
    @(posedge clk);
    repeat (assert_offset) #1;
    rst_n = 1'b0;
    #1;
    if (rst_sync !== 1'b0) begin
      fail("output not low at once");
    end
    if (hold_cycles == 0) begin
      repeat (release_offset - assert_offset - 1) #1;
    end else begin
      repeat (hold_cycles) @(posedge clk);
      repeat (release_offset) #1;
    end
    rst_n = 1'b1;

    // two rising edges to leave reset
    @(posedge clk);
    #1;
    if (rst_sync !== 1'b0) begin
      fail("released after one edge");
    end
    @(posedge clk);
    #1;
    if (rst_sync !== 1'b1) begin
      fail("not released after two edges");
    end
  endtask

  initial begin
    errors = 0;
    done = 1'b0;
    test_mode = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1;
    if (rst_sync !== 1'b0) begin
      fail("output not low after the first reset");
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    if (rst_sync !== 1'b1) begin
      fail("first release missing");
    end

    // pulses shorter than a cycle and of up to three cycles, from both clock phases
    for (int trial = 0; trial < Trials; trial++) begin
      int hold_cycles;
      int assert_offset;
      int release_offset;
      hold_cycles = $urandom_range(3, 0);
      if (hold_cycles == 0) begin
        assert_offset  = $urandom_range(HalfPeriod - 1, 1);
        release_offset = $urandom_range(Period - 1, assert_offset + 2);
      end else begin
        assert_offset  = $urandom_range(Period - 1, 1);
        release_offset = $urandom_range(Period - 1, 1);
      end
      pulse(hold_cycles, assert_offset, release_offset);
    end

    // test mode hands the input straight through
    test_mode = 1'b1;
    for (int trial = 0; trial < 4; trial++) begin
      @(negedge clk);
      #1 rst_n = 1'b0;
      #1;
      if (rst_sync !== 1'b0) begin
        fail("test mode did not pass the assertion");
      end
      #1 rst_n = 1'b1;
      #1;
      if (rst_sync !== 1'b1) begin
        fail("test mode did not pass the release");
      end
    end
    done = 1'b1;
  end

  initial begin
    int cycle;
    cycle = 0;
    while (!done && cycle < WatchdogCycles) begin
      @(posedge clk);
      cycle++;
    end
    if (!done) begin
      $display("TEST FAILED watchdog expired");
    end else if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
