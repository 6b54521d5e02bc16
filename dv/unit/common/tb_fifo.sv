module tb_fifo;

  localparam int unsigned NumChecks = 7;
  localparam int unsigned WatchdogCycles = 5000;

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] value;
  } entry_t;

  logic clk;
  logic [NumChecks-1:0] done;
  int errors[NumChecks];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_fifo_check #(
      .Depth(1)
  ) u_fifo_1 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_fifo_check #(
      .Depth(2)
  ) u_fifo_2 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_fifo_check #(
      .DataT(entry_t),
      .Depth(4)
  ) u_fifo_4 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  tb_fifo_check #(
      .Depth(5)
  ) u_fifo_5 (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  tb_fifo_check #(
      .DataT(logic [31:0]),
      .Depth(16)
  ) u_fifo_16 (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  tb_skid_check u_skid (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  tb_skid_check #(
      .DataT(entry_t)
  ) u_skid_struct (
      .clk_i   (clk),
      .done_o  (done[6]),
      .errors_o(errors[6])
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
