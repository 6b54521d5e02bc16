module tb_clock_gate;

  localparam int unsigned Cycles = 2000;
  localparam int unsigned WatchdogCycles = 3000;
  localparam int unsigned CountW = 16;
  localparam int unsigned HalfPeriod = 5;

  logic              clk;
  logic              rst_n;
  bit                watching;
  logic              en_random;
  logic              en_q;
  logic              test_mode;
  logic              clk_gated;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] gated_q;
  logic [CountW-1:0] port_q;
  logic [CountW-1:0] back_q;
  logic [CountW-1:0] model_gated_q;
  logic [CountW-1:0] model_back_q;
  int                gated_edges;
  int                model_edges;
  int                model_edges_base;
  int                errors;
  int                checked;
  bit                done;
  time               rise_time;
  time               fall_time;

  // enable changed in the high phase, straight into a second gate
  logic              en_async;
  logic              clk_async;
  bit                async_expected;
  int                async_edges;
  int                async_model_edges;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  ff_clock_gate u_dut (
      .clk_i      (clk),
      .en_i       (en_q),
      .test_mode_i(test_mode),
      .clk_o      (clk_gated)
  );

  ff_clock_gate u_async (
      .clk_i      (clk),
      .en_i       (en_async),
      .test_mode_i(1'b0),
      .clk_o      (clk_async)
  );

  // free clock to gated clock and back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      en_q    <= 1'b1;
    end else begin
      count_q <= count_q + 1'b1;
      en_q    <= en_random;
    end
  end

  always_ff @(posedge clk_gated) begin
    gated_q <= count_q;
  end

  tb_gated_register #(
      .Width(CountW)
  ) u_port (
      .clk_i(clk_gated),
      .d_i  (count_q),
      .q_o  (port_q)
  );

  always_ff @(posedge clk) begin
    back_q <= gated_q;
  end

  // the same path in the free domain, enabled where the gate should open
  always_ff @(posedge clk) begin
    if (en_q || test_mode) begin
      model_gated_q <= count_q;
    end
    model_back_q <= model_gated_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_edges <= 0;
    end else if (en_q || test_mode) begin
      model_edges <= model_edges + 1;
    end
  end

  // gated edges must coincide with free edges
  initial begin
    forever begin
      @(posedge clk);
      rise_time = $time;
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      fall_time = $time;
    end
  end

  initial begin
    forever begin
      @(clk_gated);
      if (watching && clk_gated) begin
        gated_edges++;
      end
      #1;
      if (watching && (clk_gated ? rise_time : fall_time) != $time - 1) begin
        errors++;
        $display("gated clock moved at %0t away from the free clock", $time - 1);
      end
    end
  end

  initial begin
    forever begin
      @(clk_async);
      if (watching && clk_async) begin
        async_edges++;
      end
      #1;
      if (watching && (clk_async ? rise_time : fall_time) != $time - 1) begin
        errors++;
        $display("second gate moved at %0t away from the free clock", $time - 1);
      end
    end
  end

  initial begin
    errors = 0;
    checked = 0;
    gated_edges = 0;
    async_edges = 0;
    async_model_edges = 0;
    done = 1'b0;
    en_random = 1'b1;
    en_async = 1'b0;
    async_expected = 1'b0;
    test_mode = 1'b0;
    watching = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // two edges load the gated and return flops before the first check
    repeat (2) @(negedge clk);
    watching = 1'b1;
    model_edges_base = model_edges;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // a race shows as the gated flops running one cycle ahead of the model
      if (gated_q !== model_gated_q || port_q !== model_gated_q || back_q !== model_back_q) begin
        errors++;
        if (errors <= 5) begin
          $display("cycle %0d: gated %h port %h back %h, expected %h and %h", cycle, gated_q,
                   port_q, back_q, model_gated_q, model_back_q);
        end
      end
      checked++;

      // always on, random, then test mode over a closed enable
      if (cycle < Cycles / 4) begin
        en_random = 1'b1;
      end else if (cycle < 3 * Cycles / 4) begin
        en_random = $urandom_range(1, 0) == 1;
      end else begin
        en_random = 1'b0;
        test_mode = 1'b1;
      end

      // second gate: the enable moves only while the clock is high
      @(posedge clk);
      if (async_expected) begin
        async_model_edges++;
      end
      #(HalfPeriod / 2);
      en_async = $urandom_range(1, 0) == 1;
      async_expected = en_async;
    end

    @(negedge clk);
    if (gated_edges != model_edges - model_edges_base || gated_edges < Cycles / 2) begin
      errors++;
      $display("gated clock had %0d edges, expected %0d", gated_edges,
               model_edges - model_edges_base);
    end
    if (async_edges != async_model_edges || async_edges < Cycles / 4) begin
      errors++;
      $display("second gate had %0d edges, expected %0d", async_edges, async_model_edges);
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
    end else if (errors == 0 && checked == Cycles) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
