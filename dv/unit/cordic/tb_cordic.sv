module tb_cordic;

  localparam int unsigned NumChecks = 2;
  localparam int unsigned WatchdogCycles = 40000;

  logic clk;
  logic [NumChecks-1:0] done;
  int errors[NumChecks];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_cordic_check #(
      .InW (18),
      .OutW(19)
  ) u_default (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  // narrow output, so corners saturate
  tb_cordic_check #(
      .InW    (12),
      .OutW   (12),
      .ResetAt(2100)
  ) u_narrow (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  initial begin
    int total;
    int cycle;
    cycle = 0;
    while (done !== '1 && cycle < WatchdogCycles) begin
      @(posedge clk);
      cycle++;
    end
    if (done !== '1) begin
      $display("TEST FAILED watchdog expired");
      $finish;
    end
    total = 0;
    for (int k = 0; k < NumChecks; k++) begin
      total += errors[k];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d mismatches", total);
    end
    $finish;
  end

endmodule
